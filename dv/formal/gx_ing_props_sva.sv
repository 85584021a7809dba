// Ingress order properties
module gx_ing_props_sva #(
    parameter int W = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic [   31:0] s_axis_tdata,
    input logic [    3:0] s_axis_tkeep,
    input logic           s_axis_tlast,
    input logic           s_axis_tvalid,
    input logic           s_axis_tready,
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

  wire         beat_take = s_axis_tvalid && s_axis_tready;
  wire         group_take = gx_ing_grp_valid && gx_lex_grp_ready;

  // Follow the offsets and marks at the output
  logic [24:0] out_pos;
  logic        after_mark;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pos    <= '0;
      after_mark <= 1'b0;
    end else if (group_take) begin
      out_pos    <= gx_ing_grp_end ? 25'd0 : out_pos + 25'(gx_ing_grp_count);
      after_mark <= gx_ing_grp_mark;
    end
  end

  // Keep every kept byte and every document length taken at the input. Compare each group
  // with them, and flag a difference for the assertions in the next cycle.
  logic [ 7:0] in_bytes     [$];
  logic [24:0] in_lengths   [$];
  logic [24:0] in_pos;
  logic [24:0] out_taken;
  logic        byte_wrong;
  logic        byte_early;
  logic        length_wrong;
  logic        byte_lost;
  logic        end_early;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_bytes.delete();
      in_lengths.delete();
      in_pos       <= '0;
      out_taken    <= '0;
      byte_wrong   <= 1'b0;
      byte_early   <= 1'b0;
      length_wrong <= 1'b0;
      byte_lost    <= 1'b0;
      end_early    <= 1'b0;
    end else begin
      byte_wrong   <= 1'b0;
      byte_early   <= 1'b0;
      length_wrong <= 1'b0;
      byte_lost    <= 1'b0;
      end_early    <= 1'b0;

      // Check the group against the bytes taken
      if (group_take) begin
        for (int lane = 0; lane < W; lane++) begin
          if (lane < int'(gx_ing_grp_count)) begin
            if (in_bytes.size() == 0) byte_early <= 1'b1;
            else if (in_bytes.pop_front() != gx_ing_grp_data[8*lane+:8]) byte_wrong <= 1'b1;
          end
        end
        if (gx_ing_grp_end) begin
          if (in_lengths.size() == 0) begin
            end_early <= 1'b1;
          end else begin
            if (gx_ing_grp_off + 25'(gx_ing_grp_count) != in_lengths[0]) length_wrong <= 1'b1;
            if (!after_mark && out_taken + 25'(gx_ing_grp_count) != in_lengths[0])
              byte_lost <= 1'b1;
            // Drop the bytes that a mark discarded
            for (
                int skip = 32'(out_taken) + int'(gx_ing_grp_count);
                skip < 32'(in_lengths[0]);
                skip++
            ) begin
              if (in_bytes.size() != 0) void'(in_bytes.pop_front());
            end
            void'(in_lengths.pop_front());
          end
          out_taken <= '0;
        end else begin
          out_taken <= out_taken + 25'(gx_ing_grp_count);
        end
      end

      // Take the kept bytes of the beat
      if (beat_take) begin
        automatic logic [24:0] kept = in_pos;
        for (int lane = 0; lane < 4; lane++) begin
          if (s_axis_tkeep[lane]) begin
            in_bytes.push_back(s_axis_tdata[8*lane+:8]);
            kept = kept + 25'd1;
          end
        end
        if (s_axis_tlast) begin
          in_lengths.push_back(kept);
          in_pos <= '0;
        end else begin
          in_pos <= kept;
        end
      end
    end
  end

  // Check that offsets run on without a gap and only the empty end group follows a mark
  order_offsets :
  assert property (@(posedge clk) disable iff (!rst_n)
                   group_take && !after_mark |-> gx_ing_grp_off == out_pos);

  order_end_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
                   group_take && after_mark |-> gx_ing_grp_end && gx_ing_grp_count == 3'd0);

  // Check that every kept byte comes out once, in order, after it went in
  order_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) !byte_wrong);

  order_byte_after_input :
  assert property (@(posedge clk) disable iff (!rst_n) !byte_early);

  end_bytes_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !byte_lost);

  // Check that the end group follows the document's tlast and gives its length
  end_after_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) !end_early);

  end_length :
  assert property (@(posedge clk) disable iff (!rst_n) !length_wrong);

  // Check that the idle flag is exact: high only with no beat, byte, end, mark or group held
  // and no document partly accepted, and low whenever one is
  wire holds_nothing = !gx_ing_beat_valid_s1 && gx_ing_wr_ptr_q == gx_ing_rd_ptr_q &&
                       gx_ing_ends_cnt_q == 3'd0 && !gx_ing_drop_q && !gx_ing_grp_valid &&
                       !gx_ing_open_q;

  idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n) gx_ing_idle == holds_nothing);

  idle_document_open :
  assert property (@(posedge clk) disable iff (!rst_n) gx_ing_open_q |-> !gx_ing_idle);

endmodule

bind gx_ing gx_ing_props_sva #(
    .W(GX_W)
) u_gx_ing_props_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tkeep    (s_axis_tkeep),
    .s_axis_tlast    (s_axis_tlast),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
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
