// Lexer delimiter scan and state loop
module gx_lex_scan #(
    parameter SIDE_W = 1
) (
    clk,
    rst_n,
    gx_lex_scan_front,
    gx_lex_scan_in_valid,
    gx_lex_scan_in_data,
    gx_lex_scan_in_count,
    gx_lex_scan_in_end,
    gx_lex_scan_in_side,
    gx_lex_scan_valid_s3,
    gx_lex_scan_data_s3,
    gx_lex_scan_side_s3,
    gx_lex_scan_state_s3,
    gx_lex_scan_final_s3,
    gx_lex_scan_starts_s3,
    gx_lex_scan_busy
);

  // The shared file holds the sizes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STATE_W = 6;
  localparam STATES = 64;
  localparam MAP_W = STATE_W * STATES;
  localparam [STATE_W-1:0] ST_TEXT = 6'd0;
  localparam [STATE_W-1:0] ST_STAG_NAME = 6'd29;

  input wire clk;
  input wire rst_n;
  input wire gx_lex_scan_front;
  input wire gx_lex_scan_in_valid;
  input wire [8*GX_W-1:0] gx_lex_scan_in_data;
  input wire [2:0] gx_lex_scan_in_count;
  input wire gx_lex_scan_in_end;
  input wire [SIDE_W-1:0] gx_lex_scan_in_side;
  output reg gx_lex_scan_valid_s3;
  output reg [8*GX_W-1:0] gx_lex_scan_data_s3;
  output reg [SIDE_W-1:0] gx_lex_scan_side_s3;
  output reg [STATE_W*GX_W-1:0] gx_lex_scan_state_s3;
  output reg [STATE_W-1:0] gx_lex_scan_final_s3;
  output reg [1:0] gx_lex_scan_starts_s3;
  output reg gx_lex_scan_busy;

  // Build one state map per byte, independent of the current state
  wire [ MAP_W-1:0] gx_lex_scan_step_map [0:GX_W-1];
  reg  [ MAP_W-1:0] gx_lex_scan_map_s1   [0:GX_W-1];
  reg  [8*GX_W-1:0] gx_lex_scan_data_s1;
  reg               gx_lex_scan_valid_s1;
  reg               gx_lex_scan_end_s1;
  reg  [SIDE_W-1:0] gx_lex_scan_side_s1;

  genvar byte_index;
  genvar state_index;
  generate
    for (byte_index = 0; byte_index < GX_W; byte_index = byte_index + 1) begin : g_byte
      for (state_index = 0; state_index < STATES; state_index = state_index + 1) begin : g_state
        wire [STATE_W-1:0] next_state;
        wire [28:0] gx_lex_scan_unused_step;
        gx_lex_step u_step (
            .gx_lex_step_state      (state_index[STATE_W-1:0]),
            .gx_lex_step_byte       (gx_lex_scan_in_data[8*byte_index+:8]),
            .gx_lex_step_next       (next_state),
            .gx_lex_step_event      (gx_lex_scan_unused_step[3:0]),
            .gx_lex_step_err        (gx_lex_scan_unused_step[4]),
            .gx_lex_step_code       (gx_lex_scan_unused_step[8:5]),
            .gx_lex_step_pay        (gx_lex_scan_unused_step[9]),
            .gx_lex_step_isval      (gx_lex_scan_unused_step[10]),
            .gx_lex_step_refin      (gx_lex_scan_unused_step[11]),
            .gx_lex_step_stag_first (gx_lex_scan_unused_step[12]),
            .gx_lex_step_attr_first (gx_lex_scan_unused_step[13]),
            .gx_lex_step_name_first (gx_lex_scan_unused_step[14]),
            .gx_lex_step_root_out   (gx_lex_scan_unused_step[15]),
            .gx_lex_step_xml_end    (gx_lex_scan_unused_step[16]),
            .gx_lex_step_depth_dn   (gx_lex_scan_unused_step[17]),
            .gx_lex_step_amp        (gx_lex_scan_unused_step[18]),
            .gx_lex_step_semi_ent   (gx_lex_scan_unused_step[19]),
            .gx_lex_step_semi_num   (gx_lex_scan_unused_step[20]),
            .gx_lex_step_digit      (gx_lex_scan_unused_step[21]),
            .gx_lex_step_digit_first(gx_lex_scan_unused_step[22]),
            .gx_lex_step_digit_hex  (gx_lex_scan_unused_step[23]),
            .gx_lex_step_digit_value(gx_lex_scan_unused_step[27:24]),
            .gx_lex_step_final      (gx_lex_scan_unused_step[28])
        );

        // Leave the state alone for bytes past the count
        assign gx_lex_scan_step_map[byte_index][STATE_W*state_index+:STATE_W] =
            (byte_index < gx_lex_scan_in_count) ? next_state : state_index[STATE_W-1:0];
      end

      always @(posedge clk) begin
        if (gx_lex_scan_front) gx_lex_scan_map_s1[byte_index] <= gx_lex_scan_step_map[byte_index];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (gx_lex_scan_front) begin
      gx_lex_scan_data_s1 <= gx_lex_scan_in_data;
      gx_lex_scan_end_s1  <= gx_lex_scan_in_end;
      gx_lex_scan_side_s1 <= gx_lex_scan_in_side;
    end
  end

  // Compose the maps as a prefix tree, one level a stage. Each map selects in one
  // composition only, to keep the fan-out of the select bits down. A one-byte group needs
  // no composition, so the small build feeds the S1 map straight to the loop.
  reg [MAP_W-1:0] gx_lex_scan_prefix_s2[0:GX_W-1];
  reg [8*GX_W-1:0] gx_lex_scan_data_s2;
  reg gx_lex_scan_end_s2;
  reg [SIDE_W-1:0] gx_lex_scan_side_s2;
  reg gx_lex_scan_loop_valid;

  generate
    if (GX_W == 4) begin : g_prefix4
      reg [MAP_W-1:0] gx_lex_scan_level_s2a[0:GX_W-1];
      reg [8*GX_W-1:0] gx_lex_scan_data_s2a;
      reg gx_lex_scan_end_s2a;
      reg [SIDE_W-1:0] gx_lex_scan_side_s2a;
      reg gx_lex_scan_valid_s2a;
      reg gx_lex_scan_valid_s2;

      always @(posedge clk) begin
        if (gx_lex_scan_front) begin
          gx_lex_scan_level_s2a[0] <= gx_lex_scan_map_s1[0];
          gx_lex_scan_level_s2a[1] <= compose(gx_lex_scan_map_s1[1], gx_lex_scan_map_s1[0]);
          gx_lex_scan_level_s2a[2] <= compose(gx_lex_scan_map_s1[2], gx_lex_scan_map_s1[1]);
          gx_lex_scan_level_s2a[3] <= compose(gx_lex_scan_map_s1[3], gx_lex_scan_map_s1[2]);
          gx_lex_scan_prefix_s2[0] <= gx_lex_scan_level_s2a[0];
          gx_lex_scan_prefix_s2[1] <= gx_lex_scan_level_s2a[1];
          gx_lex_scan_prefix_s2[2] <= compose(gx_lex_scan_level_s2a[2], gx_lex_scan_level_s2a[0]);
          gx_lex_scan_prefix_s2[3] <= compose(gx_lex_scan_level_s2a[3], gx_lex_scan_level_s2a[1]);
          gx_lex_scan_data_s2a <= gx_lex_scan_data_s1;
          gx_lex_scan_end_s2a <= gx_lex_scan_end_s1;
          gx_lex_scan_side_s2a <= gx_lex_scan_side_s1;
          gx_lex_scan_data_s2 <= gx_lex_scan_data_s2a;
          gx_lex_scan_end_s2 <= gx_lex_scan_end_s2a;
          gx_lex_scan_side_s2 <= gx_lex_scan_side_s2a;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gx_lex_scan_valid_s2a <= 1'b0;
          gx_lex_scan_valid_s2  <= 1'b0;
        end else if (gx_lex_scan_front) begin
          gx_lex_scan_valid_s2a <= gx_lex_scan_valid_s1;
          gx_lex_scan_valid_s2  <= gx_lex_scan_valid_s2a;
        end
      end

      always @(*) begin
        gx_lex_scan_loop_valid = gx_lex_scan_valid_s2;
        gx_lex_scan_busy = gx_lex_scan_valid_s1 | gx_lex_scan_valid_s2a | gx_lex_scan_valid_s2;
      end
    end else begin : g_prefix1
      always @(*) begin
        gx_lex_scan_prefix_s2[0] = gx_lex_scan_map_s1[0];
        gx_lex_scan_data_s2      = gx_lex_scan_data_s1;
        gx_lex_scan_end_s2       = gx_lex_scan_end_s1;
        gx_lex_scan_side_s2      = gx_lex_scan_side_s1;
        gx_lex_scan_loop_valid   = gx_lex_scan_valid_s1;
        gx_lex_scan_busy         = gx_lex_scan_valid_s1;
      end
    end
  endgenerate

  // Apply the composed maps to the current state
  reg [STATE_W-1:0] gx_lex_scan_state_q;
  reg [STATE_W*GX_W-1:0] gx_lex_scan_before;
  reg [1:0] gx_lex_scan_starts;
  reg [7:0] gx_lex_scan_byte;
  integer apply_index;
  always @(*) begin
    gx_lex_scan_starts = 2'd0;
    for (apply_index = 0; apply_index < GX_W; apply_index = apply_index + 1) begin
      if (apply_index == 0) begin
        gx_lex_scan_before[0+:STATE_W] = gx_lex_scan_state_q;
      end else begin
        gx_lex_scan_before[STATE_W*apply_index+:STATE_W] =
            gx_lex_scan_prefix_s2[apply_index-1][STATE_W*gx_lex_scan_state_q+:STATE_W];
      end
      gx_lex_scan_byte = gx_lex_scan_data_s2[8*apply_index+:8];
      if ((gx_lex_scan_before[STATE_W*apply_index+:STATE_W] == ST_STAG_NAME) &&
          ((gx_lex_scan_byte == 8'h20) || (gx_lex_scan_byte == 8'h09) ||
           (gx_lex_scan_byte == 8'h0A) || (gx_lex_scan_byte == 8'h0D) ||
           (gx_lex_scan_byte == "/") || (gx_lex_scan_byte == ">"))) begin
        gx_lex_scan_starts = gx_lex_scan_starts + 2'd1;
      end
    end
  end

  wire [1:0] gx_lex_scan_starts_now = gx_lex_scan_loop_valid ? gx_lex_scan_starts : 2'd0;

  // Select the state after the group with a one-hot AND-OR mux
  reg [STATE_W-1:0] gx_lex_scan_after;
  integer after_index;
  always @(*) begin
    gx_lex_scan_after = {STATE_W{1'b0}};
    for (after_index = 0; after_index < STATES; after_index = after_index + 1) begin
      gx_lex_scan_after = gx_lex_scan_after |
          ({STATE_W{gx_lex_scan_state_q == after_index[STATE_W-1:0]}} &
           gx_lex_scan_prefix_s2[GX_W-1][STATE_W*after_index+:STATE_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_lex_scan_valid_s1  <= 1'b0;
      gx_lex_scan_valid_s3  <= 1'b0;
      gx_lex_scan_state_q   <= ST_TEXT;
      gx_lex_scan_starts_s3 <= 2'd0;
    end else begin
      if (gx_lex_scan_front) begin
        gx_lex_scan_valid_s1  <= gx_lex_scan_in_valid;
        gx_lex_scan_valid_s3  <= gx_lex_scan_loop_valid;
        gx_lex_scan_starts_s3 <= gx_lex_scan_starts_now;
        if (gx_lex_scan_loop_valid) begin
          gx_lex_scan_state_q <= gx_lex_scan_end_s2 ? ST_TEXT : gx_lex_scan_after;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (gx_lex_scan_front) begin
      gx_lex_scan_data_s3  <= gx_lex_scan_data_s2;
      gx_lex_scan_side_s3  <= gx_lex_scan_side_s2;
      gx_lex_scan_state_s3 <= gx_lex_scan_before;
      gx_lex_scan_final_s3 <= gx_lex_scan_after;
    end
  end

  // Apply map g after map f
  function [MAP_W-1:0] compose;
    input [MAP_W-1:0] g;
    input [MAP_W-1:0] f;
    integer entry;
    begin
      for (entry = 0; entry < STATES; entry = entry + 1) begin
        compose[STATE_W*entry+:STATE_W] = g[STATE_W*f[STATE_W*entry+:STATE_W]+:STATE_W];
      end
    end
  endfunction

endmodule
