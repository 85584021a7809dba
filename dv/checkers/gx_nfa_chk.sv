// Checker of the NFA step engine
module gx_nfa_chk #(
    parameter STATE_W = 14,
    parameter QID_W = 12,
    parameter SPW = 4,
    parameter BQ_DEPTH = 8,
    parameter AQ_DEPTH = 32,
    parameter AQ_IW = 5,
    parameter OC_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire gx_prd_te_valid,
    input wire gx_nfa_te_ready,
    input wire gx_nfa_ae_valid,
    input wire gx_res_ae_ready,
    input wire [1:0] gx_nfa_ae_kind,
    input wire [QID_W-1:0] gx_nfa_ae_state,
    input wire [24:0] gx_nfa_ae_off,
    input wire [1:0] gx_nfa_ae_status,
    input wire [3:0] gx_nfa_ae_code,
    input wire gx_nfa_tbl_ack,
    input wire [511:0] gx_nfa_tbl_rdata,
    input wire gx_nfa_table_fault,
    input wire gx_nfa_op_valid,
    input wire gx_stk_op_ready,
    input wire gx_nfa_op_begin,
    input wire gx_nfa_op_commit,
    input wire gx_nfa_op_pop,
    input wire gx_nfa_op_reset,
    input wire [SPW-1:0] gx_nfa_op_mask,
    input wire [SPW-1:0] gx_nfa_op_marks,
    input wire [SPW*STATE_W-1:0] gx_nfa_op_states,
    input wire gx_stk_pw_valid,
    input wire gx_nfa_pw_ready,
    input wire gx_nfa_rd_req,
    input wire gx_nfa_is_active_q,
    input wire gx_nfa_is_stk_q,
    input wire [1:0] gx_nfa_tq_count_q,
    input wire gx_nfa_tq_push,
    input wire gx_nfa_tq_pop,
    input wire [3:0] gx_nfa_bq_count_q,
    input wire gx_nfa_bq_push_fr,
    input wire gx_nfa_bq_pop,
    input wire [AQ_IW:0] gx_nfa_aq_count_q,
    input wire [2:0] gx_nfa_oc_count_q,
    input wire [2:0] gx_nfa_rs_count_q,
    input wire gx_nfa_step_close,
    input wire gx_nfa_resolve,
    input wire gx_nfa_obs_first_q,
    input wire gx_nfa_obs_done_q,
    input wire [2:0] gx_nfa_obs_wr_q,
    input wire [2:0] gx_nfa_obs_rd_q,
    input wire gx_nfa_idle
);

  localparam [1:0] AE_ACCEPT = 2'd1;

  wire op_fire = gx_nfa_op_valid && gx_stk_op_ready;

  // Marked slots of one operation, per dedup bank
  reg [2:0] marked_even;
  reg [2:0] marked_odd;
  integer i;
  always @* begin
    marked_even = 3'd0;
    marked_odd  = 3'd0;
    for (i = 0; i < SPW; i = i + 1) begin
      if (gx_nfa_op_mask[i] && gx_nfa_op_marks[i]) begin
        if (gx_nfa_op_states[i*STATE_W]) marked_odd = marked_odd + 3'd1;
        else marked_even = marked_even + 3'd1;
      end
    end
  end

  // Accept event handshake
  ae_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_ae_valid && !gx_res_ae_ready |=> gx_nfa_ae_valid);
  ae_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_ae_valid && !gx_res_ae_ready |=> $stable(
      gx_nfa_ae_kind
  ) && $stable(
      gx_nfa_ae_state
  ) && $stable(
      gx_nfa_ae_off
  ) && $stable(
      gx_nfa_ae_status
  ) && $stable(
      gx_nfa_ae_code
  ));
  ae_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_ae_valid |-> gx_nfa_ae_kind != 2'd0);

  // Stack operation handshake
  op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_op_valid && !gx_stk_op_ready |=> gx_nfa_op_valid);
  op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_op_valid && !gx_stk_op_ready |=> $stable(
      gx_nfa_op_begin
  ) && $stable(
      gx_nfa_op_commit
  ) && $stable(
      gx_nfa_op_mask
  ) && $stable(
      gx_nfa_op_states
  ));
  op_one_marked_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_op_valid |-> marked_even <= 3'd1 && marked_odd <= 3'd1);
  op_pop_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_op_valid && (gx_nfa_op_pop || gx_nfa_op_reset) |->
      gx_nfa_op_mask == {SPW{1'b0}} && !gx_nfa_op_begin && !gx_nfa_op_commit);

  // Parent words are taken only while a step reads the stack
  pw_ready_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_pw_ready |-> gx_nfa_is_active_q && gx_nfa_is_stk_q);
  rd_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_rd_req |=> !gx_nfa_rd_req);

  // Queues
  tq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_tq_count_q <= 2'd2);
  tq_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_tq_pop |-> gx_nfa_tq_count_q != 2'd0);
  tq_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_tq_push |-> gx_nfa_tq_count_q != 2'd2);
  bq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_bq_count_q <= BQ_DEPTH);
  bq_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_bq_push_fr |-> gx_nfa_bq_count_q != BQ_DEPTH);
  bq_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_bq_pop |-> gx_nfa_bq_count_q != 4'd0);
  aq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_aq_count_q <= AQ_DEPTH);
  oc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_oc_count_q <= OC_DEPTH);
  oc_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_step_close |-> gx_nfa_oc_count_q != OC_DEPTH);
  rs_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_rs_count_q <= OC_DEPTH);
  resolve_filled :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_resolve |-> gx_nfa_oc_count_q != 3'd0);

  // Pulses
  table_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_tbl_ack |=> !gx_nfa_tbl_ack);
  table_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !gx_nfa_tbl_ack |-> gx_nfa_tbl_rdata == 512'd0);
  table_fault_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_table_fault |=> !gx_nfa_table_fault);
  step_first_apart :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_obs_first_q |=> !gx_nfa_obs_first_q);
  step_stamped :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_resolve |-> gx_nfa_obs_wr_q != gx_nfa_obs_rd_q);

  // Idle
  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_idle |-> !gx_nfa_ae_valid && !gx_nfa_op_valid && gx_nfa_aq_count_q == '0);
  idle_after_event :
  assert property (@(posedge clk) disable iff (!rst_n) gx_prd_te_valid |=> !gx_nfa_idle);
  idle_accepts :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_ae_valid && gx_nfa_ae_kind == AE_ACCEPT |-> !gx_nfa_idle);

