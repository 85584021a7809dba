// Ingress checker
module gx_ing_chk #(
    parameter int W = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic           s_axis_tvalid,
    input logic           s_axis_tready,
    input logic           gx_csr_accepting,
    input logic           gx_lex_grp_ready,
    input logic           gx_ing_grp_valid,
    input logic [8*W-1:0] gx_ing_grp_data,
    input logic [    2:0] gx_ing_grp_count,
    input logic [   24:0] gx_ing_grp_off,
    input logic           gx_ing_grp_end,
    input logic           gx_ing_grp_mark,
    input logic [    1:0] gx_ing_grp_mark_idx,
    input logic [    1:0] gx_ing_grp_mark_status,
    input logic [    3:0] gx_ing_grp_mark_code,
    input logic [    4:0] gx_ing_wr_ptr_q,
    input logic [    4:0] gx_ing_rd_ptr_q,
    input logic [    4:0] gx_ing_count_q,
    input logic [    4:0] gx_ing_avail_q,
    input logic [    4:0] gx_ing_head_pos,
    input logic [    2:0] gx_ing_ends_cnt_q,
    input logic           gx_ing_pop,
    input logic           gx_ing_beat_valid_s1,
    input logic [    2:0] gx_ing_beat_count_s1,
    input logic [    2:0] gx_ing_take,
    input logic           gx_ing_drop_q,
    input logic           gx_ing_open_q,
    input logic           gx_ing_idle
);

  localparam int QUEUE_BYTES = 16;
  localparam int ENDS = 4;

  wire [4:0] gx_ing_cnt_q = gx_ing_wr_ptr_q - gx_ing_rd_ptr_q;

  // A beat is queued unless it belongs to a document being dropped whose end is not known
  wire gx_ing_push = gx_ing_beat_valid_s1 && !(gx_ing_drop_q && gx_ing_ends_cnt_q == 3'd0);

  // Skip the power-up edge, which samples state that no reset edge has cleared yet
  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Reset and admission. The reset check is disabled outside reset.
  tready_low_in_reset :
  assert property (@(posedge clk) disable iff (rst_n) started |-> !s_axis_tready);

  first_beat_accepting :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axis_tvalid && s_axis_tready && !gx_ing_open_q |-> gx_csr_accepting);

  // Group handshake
  grp_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_ing_grp_valid && !gx_lex_grp_ready |=> gx_ing_grp_valid);

  grp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_ing_grp_valid && !gx_lex_grp_ready |=>
                   $stable(
      gx_ing_grp_count
  ) && $stable(
      gx_ing_grp_off
  ) && $stable(
      gx_ing_grp_end
  ) && $stable(
      gx_ing_grp_mark
  ) && $stable(
      gx_ing_grp_mark_idx
  ) && $stable(
      gx_ing_grp_mark_status
  ) && $stable(
      gx_ing_grp_mark_code
  ));

  grp_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_ing_grp_valid && !gx_lex_grp_ready |=> $stable(
      gx_ing_grp_data
  ));

  // Group format
  grp_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_ing_grp_valid |-> 32'(gx_ing_grp_count) <= W);

  grp_empty_only_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_ing_grp_valid && gx_ing_grp_count == 0 |-> gx_ing_grp_end);

  grp_mark_last_byte :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_ing_grp_valid && gx_ing_grp_mark |->
                   gx_ing_grp_count == gx_ing_grp_mark_idx + 1 && !gx_ing_grp_end);

  // Byte queue
  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_ing_push |-> 6'(gx_ing_cnt_q) + 6'(gx_ing_beat_count_s1) <=
                   6'(QUEUE_BYTES) + 6'(gx_ing_take));

  queue_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) gx_ing_cnt_q <= QUEUE_BYTES);

  // The registered counts follow the pointers and the head end
  queue_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) gx_ing_count_q == gx_ing_cnt_q);

  queue_head_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !gx_ing_drop_q |-> gx_ing_avail_q == (gx_ing_ends_cnt_q != 0 ?
                   gx_ing_head_pos - gx_ing_rd_ptr_q : gx_ing_cnt_q));

  queue_take_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(gx_ing_take) <= gx_ing_cnt_q);

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_ing_pop && !gx_ing_drop_q |-> 5'(gx_ing_take) <= gx_ing_cnt_q);

  // Document ends
  ends_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(gx_ing_ends_cnt_q) <= ENDS);

  ends_full_closes_input :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(gx_ing_ends_cnt_q) == ENDS |-> !s_axis_tready);

  // The idle flag is exact: high only when nothing is held, and low whenever anything is
  idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_ing_idle == (!gx_ing_beat_valid_s1 && gx_ing_cnt_q == 0 &&
                                   gx_ing_ends_cnt_q == 0 && !gx_ing_drop_q &&
                                   !gx_ing_grp_valid && !gx_ing_open_q));

endmodule

bind gx_ing gx_ing_chk #(
    .W(GX_W)
) u_gx_ing_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_axis_tvalid         (s_axis_tvalid),
    .s_axis_tready         (s_axis_tready),
    .gx_csr_accepting      (gx_csr_accepting),
    .gx_lex_grp_ready      (gx_lex_grp_ready),
    .gx_ing_grp_valid      (gx_ing_grp_valid),
    .gx_ing_grp_data       (gx_ing_grp_data),
    .gx_ing_grp_count      (gx_ing_grp_count),
    .gx_ing_grp_off        (gx_ing_grp_off),
    .gx_ing_grp_end        (gx_ing_grp_end),
    .gx_ing_grp_mark       (gx_ing_grp_mark),
    .gx_ing_grp_mark_idx   (gx_ing_grp_mark_idx),
    .gx_ing_grp_mark_status(gx_ing_grp_mark_status),
    .gx_ing_grp_mark_code  (gx_ing_grp_mark_code),
    .gx_ing_wr_ptr_q       (gx_ing_wr_ptr_q),
    .gx_ing_rd_ptr_q       (gx_ing_rd_ptr_q),
    .gx_ing_count_q        (gx_ing_cnt_q),
    .gx_ing_avail_q        (gx_ing_avail_q),
    .gx_ing_head_pos       (gx_ing_head_pos),
    .gx_ing_ends_cnt_q     (gx_ing_ends_cnt_q),
    .gx_ing_pop            (gx_ing_pop),
    .gx_ing_beat_valid_s1  (gx_ing_beat_valid_s1),
    .gx_ing_beat_count_s1  (gx_ing_beat_count_s1),
    .gx_ing_take           (gx_ing_take),
    .gx_ing_drop_q         (gx_ing_drop_q),
    .gx_ing_open_q         (gx_ing_open_q),
    .gx_ing_idle           (gx_ing_idle)
);
