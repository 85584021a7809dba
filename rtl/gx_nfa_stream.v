// NFA stream queue
module gx_nfa_stream (
    clk,
    rst_n,
    gx_nfa_op_valid,
    gx_stk_op_ready,
    gx_nfa_op_begin,
    gx_nfa_op_commit,
    gx_nfa_op_pop,
    gx_nfa_op_reset,
    gx_nfa_op_mask,
    gx_nfa_op_marks,
    gx_nfa_op_states,
    gx_nfa_dv_valid,
    gx_nfa_dv_dup,
    gx_nfa_dv_tag,
    gx_nfa_is_active_q,
    gx_nfa_is_stream_q,
    gx_nfa_is_pseq_q,
    gx_nfa_cap_seq,
    gx_nfa_sc_seg,
    gx_nfa_sc_intact,
    gx_nfa_sc_in,
    gx_nfa_sc_room,
    gx_nfa_sc_intact_in,
    gx_nfa_sc_seg_in,
    gx_nfa_sc_pop,
    gx_nfa_sc_head_ok,
    gx_nfa_sc_head_last,
    gx_nfa_sc_head_tag,
    gx_nfa_sc_head_marks,
    gx_nfa_sc_head_states,
    gx_nfa_sc_head_pend,
    gx_nfa_sc_head_hit,
    gx_nfa_sc_head_mask,
    gx_nfa_kept_of_parent,
    gx_nfa_vq_count_q
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPW = GX_SPW;
  localparam SEQ_W = 2;
  localparam TAG_W = 3;
  localparam SC_IW = (SPW >= 8) ? 4 : 5;
  localparam SC_DEPTH = 1 << SC_IW;
  localparam SC_W = SEQ_W + 3 + TAG_W + 2 * SPW + SPW * GX_STATE_W;
  localparam VQ_DEPTH = 4;
  localparam VQ_IW = 2;
  localparam VQ_W = 1 + SEQ_W + SPW;
  localparam SKIP_W = GX_ACT_W + 2;
  localparam PC_W = (SPW >= 8) ? 4 : (SPW >= 4) ? 3 : 2;

  input wire clk;
  input wire rst_n;
  input wire gx_nfa_op_valid;
  input wire gx_stk_op_ready;
  input wire gx_nfa_op_begin;
  input wire gx_nfa_op_commit;
  input wire gx_nfa_op_pop;
  input wire gx_nfa_op_reset;
  input wire [SPW-1:0] gx_nfa_op_mask;
  input wire [SPW-1:0] gx_nfa_op_marks;
  input wire [SPW*GX_STATE_W-1:0] gx_nfa_op_states;
  input wire gx_nfa_dv_valid;
  input wire [SPW-1:0] gx_nfa_dv_dup;
  output reg [TAG_W-1:0] gx_nfa_dv_tag;
  input wire gx_nfa_is_active_q;
  input wire gx_nfa_is_stream_q;
  input wire [SEQ_W-1:0] gx_nfa_is_pseq_q;
  output wire [SEQ_W-1:0] gx_nfa_cap_seq;
  output wire [SEQ_W-1:0] gx_nfa_sc_seg;
  output wire gx_nfa_sc_intact;
  output wire gx_nfa_sc_in;
  output wire gx_nfa_sc_room;
  output wire gx_nfa_sc_intact_in;
  output wire [SEQ_W-1:0] gx_nfa_sc_seg_in;
  input wire gx_nfa_sc_pop;
  output wire gx_nfa_sc_head_ok;
  output wire gx_nfa_sc_head_last;
  output wire [TAG_W-1:0] gx_nfa_sc_head_tag;
  output wire [SPW-1:0] gx_nfa_sc_head_marks;
  output wire [SPW*GX_STATE_W-1:0] gx_nfa_sc_head_states;
  output wire gx_nfa_sc_head_pend;
  output wire gx_nfa_sc_head_hit;
  output wire [SPW-1:0] gx_nfa_sc_head_mask;
  output wire [SKIP_W-1:0] gx_nfa_kept_of_parent;
  output reg [VQ_IW:0] gx_nfa_vq_count_q;

  // Operations towards the stack, seen as they are accepted
  wire gx_nfa_op_take = gx_nfa_op_valid && gx_stk_op_ready;
  wire gx_nfa_op_adds = gx_nfa_op_take && gx_nfa_op_mask != {SPW{1'b0}};
  reg [TAG_W-1:0] gx_nfa_op_tag_q;
  reg [SEQ_W-1:0] gx_nfa_cap_seq_q;

  // Stream queue: the operations of the newest segment, captured from its begin up to its
  // commit, for a first child that issues them as they leave. A begin empties the queue
  // unless the issue stage still streams the segment that the queue holds.
  reg [SC_W-1:0] gx_nfa_sc_q[0:SC_DEPTH-1];
  reg [SC_DEPTH-1:0] gx_nfa_sc_pend_q;
  reg [SPW-1:0] gx_nfa_sc_mask_q[0:SC_DEPTH-1];
  reg [SC_IW:0] gx_nfa_sc_count_q;
  reg [SC_IW-1:0] gx_nfa_sc_rd_q, gx_nfa_sc_wr_q;
  reg [SEQ_W-1:0] gx_nfa_sc_seg_q;
  reg gx_nfa_sc_open_q;
  reg gx_nfa_sc_intact_q;
  reg [SEQ_W-1:0] gx_nfa_sc_prev_seg_q;
  reg [SKIP_W-1:0] gx_nfa_sc_kept_q;
  reg [SKIP_W-1:0] gx_nfa_sc_prev_kept_q;
  wire gx_nfa_sc_needed = gx_nfa_is_active_q && gx_nfa_is_stream_q &&
      gx_nfa_is_pseq_q == gx_nfa_sc_seg_q;
  wire gx_nfa_sc_flush = gx_nfa_op_take && gx_nfa_op_begin && !gx_nfa_sc_needed;
  assign gx_nfa_sc_in = gx_nfa_op_take && (gx_nfa_op_begin || gx_nfa_sc_open_q) &&
      !gx_nfa_op_pop && !gx_nfa_op_reset &&
      (gx_nfa_op_mask != {SPW{1'b0}} || gx_nfa_op_commit);
  wire [SC_IW:0] gx_nfa_sc_held = gx_nfa_sc_flush ? {(SC_IW + 1) {1'b0}} : gx_nfa_sc_count_q;
  assign gx_nfa_sc_room = gx_nfa_sc_held != SC_DEPTH;
  assign gx_nfa_sc_intact_in = gx_nfa_op_begin ? 1'b1 : gx_nfa_sc_intact_q;
  wire gx_nfa_sc_write = gx_nfa_sc_in && gx_nfa_sc_room && gx_nfa_sc_intact_in;
  assign gx_nfa_sc_seg_in = gx_nfa_op_begin ? gx_nfa_cap_seq_q + 1'b1 : gx_nfa_sc_seg_q;

  // Head of the stream queue, with a verdict that arrives in this cycle applied
  wire [SC_W-1:0] gx_nfa_sc_head = gx_nfa_sc_q[gx_nfa_sc_rd_q];
  wire [SEQ_W-1:0] gx_nfa_sc_head_seq = gx_nfa_sc_head[0+:SEQ_W];
  assign gx_nfa_sc_head_last = gx_nfa_sc_head[SEQ_W];
  assign gx_nfa_sc_head_tag = gx_nfa_sc_head[SEQ_W+3+:TAG_W];
  assign gx_nfa_sc_head_marks = gx_nfa_sc_head[SEQ_W+3+TAG_W+SPW+:SPW];
  assign gx_nfa_sc_head_states = gx_nfa_sc_head[SEQ_W+3+TAG_W+2*SPW+:SPW*GX_STATE_W];
  assign gx_nfa_sc_head_pend = gx_nfa_sc_pend_q[gx_nfa_sc_rd_q];
  assign gx_nfa_sc_head_hit = gx_nfa_sc_head_pend && gx_nfa_dv_valid &&
      gx_nfa_dv_tag == gx_nfa_sc_head_tag;
  assign gx_nfa_sc_head_mask = gx_nfa_sc_mask_q[gx_nfa_sc_rd_q] &
      ~(gx_nfa_sc_head_hit ? gx_nfa_dv_dup : {SPW{1'b0}});
  assign gx_nfa_sc_head_ok = gx_nfa_sc_count_q != {(SC_IW + 1) {1'b0}} &&
      gx_nfa_sc_head_seq == gx_nfa_is_pseq_q;

  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_op_tag_q <= {TAG_W{1'b0}};
      gx_nfa_dv_tag <= {TAG_W{1'b0}};
      gx_nfa_cap_seq_q <= {SEQ_W{1'b0}};
      gx_nfa_sc_count_q <= {(SC_IW + 1) {1'b0}};
      gx_nfa_sc_rd_q <= {SC_IW{1'b0}};
      gx_nfa_sc_wr_q <= {SC_IW{1'b0}};
      gx_nfa_sc_seg_q <= {SEQ_W{1'b0}};
      gx_nfa_sc_open_q <= 1'b0;
      gx_nfa_sc_intact_q <= 1'b0;
      gx_nfa_sc_prev_seg_q <= {SEQ_W{1'b0}};
      gx_nfa_sc_pend_q <= {SC_DEPTH{1'b0}};
      for (e = 0; e < SC_DEPTH; e = e + 1) begin
        gx_nfa_sc_q[e] <= {SC_W{1'b0}};
        gx_nfa_sc_mask_q[e] <= {SPW{1'b0}};
      end
    end else begin
      if (gx_nfa_op_adds) gx_nfa_op_tag_q <= gx_nfa_op_tag_q + 1'b1;
      if (gx_nfa_dv_valid) gx_nfa_dv_tag <= gx_nfa_dv_tag + 1'b1;

      // Apply each verdict to the words still queued
      for (e = 0; e < SC_DEPTH; e = e + 1) begin
        if (gx_nfa_sc_pend_q[e] && gx_nfa_dv_valid &&
            gx_nfa_dv_tag == gx_nfa_sc_q[e][SEQ_W+3+:TAG_W]) begin
          gx_nfa_sc_pend_q[e] <= 1'b0;
          gx_nfa_sc_mask_q[e] <= gx_nfa_sc_mask_q[e] & ~gx_nfa_dv_dup;
        end
      end

      // Follow the segments as their operations leave
      if (gx_nfa_op_take && gx_nfa_op_begin) begin
        gx_nfa_cap_seq_q <= gx_nfa_cap_seq_q + 1'b1;
        gx_nfa_sc_seg_q <= gx_nfa_sc_seg_in;
        gx_nfa_sc_prev_seg_q <= gx_nfa_sc_seg_q;
        gx_nfa_sc_intact_q <= 1'b1;
      end
      if (gx_nfa_op_take) begin
        if (gx_nfa_op_commit || gx_nfa_op_reset) gx_nfa_sc_open_q <= 1'b0;
        else if (gx_nfa_op_begin) gx_nfa_sc_open_q <= 1'b1;
      end
      if (gx_nfa_sc_in && !(gx_nfa_sc_room && gx_nfa_sc_intact_in)) gx_nfa_sc_intact_q <= 1'b0;

      // Queue the captured word and take the issued one
      gx_nfa_sc_count_q <= gx_nfa_sc_held + gx_nfa_sc_write - (gx_nfa_sc_pop && !gx_nfa_sc_flush);
      if (gx_nfa_sc_flush) begin
        gx_nfa_sc_rd_q <= gx_nfa_sc_wr_q;
        gx_nfa_sc_wr_q <= gx_nfa_sc_wr_q + {{(SC_IW - 1) {1'b0}}, gx_nfa_sc_write};
      end else begin
        if (gx_nfa_sc_pop) gx_nfa_sc_rd_q <= gx_nfa_sc_rd_q + 1'b1;
        if (gx_nfa_sc_write) gx_nfa_sc_wr_q <= gx_nfa_sc_wr_q + 1'b1;
      end
      if (gx_nfa_sc_write) begin
        gx_nfa_sc_q[gx_nfa_sc_wr_q] <= {
          gx_nfa_op_states,
          gx_nfa_op_marks,
          gx_nfa_op_mask,
          gx_nfa_op_tag_q,
          2'b00,
          gx_nfa_op_commit,
          gx_nfa_sc_seg_in
        };
        gx_nfa_sc_mask_q[gx_nfa_sc_wr_q] <= gx_nfa_op_mask;
        gx_nfa_sc_pend_q[gx_nfa_sc_wr_q] <= (gx_nfa_op_mask & gx_nfa_op_marks) != {SPW{1'b0}};
      end
    end
  end

  assign gx_nfa_cap_seq = gx_nfa_cap_seq_q;
  assign gx_nfa_sc_seg = gx_nfa_sc_seg_q;
  assign gx_nfa_sc_intact = gx_nfa_sc_intact_q;

  // Verdicts still to come for the operations with appends, to count the states that each
  // captured segment kept
  reg [VQ_W-1:0] gx_nfa_vq_q[0:VQ_DEPTH-1];
  reg [VQ_IW-1:0] gx_nfa_vq_rd_q, gx_nfa_vq_wr_q;
  wire [VQ_W-1:0] gx_nfa_vq_head = gx_nfa_vq_q[gx_nfa_vq_rd_q];
  wire gx_nfa_vq_captured = gx_nfa_vq_head[0];
  wire [SEQ_W-1:0] gx_nfa_vq_seq = gx_nfa_vq_head[1+:SEQ_W];
  wire [SPW-1:0] gx_nfa_vq_kept = gx_nfa_vq_head[1+SEQ_W+:SPW] & ~gx_nfa_dv_dup;
  reg [PC_W-1:0] gx_nfa_vq_kept_n;
  always @* begin
    gx_nfa_vq_kept_n = {PC_W{1'b0}};
    for (e = 0; e < SPW; e = e + 1) gx_nfa_vq_kept_n = gx_nfa_vq_kept_n + gx_nfa_vq_kept[e];
  end
  wire gx_nfa_vq_add = gx_nfa_dv_valid && gx_nfa_vq_captured;
  wire [SKIP_W-1:0] gx_nfa_vq_add_n = {{(SKIP_W - PC_W) {1'b0}}, gx_nfa_vq_kept_n};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_vq_count_q <= {(VQ_IW + 1) {1'b0}};
      gx_nfa_vq_rd_q <= {VQ_IW{1'b0}};
      gx_nfa_vq_wr_q <= {VQ_IW{1'b0}};
      gx_nfa_sc_kept_q <= {SKIP_W{1'b0}};
      gx_nfa_sc_prev_kept_q <= {SKIP_W{1'b0}};
      for (e = 0; e < VQ_DEPTH; e = e + 1) gx_nfa_vq_q[e] <= {VQ_W{1'b0}};
    end else begin
      gx_nfa_vq_count_q <= gx_nfa_vq_count_q + gx_nfa_op_adds - gx_nfa_dv_valid;
      if (gx_nfa_op_adds) begin
        gx_nfa_vq_q[gx_nfa_vq_wr_q] <= {gx_nfa_op_mask, gx_nfa_sc_seg_in, gx_nfa_sc_write};
        gx_nfa_vq_wr_q <= gx_nfa_vq_wr_q + 1'b1;
      end
      if (gx_nfa_dv_valid) gx_nfa_vq_rd_q <= gx_nfa_vq_rd_q + 1'b1;
      if (gx_nfa_op_take && gx_nfa_op_begin) begin
        gx_nfa_sc_prev_kept_q <= gx_nfa_sc_kept_q +
            ((gx_nfa_vq_add && gx_nfa_vq_seq == gx_nfa_sc_seg_q) ? gx_nfa_vq_add_n : {SKIP_W{1'b0}});
        gx_nfa_sc_kept_q <= {SKIP_W{1'b0}};
      end else if (gx_nfa_vq_add) begin
        if (gx_nfa_vq_seq == gx_nfa_sc_seg_q)
          gx_nfa_sc_kept_q <= gx_nfa_sc_kept_q + gx_nfa_vq_add_n;
        else if (gx_nfa_vq_seq == gx_nfa_sc_prev_seg_q)
          gx_nfa_sc_prev_kept_q <= gx_nfa_sc_prev_kept_q + gx_nfa_vq_add_n;
      end
    end
  end

  // Count of the states that the streamed parent's segment kept
  assign gx_nfa_kept_of_parent = (gx_nfa_is_pseq_q == gx_nfa_sc_seg_q) ?
      gx_nfa_sc_kept_q : gx_nfa_sc_prev_kept_q;

endmodule
