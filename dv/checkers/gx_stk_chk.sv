// Checker of the active-state stack
module gx_stk_chk #(
    parameter STATE_W = 14,
    parameter SPW = 4,
    parameter DEPTH_W = 9,
    parameter DEPTH = 256,
    parameter ACTIVE = 8192,
    parameter USED_W = 14,
    parameter SL_AW = 12,
    parameter SL_WORDS = 2305,
    parameter GEN_W = 16
) (
    input wire clk,
    input wire rst_n,
    input wire gx_nfa_op_valid,
    input wire gx_stk_op_ready,
    input wire gx_nfa_op_begin,
    input wire [SPW-1:0] gx_nfa_op_mask,
    input wire [SPW-1:0] gx_nfa_op_marks,
    input wire [SPW*STATE_W-1:0] gx_nfa_op_states,
    input wire gx_stk_cm_valid,
    input wire gx_stk_pw_valid,
    input wire gx_nfa_pw_ready,
    input wire gx_stk_pw_last,
    input wire [SPW-1:0] gx_stk_pw_mask,
    input wire [SPW*STATE_W-1:0] gx_stk_pw_states,
    input wire gx_stk_ready,
    input wire gx_stk_idle,
    input wire [DEPTH_W-1:0] gx_stk_depth,
    input wire gx_stk_v_s3,
    input wire gx_stk_pop_s3,
    input wire gx_stk_commit_s3,
    input wire gx_stk_open_q,
    input wire [USED_W-1:0] gx_stk_used_q,
    input wire [SL_AW-1:0] gx_stk_wptr_q,
    input wire [SL_AW-1:0] gx_stk_rp_q,
    input wire gx_stk_sl_re,
    input wire gx_stk_rd_committed_q,
    input wire [2:0] gx_stk_oq_count_q,
    input wire gx_stk_gen_hold,
    input wire [1:0] gx_stk_lk_s2,
    input wire [1:0] gx_stk_sw_s2_bank,
    input wire [1:0] gx_stk_rd_state_q,
    input wire gx_stk_rd_live_q,
    input wire [DEPTH_W-1:0] gx_stk_rd_depth_q,
    input wire [DEPTH_W-1:0] gx_stk_top_q
);

  localparam [1:0] RD_SYNC = 2'd1;
  localparam [1:0] RD_LIVE = 2'd2;

  wire op_fire = gx_nfa_op_valid && gx_stk_op_ready;

  // Marked slots per dedup bank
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

  // Operations
  op_bank_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_fire |-> marked_even <= 3'd1 && marked_odd <= 3'd1);
  op_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire |-> gx_stk_ready);
  begin_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && gx_nfa_op_begin |-> !gx_stk_gen_hold);
  ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) gx_stk_ready |=> gx_stk_ready);

  // Stack invariants
  pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_v_s3 && gx_stk_pop_s3 |-> gx_stk_depth != {DEPTH_W{1'b0}} && !gx_stk_open_q);
  commit_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_v_s3 && gx_stk_commit_s3 |-> gx_stk_depth < DEPTH);
  depth_limit :
  assert property (@(posedge clk) disable iff (!rst_n) gx_stk_depth <= DEPTH);
  capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_used_q >= 1 && gx_stk_used_q <= ACTIVE);
  list_limit :
  assert property (@(posedge clk) disable iff (!rst_n) gx_stk_wptr_q <= SL_WORDS);
  commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gx_stk_cm_valid |=> !gx_stk_cm_valid);

  // Reads stay behind the writes of a live segment
  live_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_sl_re && !gx_stk_rd_committed_q |-> gx_stk_rp_q < gx_stk_wptr_q);

  // The segment end of a committed or sibling read is never rewritten
  wire commit_of_read = gx_stk_v_s3 && gx_stk_commit_s3 && gx_stk_top_q + 1'b1 == gx_stk_rd_depth_q;
  read_end_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_rd_state_q == RD_LIVE && gx_stk_rd_committed_q |-> !commit_of_read);
  sibling_end_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_rd_state_q == RD_SYNC && !gx_stk_rd_live_q |-> !commit_of_read);
  committed_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_rd_state_q == RD_LIVE && gx_stk_rd_committed_q |-> gx_stk_rd_depth_q < DEPTH);

  // Dedup lookups and sweep clears never meet in one bank
  sweep_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (gx_stk_lk_s2 & gx_stk_sw_s2_bank) == 2'b00);

  // Parent word queue
  oq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_stk_oq_count_q <= 3'd4);
  pw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_pw_valid && !gx_nfa_pw_ready |=> gx_stk_pw_valid);
  pw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_pw_valid && !gx_nfa_pw_ready |=> $stable(
      gx_stk_pw_mask
  ) && $stable(
      gx_stk_pw_states
  ) && $stable(
      gx_stk_pw_last
  ));

  // Idle
  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) gx_stk_idle |-> !gx_stk_pw_valid);

endmodule

bind gx_stk gx_stk_chk #(
    .STATE_W(GX_STATE_W),
    .SPW(SPW),
    .DEPTH_W(GX_DEPTH_W),
    .DEPTH(GX_DEPTH),
    .ACTIVE(GX_ACTIVE),
    .USED_W(USED_W),
    .SL_AW(SL_AW),
    .SL_WORDS(SL_WORDS),
    .GEN_W(GEN_W)
) u_gx_stk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gx_nfa_op_valid(gx_nfa_op_valid),
    .gx_stk_op_ready(gx_stk_op_ready),
    .gx_nfa_op_begin(gx_nfa_op_begin),
    .gx_nfa_op_mask(gx_nfa_op_mask),
    .gx_nfa_op_marks(gx_nfa_op_marks),
    .gx_nfa_op_states(gx_nfa_op_states),
    .gx_stk_cm_valid(gx_stk_cm_valid),
    .gx_stk_pw_valid(gx_stk_pw_valid),
    .gx_nfa_pw_ready(gx_nfa_pw_ready),
    .gx_stk_pw_last(gx_stk_pw_last),
    .gx_stk_pw_mask(gx_stk_pw_mask),
    .gx_stk_pw_states(gx_stk_pw_states),
    .gx_stk_ready(gx_stk_ready),
    .gx_stk_idle(gx_stk_idle),
    .gx_stk_depth(gx_stk_depth),
    .gx_stk_v_s3(gx_stk_v_s3),
    .gx_stk_pop_s3(gx_stk_pop_s3),
    .gx_stk_commit_s3(gx_stk_commit_s3),
    .gx_stk_open_q(gx_stk_open_q),
    .gx_stk_used_q(gx_stk_used_q),
    .gx_stk_wptr_q(gx_stk_wptr_q),
    .gx_stk_rp_q(gx_stk_rp_q),
    .gx_stk_sl_re(gx_stk_sl_re),
    .gx_stk_rd_committed_q(gx_stk_rd_committed_q),
    .gx_stk_oq_count_q(gx_stk_oq_count_q),
    .gx_stk_gen_hold(gx_stk_gen_hold),
    .gx_stk_lk_s2(gx_stk_lk_s2),
    .gx_stk_sw_s2_bank({2{gx_stk_sw_s2}}),
    .gx_stk_rd_state_q(gx_stk_rd_state_q),
    .gx_stk_rd_live_q(gx_stk_rd_live_q),
    .gx_stk_rd_depth_q(gx_stk_rd_depth_q),
    .gx_stk_top_q(gx_stk_top_q)
);