endmodule

bind gx_nfa gx_nfa_chk #(
    .STATE_W(GX_STATE_W),
    .QID_W(GX_QID_W),
    .SPW(SPW),
    .BQ_DEPTH(BQ_DEPTH),
    .AQ_DEPTH(AQ_DEPTH),
    .AQ_IW(AQ_IW),
    .OC_DEPTH(OC_DEPTH)
) u_gx_nfa_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gx_prd_te_valid(gx_prd_te_valid),
    .gx_nfa_te_ready(gx_nfa_te_ready),
    .gx_nfa_ae_valid(gx_nfa_ae_valid),
    .gx_res_ae_ready(gx_res_ae_ready),
    .gx_nfa_ae_kind(gx_nfa_ae_kind),
    .gx_nfa_ae_state(gx_nfa_ae_state),
    .gx_nfa_ae_off(gx_nfa_ae_off),
    .gx_nfa_ae_status(gx_nfa_ae_status),
    .gx_nfa_ae_code(gx_nfa_ae_code),
    .gx_nfa_tbl_ack(gx_nfa_tbl_ack),
    .gx_nfa_tbl_rdata(gx_nfa_tbl_rdata),
    .gx_nfa_table_fault(gx_nfa_table_fault),
    .gx_nfa_op_valid(gx_nfa_op_valid),
    .gx_stk_op_ready(gx_stk_op_ready),
    .gx_nfa_op_begin(gx_nfa_op_begin),
    .gx_nfa_op_commit(gx_nfa_op_commit),
    .gx_nfa_op_pop(gx_nfa_op_pop),
    .gx_nfa_op_reset(gx_nfa_op_reset),
    .gx_nfa_op_mask(gx_nfa_op_mask),
    .gx_nfa_op_marks(gx_nfa_op_marks),
    .gx_nfa_op_states(gx_nfa_op_states),
    .gx_stk_pw_valid(gx_stk_pw_valid),
    .gx_nfa_pw_ready(gx_nfa_pw_ready),
    .gx_nfa_rd_req(gx_nfa_rd_req),
    .gx_nfa_is_active_q(gx_nfa_is_active_q),
    .gx_nfa_is_stk_q(gx_nfa_is_stk_q),
    .gx_nfa_tq_count_q(gx_nfa_tq_count_q),
    .gx_nfa_tq_push(gx_nfa_tq_push),
    .gx_nfa_tq_pop(gx_nfa_tq_pop),
    .gx_nfa_bq_count_q(gx_nfa_bq_count_q),
    .gx_nfa_bq_push_fr(gx_nfa_bq_push_fr),
    .gx_nfa_bq_pop(gx_nfa_bq_pop),
    .gx_nfa_aq_count_q(gx_nfa_aq_count_q),
    .gx_nfa_oc_count_q(gx_nfa_oc_count_q),
    .gx_nfa_rs_count_q(gx_nfa_rs_count_q),
    .gx_nfa_step_close(gx_nfa_step_close),
    .gx_nfa_resolve(gx_nfa_resolve),
    .gx_nfa_obs_first_q(gx_nfa_obs_first_q),
    .gx_nfa_obs_done_q(gx_nfa_obs_done_q),
    .gx_nfa_obs_wr_q(gx_nfa_obs_wr_q),
    .gx_nfa_obs_rd_q(gx_nfa_obs_rd_q),
    .gx_nfa_idle(gx_nfa_idle)
);
