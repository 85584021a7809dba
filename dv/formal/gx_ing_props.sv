// Ingress order proof
module gx_ing_props #(
    parameter int W = 1
) (
    input logic           clk,
    input logic           rst_n,
    input logic [   31:0] s_axis_tdata,
    input logic [    3:0] s_axis_tkeep,
    input logic           s_axis_tlast,
    input logic           s_axis_tvalid,
    input logic           s_axis_tready,
    input logic           gx_csr_accepting,
    input logic [   24:0] gx_csr_doc_limit,
    input logic           gx_lex_grp_ready,
    input logic           gx_ing_grp_valid,
    input logic [8*W-1:0] gx_ing_grp_data,
    input logic [    2:0] gx_ing_grp_count,
    input logic [   24:0] gx_ing_grp_off,
    input logic           gx_ing_grp_end,
    input logic           gx_ing_grp_mark,
    input logic           gx_ing_idle,
    input logic           gx_ing_beat_valid_s1,
    input logic [    4:0] gx_ing_wr_ptr_q,
    input logic [    4:0] gx_ing_rd_ptr_q,
    input logic [    2:0] gx_ing_ends_cnt_q,
    input logic           gx_ing_drop_q,
    input logic           gx_ing_open_q
);

  localparam logic [24:0] DOC_MAX = 25'd16777216;
  localparam int POS_W = 5;
  localparam int DOC_W = 2;

  // Choose one byte position of one document as the witness. The flops have no initial value
  // and hold it, so the solver may pick any value at the start of the trace.
  logic [POS_W-1:0] witness_pos;
  logic [DOC_W-1:0] witness_doc;
  always @(posedge clk) begin
    witness_pos <= witness_pos;
    witness_doc <= witness_doc;
  end

  // Reset once at the start of the trace
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  restart_once :
  assume property (@(posedge clk) started == rst_n);

  // Hold a stalled beat, as the stream protocol requires
  logic        beat_stalled = 1'b0;
  logic [31:0] held_data;
  logic [ 3:0] held_keep;
  logic        held_last;
  always @(posedge clk) begin
    beat_stalled <= s_axis_tvalid && !s_axis_tready && rst_n;
    held_data <= s_axis_tdata;
    held_keep <= s_axis_tkeep;
    held_last <= s_axis_tlast;
  end

  beat_held :
  assume property (@(posedge clk)
      !beat_stalled || (s_axis_tvalid && s_axis_tdata == held_data &&
                        s_axis_tkeep == held_keep && s_axis_tlast == held_last));

  // Draw kept bytes from three values: two letters to tell bytes apart and a stray
  // continuation byte that raises a UTF-8 mark. This narrows the data that the solver follows.
  logic bytes_drawn;
  always @(*) begin
    bytes_drawn = 1'b1;
    for (int lane = 0; lane < 4; lane++) begin
      if (s_axis_tkeep[lane] && !(s_axis_tdata[8*lane+:8] inside {8'h41, 8'h42, 8'h80}))
        bytes_drawn = 1'b0;
    end
  end

  byte_values :
  assume property (@(posedge clk) !s_axis_tvalid || bytes_drawn);

  // Keep DOC_LIMIT stable and within its range
  logic [24:0] held_limit;
  always @(posedge clk) held_limit <= gx_csr_doc_limit;

  limit_range :
  assume property (@(posedge clk) gx_csr_doc_limit != 25'd0 && gx_csr_doc_limit <= DOC_MAX);

  limit_stable :
  assume property (@(posedge clk) !started || gx_csr_doc_limit == held_limit);

  // Count the kept bytes and documents taken at the input
  logic             beat_take;
  logic             group_take;
  logic [     24:0] in_pos = '0;
  logic [DOC_W-1:0] in_doc = '0;
  logic             in_lapped = 1'b0;
  logic [     24:0] witness_len = '0;
  logic             witness_len_known = 1'b0;
  logic [      7:0] witness_byte = '0;
  logic             witness_in = 1'b0;
  logic [     24:0] lane_pos;
  logic [      2:0] keep_count;

  assign beat_take  = s_axis_tvalid && s_axis_tready && rst_n;
  assign group_take = gx_ing_grp_valid && gx_lex_grp_ready && rst_n;

  always @(*) begin
    keep_count = 3'd0;
    for (int lane = 0; lane < 4; lane++) keep_count = keep_count + 3'(s_axis_tkeep[lane]);
  end

  always @(posedge clk) begin
    if (beat_take) begin
      lane_pos = in_pos;
      for (int lane = 0; lane < 4; lane++) begin
        if (s_axis_tkeep[lane]) begin
          if (in_doc == witness_doc && !in_lapped && lane_pos == 25'(witness_pos)) begin
            witness_byte <= s_axis_tdata[8*lane+:8];
            witness_in   <= 1'b1;
          end
          lane_pos = lane_pos + 25'd1;
        end
      end
      if (s_axis_tlast) begin
        in_pos <= '0;
        in_doc <= in_doc + 1'b1;
        if (in_doc == {DOC_W{1'b1}}) in_lapped <= 1'b1;
        if (in_doc == witness_doc && !in_lapped) begin
          witness_len <= in_pos + 25'(keep_count);
          witness_len_known <= 1'b1;
        end
      end else begin
        in_pos <= in_pos + 25'(keep_count);
      end
    end
  end

  // Follow the groups taken at the output
  logic [     24:0] out_pos = '0;
  logic [DOC_W-1:0] out_doc = '0;
  logic             witness_out = 1'b0;
  logic             out_lapped = 1'b0;
  logic             marked = 1'b0;
  logic [     24:0] mark_pos = '0;
  logic             witness_group;
  logic [     24:0] witness_lane;
  logic [      7:0] witness_data;

  assign witness_group = group_take && out_doc == witness_doc && !out_lapped &&
                         gx_ing_grp_count != 3'd0 &&
                         gx_ing_grp_off <= 25'(witness_pos) &&
                         25'(witness_pos) < gx_ing_grp_off + 25'(gx_ing_grp_count);

  // Select the witness byte within the group
  always @(*) begin
    witness_lane = 25'(witness_pos) - gx_ing_grp_off;
    witness_data = gx_ing_grp_data[7:0];
    for (int lane = 1; lane < W; lane++) begin
      if (witness_lane == 25'(lane)) witness_data = gx_ing_grp_data[8*lane+:8];
    end
  end

  always @(posedge clk) begin
    if (group_take) begin
      if (witness_group) witness_out <= 1'b1;
      if (gx_ing_grp_mark && out_doc == witness_doc && !out_lapped) begin
        marked   <= 1'b1;
        mark_pos <= gx_ing_grp_off + 25'(gx_ing_grp_count) - 25'd1;
      end
      if (gx_ing_grp_end) begin
        out_pos <= '0;
        out_doc <= out_doc + 1'b1;
        if (out_doc == {DOC_W{1'b1}}) out_lapped <= 1'b1;
      end else begin
        out_pos <= out_pos + 25'(gx_ing_grp_count);
      end
    end
  end

  // Check that offsets run on without a gap and only the empty end group follows a mark
  logic after_mark = 1'b0;
  always @(posedge clk) if (group_take) after_mark <= gx_ing_grp_mark;

  order_offsets :
  assert property (@(posedge clk) !group_take || after_mark || gx_ing_grp_off == out_pos);

  order_end_after_mark :
  assert property (@(posedge clk)
      !(group_take && after_mark) || (gx_ing_grp_end && gx_ing_grp_count == 3'd0));

  // Check that the witness byte comes out once, after it went in, with its value
  order_witness_after_input :
  assert property (@(posedge clk) !witness_group || witness_in);

  order_witness_value :
  assert property (@(posedge clk) !witness_group || witness_data == witness_byte);

  order_witness_once :
  assert property (@(posedge clk) !witness_group || !witness_out);

  // Check that the end group follows the document's tlast and gives its length
  end_after_tlast :
  assert property (@(posedge clk)
      !(group_take && gx_ing_grp_end && out_doc == witness_doc && !out_lapped) ||
      witness_len_known);

  end_length :
  assert property (@(posedge clk)
      !(group_take && gx_ing_grp_end && out_doc == witness_doc && !out_lapped) ||
      gx_ing_grp_off + 25'(gx_ing_grp_count) == witness_len);

  end_witness_not_lost :
  assert property (@(posedge clk)
      !(group_take && gx_ing_grp_end && out_doc == witness_doc && !out_lapped) ||
      witness_out || witness_group || 25'(witness_pos) >= witness_len ||
      (marked && 25'(witness_pos) > mark_pos));

  // Check that bytes after a mark never come out
  end_witness_dropped :
  assert property (@(posedge clk) !(witness_group && marked) || 25'(witness_pos) <= mark_pos);

  // Check that the idle flag is exact: high only with no beat, byte, end, mark or group held
  // and no document partly accepted, and low whenever one is
  logic holds_nothing;
  assign holds_nothing = !gx_ing_beat_valid_s1 && gx_ing_wr_ptr_q == gx_ing_rd_ptr_q &&
                         gx_ing_ends_cnt_q == 3'd0 && !gx_ing_drop_q && !gx_ing_grp_valid &&
                         !gx_ing_open_q;

  idle_exact :
  assert property (@(posedge clk) !rst_n || gx_ing_idle == holds_nothing);

  idle_document_open :
  assert property (@(posedge clk) !rst_n || !gx_ing_open_q || !gx_ing_idle);

  // Reach a witness byte of a later beat, one of a later document, and an end group after a mark
  witness_second_beat :
  cover property (@(posedge clk) witness_group && witness_pos >= POS_W'(4));

  witness_second_document :
  cover property (@(posedge clk) witness_group && witness_doc != '0);

  end_after_mark :
  cover property (@(posedge clk) group_take && gx_ing_grp_end && marked);

  // Reach a second document taken while the first one's end is still queued
  next_document_queued :
  cover property (@(posedge clk) rst_n && gx_ing_ends_cnt_q != 3'd0 && gx_ing_open_q);

  // Reach the idle flag again after a document
  idle_after_document :
  cover property (@(posedge clk) rst_n && gx_ing_idle && in_doc != '0);

endmodule

bind gx_ing gx_ing_props #(
    .W(GX_W)
) u_gx_ing_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tkeep    (s_axis_tkeep),
    .s_axis_tlast    (s_axis_tlast),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .gx_csr_accepting(gx_csr_accepting),
    .gx_csr_doc_limit(gx_csr_doc_limit),
    .gx_lex_grp_ready(gx_lex_grp_ready),
    .gx_ing_grp_valid(gx_ing_grp_valid),
    .gx_ing_grp_data (gx_ing_grp_data),
    .gx_ing_grp_count(gx_ing_grp_count),
    .gx_ing_grp_off  (gx_ing_grp_off),
    .gx_ing_grp_end      (gx_ing_grp_end),
    .gx_ing_grp_mark     (gx_ing_grp_mark),
    .gx_ing_idle         (gx_ing_idle),
    .gx_ing_beat_valid_s1(gx_ing_beat_valid_s1),
    .gx_ing_wr_ptr_q     (gx_ing_wr_ptr_q),
    .gx_ing_rd_ptr_q     (gx_ing_rd_ptr_q),
    .gx_ing_ends_cnt_q   (gx_ing_ends_cnt_q),
    .gx_ing_drop_q       (gx_ing_drop_q),
    .gx_ing_open_q       (gx_ing_open_q)
);
