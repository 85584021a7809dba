// Register unit response and drain proof
module gx_csr_props (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        gx_csr_accepting,
    input logic        gx_csr_tbl_req,
    input logic        gx_sym_tbl_ack,
    input logic        gx_prd_tbl_ack,
    input logic        gx_nfa_tbl_ack,
    input logic        gx_res_tbl_ack,
    input logic        gx_stk_ready,
    input logic        gx_res_ready,
    input logic        gx_ing_idle,
    input logic        gx_lex_idle,
    input logic        gx_sym_idle,
    input logic        gx_prd_idle,
    input logic        gx_nfa_idle,
    input logic        gx_stk_idle,
    input logic        gx_res_idle,
    input logic [ 2:0] gx_ing_bytes,
    input logic        gx_csr_ready_q,
    input logic        gx_csr_accepting_d,
    input logic        gx_csr_drained_q
);

  // Reset once at the start of the trace
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  restart_once :
  assume property (@(posedge clk) started == rst_n);

  // Hold each stalled request channel, as the bus protocol requires
  logic        aw_stalled = 1'b0;
  logic        w_stalled = 1'b0;
  logic        ar_stalled = 1'b0;
  logic [11:0] held_awaddr;
  logic [31:0] held_wdata;
  logic [11:0] held_araddr;
  always @(posedge clk) begin
    aw_stalled  <= s_axil_awvalid && !s_axil_awready && rst_n;
    w_stalled   <= s_axil_wvalid && !s_axil_wready && rst_n;
    ar_stalled  <= s_axil_arvalid && !s_axil_arready && rst_n;
    held_awaddr <= s_axil_awaddr;
    held_wdata  <= s_axil_wdata;
    held_araddr <= s_axil_araddr;
  end

  aw_held :
  assume property (@(posedge clk) !aw_stalled || (s_axil_awvalid && s_axil_awaddr == held_awaddr));

  w_held :
  assume property (@(posedge clk) !w_stalled || (s_axil_wvalid && s_axil_wdata == held_wdata));

  ar_held :
  assume property (@(posedge clk) !ar_stalled || (s_axil_arvalid && s_axil_araddr == held_araddr));

  // Assume that units acknowledge only an open request, one at a time
  logic [2:0] ack_count;
  assign ack_count = 3'(gx_sym_tbl_ack) + 3'(gx_prd_tbl_ack) + 3'(gx_nfa_tbl_ack) +
                     3'(gx_res_tbl_ack);

  ack_only_on_request :
  assume property (@(posedge clk) ack_count == 3'd0 || (gx_csr_tbl_req && ack_count == 3'd1));

  // Assume that the sweep flags stay high once both are set
  logic sweep_done = 1'b0;
  always @(posedge clk) if (rst_n && gx_stk_ready && gx_res_ready) sweep_done <= 1'b1;

  sweep_stays_done :
  assume property (@(posedge clk) !sweep_done || (gx_stk_ready && gx_res_ready));

  // Assume that a document enters only while the input is open. The input unit leaves idle
  // only the cycle after a beat is taken, and it takes one only while accepting or while a
  // document is partly accepted, which keeps it busy.
  logic input_open = 1'b0;
  always @(posedge clk) input_open <= rst_n && (gx_csr_accepting || !gx_ing_idle);

  document_needs_open_input :
  assume property (@(posedge clk) (gx_ing_idle && gx_ing_bytes == 3'd0) || input_open);

  // Count requests taken and responses given
  logic [1:0] aw_open = '0;
  logic [1:0] w_open = '0;
  logic [1:0] ar_open = '0;
  logic       b_take;
  logic       r_take;
  assign b_take = s_axil_bvalid && s_axil_bready && rst_n;
  assign r_take = s_axil_rvalid && s_axil_rready && rst_n;

  always @(posedge clk) begin
    aw_open <= aw_open + 2'(s_axil_awvalid && s_axil_awready && rst_n) - 2'(b_take);
    w_open  <= w_open + 2'(s_axil_wvalid && s_axil_wready && rst_n) - 2'(b_take);
    ar_open <= ar_open + 2'(s_axil_arvalid && s_axil_arready && rst_n) - 2'(r_take);
  end

  // Check that each response answers a request of its own and a channel holds one at most
  write_response_has_request :
  assert property (@(posedge clk) !s_axil_bvalid || (aw_open == 2'd1 && w_open == 2'd1));

  read_response_has_request :
  assert property (@(posedge clk) !s_axil_rvalid || ar_open == 2'd1);

  one_write_open :
  assert property (@(posedge clk) aw_open <= 2'd1 && w_open <= 2'd1);

  one_read_open :
  assert property (@(posedge clk) ar_open <= 2'd1);

  one_response_at_a_time :
  assert property (@(posedge clk) !(s_axil_bvalid && s_axil_rvalid));

  // Check that a table request is open only while drained and with the input closed
  table_request_drained :
  assert property (@(posedge clk) !gx_csr_tbl_req || gx_csr_drained_q);

  table_request_input_closed :
  assert property (@(posedge clk) !gx_csr_tbl_req || (!gx_csr_accepting && gx_ing_idle));

  // Check that DRAINED is set only the cycle after every idle flag was high with the input
  // closed, so never while a unit is busy or a document is partly accepted (the input unit
  // is not idle then), that it stays only while the input is closed, and that it is set
  // at once when those conditions hold
  logic all_idle;
  logic closed;
  logic was_drained = 1'b0;
  logic was_quiet = 1'b0;
  assign all_idle = gx_ing_idle && gx_lex_idle && gx_sym_idle && gx_prd_idle && gx_nfa_idle &&
                    gx_stk_idle && gx_res_idle;
  assign closed = !gx_csr_accepting && !gx_csr_accepting_d;
  always @(posedge clk) begin
    was_drained <= rst_n && gx_csr_drained_q;
    was_quiet   <= rst_n && all_idle && closed &&
                   (gx_csr_ready_q || (gx_stk_ready && gx_res_ready));
  end

  drained_rises_when_idle :
  assert property (@(posedge clk) !rst_n || !gx_csr_drained_q || was_drained || was_quiet);

  drained_input_closed :
  assert property (@(posedge clk) !gx_csr_drained_q || (gx_ing_idle && !gx_csr_accepting));

  drained_prompt :
  assert property (@(posedge clk) !rst_n || !was_quiet || gx_csr_drained_q);

  table_request_owns_slave :
  assert property (@(posedge clk)
      !gx_csr_tbl_req || (!s_axil_bvalid && !s_axil_rvalid && aw_open == 2'd1));

  // Count the cycles a held request waits while the slave itself is free, that is while no
  // response waits for the master and no table request waits for a unit
  localparam int ANSWER_MAX = 4;
  logic       slave_held;
  logic [3:0] write_wait = '0;
  logic [3:0] read_wait = '0;
  assign slave_held = s_axil_bvalid || s_axil_rvalid || gx_csr_tbl_req;

  always @(posedge clk) begin
    if (!rst_n || s_axil_bvalid) write_wait <= '0;
    else if (aw_open == 2'd1 && w_open == 2'd1 && !slave_held) write_wait <= write_wait + 4'd1;
    if (!rst_n || s_axil_rvalid) read_wait <= '0;
    else if (ar_open == 2'd1 && !slave_held) read_wait <= read_wait + 4'd1;
  end

  write_answered :
  assert property (@(posedge clk) write_wait < 4'(ANSWER_MAX));

  read_answered :
  assert property (@(posedge clk) read_wait < 4'(ANSWER_MAX));

  // Reach a table write answered after its ack, and a read after it
  logic table_answered = 1'b0;
  always @(posedge clk) if (gx_csr_tbl_req && ack_count != 3'd0) table_answered <= 1'b1;

  table_write_answered :
  cover property (@(posedge clk) table_answered && s_axil_bvalid);

  read_after_table :
  cover property (@(posedge clk) table_answered && s_axil_rvalid);

endmodule

bind gx_csr gx_csr_props u_gx_csr_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_araddr   (s_axil_araddr),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .gx_csr_accepting(gx_csr_accepting),
    .gx_csr_tbl_req  (gx_csr_tbl_req),
    .gx_sym_tbl_ack  (gx_sym_tbl_ack),
    .gx_prd_tbl_ack  (gx_prd_tbl_ack),
    .gx_nfa_tbl_ack  (gx_nfa_tbl_ack),
    .gx_res_tbl_ack  (gx_res_tbl_ack),
    .gx_stk_ready    (gx_stk_ready),
    .gx_res_ready    (gx_res_ready),
    .gx_ing_idle       (gx_ing_idle),
    .gx_lex_idle       (gx_lex_idle),
    .gx_sym_idle       (gx_sym_idle),
    .gx_prd_idle       (gx_prd_idle),
    .gx_nfa_idle       (gx_nfa_idle),
    .gx_stk_idle       (gx_stk_idle),
    .gx_res_idle       (gx_res_idle),
    .gx_ing_bytes      (gx_ing_bytes),
    .gx_csr_ready_q    (gx_csr_ready_q),
    .gx_csr_accepting_d(gx_csr_accepting_d),
    .gx_csr_drained_q  (gx_csr_drained_q)
);
