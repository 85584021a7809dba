// Checker of the register unit
module gx_csr_chk #(
    parameter CNTS = 28,
    parameter ACK_WAIT_MAX = 4096
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_axil_awready,
    input wire               s_axil_wready,
    input wire               s_axil_arready,
    input wire               s_axil_bvalid,
    input wire [        1:0] s_axil_bresp,
    input wire               s_axil_rvalid,
    input wire [        1:0] s_axil_rresp,
    input wire               gx_csr_ready_q,
    input wire               gx_csr_enable_q,
    input wire               gx_csr_drain_q,
    input wire               gx_csr_accepting_q,
    input wire               gx_csr_drained_q,
    input wire [       24:0] gx_csr_doc_limit_q,
    input wire               gx_csr_tbl_req,
    input wire               gx_csr_tbl_we,
    input wire [        3:0] gx_csr_tbl_sel,
    input wire [       15:0] gx_csr_tbl_addr,
    input wire [      511:0] gx_csr_tbl_wdata,
    input wire               gx_sym_tbl_ack,
    input wire               gx_prd_tbl_ack,
    input wire               gx_nfa_tbl_ack,
    input wire               gx_res_tbl_ack,
    input wire               gx_csr_units_idle,
    input wire               gx_stk_ready,
    input wire               gx_res_ready,
    input wire               gx_ing_idle,
    input wire [        2:0] gx_ing_bytes,
    input wire [   CNTS-1:0] gx_csr_cnt_clear_s1,
    input wire [CNTS*32-1:0] gx_csr_cnt_q
);

  wire [3:0] acks = {gx_sym_tbl_ack, gx_prd_tbl_ack, gx_nfa_tbl_ack, gx_res_tbl_ack};
  wire any_ack = |acks;
  wire req = gx_csr_tbl_req;
  wire drained = gx_csr_drained_q;
  wire units_idle = gx_csr_units_idle;
  wire [2:0] served = {s_axil_bvalid, s_axil_rvalid, gx_csr_tbl_req};
  wire [532:0] request = {gx_csr_tbl_we, gx_csr_tbl_sel, gx_csr_tbl_addr, gx_csr_tbl_wdata};
  wire quiet_slave = !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid;
  wire accept_allowed = gx_csr_ready_q && gx_csr_enable_q && !gx_csr_drain_q;
  wire input_open = gx_csr_accepting_q || !gx_ing_idle || gx_ing_bytes != 3'd0;
  wire sweep_done = gx_stk_ready && gx_res_ready;
  wire limit_in_range = gx_csr_doc_limit_q != 25'd0 && gx_csr_doc_limit_q <= 25'd16777216;
  wire answered_okay = !gx_csr_tbl_req && s_axil_bvalid && s_axil_bresp == 2'd0;

  // Count the cycles a table request waits
  reg [$clog2(ACK_WAIT_MAX+1)-1:0] ack_wait;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_wait <= '0;
    else if (!gx_csr_tbl_req || any_ack) ack_wait <= '0;
    else if (ack_wait != ACK_WAIT_MAX) ack_wait <= ack_wait + 1'b1;
  end

  // Skip the power-up edge, which samples state that no reset edge has cleared yet
  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Flag reset up to the first edge after its release
  reg in_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_reset <= 1'b1;
    else in_reset <= 1'b0;
  end

  // Slave quiet in reset and before the sweep is done
  csr_quiet_before_ready :
  assert property (@(posedge clk) started && (in_reset || !gx_csr_ready_q) |-> quiet_slave)
  else $error("gx_csr_chk: slave active before READY");

  csr_ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) gx_csr_ready_q |=> gx_csr_ready_q)
  else $error("gx_csr_chk: READY fell");

  csr_sweep_flags_stay :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |=> sweep_done)
  else $error("gx_csr_chk: a sweep-done flag fell");

  // One request at a time
  csr_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(served))
  else $error("gx_csr_chk: two requests served at once");

  csr_rresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'd0)
  else $error("gx_csr_chk: read answered with an error");

  // Control and drain
  csr_accepting_set :
  assert property (@(posedge clk) disable iff (!rst_n) accept_allowed |=> gx_csr_accepting_q)
  else $error("gx_csr_chk: not accepting while READY and ENABLE and not DRAIN");

  csr_accepting_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !accept_allowed |=> !gx_csr_accepting_q)
  else $error("gx_csr_chk: accepting without READY and ENABLE and not DRAIN");

  csr_drained_closed :
  assert property (@(posedge clk) disable iff (!rst_n) gx_csr_drained_q |-> !input_open)
  else $error("gx_csr_chk: DRAINED while input is open");

  csr_drained_rise_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(drained) |-> $past(units_idle && !gx_csr_accepting_q && !accept_allowed))
  else $error("gx_csr_chk: DRAINED set while a unit was busy or the input open");

  // Exact drain: DRAINED follows the first cycle in which the input is closed and every
  // idle flag is high, and it holds until the input opens
  csr_drained_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_csr_ready_q && units_idle && !gx_csr_accepting_q && !accept_allowed |=>
                   drained)
  else $error("gx_csr_chk: DRAINED not set the cycle after every unit was idle");

  csr_drained_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(gx_csr_ready_q) |-> drained)
  else $error("gx_csr_chk: READY set without DRAINED");

  csr_doc_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n) limit_in_range)
  else $error("gx_csr_chk: DOC_LIMIT out of range");

  // Table bus
  csr_req_drained :
  assert property (@(posedge clk) disable iff (!rst_n) gx_csr_tbl_req |-> gx_csr_drained_q)
  else $error("gx_csr_chk: table request while not drained");

  csr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req && !any_ack |=> req && $stable(request))
  else $error("gx_csr_chk: table request changed before its ack");

  csr_req_select :
  assert property (@(posedge clk) disable iff (!rst_n) gx_csr_tbl_req |-> gx_csr_tbl_sel <= 4'd11)
  else $error("gx_csr_chk: table request with a bad select");

  // The select, address and stage have no reset, so a command must not take them unknown
  csr_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({gx_csr_tbl_req, gx_csr_tbl_we}))
  else $error("gx_csr_chk: table request or write enable unknown");

  csr_req_target_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_csr_tbl_req |-> !$isunknown({gx_csr_tbl_sel, gx_csr_tbl_addr}))
  else $error("gx_csr_chk: table request with an unknown select or address");

  csr_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) any_ack |-> gx_csr_tbl_req)
  else $error("gx_csr_chk: table ack without a request");

  csr_one_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(acks))
  else $error("gx_csr_chk: two units acknowledged");

  csr_ack_answers :
  assert property (@(posedge clk) disable iff (!rst_n) req && any_ack |=> answered_okay)
  else $error("gx_csr_chk: table ack not answered with OKAY");

  csr_ack_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ack_wait != ACK_WAIT_MAX)
  else $error("gx_csr_chk: table request not acknowledged in %0d cycles", ACK_WAIT_MAX);

  // Clear wins over an event
  genvar counter;
  generate
    for (counter = 0; counter < CNTS; counter = counter + 1) begin : g_clear
      csr_clear_wins :
      assert property (@(posedge clk) disable iff (!rst_n)
          gx_csr_cnt_clear_s1[counter] |=> gx_csr_cnt_q[32*counter+:32] == 32'd0)
      else $error("gx_csr_chk: counter %0d not cleared", counter);
    end
  endgenerate

endmodule

bind gx_csr gx_csr_chk u_gx_csr_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wready      (s_axil_wready),
    .s_axil_arready     (s_axil_arready),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rresp       (s_axil_rresp),
    .gx_csr_ready_q     (gx_csr_ready_q),
    .gx_csr_enable_q    (gx_csr_enable_q),
    .gx_csr_drain_q     (gx_csr_drain_q),
    .gx_csr_accepting_q (gx_csr_accepting_q),
    .gx_csr_drained_q   (gx_csr_drained_q),
    .gx_csr_doc_limit_q (gx_csr_doc_limit_q),
    .gx_csr_tbl_req     (gx_csr_tbl_req),
    .gx_csr_tbl_we      (gx_csr_tbl_we),
    .gx_csr_tbl_sel     (gx_csr_tbl_sel),
    .gx_csr_tbl_addr    (gx_csr_tbl_addr),
    .gx_csr_tbl_wdata   (gx_csr_tbl_wdata),
    .gx_sym_tbl_ack     (gx_sym_tbl_ack),
    .gx_prd_tbl_ack     (gx_prd_tbl_ack),
    .gx_nfa_tbl_ack     (gx_nfa_tbl_ack),
    .gx_res_tbl_ack     (gx_res_tbl_ack),
    .gx_csr_units_idle  (gx_csr_units_idle),
    .gx_stk_ready       (gx_stk_ready),
    .gx_res_ready       (gx_res_ready),
    .gx_ing_idle        (gx_ing_idle),
    .gx_ing_bytes       (gx_ing_bytes),
    .gx_csr_cnt_clear_s1(gx_csr_cnt_clear_s1),
    .gx_csr_cnt_q       (gx_csr_cnt_q)
);
