// Result unit test
module tb_res;

  `include "gx_params.vh"

  localparam int WORDS = GX_L2_WORDS;
  localparam int SINGLE = 10;
  localparam int MULTI = 8;
  localparam int MULTI_ITEMS = 4;

  logic clk = 0;
  always #5 clk = ~clk;

  logic                     rst_n;
  logic                     ae_valid;
  logic [              1:0] ae_kind;
  logic [     GX_QID_W-1:0] ae_state;
  logic [     GX_OFF_W-1:0] ae_off;
  logic [              1:0] ae_status;
  logic [              3:0] ae_code;
  logic                     ae_ready;
  logic [             31:0] tdata;
  logic                     tlast;
  logic                     tvalid;
  logic                     tready;
  logic                     tbl_req;
  logic                     tbl_we;
  logic [              3:0] tbl_sel;
  logic [GX_TBL_ADDR_W-1:0] tbl_addr;
  logic [GX_TBL_DATA_W-1:0] tbl_wdata;
  logic                     tbl_ack;
  logic [GX_TBL_DATA_W-1:0] tbl_rdata;
  logic                     res_idle;
  logic                     res_ready;
  logic                     done;
  logic [              1:0] done_status;
  logic [              3:0] done_code;
  logic [     GX_CNT_W-1:0] done_count;

  gx_res u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .gx_nfa_ae_valid   (ae_valid),
      .gx_nfa_ae_kind    (ae_kind),
      .gx_nfa_ae_state   (ae_state),
      .gx_nfa_ae_off     (ae_off),
      .gx_nfa_ae_status  (ae_status),
      .gx_nfa_ae_code    (ae_code),
      .gx_res_ae_ready   (ae_ready),
      .m_axis_tdata      (tdata),
      .m_axis_tlast      (tlast),
      .m_axis_tvalid     (tvalid),
      .m_axis_tready     (tready),
      .gx_csr_tbl_req    (tbl_req),
      .gx_csr_tbl_we     (tbl_we),
      .gx_csr_tbl_sel    (tbl_sel),
      .gx_csr_tbl_addr   (tbl_addr),
      .gx_csr_tbl_wdata  (tbl_wdata),
      .gx_res_tbl_ack    (tbl_ack),
      .gx_res_tbl_rdata  (tbl_rdata),
      .gx_res_idle       (res_idle),
      .gx_res_ready      (res_ready),
      .gx_res_done       (done),
      .gx_res_done_status(done_status),
      .gx_res_done_code  (done_code),
      .gx_res_done_count (done_count)
  );

  typedef struct {
    logic [1:0] kind;
    int         state;
    int         off;
    logic [1:0] status;
    logic [3:0] code;
  } event_t;

  typedef struct {
    logic [31:0] words[$];
    int          status;
    int          field;
  } packet_t;

  // Query set: the queries of each accepting state
  int             state_count;
  int             state_queries    [int][$];
  packet_t        expected         [$];
  int             passed = 0;
  int             failed = 0;
  int             cycle = 0;
  int             seq = 0;
  int             ready_pct = 100;
  int             gap_pct = 0;
  int             end_pause = 0;
  int             doc_end_cycle    [$];
  int             latency_max = 0;

  // Most cycles from a document end to its header once the accepts have drained, from the
  // specification
  localparam int RES_END_MAX = 2;
  int             headers_seen = 0;
  logic    [31:0] got_words        [$];
  packet_t        done_expected    [$];

  always @(posedge clk) cycle <= cycle + 1;

  // End a run that stops making progress: no event, table ack or output word for a long time
  localparam int WATCHDOG_CYCLES = 50000;
  int stalled = 0;
  always @(posedge clk) begin
    if (!rst_n || (ae_valid && ae_ready) || tbl_ack || (tvalid && tready)) begin
      stalled <= 0;
    end else if (stalled >= WATCHDOG_CYCLES) begin
      $fatal(1,
             "watchdog: no event, table ack or output word in %0d cycles, %0d passed, %0d failed",
             WATCHDOG_CYCLES, passed, failed);
    end else begin
      stalled <= stalled + 1;
    end
  end

  // End a run whose packet grows past the longest legal one, a header and two IDs a word
  localparam int PACKET_WORDS_MAX = 1 + GX_QUERIES / 2;
  int packet_words = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      packet_words <= 0;
    end else if (tvalid && tready) begin
      if (packet_words >= PACKET_WORDS_MAX) begin
        $fatal(1, "packet longer than %0d words, %0d passed, %0d failed", PACKET_WORDS_MAX, passed,
               failed);
      end
      packet_words <= tlast ? 0 : packet_words + 1;
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("tb_res: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Table bus, one access at a time as the control unit makes them
  task automatic tbl_access(bit we, int sel, int addr, logic [GX_TBL_DATA_W-1:0] data,
                            output logic [GX_TBL_DATA_W-1:0] rdata);
    @(posedge clk);
    #1;
    tbl_req   = 1;
    tbl_we    = we;
    tbl_sel   = 4'(sel);
    tbl_addr  = GX_TBL_ADDR_W'(addr);
    tbl_wdata = data;
    do @(negedge clk); while (!tbl_ack);
    rdata = tbl_rdata;
    @(posedge clk);
    #1;
    tbl_req = 0;
  endtask

  // Build a query set and load the accept map and query list
  task automatic load_tables(int states, int density_pct);
    automatic int ql_addr = 0;
    int owner;
    logic [GX_TBL_DATA_W-1:0] entry;
    logic [GX_TBL_DATA_W-1:0] rdata;
    bit [63:0] masks[int];
    bit owned[GX_QUERIES];

    state_queries.delete();
    state_count = states;
    for (int s = 0; s < states; s++) state_queries[s] = {};

    // State 0 holds one query in every word, so its list has the most items
    for (int w = 0; w < WORDS; w++) begin
      int q = 64 * w + $urandom_range(63);
      state_queries[0].push_back(q);
      owned[q] = 1;
    end

    // States 1 to SINGLE own a few queries of one word each
    for (int s = 1; s <= SINGLE; s++) begin
      int w = $urandom_range(WORDS - 1);
      repeat (1 + $urandom_range(
          5
      )) begin
        int q = 64 * w + $urandom_range(63);
        if (!owned[q]) begin
          state_queries[s].push_back(q);
          owned[q] = 1;
        end
      end
    end

    // The next MULTI states own one query in each of MULTI_ITEMS distinct words
    for (int s = SINGLE + 1; s <= SINGLE + MULTI; s++) begin
      int words[$];
      for (int w = 0; w < WORDS; w++) words.push_back(w);
      words.shuffle();
      for (int k = 0; k < MULTI_ITEMS; k++) begin
        int q;
        do q = 64 * words[k] + $urandom_range(63); while (owned[q]);
        state_queries[s].push_back(q);
        owned[q] = 1;
      end
    end

    // The rest spread over many words, a few states owning most of them
    for (int q = 0; q < GX_QUERIES; q++) begin
      if (owned[q] || $urandom_range(99) >= density_pct) continue;
      owner = ($urandom_range(3) == 0) ? SINGLE + MULTI + 1 + $urandom_range(1) :
          SINGLE + MULTI + 1 + $urandom_range(states - SINGLE - MULTI - 2);
      state_queries[owner].push_back(q);
      owned[q] = 1;
    end

    for (int s = 0; s < states; s++) begin
      int items = 0;
      masks.delete();
      for (int i = 0; i < state_queries[s].size(); i++) begin
        masks[state_queries[s][i]/64][state_queries[s][i]%64] = 1;
      end
      state_queries[s].sort();
      if (state_queries[s].size() == 0) begin
        // A state with no query still needs a valid list; give it an empty mask
        masks[0] = 64'd0;
      end
      entry = '0;
      entry[GX_AM_FIRST+:GX_QITEM_W] = GX_QITEM_W'(ql_addr);
      entry[GX_AM_ITEMS+:7] = 7'(masks.num());
      entry[GX_AM_COUNT+:GX_CNT_W] = GX_CNT_W'(state_queries[s].size());
      tbl_access(1, GX_TBL_ACCEPT_MAP, s, entry, rdata);
      foreach (masks[w]) begin
        entry = '0;
        entry[GX_QI_MASK+:64] = masks[w];
        entry[GX_QI_WORD+:6] = 6'(w);
        // Bits above the entry width must be dropped
        entry[GX_TBL_DATA_W-1] = 1'b1;
        tbl_access(1, GX_TBL_QUERY_LIST, ql_addr, entry, rdata);
        ql_addr++;
        items++;
      end
    end
    $display("tb_res: loaded %0d states, %0d list items", states, ql_addr);

    // Read back an accept map entry and a list item
    tbl_access(0, GX_TBL_ACCEPT_MAP, 0, '0, rdata);
    check(rdata[GX_AM_ITEMS+:7] == 7'(WORDS) && rdata[GX_TBL_DATA_W-1:GX_AM_W] == 0,
          "accept map read-back of state 0");
    tbl_access(0, GX_TBL_QUERY_LIST, 0, '0, rdata);
    check(rdata[GX_TBL_DATA_W-1:GX_QI_W] == 0 && rdata[GX_QI_WORD+:6] == 0,
          "query list read-back of item 0, zero above the entry");
  endtask

  // A select owned by another unit gets no answer
  task automatic foreign_select();
    automatic int waited = 0;
    @(posedge clk);
    #1;
    tbl_req  = 1;
    tbl_we   = 0;
    tbl_sel  = GX_TBL_NFA_HDR;
    tbl_addr = '0;
    repeat (12) begin
      @(negedge clk);
      if (tbl_ack || tbl_rdata != 0) waited++;
    end
    check(waited == 0, "no answer to another unit's select");
    @(posedge clk);
    #1;
    tbl_req = 0;
  endtask

  // Expected packet of one document, from the query sets alone
  function automatic packet_t expect_doc(event_t events[$]);
    packet_t pkt;
    bit hit[int];
    int ids[$];
    automatic int fail = -1;
    foreach (events[i]) begin
      if (events[i].kind == GX_AE_EXC && fail < 0) fail = i;
      if (events[i].kind == GX_AE_ACCEPT && fail < 0) begin
        int s = events[i].state;
        for (int k = 0; k < state_queries[s].size(); k++) hit[state_queries[s][k]] = 1;
      end
    end
    if (fail >= 0) begin
      pkt.status = events[fail].status;
      pkt.field  = events[fail].code;
      pkt.words.push_back({1'b0, 13'(events[fail].code), events[fail].status, 16'(seq)});
      pkt.words.push_back(32'(events[fail].off));
    end else begin
      foreach (hit[id]) ids.push_back(id);
      ids.sort();
      pkt.status = 0;
      pkt.field  = ids.size();
      pkt.words.push_back({1'b0, 13'(ids.size()), 2'd0, 16'(seq)});
      for (int i = 0; i < ids.size(); i += 2)
      pkt.words.push_back({(i + 1 < ids.size()) ? 16'(ids[i+1]) : 16'hFFFF, 16'(ids[i])});
    end
    seq = (seq + 1) % 65536;
    return pkt;
  endfunction

  // Drive one document's events, holding each until taken
  task automatic send_doc(event_t events[$]);
    expected.push_back(expect_doc(events));
    foreach (events[i]) begin
      while ($urandom_range(
          99
      ) < gap_pct) begin
        ae_valid = 0;
        @(posedge clk);
        #1;
      end
      if (events[i].kind == GX_AE_DOC_END) begin
        ae_valid = 0;
        repeat (end_pause) @(posedge clk);
        #1;
      end
      ae_valid  = 1;
      ae_kind   = events[i].kind;
      ae_state  = GX_QID_W'(events[i].state);
      ae_off    = GX_OFF_W'(events[i].off);
      ae_status = events[i].status;
      ae_code   = events[i].code;
      do @(negedge clk); while (!ae_ready);
      if (events[i].kind == GX_AE_DOC_END) doc_end_cycle.push_back(cycle);
      @(posedge clk);
      #1;
      ae_valid = 0;
    end
  endtask

  function automatic event_t make_event(logic [1:0] kind, int state);
    event_t e;
    e.kind   = kind;
    e.state  = state;
    e.off    = $urandom_range(16777215);
    e.status = $urandom_range(1) ? GX_ST_MALFORMED : GX_ST_OVERFLOW;
    e.code   = 4'($urandom_range(1, 14));
    return e;
  endfunction

  // A random document: accepts of a few states, sometimes a violation
  task automatic random_doc(int accepts, int fail_pct, bit single = 0);
    event_t events[$];
    automatic int last = single ? SINGLE : state_count - 1;
    automatic int first = single ? 1 : 0;
    automatic int hot = $urandom_range(last, first);
    automatic int fail_at = ($urandom_range(99) < fail_pct) ? $urandom_range(accepts) : -1;
    for (int i = 0; i < accepts; i++) begin
      if (i == fail_at) break;
      events.push_back(make_event(
                       GX_AE_ACCEPT, $urandom_range(1) ? hot : $urandom_range(last, first)));
    end
    if (fail_at >= 0) begin
      events.push_back(make_event(GX_AE_EXC, 0));
      // A later violation of the same document must not change its result
      if ($urandom_range(1)) events.push_back(make_event(GX_AE_EXC, 0));
    end
    events.push_back(make_event(GX_AE_DOC_END, 0));
    send_doc(events);
  endtask

  // Send documents of multi-item accepts back to back and count the cycles the input took.
  // With repeat set, one document repeats its lists, so all but the first of each are taken.
  task automatic measure_lists(bit repeat_lists);
    event_t events[$];
    int docs;
    int accepts = 0;
    int items = 0;
    int ends = 0;
    int start;
    int took;
    docs  = repeat_lists ? 1 : 20;
    start = cycle;
    for (int d = 0; d < docs; d++) begin
      events = {};
      for (int r = 0; r < (repeat_lists ? 25 : 1); r++) begin
        for (int s = SINGLE + 1; s <= SINGLE + MULTI; s++) begin
          events.push_back(make_event(GX_AE_ACCEPT, s));
          accepts++;
          items += MULTI_ITEMS;
        end
        events.push_back(make_event(GX_AE_ACCEPT, 0));
        accepts++;
        items += WORDS;
      end
      events.shuffle();
      events.push_back(make_event(GX_AE_DOC_END, 0));
      ends++;
      send_doc(events);
    end
    took = cycle - start;
    $display("tb_res: %0d accepts with %0d list items and %0d document ends took %0d cycles",
             accepts, items, ends, took);
    $display("tb_res: %0.3f accepts and %0.3f list items a cycle", real'(accepts) / took,
             real'(items) / took);
    check(took <= items + ends + 8, "one list item a cycle with multi-item lists");
  endtask

  // Output: random back-pressure and packet comparison
  always @(posedge clk) begin
    #1;
    tready = ($urandom_range(99) < ready_pct);
  end

  always @(negedge clk) begin
    if (rst_n && tvalid && tready) begin
      if (got_words.size() == 0) begin
        headers_seen++;
        if (expected.size() != 0) done_expected.push_back(expected[0]);
        if (doc_end_cycle.size() != 0) begin
          automatic int latency = cycle - doc_end_cycle.pop_front();
          if (latency > latency_max) latency_max = latency;
        end
      end
      got_words.push_back(tdata);
      if (tlast) begin
        packet_t want;
        if (expected.size() == 0) check(0, $sformatf("packet with no document: %p", got_words));
        else begin
          want = expected.pop_front();
          check(got_words == want.words, $sformatf(
                "packet seq %0d: got %p, expected %p", want.words[0][15:0], got_words, want.words));
        end
        got_words.delete();
      end
    end
    if (rst_n && done) begin
      if (done_expected.size() == 0) check(0, "done pulse with no header");
      else begin
        automatic packet_t want = done_expected.pop_front();
        check(
            done_status == want.status && (done_status == 0 ?
              done_count == want.field && done_code == 0 :
              done_code == want.field && done_count == 0),
            $sformatf("done pulse status %0d code %0d count %0d", done_status, done_code, done_count
            ));
      end
    end
  end

  task automatic wait_idle();
    automatic int waited = 0;
    do begin
      @(posedge clk);
      #1;
      waited++;
    end while (!(res_idle && expected.size() == 0) && waited < 200000);
    check(waited < 200000, "drained in time");
  endtask

  task automatic do_reset();
    ae_valid = 0;
    tbl_req  = 0;
    rst_n    = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
    expected.delete();
    got_words.delete();
    done_expected.delete();
    doc_end_cycle.delete();
    seq = 0;
    wait (res_ready);
    @(posedge clk);
    #1;
  endtask

  `include "gx_res_end_path.svh"

  initial begin
    int start;
    int busy_cycles;
    event_t events[$];

    ae_valid = 0;
    tbl_req = 0;
    tbl_we = 0;
    tbl_sel = 0;
    tbl_addr = 0;
    tbl_wdata = 0;
    tready = 1;
    rst_n = 0;
    #1;
    do_reset();
    $display("tb_res: sweep done at cycle %0d", cycle);

    load_tables(40, 30);
    foreign_select();

    // Empty documents, then single states
    $display("tb_res: directed documents");
    random_doc(0, 0);
    random_doc(1, 0);
    events = {
      make_event(GX_AE_ACCEPT, 0), make_event(GX_AE_ACCEPT, 0), make_event(GX_AE_DOC_END, 0)
    };
    send_doc(events);
    events = {make_event(GX_AE_EXC, 0), make_event(GX_AE_DOC_END, 0)};
    send_doc(events);
    wait_idle();

    // Latency with the output always ready
    $display("tb_res: latency");
    latency_max = 0;
    for (int d = 0; d < 20; d++) begin
      random_doc($urandom_range(6), 10, 1);
      wait_idle();
    end
    $display("tb_res: header latency at most %0d cycles after the document end is taken",
             latency_max);
    check(latency_max <= 12, "header latency within 12 cycles");

    // Throughput: single-item lists at one accept a cycle
    $display("tb_res: throughput");
    events = {};
    for (int i = 0; i < 200; i++)
    events.push_back(make_event(GX_AE_ACCEPT, 1 + $urandom_range(SINGLE - 1)));
    events.push_back(make_event(GX_AE_DOC_END, 0));
    start = cycle;
    send_doc(events);
    busy_cycles = cycle - start;
    $display("tb_res: %0d single-item accepts took %0d cycles", events.size() - 1, busy_cycles);
    check(busy_cycles <= events.size() + 2, "one single-item accept a cycle");
    wait_idle();

    // Throughput: multi-item lists back to back, each list new to its document
    $display("tb_res: multi-item throughput, new lists");
    measure_lists(0);
    wait_idle();

    // Throughput: multi-item lists back to back, every list already taken
    $display("tb_res: multi-item throughput, lists already taken");
    measure_lists(1);
    wait_idle();

    // Random documents back to back under back-pressure
    $display("tb_res: random documents");
    ready_pct = 60;
    gap_pct   = 20;
    for (int d = 0; d < 300; d++) begin
      random_doc($urandom_range(30), 20);
      if (d % 50 == 49) $display("tb_res: %0d documents sent, %0d passed", d + 1, passed);
    end
    wait_idle();

    // Every state in one document gives the longest walk
    $display("tb_res: all states");
    ready_pct = 100;
    gap_pct = 0;
    events = {};
    for (int s = 0; s < state_count; s++) events.push_back(make_event(GX_AE_ACCEPT, s));
    events.push_back(make_event(GX_AE_DOC_END, 0));
    send_doc(events);
    wait_idle();

    // Reset part way through a packet, then check that results start again
    $display("tb_res: reset during a packet");
    ready_pct = 10;
    send_doc(events);
    wait (tvalid && !u_dut.m_axis_tlast && got_words.size() > 2);
    do_reset();
    ready_pct = 70;
    for (int d = 0; d < 40; d++) random_doc($urandom_range(12), 20);
    wait_idle();

    $display("tb_res: end path");
    run_end_path(RES_END_MAX);

    $display("tb_res: %0d headers seen", headers_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_res: result mismatches");
    $finish;
  end

endmodule
