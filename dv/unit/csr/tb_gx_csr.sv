// Register unit testbench

module tb_gx_csr;

  // Build sizes, copied from the interface specification
`ifdef GX_BUILD_SMALL
  localparam bit SMALL = 1'b1;
  localparam int STATE_W = 11;
  localparam int BYTES_PER_CYCLE = 1;
  localparam int LANES = 1;
  localparam int QUERIES = 512;
  localparam int STATES = 2048;
  localparam int TRANS_BUCKETS = 1024;
  localparam int SYMS = 1024;
  localparam int NAME_BUCKETS = 256;
  localparam int NAME_STORE = 2048;
  localparam int PREDS = 256;
  localparam int PRED_BUCKETS = 64;
  localparam int DEPTH = 64;
  localparam int ACTIVE = 1024;
  localparam int NFA_BANKS = 2;
  localparam int TABLE_SIZE[12] = '{256, 256, 2048, 64, 64, 256, 2048, 0, 2048, 0, 512, 512};
  localparam int ENTRY_W[12] = '{160, 160, 64, 100, 100, 272, 42, 42, 233, 233, 29, 70};
`else
  localparam bit SMALL = 1'b0;
  localparam int STATE_W = 14;
  localparam int BYTES_PER_CYCLE = 4;
  localparam int LANES = 8;
  localparam int NFA_BANKS = 8;
  localparam int QUERIES = 4096;
  localparam int STATES = 16384;
  localparam int TRANS_BUCKETS = 2048;
  localparam int SYMS = 8192;
  localparam int NAME_BUCKETS = 2048;
  localparam int NAME_STORE = 16384;
  localparam int PREDS = 2048;
  localparam int PRED_BUCKETS = 512;
  localparam int DEPTH = 256;
  localparam int ACTIVE = 8192;
  localparam int TABLE_SIZE[12] = '{
      2048,
      2048,
      16384,
      512,
      512,
      2048,
      16384,
      0,
      16384,
      0,
      4096,
      4096
  };
  localparam int ENTRY_W[12] = '{184, 184, 64, 112, 112, 275, 51, 51, 293, 293, 32, 70};
`endif

  // Owning unit of each select: 0 gx_sym, 1 gx_prd, 2 gx_nfa, 3 gx_res
  localparam int OWNER[12] = '{0, 0, 0, 1, 1, 1, 2, 2, 2, 2, 3, 3};

  // Register addresses
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_BUILD = 12'h008;
  localparam logic [11:0] A_CTRL = 12'h040;
  localparam logic [11:0] A_STATUS = 12'h044;
  localparam logic [11:0] A_START_STATE = 12'h048;
  localparam logic [11:0] A_ACCEPT_COUNT = 12'h04C;
  localparam logic [11:0] A_DOC_LIMIT = 12'h050;
  localparam logic [11:0] A_SPREAD_FIRST = 12'h054;
  localparam logic [11:0] A_TBL_SEL = 12'h080;
  localparam logic [11:0] A_TBL_ADDR = 12'h084;
  localparam logic [11:0] A_TBL_CMD = 12'h088;
  localparam logic [11:0] A_TBL_DATA = 12'h0C0;
  localparam logic [11:0] A_CNT_DOCS = 12'h100;
  localparam logic [11:0] A_CNT_OK = 12'h104;
  localparam logic [11:0] A_CNT_MALFORMED = 12'h108;
  localparam logic [11:0] A_CNT_OVERFLOW = 12'h10C;
  localparam logic [11:0] A_CNT_BYTES = 12'h110;
  localparam logic [11:0] A_CNT_MATCHES = 12'h114;
  localparam logic [11:0] A_CNT_TABLE_FAULTS = 12'h118;
  localparam logic [11:0] A_CNT_REJECTED = 12'h11C;
  localparam logic [11:0] A_CNT_MAL = 12'h140;
  localparam logic [11:0] A_CNT_OVF = 12'h180;

  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;
  localparam int DRAIN_WAIT = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // Cycle count, advanced at every rising edge
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // AXI4-Lite
  logic [11:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [11:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;

  // Datapath side
  logic accepting;
  logic [24:0] doc_limit;
  logic [STATE_W-1:0] start_state;
  logic [STATE_W:0] accept_count;
  logic [STATE_W:0] spread_first;
  logic tbl_req;
  logic tbl_we;
  logic [3:0] tbl_sel;
  logic [15:0] tbl_addr;
  logic [511:0] tbl_wdata;
  logic [3:0] tbl_ack = '0;
  logic [511:0] tbl_rdata[4];
  logic lex_idle = 1'b1;
  logic sym_idle = 1'b1;
  logic prd_idle = 1'b1;
  logic nfa_idle = 1'b1;
  logic stk_idle = 1'b1;
  logic res_idle = 1'b1;
  logic stk_ready = 1'b0;
  logic res_ready = 1'b0;
  logic ing_idle = 1'b1;
  logic [2:0] ing_bytes = '0;
  logic res_done = 1'b0;
  logic [1:0] res_done_status = '0;
  logic [3:0] res_done_code = '0;
  logic [12:0] res_done_count = '0;
  logic table_fault = 1'b0;

  gx_csr u_gx_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (awaddr),
      .s_axil_awvalid     (awvalid),
      .s_axil_awready     (awready),
      .s_axil_wdata       (wdata),
      .s_axil_wstrb       (wstrb),
      .s_axil_wvalid      (wvalid),
      .s_axil_wready      (wready),
      .s_axil_bresp       (bresp),
      .s_axil_bvalid      (bvalid),
      .s_axil_bready      (bready),
      .s_axil_araddr      (araddr),
      .s_axil_arvalid     (arvalid),
      .s_axil_arready     (arready),
      .s_axil_rdata       (rdata),
      .s_axil_rresp       (rresp),
      .s_axil_rvalid      (rvalid),
      .s_axil_rready      (rready),
      .gx_csr_accepting   (accepting),
      .gx_csr_doc_limit   (doc_limit),
      .gx_csr_start_state (start_state),
      .gx_csr_accept_count(accept_count),
      .gx_csr_spread_first(spread_first),
      .gx_csr_tbl_req     (tbl_req),
      .gx_csr_tbl_we      (tbl_we),
      .gx_csr_tbl_sel     (tbl_sel),
      .gx_csr_tbl_addr    (tbl_addr),
      .gx_csr_tbl_wdata   (tbl_wdata),
      .gx_sym_tbl_ack     (tbl_ack[0]),
      .gx_sym_tbl_rdata   (tbl_rdata[0]),
      .gx_prd_tbl_ack     (tbl_ack[1]),
      .gx_prd_tbl_rdata   (tbl_rdata[1]),
      .gx_nfa_tbl_ack     (tbl_ack[2]),
      .gx_nfa_tbl_rdata   (tbl_rdata[2]),
      .gx_res_tbl_ack     (tbl_ack[3]),
      .gx_res_tbl_rdata   (tbl_rdata[3]),
      .gx_lex_idle        (lex_idle),
      .gx_sym_idle        (sym_idle),
      .gx_prd_idle        (prd_idle),
      .gx_nfa_idle        (nfa_idle),
      .gx_stk_idle        (stk_idle),
      .gx_res_idle        (res_idle),
      .gx_stk_ready       (stk_ready),
      .gx_res_ready       (res_ready),
      .gx_ing_idle        (ing_idle),
      .gx_ing_bytes       (ing_bytes),
      .gx_res_done        (res_done),
      .gx_res_done_status (res_done_status),
      .gx_res_done_code   (res_done_code),
      .gx_res_done_count  (res_done_count),
      .gx_nfa_table_fault (table_fault)
  );

  // Query list of the result unit, the memory that a table write reaches
  logic [31:0] query_rdata;
  gx_ram_1rw #(
      .DEPTH(64),
      .WIDTH(32),
      .AW   (6)
  ) u_query_list (
      .clk  (clk),
      .req  (tbl_req && tbl_sel == 4'd11),
      .we   (tbl_we),
      .addr (tbl_addr[5:0]),
      .wdata(tbl_wdata[31:0]),
      .rdata(query_rdata)
  );

  // Protocol checker on the slave ports
  gx_axil_chk u_gx_axil_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (awaddr),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wvalid (wvalid),
      .wready (wready),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .araddr (araddr),
      .arvalid(arvalid),
      .arready(arready),
      .rdata  (rdata),
      .rresp  (rresp),
      .rvalid (rvalid),
      .rready (rready)
  );

  int passed = 0;
  int failed = 0;

  // Record one check
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void check_eq(logic [31:0] got, logic [31:0] want, string what);
    check(got === want, $sformatf("%s: got 0x%08h, want 0x%08h", what, got, want));
  endfunction

  // End a run that stops making progress: no bus handshake or table ack for a long time
  localparam int WATCHDOG_CYCLES = 20000;
  int stalled = 0;
  always @(posedge clk) begin
    if (!rst_n || (awvalid && awready) || (wvalid && wready) || (bvalid && bready) ||
        (arvalid && arready) || (rvalid && rready) || (|tbl_ack)) begin
      stalled <= 0;
    end else if (stalled >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no bus handshake or table ack in %0d cycles, %0d passed, %0d failed",
             WATCHDOG_CYCLES, passed, failed);
    end else begin
      stalled <= stalled + 1;
    end
  end

  // Table stubs, one per owning unit, with a random latency
  logic [511:0] stub_mem[bit [19:0]];
  int stub_pending[4] = '{-1, -1, -1, -1};
  int stub_accesses = 0;
  int stub_last_ack_cycle = 0;
  logic [3:0] stub_last_sel;
  logic [15:0] stub_last_addr;
  bit stub_last_we;
  int stub_max_latency = 4;
  int stub_min_latency = 0;

  function automatic logic [511:0] entry_mask(int sel);
    logic [511:0] mask = '0;
    for (int i = 0; i < ENTRY_W[sel]; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_ack <= '0;
      for (int unit = 0; unit < 4; unit++) begin
        tbl_rdata[unit] <= '0;
        stub_pending[unit] <= -1;
      end
    end else begin
      for (int unit = 0; unit < 4; unit++) begin
        tbl_ack[unit]   <= 1'b0;
        tbl_rdata[unit] <= '0;
        if (stub_pending[unit] > 0) begin
          stub_pending[unit] <= stub_pending[unit] - 1;
        end else if (stub_pending[unit] == 0) begin
          stub_pending[unit] <= -1;
          tbl_ack[unit] <= 1'b1;
          stub_accesses++;
          stub_last_ack_cycle = cycle;
          stub_last_sel = tbl_sel;
          stub_last_addr = tbl_addr;
          stub_last_we = tbl_we;
          if (tbl_we) stub_mem[{tbl_sel, tbl_addr}] = tbl_wdata & entry_mask(tbl_sel);
          else if (stub_mem.exists({tbl_sel, tbl_addr}))
            tbl_rdata[unit] <= stub_mem[{tbl_sel, tbl_addr}];
        end else if (tbl_req && tbl_sel < 12 && OWNER[tbl_sel] == unit && !tbl_ack[unit]) begin
          stub_pending[unit] <= $urandom_range(stub_max_latency, stub_min_latency);
        end
      end
    end
  end

  // AXI4-Lite master, driving and sampling at the falling edge
  int last_b_cycle;
  int last_r_cycle;
  int last_aw_cycle;
  int last_w_cycle;

  task automatic send_aw(logic [11:0] addr, int delay);
    repeat (delay) @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    while (!awready) @(negedge clk);
    last_aw_cycle = cycle;
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = $urandom;
  endtask

  task automatic send_w(logic [31:0] data, int delay);
    repeat (delay) @(negedge clk);
    wdata  = data;
    wstrb  = $urandom;
    wvalid = 1'b1;
    while (!wready) @(negedge clk);
    last_w_cycle = cycle;
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = $urandom;
  endtask

  task automatic take_b(output logic [1:0] resp, input int delay);
    repeat (delay) @(negedge clk);
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    last_b_cycle = cycle;
    @(negedge clk);
    bready = 1'b0;
  endtask

  // Write with the address and data in a random order
  task automatic axil_write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp);
    int aw_delay = $urandom_range(2, 0);
    int w_delay = $urandom_range(2, 0);
    int b_delay = $urandom_range(2, 0);
    fork
      send_aw(addr, aw_delay);
      send_w(data, w_delay);
      take_b(resp, b_delay);
    join
  endtask

  task automatic axil_read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int r_delay = $urandom_range(2, 0);
    araddr  = addr;
    arvalid = 1'b1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = $urandom;
    repeat (r_delay) @(negedge clk);
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    last_r_cycle = cycle;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Write and expect a response
  task automatic wr(logic [11:0] addr, logic [31:0] data, logic [1:0] want, string what);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    check(resp === want, $sformatf(
          "%s: write 0x%08h to 0x%03h answered %0d, want %0d", what, data, addr, resp, want));
  endtask

  // Read and expect a value
  task automatic rd(logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    check(resp === OKAY, $sformatf("%s: read of 0x%03h answered %0d", what, addr, resp));
    check_eq(data, want, $sformatf("%s (0x%03h)", what, addr));
  endtask

  // Counter model
  longint unsigned model_cnt[int];

  function automatic void model_clear_all();
    model_cnt.delete();
  endfunction

  function automatic void model_add(logic [11:0] addr, longint unsigned amount);
    if (!model_cnt.exists(addr)) model_cnt[addr] = 0;
    model_cnt[addr] = (model_cnt[addr] + amount) & 64'hFFFF_FFFF;
  endfunction

  function automatic logic [31:0] model_get(logic [11:0] addr);
    return model_cnt.exists(addr) ? model_cnt[addr][31:0] : 32'd0;
  endfunction

  function automatic logic [11:0] counter_addr(int index);
    if (index < 8) return A_CNT_DOCS + 12'(4 * index);
    if (index < 22) return A_CNT_MAL + 12'(4 * (index - 7));
    return A_CNT_OVF + 12'(4 * (index - 21));
  endfunction

  task automatic check_counters(string what);
    for (int index = 0; index < 28; index++) begin
      rd(counter_addr(index), model_get(counter_addr(index)), what);
    end
  endtask

  // Write a rejected image or table access and count it
  task automatic wr_rejected(logic [11:0] addr, logic [31:0] data, string what);
    wr(addr, data, SLVERR, what);
    model_add(A_CNT_REJECTED, 1);
  endtask

  // Wait for STATUS.DRAINED as seen on the register
  task automatic wait_drained(string what);
    logic [31:0] data;
    logic [1:0] resp;
    int tries = 0;
    do begin
      axil_read(A_STATUS, data, resp);
      tries++;
    end while (!data[0] && tries < DRAIN_WAIT);
    check(data[0] === 1'b1, {what, ": DRAINED set"});
  endtask

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Run a table command and check the response
  task automatic table_cmd(int sel, int addr, logic [31:0] cmd, logic [1:0] want, string what);
    wr(A_TBL_SEL, sel, OKAY, what);
    wr(A_TBL_ADDR, addr, OKAY, what);
    wr(A_TBL_CMD, cmd, want, what);
    if (want == SLVERR) model_add(A_CNT_REJECTED, 1);
  endtask

  task automatic stage_write(logic [511:0] value, string what);
    for (int word = 0; word < 16; word++) begin
      wr(A_TBL_DATA + 12'(4 * word), value[32*word+:32], OKAY, what);
    end
  endtask

  task automatic stage_check(logic [511:0] value, string what);
    for (int word = 0; word < 16; word++) begin
      rd(A_TBL_DATA + 12'(4 * word), value[32*word+:32], what);
    end
  endtask

  function automatic logic [511:0] random_entry();
    logic [511:0] value;
    for (int word = 0; word < 16; word++) value[32*word+:32] = $urandom;
    return value;
  endfunction

  // Input unit stand-in: one-beat documents, an input unit that reports busy from the
  // cycle after the beat until the lexer goes busy, a lexer that stays busy for a while,
  // and a busy flag the drain must respect
  bit ing_offer = 1'b0;
  bit ing_hold = 1'b0;
  int ing_busy_until = -1;
  bit ing_last_only = 1'b0;
  bit ing_random = 1'b0;
  int ing_beats = 0;
  int flight_until = 0;
  bit drained_early = 1'b0;
  int ing_delay = 3;
  localparam int LEX_BUSY = 6;
  int lex_busy_from[$];
  int random_bytes = 3;

  always @(negedge clk) begin
    if (rst_n) begin
      ing_bytes <= 3'd0;
      if (ing_random) begin
        ing_bytes <= 3'(random_bytes);
        model_add(A_CNT_BYTES, random_bytes);
        random_bytes = $urandom_range(4, 0);
      end
      // In the race mode a beat comes only in the last accepting cycle
      if (ing_offer && accepting && !(ing_last_only && u_gx_csr.gx_csr_accepting_d)) begin
        ing_bytes <= 3'(BYTES_PER_CYCLE);
        model_add(A_CNT_BYTES, BYTES_PER_CYCLE);
        ing_beats++;
        lex_busy_from.push_back(cycle + ing_delay);
        if (cycle + ing_delay > ing_busy_until) ing_busy_until = cycle + ing_delay;
        if (cycle + ing_delay + LEX_BUSY > flight_until)
          flight_until = cycle + ing_delay + LEX_BUSY;
      end
      while (lex_busy_from.size() > 0 && lex_busy_from[0] + LEX_BUSY < cycle)
      void'(lex_busy_from.pop_front());
      ing_idle <= !(ing_hold || cycle <= ing_busy_until);
      lex_idle <= !(lex_busy_from.size() > 0 && lex_busy_from[0] <= cycle);
      if (u_gx_csr.gx_csr_drained_q && cycle <= flight_until) drained_early = 1'b1;
    end
  end

  task automatic reset_dut();
    rst_n = 1'b0;
    stk_ready = 1'b0;
    res_ready = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    model_clear_all();
  endtask

  // Sweep
  task automatic test_reset_and_sweep();
    $display("csr: no ready during reset and the sweep");
    rst_n = 1'b0;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      check(!awready && !wready && !arready && !bvalid && !rvalid, "quiet during reset");
    end
    rst_n = 1'b1;
    model_clear_all();
    // Keep a read waiting through the sweep
    @(negedge clk);
    araddr  = A_ID;
    arvalid = 1'b1;
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      if (i == 8) stk_ready = 1'b1;
      check(!awready && !wready && !arready && !bvalid && !rvalid, "quiet during the sweep");
    end
    res_ready = 1'b1;
    check(!arready, "no ready in the cycle the sweep ends");
    @(negedge clk);
    check(arready, "ready in the first cycle after the sweep");
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    check_eq(rdata, 32'h47585046, "ID read right after the sweep");
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Reset values and read-only registers
  task automatic test_reset_values();
    logic [11:0] unused[] = '{
        12'h00C,
        12'h058,
        12'h07C,
        12'h08C,
        12'h0BC,
        12'h120,
        12'h140,
        12'h17C,
        12'h180,
        12'h19C,
        12'h200,
        12'hFFC
    };
    logic [31:0] build = (SMALL ? 32'h0001_0000 : 32'h0) | (LANES << 8) | BYTES_PER_CYCLE;
    $display("csr: reset values");
    rd(A_ID, 32'h47585046, "ID");
    rd(A_VERSION, 32'h00010000, "VERSION");
    rd(A_BUILD, build, "BUILD");
    rd(12'h010, QUERIES, "CAP_QUERIES");
    rd(12'h014, STATES, "CAP_STATES");
    rd(12'h018, TRANS_BUCKETS, "CAP_TRANS_BUCKETS");
    rd(12'h01C, SYMS, "CAP_SYMS");
    rd(12'h020, NAME_BUCKETS, "CAP_NAME_BUCKETS");
    rd(12'h024, NAME_STORE, "NAME_STORE_WORDS");
    rd(12'h028, PREDS, "CAP_PREDS");
    rd(12'h02C, PRED_BUCKETS, "CAP_PRED_BUCKETS");
    rd(12'h030, DEPTH, "CAP_DEPTH");
    rd(12'h034, ACTIVE, "CAP_ACTIVE");
    rd(12'h038, 64, "CHAIN_LIMIT");
    rd(12'h03C, NFA_BANKS, "CAP_NFA_BANKS");
    rd(A_CTRL, 0, "CTRL");
    wait_drained("after reset");
    rd(A_STATUS, 32'h3, "STATUS after reset");
    rd(A_START_STATE, 0, "START_STATE");
    rd(A_ACCEPT_COUNT, 0, "ACCEPT_COUNT");
    rd(A_DOC_LIMIT, 32'h0100_0000, "DOC_LIMIT");
    rd(A_SPREAD_FIRST, STATES, "SPREAD_FIRST");
    check(doc_limit === 25'h100_0000 && start_state === '0 && accept_count === '0 &&
          spread_first === (STATE_W + 1)'(STATES), "image ports after reset");
    check(accepting === 1'b0 && tbl_req === 1'b0, "control ports after reset");
    check_counters("counter after reset");
    foreach (unused[i]) rd(unused[i], 0, "unused address");
  endtask

  // Register access
  task automatic test_access();
    logic [511:0] value = random_entry();
    logic [11:0] read_only[] = '{A_ID, A_VERSION, A_BUILD, A_STATUS, 12'h010, 12'h038, 12'h03C};
    $display("csr: register access");
    foreach (read_only[i]) wr(read_only[i], 32'hFFFF_FFFF, OKAY, "read-only write");
    rd(A_ID, 32'h47585046, "ID after a write");
    rd(A_STATUS, 32'h3, "STATUS after a write");
    wr(12'h200, 32'h1234_5678, OKAY, "unused write");
    rd(12'h200, 0, "unused after a write");
    wr(A_CTRL, 32'hFFFF_FFFF, OKAY, "CTRL");
    rd(A_CTRL, 32'h3, "CTRL keeps bits 1:0");
    wr(A_CTRL, 32'h0, OKAY, "CTRL");
    rd(A_CTRL, 32'h0, "CTRL cleared");
    wr(A_TBL_SEL, 32'hFFFF_FFF5, OKAY, "TBL_SEL");
    rd(A_TBL_SEL, 32'h5, "TBL_SEL keeps bits 3:0");
    wr(A_TBL_ADDR, 32'hABCD_1234, OKAY, "TBL_ADDR");
    rd(A_TBL_ADDR, 32'h1234, "TBL_ADDR keeps bits 15:0");
    wr(A_TBL_SEL | 12'h3, 32'h9, OKAY, "TBL_SEL with address bits 1:0 set");
    rd(A_TBL_SEL | 12'h2, 32'h9, "TBL_SEL read with address bits 1:0 set");
    stage_write(value, "TBL_DATA");
    stage_check(value, "TBL_DATA read back");
    wait_drained("before image writes");
    wr(A_START_STATE, 32'hFFFF_FFFF, OKAY, "START_STATE");
    rd(A_START_STATE, (32'd1 << STATE_W) - 1, "START_STATE keeps the state width");
    wr(A_ACCEPT_COUNT, 32'hFFFF_FFFF, OKAY, "ACCEPT_COUNT");
    rd(A_ACCEPT_COUNT, (32'd1 << (STATE_W + 1)) - 1, "ACCEPT_COUNT keeps the width plus one");
    wr(A_SPREAD_FIRST, 32'hFFFF_FFFF, OKAY, "SPREAD_FIRST");
    rd(A_SPREAD_FIRST, (32'd1 << (STATE_W + 1)) - 1, "SPREAD_FIRST keeps the width plus one");
    wr(A_START_STATE, 32'd5, OKAY, "START_STATE");
    wr(A_ACCEPT_COUNT, STATES, OKAY, "ACCEPT_COUNT");
    wr(A_SPREAD_FIRST, STATES - 3, OKAY, "SPREAD_FIRST");
    check(start_state === STATE_W'(5) && accept_count === (STATE_W + 1)'(STATES) &&
          spread_first === (STATE_W + 1)'(STATES - 3), "image ports follow the registers");
  endtask

  // DOC_LIMIT range
  task automatic test_doc_limit();
    $display("csr: DOC_LIMIT range check");
    wait_drained("before DOC_LIMIT");
    wr_rejected(A_DOC_LIMIT, 32'd0, "DOC_LIMIT 0");
    rd(A_DOC_LIMIT, 32'h0100_0000, "DOC_LIMIT kept after 0");
    wr(A_DOC_LIMIT, 32'd1, OKAY, "DOC_LIMIT 1");
    rd(A_DOC_LIMIT, 32'd1, "DOC_LIMIT 1 read");
    check(doc_limit === 25'd1, "DOC_LIMIT port 1");
    wr_rejected(A_DOC_LIMIT, 32'h0100_0001, "DOC_LIMIT 2^24 + 1");
    wr_rejected(A_DOC_LIMIT, 32'h0200_0000, "DOC_LIMIT 2^25");
    wr_rejected(A_DOC_LIMIT, 32'h8000_0001, "DOC_LIMIT with bit 31");
    wr_rejected(A_DOC_LIMIT, 32'hFFFF_FFFF, "DOC_LIMIT all ones");
    wr_rejected(A_DOC_LIMIT, 32'h0180_0000, "DOC_LIMIT 2^24 + 2^23");
    rd(A_DOC_LIMIT, 32'd1, "DOC_LIMIT kept after rejections");
    wr(A_DOC_LIMIT, 32'h00FF_FFFF, OKAY, "DOC_LIMIT 2^24 - 1");
    rd(A_DOC_LIMIT, 32'h00FF_FFFF, "DOC_LIMIT 2^24 - 1 read");
    wr(A_DOC_LIMIT, 32'h0100_0000, OKAY, "DOC_LIMIT 2^24");
    rd(A_DOC_LIMIT, 32'h0100_0000, "DOC_LIMIT 2^24 read");
    check(doc_limit === 25'h100_0000, "DOC_LIMIT port 2^24");
    rd(A_CNT_REJECTED, model_get(A_CNT_REJECTED), "CNT_REJECTED after DOC_LIMIT");
  endtask

  // Rejections while not drained
  task automatic test_not_drained();
    int accesses_at_start = stub_accesses;
    $display("csr: SLVERR while not drained");
    wr(A_CTRL, 32'h1, OKAY, "enable");
    rd(A_STATUS, 32'h6, "STATUS accepting");
    check(accepting === 1'b1, "accepting port high");
    table_cmd(0, 0, 32'd1, SLVERR, "table write while accepting");
    table_cmd(11, 0, 32'd2, SLVERR, "table read while accepting");
    wr_rejected(A_START_STATE, 32'd77, "START_STATE while accepting");
    wr_rejected(A_ACCEPT_COUNT, 32'd77, "ACCEPT_COUNT while accepting");
    wr_rejected(A_DOC_LIMIT, 32'd1000, "DOC_LIMIT while accepting");
    wr_rejected(A_SPREAD_FIRST, 32'd9, "SPREAD_FIRST while accepting");
    rd(A_SPREAD_FIRST, STATES - 3, "SPREAD_FIRST unchanged");
    rd(A_START_STATE, 32'd5, "START_STATE unchanged");
    rd(A_ACCEPT_COUNT, STATES, "ACCEPT_COUNT unchanged");
    rd(A_DOC_LIMIT, 32'h0100_0000, "DOC_LIMIT unchanged");
    wr(A_TBL_SEL, 32'd3, OKAY, "TBL_SEL while accepting");
    wr(A_TBL_ADDR, 32'd4, OKAY, "TBL_ADDR while accepting");
    wr(A_TBL_DATA + 12'h4, 32'hCAFE_0001, OKAY, "TBL_DATA while accepting");
    rd(A_TBL_DATA + 12'h4, 32'hCAFE_0001, "TBL_DATA written while accepting");

    // Stopped but a unit still busy
    wr(A_CTRL, 32'h0, OKAY, "disable");
    nfa_idle = 1'b0;
    cycles(DRAIN_WAIT);
    rd(A_STATUS, 32'h2, "STATUS while a unit is busy");
    table_cmd(3, 0, 32'd1, SLVERR, "table write while busy");
    wr_rejected(A_START_STATE, 32'd9, "START_STATE while busy");

    // Stopped but a document still open at the input, which the input unit opened before
    // the last unit went idle
    ing_hold = 1'b1;
    cycles(2);
    nfa_idle = 1'b1;
    cycles(DRAIN_WAIT);
    rd(A_STATUS, 32'h2, "STATUS while in a document");
    table_cmd(8, 0, 32'd2, SLVERR, "table read while in a document");
    ing_hold = 1'b0;
    wait_drained("after the document");
    check(stub_accesses == accesses_at_start, "no table request for a rejected command");
    rd(A_CNT_REJECTED, model_get(A_CNT_REJECTED), "CNT_REJECTED after rejections");
  endtask

  // Select and address range
  task automatic test_table_range();
    int accesses_at_start;
    $display("csr: bad select and out-of-range address");
    wait_drained("before range checks");
    accesses_at_start = stub_accesses;
    for (int sel = 12; sel < 16; sel++) table_cmd(sel, 0, 32'd1, SLVERR, "select above 11");
    for (int sel = 0; sel < 12; sel++) begin
      table_cmd(sel, TABLE_SIZE[sel], 32'd1, SLVERR, $sformatf("select %0d at its size", sel));
      table_cmd(sel, 16'hFFFF, 32'd2, SLVERR, $sformatf("select %0d at 0xFFFF", sel));
    end
    check(stub_accesses == accesses_at_start, "no table request for an out-of-range command");
    table_cmd(0, 0, 32'd0, OKAY, "command 0 ignored");
    table_cmd(0, 0, 32'd3, OKAY, "command 3 ignored");
    table_cmd(0, 0, 32'h101, OKAY, "command 0x101 ignored");
    check(stub_accesses == accesses_at_start, "no table request for an unknown command");
    rd(A_CNT_REJECTED, model_get(A_CNT_REJECTED), "CNT_REJECTED after range checks");
  endtask

  // Write and read back through the stubs
  task automatic test_table_round_trip();
    logic [511:0] value;
    logic [511:0] junk;
    int addr;
    int accesses_at_start;
    $display("csr: table write and read round trip");
    wait_drained("before table accesses");
    for (int sel = 0; sel < 12; sel++) begin
      // Skip the retired selects 7 and 9, which hold no table
      if (TABLE_SIZE[sel] == 0) continue;
      for (int pass = 0; pass < 2; pass++) begin
        value = random_entry();
        addr  = pass == 0 ? TABLE_SIZE[sel] - 1 : $urandom_range(TABLE_SIZE[sel] - 1, 0);
        stage_write(value, "stage entry");
        accesses_at_start = stub_accesses;
        table_cmd(sel, addr, 32'd1, OKAY, $sformatf("table write, select %0d", sel));
        check(
            stub_accesses == accesses_at_start + 1 && stub_last_we && stub_last_sel == sel &&
              stub_last_addr == addr,
            $sformatf("one write request, select %0d", sel));
        check(last_b_cycle > stub_last_ack_cycle, "write response after the ack");
        junk = random_entry();
        stage_write(junk, "overwrite stage");
        table_cmd(sel, addr, 32'd2, OKAY, $sformatf("table read, select %0d", sel));
        check(stub_accesses == accesses_at_start + 2 && !stub_last_we, $sformatf(
              "one read request, select %0d", sel));
        stage_check(value & entry_mask(sel), $sformatf("entry read back, select %0d", sel));
      end
    end
  endtask

  // Drain and enable
  task automatic test_drain();
    logic [31:0] data;
    logic [1:0] resp;
    int stop_cycle;
    $display("csr: drain and enable sequencing");
    wait_drained("before enabling");
    drained_early = 1'b0;
    wr(A_CTRL, 32'h1, OKAY, "enable");
    rd(A_STATUS, 32'h6, "STATUS accepting, not drained");

    // Documents flow, then DRAIN stops them at a boundary
    ing_offer = 1'b1;
    cycles(20);
    wr(A_CTRL, 32'h3, OKAY, "drain");
    stop_cycle = cycle;
    rd(A_STATUS, 32'h2, "STATUS draining");
    check(accepting === 1'b0, "accepting port low while draining");
    res_idle = 1'b0;
    cycles(DRAIN_WAIT);
    rd(A_STATUS, 32'h2, "not drained while a result leaves");
    table_cmd(2, 0, 32'd1, SLVERR, "table write while a result leaves");
    res_idle = 1'b1;
    wait_drained("after the last result");
    check(!drained_early, "DRAINED never set with a document in flight");
    rd(A_CTRL, 32'h3, "CTRL while drained");

    // Clearing DRAIN with ENABLE set accepts again
    wr(A_CTRL, 32'h1, OKAY, "clear drain");
    axil_read(A_STATUS, data, resp);
    check_eq(data, 32'h6, "STATUS accepting again");
    cycles(10);

    // Clearing ENABLE drains the same way
    wr(A_CTRL, 32'h0, OKAY, "disable");
    check(accepting === 1'b0, "accepting port low after disable");
    wait_drained("after disable");
    check(!drained_early, "DRAINED never set with a document in flight after disable");
    ing_offer = 1'b0;

    // The race: a lone beat in the last accepting cycle, the lexer busy later
    ing_last_only = 1'b1;
    for (int trial = 1; trial <= 12; trial++) begin
      int beats_at_start = ing_beats;
      ing_delay = trial;
      wr(A_CTRL, 32'h1, OKAY, "enable for a race");
      ing_offer = 1'b1;
      cycles(trial);
      wr(A_CTRL, 32'h2 | 32'(trial[0]), OKAY, "stop for a race");
      wait_drained("after a race");
      ing_offer = 1'b0;
      check(ing_beats == beats_at_start + 1, "one beat in the last accepting cycle");
    end
    ing_last_only = 1'b0;
    ing_delay = 3;
    check(!drained_early, "DRAINED never set while a last beat was in flight");

    // With nothing inside, DRAINED is set by the first STATUS read after a stop
    wr(A_CTRL, 32'h1, OKAY, "enable with no input");
    cycles(4);
    wr(A_CTRL, 32'h0, OKAY, "stop with nothing inside");
    rd(A_STATUS, 32'h3, "DRAINED on the first read after a stop");
    wr(A_CTRL, 32'h1, OKAY, "enable with no input");
    cycles(4);
    wr(A_CTRL, 32'h3, OKAY, "drain with nothing inside");
    rd(A_STATUS, 32'h3, "DRAINED on the first read after DRAIN");
  endtask

  // Drive one result event for a cycle and count it in the model
  task automatic result_event(logic [1:0] status, logic [3:0] code, logic [12:0] count);
    res_done = 1'b1;
    res_done_status = status;
    res_done_code = code;
    res_done_count = count;
    model_add(A_CNT_DOCS, 1);
    case (status)
      2'd0: begin
        model_add(A_CNT_OK, 1);
        model_add(A_CNT_MATCHES, count);
      end
      2'd1: begin
        model_add(A_CNT_MALFORMED, 1);
        if (code >= 1 && code <= 14) model_add(A_CNT_MAL + 12'(4 * code), 1);
      end
      2'd2: begin
        model_add(A_CNT_OVERFLOW, 1);
        if (code >= 1 && code <= 6) model_add(A_CNT_OVF + 12'(4 * code), 1);
      end
      default: ;
    endcase
  endtask

  // Counters
  task automatic test_counters();
    $display("csr: counters for each status, code and limit");
    wr(A_CTRL, 32'h1, OKAY, "enable for counting");
    ing_random = 1'b1;
    // Every code and limit at least once
    for (int code = 0; code < 16; code++) begin
      @(negedge clk);
      result_event(2'd1, 4'(code), 13'($urandom));
      @(negedge clk);
      result_event(2'd2, 4'(code), 13'($urandom));
    end
    @(negedge clk);
    result_event(2'd0, 4'd0, 13'd4096);
    @(negedge clk);
    res_done = 1'b0;

    // Random events, bytes and faults
    for (int i = 0; i < 400; i++) begin
      @(negedge clk);
      res_done = 1'b0;
      table_fault = 1'b0;
      if ($urandom_range(2, 0) == 0)
        result_event(2'($urandom_range(3, 0)), 4'($urandom), 13'($urandom_range(4096, 0)));
      if ($urandom_range(3, 0) == 0) begin
        table_fault = 1'b1;
        model_add(A_CNT_TABLE_FAULTS, 1);
      end
    end
    @(negedge clk);
    res_done = 1'b0;
    table_fault = 1'b0;
    ing_random = 1'b0;
    cycles(3);
    check_counters("counter after events");

    $display("csr: counter clear by write");
    for (int index = 0; index < 28; index++) begin
      wr(counter_addr(index), $urandom, OKAY, "counter clear");
      model_cnt[counter_addr(index)] = 0;
      rd(counter_addr(index), 0, "counter after its clear");
      if (index < 27)
        rd(counter_addr(index + 1), model_get(counter_addr(index + 1)), "next counter kept");
    end
    wr(A_CTRL, 32'h0, OKAY, "disable after counting");
  endtask

  // A clearing write and an event around the cycle the write is served
  task automatic clear_race(int offset, logic [31:0] want);
    logic [1:0] resp;
    int handshake;
    wr(A_CNT_DOCS, 0, OKAY, "clear before a race");
    @(negedge clk);
    result_event(2'd0, 4'd0, 13'd0);
    @(negedge clk);
    res_done = 1'b0;
    rd(A_CNT_DOCS, 1, "one event before a race");
    while (!(awready && wready)) @(negedge clk);
    awaddr = A_CNT_DOCS;
    awvalid = 1'b1;
    wdata = 32'hFFFF_FFFF;
    wvalid = 1'b1;
    handshake = cycle;
    fork
      begin
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
      end
      begin
        repeat (offset) @(negedge clk);
        res_done = 1'b1;
        res_done_status = 2'd0;
        @(negedge clk);
        res_done = 1'b0;
      end
      take_b(resp, 0);
    join
    check(resp === OKAY, "clearing write answered");
    check(last_b_cycle == handshake + 2, "clearing write answered two cycles after its handshake");
    rd(A_CNT_DOCS, want, $sformatf("CNT_DOCS with an event %0d cycles after the handshake", offset
       ));
  endtask

  task automatic test_clear_race();
    $display("csr: clear and event in one cycle");
    clear_race(0, 0);
    clear_race(1, 0);
    clear_race(2, 1);
  endtask

  // Write served before a read that waits with it
  task automatic test_write_first();
    logic [31:0] data;
    logic [ 1:0] wresp;
    logic [ 1:0] rresp_got;
    $display("csr: write before read when both wait");
    wr(A_TBL_SEL, 32'd1, OKAY, "TBL_SEL before the race");
    while (!(awready && wready && arready)) @(negedge clk);
    fork
      begin
        awaddr  = A_TBL_SEL;
        awvalid = 1'b1;
        wdata   = 32'd7;
        wvalid  = 1'b1;
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
      end
      take_b(wresp, 1);
      axil_read(A_TBL_SEL, data, rresp_got);
    join
    check(last_b_cycle < last_r_cycle, "write answered before the read");
    check_eq(data, 32'd7, "read sees the write that waited with it");

    // A read that arrives first is served first
    while (!(awready && wready && arready)) @(negedge clk);
    fork
      axil_read(A_TBL_SEL, data, rresp_got);
      begin
        @(negedge clk);
        awaddr  = A_TBL_SEL;
        awvalid = 1'b1;
        wdata   = 32'd2;
        wvalid  = 1'b1;
        while (!(awready && wready)) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
      end
      take_b(wresp, 0);
    join
    check(last_r_cycle < last_b_cycle, "earlier read answered first");
    check_eq(data, 32'd7, "earlier read sees the old value");
    rd(A_TBL_SEL, 32'd2, "later write landed");

    // A read waiting behind a table read sees the entry
    wait_drained("before a table read race");
    stage_write('0, "clear stage");
    wr(A_TBL_SEL, 32'd5, OKAY, "select");
    wr(A_TBL_ADDR, 32'd0, OKAY, "address");
    stage_write({16{32'h1234_5678}}, "stage pattern");
    wr(A_TBL_CMD, 32'd1, OKAY, "write pattern entry");
    stage_write('0, "clear stage");
    stub_max_latency = 8;
    while (!(awready && wready && arready)) @(negedge clk);
    fork
      begin
        awaddr  = A_TBL_CMD;
        awvalid = 1'b1;
        wdata   = 32'd2;
        wvalid  = 1'b1;
        araddr  = A_TBL_DATA;
        arvalid = 1'b1;
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
        arvalid = 1'b0;
        rready  = 1'b1;
        while (!rvalid) @(negedge clk);
        data = rdata;
        last_r_cycle = cycle;
        @(negedge clk);
        rready = 1'b0;
      end
      take_b(wresp, 0);
    join
    stub_max_latency = 4;
    check(wresp === OKAY, "table read answered OKAY");
    check(last_b_cycle < last_r_cycle, "table read answered before the waiting read");
    check_eq(data, 32'h1234_5678, "waiting read sees the entry");
  endtask

  // Reset during a table access
  task automatic test_reset_mid_access();
    $display("csr: reset during a table access");
    wait_drained("before a reset");
    wr(A_CTRL, 32'h2, OKAY, "set drain before reset");
    wr(A_TBL_SEL, 32'd8, OKAY, "select");
    stub_min_latency = 15;
    stub_max_latency = 20;
    fork
      begin
        awaddr  = A_TBL_CMD;
        awvalid = 1'b1;
        wdata   = 32'd1;
        wvalid  = 1'b1;
        while (!(awready && wready)) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
      end
    join
    cycles(1);
    check(tbl_req === 1'b1, "table request pending before reset");
    reset_dut();
    stub_min_latency = 0;
    stub_max_latency = 4;
    check(tbl_req === 1'b0 && !bvalid && !awready, "request and slave cleared by reset");
    cycles(5);
    stk_ready = 1'b1;
    res_ready = 1'b1;
    rd(A_CTRL, 0, "CTRL cleared by reset");
    rd(A_START_STATE, 0, "START_STATE reset value");
    rd(A_DOC_LIMIT, 32'h0100_0000, "DOC_LIMIT reset value");
    rd(A_SPREAD_FIRST, STATES, "SPREAD_FIRST reset value");
    check_counters("counter after a second reset");
  endtask

  // Reset half a period before the edge at which a table write reaches its memory. The
  // bound RAM checker fails if the reset moves the memory's address, data or select.
  task automatic test_reset_in_write();
    logic [511:0] value = random_entry();
    $display("csr: reset in the cycle of a table write");
    wait_drained("before a table write");
    stage_write(value, "stage before the write");
    wr(A_TBL_SEL, 32'd11, OKAY, "select the query list");
    wr(A_TBL_ADDR, 32'd37, OKAY, "address");
    stub_min_latency = 15;
    stub_max_latency = 20;
    awaddr  = A_TBL_CMD;
    awvalid = 1'b1;
    wdata   = 32'd1;
    wvalid  = 1'b1;
    while (!(awready && wready)) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    while (tbl_req !== 1'b1) @(negedge clk);
    check(u_query_list.req === 1'b1 && u_query_list.we === 1'b1, "write reaches the memory");
    reset_dut();
    stub_min_latency = 0;
    stub_max_latency = 4;
    check(tbl_req === 1'b0 && tbl_sel === 4'd11 && tbl_addr === 16'd37 && tbl_wdata === value,
          "reset clears the request and keeps the select, address and entry");
    cycles(5);
    stk_ready = 1'b1;
    res_ready = 1'b1;
    rd(A_TBL_SEL, 32'd11, "TBL_SEL kept through reset");
    rd(A_TBL_ADDR, 32'd37, "TBL_ADDR kept through reset");
    stage_check(value, "TBL_DATA kept through reset");
  endtask

  initial begin
    $display("csr: %s build", SMALL ? "small" : "large");
    test_reset_and_sweep();
    test_reset_values();
    test_access();
    test_doc_limit();
    test_not_drained();
    test_table_range();
    test_table_round_trip();
    test_drain();
    test_counters();
    test_clear_race();
    test_write_first();
    rd(A_CNT_REJECTED, model_get(A_CNT_REJECTED), "CNT_REJECTED at the end");
    test_reset_mid_access();
    test_reset_in_write();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("csr: %0d checks failed", failed);
    $finish;
  end

  // Stop a hung run
  initial begin
    #2000000;
    $display("csr: time limit reached");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $error("csr: time limit reached");
    $finish;
  end

endmodule
