// Lexer token assembly and event buffer
module gx_lex_tok #(
    parameter SIDE_W = 38
) (
    clk,
    rst_n,
    gx_lex_tok_adv,
    gx_lex_tok_valid_s5,
    gx_lex_tok_data_s5,
    gx_lex_tok_side_s5,
    gx_lex_tok_starts_s5,
    gx_lex_tok_event_s5,
    gx_lex_tok_err_s5,
    gx_lex_tok_code_s5,
    gx_lex_tok_status_s5,
    gx_lex_tok_pay_s5,
    gx_lex_tok_isval_s5,
    gx_lex_tok_refin_s5,
    gx_lex_tok_name_first_s5,
    gx_lex_tok_semi_num_s5,
    gx_lex_tok_semi_run_s5,
    gx_lex_tok_refname_s5,
    gx_lex_tok_eof_s5,
    gx_lex_tok_num_sel_s5,
    gx_lex_tok_num_value_s5,
    gx_lex_tok_accept,
    gx_lex_tok_valid_s6,
    gx_lex_tok_starts_s6,
    gx_lex_tok_spend,
    gx_lex_tok_pending,
    gx_sym_tok_ready,
    gx_lex_tok_valid,
    gx_lex_tok_data,
    gx_lex_tok_nbytes,
    gx_lex_tok_isval,
    gx_lex_tok_refmask,
    gx_lex_tok_event,
    gx_lex_tok_off,
    gx_lex_tok_status,
    gx_lex_tok_code
);

  // The shared file holds the sizes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Place the side fields of a group
  localparam SIDE_COUNT = 0;
  localparam SIDE_OFF = 3;
  localparam SIDE_END = 28;
  localparam SIDE_MARK = 29;
  localparam SIDE_MARK_IDX = 30;
  localparam SIDE_MARK_STATUS = 32;
  localparam SIDE_MARK_CODE = 34;

  // Give each byte a token slot, then the exception and the document end
  localparam SLOTS = GX_W + 2;
  localparam SLOT_EXC = GX_W;
  localparam SLOT_END = GX_W + 1;

  // Encode the step of the reference value, to hold or to append one to four digits
  localparam NUM_SEL_W = 9;
  localparam NUM_HOLD = 0;
  localparam NUM_DEC = 1;
  localparam NUM_HEX = 5;

  localparam VALUE_W = 21;
  localparam IDX_W = (GX_W > 1) ? 2 : 1;
  localparam POS_W = (GX_W > 1) ? 3 : 1;
  localparam [VALUE_W-1:0] DEC_BOUND1 = 21'd209714;
  localparam [VALUE_W-1:0] DEC_BOUND2 = 21'd20970;
  localparam [VALUE_W-1:0] DEC_BOUND3 = 21'd2096;
  localparam [VALUE_W-1:0] DEC_BOUND4 = 21'd208;

  input wire clk;
  input wire rst_n;
  input wire gx_lex_tok_adv;
  input wire gx_lex_tok_valid_s5;
  input wire [8*GX_W-1:0] gx_lex_tok_data_s5;
  input wire [SIDE_W-1:0] gx_lex_tok_side_s5;
  input wire [1:0] gx_lex_tok_starts_s5;
  input wire [4*GX_W-1:0] gx_lex_tok_event_s5;
  input wire [GX_W-1:0] gx_lex_tok_err_s5;
  input wire [4*GX_W-1:0] gx_lex_tok_code_s5;
  input wire [2*GX_W-1:0] gx_lex_tok_status_s5;
  input wire [GX_W-1:0] gx_lex_tok_pay_s5;
  input wire [GX_W-1:0] gx_lex_tok_isval_s5;
  input wire [GX_W-1:0] gx_lex_tok_refin_s5;
  input wire [GX_W-1:0] gx_lex_tok_name_first_s5;
  input wire [GX_W-1:0] gx_lex_tok_semi_num_s5;
  input wire [GX_W-1:0] gx_lex_tok_semi_run_s5;
  input wire [GX_W-1:0] gx_lex_tok_refname_s5;
  input wire gx_lex_tok_eof_s5;
  input wire [NUM_SEL_W-1:0] gx_lex_tok_num_sel_s5;
  input wire [15:0] gx_lex_tok_num_value_s5;
  output wire gx_lex_tok_accept;
  output reg gx_lex_tok_valid_s6;
  output reg [1:0] gx_lex_tok_starts_s6;
  output wire [1:0] gx_lex_tok_spend;
  output wire gx_lex_tok_pending;
  input wire gx_sym_tok_ready;
  output reg gx_lex_tok_valid;
  output reg [8*GX_W-1:0] gx_lex_tok_data;
  output reg [2:0] gx_lex_tok_nbytes;
  output reg gx_lex_tok_isval;
  output reg [GX_W-1:0] gx_lex_tok_refmask;
  output reg [3:0] gx_lex_tok_event;
  output reg [GX_OFF_W-1:0] gx_lex_tok_off;
  output reg [1:0] gx_lex_tok_status;
  output reg [3:0] gx_lex_tok_code;

  wire [2:0] gx_lex_tok_count_s5 = gx_lex_tok_side_s5[SIDE_COUNT+:3];
  wire [GX_OFF_W-1:0] gx_lex_tok_off_s5 = gx_lex_tok_side_s5[SIDE_OFF+:GX_OFF_W];

  // Accumulate character reference values in one multi-operand add of shifted copies, so
  // the loop holds a single carry chain. Times 1,000 is 1,024 - 16 - 8 and times 10,000 is
  // 8,192 + 2,048 - 256 + 16, so no more than four copies and the digits are added. The
  // negated copies are inverted here, and their missing ones were added to the digits in
  // the stage before. The saturation test looks only at the registered value, against the
  // largest value that the new digits cannot carry past 21 bits, and runs beside the add.
  // Every value above that bound is past U+10FFFF already.
  reg [VALUE_W-1:0] gx_lex_tok_value_q;
  reg gx_lex_tok_sat_q;
  reg [VALUE_W-1:0] gx_lex_tok_value_run;
  reg gx_lex_tok_sat_run;
  wire [VALUE_W-1:0] gx_lex_tok_term0 = pick(
      gx_lex_tok_num_sel_s5[NUM_HOLD], gx_lex_tok_value_q
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_DEC], gx_lex_tok_value_q << 3
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_DEC+1], gx_lex_tok_value_q << 6
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_DEC+2], gx_lex_tok_value_q << 10
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_DEC+3], gx_lex_tok_value_q << 13
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_HEX], gx_lex_tok_value_q << 4
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_HEX+1], gx_lex_tok_value_q << 8
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_HEX+2], gx_lex_tok_value_q << 12
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_HEX+3], gx_lex_tok_value_q << 16
  );
  wire [VALUE_W-1:0] gx_lex_tok_term1 = pick(
      gx_lex_tok_num_sel_s5[NUM_DEC], gx_lex_tok_value_q << 1
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_DEC+1], gx_lex_tok_value_q << 5
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_DEC+2], ~(gx_lex_tok_value_q << 4)
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_DEC+3], gx_lex_tok_value_q << 11
  );
  wire [VALUE_W-1:0] gx_lex_tok_term2 = pick(
      gx_lex_tok_num_sel_s5[NUM_DEC+1], gx_lex_tok_value_q << 2
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_DEC+2], ~(gx_lex_tok_value_q << 3)
  ) | pick(
      gx_lex_tok_num_sel_s5[NUM_DEC+3], ~(gx_lex_tok_value_q << 8)
  );
  wire [VALUE_W-1:0] gx_lex_tok_term3 = pick(
      gx_lex_tok_num_sel_s5[NUM_DEC+3], gx_lex_tok_value_q << 4
  );
  wire gx_lex_tok_too_big =
      (gx_lex_tok_num_sel_s5[NUM_DEC] & (gx_lex_tok_value_q > DEC_BOUND1)) |
      (gx_lex_tok_num_sel_s5[NUM_DEC+1] & (gx_lex_tok_value_q > DEC_BOUND2)) |
      (gx_lex_tok_num_sel_s5[NUM_DEC+2] & (gx_lex_tok_value_q > DEC_BOUND3)) |
      (gx_lex_tok_num_sel_s5[NUM_DEC+3] & (gx_lex_tok_value_q > DEC_BOUND4)) |
      (gx_lex_tok_num_sel_s5[NUM_HEX] & (gx_lex_tok_value_q[VALUE_W-1:VALUE_W-4] != 0)) |
      (gx_lex_tok_num_sel_s5[NUM_HEX+1] & (gx_lex_tok_value_q[VALUE_W-1:VALUE_W-8] != 0)) |
      (gx_lex_tok_num_sel_s5[NUM_HEX+2] & (gx_lex_tok_value_q[VALUE_W-1:VALUE_W-12] != 0)) |
      (gx_lex_tok_num_sel_s5[NUM_HEX+3] & (gx_lex_tok_value_q[VALUE_W-1:VALUE_W-16] != 0));

  always @(*) begin
    gx_lex_tok_value_run = gx_lex_tok_term0 + gx_lex_tok_term1 + gx_lex_tok_term2 +
                           gx_lex_tok_term3 + {{VALUE_W - 16{1'b0}}, gx_lex_tok_num_value_s5};
    gx_lex_tok_sat_run = (gx_lex_tok_num_sel_s5[NUM_HOLD] & gx_lex_tok_sat_q) |
                         ((|gx_lex_tok_num_sel_s5[NUM_SEL_W-1:NUM_DEC]) &
                          (gx_lex_tok_sat_q | gx_lex_tok_too_big));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_lex_tok_value_q <= {VALUE_W{1'b0}};
      gx_lex_tok_sat_q   <= 1'b0;
    end else if (gx_lex_tok_adv && gx_lex_tok_valid_s5) begin
      gx_lex_tok_value_q <= gx_lex_tok_value_run;
      gx_lex_tok_sat_q   <= gx_lex_tok_sat_run;
    end
  end

  // Gather each token's bytes from the run that ends at its slot
  reg [8*GX_W-1:0] gx_lex_tok_slot_data[0:GX_W-1];
  reg [2:0] gx_lex_tok_slot_nbytes[0:GX_W-1];
  reg [GX_W-1:0] gx_lex_tok_slot_refmask[0:GX_W-1];
  reg [GX_W-1:0] gx_lex_tok_slot_isval;
  reg [GX_W-1:0] gx_lex_tok_slot_present;
  reg [GX_W-1:0] gx_lex_tok_run_start;
  reg [2:0] gx_lex_tok_start_at;
  reg [2:0] gx_lex_tok_end_at;
  reg gx_lex_tok_has_run;
  reg gx_lex_tok_end_isval;
  reg [IDX_W-1:0] gx_lex_tok_source;
  integer slot_index;
  integer scan_index;
  integer shift_index;
  integer source_index;
  always @(*) begin
    for (scan_index = 0; scan_index < GX_W; scan_index = scan_index + 1) begin
      gx_lex_tok_run_start[scan_index] =
          gx_lex_tok_pay_s5[scan_index] &&
          ((scan_index == 0) || !gx_lex_tok_pay_s5[(scan_index+GX_W-1)%GX_W] ||
           gx_lex_tok_name_first_s5[scan_index]);
    end
    for (slot_index = 0; slot_index < GX_W; slot_index = slot_index + 1) begin
      gx_lex_tok_slot_present[slot_index] =
          (gx_lex_tok_event_s5[4*slot_index+:4] != GX_EV_NONE) ||
          ((slot_index[2:0] + 3'd1 == gx_lex_tok_count_s5) && gx_lex_tok_pay_s5[slot_index]);
      if (gx_lex_tok_event_s5[4*slot_index+:4] != GX_EV_NONE) begin
        gx_lex_tok_end_at  = slot_index[2:0] - 3'd1;
        gx_lex_tok_has_run = (slot_index > 0) && gx_lex_tok_pay_s5[(slot_index+GX_W-1)%GX_W];
      end else begin
        gx_lex_tok_end_at  = slot_index[2:0];
        gx_lex_tok_has_run = gx_lex_tok_pay_s5[slot_index];
      end
      gx_lex_tok_start_at = 3'd0;
      for (scan_index = 0; scan_index < GX_W; scan_index = scan_index + 1) begin
        if (gx_lex_tok_run_start[scan_index] && scan_index <= gx_lex_tok_end_at) begin
          gx_lex_tok_start_at = scan_index[2:0];
        end
      end
      gx_lex_tok_slot_nbytes[slot_index] =
          gx_lex_tok_has_run ? gx_lex_tok_end_at - gx_lex_tok_start_at + 3'd1 : 3'd0;
      gx_lex_tok_end_isval = 1'b0;
      for (scan_index = 0; scan_index < GX_W; scan_index = scan_index + 1) begin
        if (gx_lex_tok_end_at == scan_index[2:0]) begin
          gx_lex_tok_end_isval = gx_lex_tok_isval_s5[scan_index];
        end
      end
      gx_lex_tok_slot_isval[slot_index] = gx_lex_tok_has_run && gx_lex_tok_end_isval;
      gx_lex_tok_slot_data[slot_index] = {8 * GX_W{1'b0}};
      gx_lex_tok_slot_refmask[slot_index] = {GX_W{1'b0}};
      for (shift_index = 0; shift_index < GX_W; shift_index = shift_index + 1) begin
        gx_lex_tok_source = gx_lex_tok_start_at[IDX_W-1:0] + shift_index[IDX_W-1:0];
        for (source_index = 0; source_index < GX_W; source_index = source_index + 1) begin
          if (shift_index < gx_lex_tok_slot_nbytes[slot_index] &&
              gx_lex_tok_source == source_index[IDX_W-1:0]) begin
            gx_lex_tok_slot_data[slot_index][8*shift_index+:8] =
                gx_lex_tok_data_s5[8*source_index+:8];
            gx_lex_tok_slot_refmask[slot_index][shift_index] = gx_lex_tok_refin_s5[source_index];
          end
        end
      end
    end
  end

  // Register the slots and the offsets of every byte position
  reg [8*GX_W-1:0] gx_lex_tok_slot_data_s6[0:GX_W-1];
  reg [2:0] gx_lex_tok_slot_nbytes_s6[0:GX_W-1];
  reg [GX_W-1:0] gx_lex_tok_slot_refmask_s6[0:GX_W-1];
  reg [GX_W-1:0] gx_lex_tok_slot_isval_s6;
  reg [GX_W-1:0] gx_lex_tok_slot_present_s6;
  reg [GX_OFF_W-4:0] gx_lex_tok_off_high_s6;
  reg [GX_OFF_W-4:0] gx_lex_tok_off_next_s6;
  reg [3:0] gx_lex_tok_off_low_s6[0:GX_W];
  reg [4*GX_W-1:0] gx_lex_tok_event_s6;
  reg [GX_W-1:0] gx_lex_tok_err_s6;
  reg [4*GX_W-1:0] gx_lex_tok_code_s6;
  reg [2*GX_W-1:0] gx_lex_tok_status_s6;
  reg [GX_W-1:0] gx_lex_tok_semi_num_s6;
  reg [GX_W-1:0] gx_lex_tok_semi_run_s6;
  reg [GX_W-1:0] gx_lex_tok_refname_s6;
  reg [VALUE_W-1:0] gx_lex_tok_prev_s6;
  reg gx_lex_tok_prev_sat_s6;
  reg [SIDE_W-1:0] gx_lex_tok_side_s6;
  reg gx_lex_tok_eof_s6;

  integer copy_index;
  always @(posedge clk) begin
    if (gx_lex_tok_adv) begin
      for (copy_index = 0; copy_index < GX_W; copy_index = copy_index + 1) begin
        gx_lex_tok_slot_data_s6[copy_index]    <= gx_lex_tok_slot_data[copy_index];
        gx_lex_tok_slot_nbytes_s6[copy_index]  <= gx_lex_tok_slot_nbytes[copy_index];
        gx_lex_tok_slot_refmask_s6[copy_index] <= gx_lex_tok_slot_refmask[copy_index];
      end
      for (copy_index = 0; copy_index <= GX_W; copy_index = copy_index + 1) begin
        gx_lex_tok_off_low_s6[copy_index] <= {1'b0, gx_lex_tok_off_s5[2:0]} + copy_index[3:0];
      end
      gx_lex_tok_off_high_s6     <= gx_lex_tok_off_s5[GX_OFF_W-1:3];
      gx_lex_tok_off_next_s6     <= gx_lex_tok_off_s5[GX_OFF_W-1:3] + 1'b1;
      gx_lex_tok_slot_isval_s6   <= gx_lex_tok_slot_isval;
      gx_lex_tok_slot_present_s6 <= gx_lex_tok_slot_present;
      gx_lex_tok_event_s6        <= gx_lex_tok_event_s5;
      gx_lex_tok_err_s6          <= gx_lex_tok_err_s5;
      gx_lex_tok_code_s6         <= gx_lex_tok_code_s5;
      gx_lex_tok_status_s6       <= gx_lex_tok_status_s5;
      gx_lex_tok_semi_num_s6     <= gx_lex_tok_semi_num_s5;
      gx_lex_tok_semi_run_s6     <= gx_lex_tok_semi_run_s5;
      gx_lex_tok_refname_s6      <= gx_lex_tok_refname_s5;
      gx_lex_tok_prev_s6         <= gx_lex_tok_value_q;
      gx_lex_tok_prev_sat_s6     <= gx_lex_tok_sat_q;
      gx_lex_tok_side_s6         <= gx_lex_tok_side_s5;
      gx_lex_tok_eof_s6          <= gx_lex_tok_eof_s5;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_lex_tok_valid_s6  <= 1'b0;
      gx_lex_tok_starts_s6 <= 2'd0;
    end else if (gx_lex_tok_adv) begin
      gx_lex_tok_valid_s6  <= gx_lex_tok_valid_s5;
      gx_lex_tok_starts_s6 <= gx_lex_tok_valid_s5 ? gx_lex_tok_starts_s5 : 2'd0;
    end
  end

  // Unpack the group fields
  wire [2:0] gx_lex_tok_count_s6 = gx_lex_tok_side_s6[SIDE_COUNT+:3];
  wire gx_lex_tok_end_s6 = gx_lex_tok_side_s6[SIDE_END];
  wire gx_lex_tok_mark_s6 = gx_lex_tok_side_s6[SIDE_MARK];
  wire [1:0] gx_lex_tok_mark_idx_s6 = gx_lex_tok_side_s6[SIDE_MARK_IDX+:2];
  wire [1:0] gx_lex_tok_mark_status_s6 = gx_lex_tok_side_s6[SIDE_MARK_STATUS+:2];
  wire [3:0] gx_lex_tok_mark_code_s6 = gx_lex_tok_side_s6[SIDE_MARK_CODE+:4];

  // Judge character references at their ';', against the value before or after the group's
  // run. The loop registers hold this group's value for as long as it sits in S6.
  wire gx_lex_tok_run_ok = char_ok(gx_lex_tok_value_q, gx_lex_tok_sat_q);
  wire gx_lex_tok_prev_ok = char_ok(gx_lex_tok_prev_s6, gx_lex_tok_prev_sat_s6);

  // Find the first violation of the group, merging the ingress mark
  reg gx_lex_tok_found;
  reg [2:0] gx_lex_tok_first;
  reg [1:0] gx_lex_tok_first_status;
  reg [3:0] gx_lex_tok_first_code;
  reg gx_lex_tok_byte_bad;
  reg [1:0] gx_lex_tok_byte_status;
  reg [3:0] gx_lex_tok_byte_code;
  integer first_index;
  always @(*) begin
    gx_lex_tok_found = 1'b0;
    gx_lex_tok_first = gx_lex_tok_count_s6;
    gx_lex_tok_first_status = GX_ST_MALFORMED;
    gx_lex_tok_first_code = GX_MAL_EOF;
    for (first_index = GX_W - 1; first_index >= 0; first_index = first_index - 1) begin
      gx_lex_tok_byte_bad    = 1'b1;
      gx_lex_tok_byte_status = GX_ST_MALFORMED;
      gx_lex_tok_byte_code   = GX_MAL_REFCHAR;
      if (gx_lex_tok_mark_s6 && (gx_lex_tok_mark_idx_s6 == first_index[1:0])) begin
        gx_lex_tok_byte_status = gx_lex_tok_mark_status_s6;
        gx_lex_tok_byte_code   = gx_lex_tok_mark_code_s6;
      end else if (gx_lex_tok_err_s6[first_index]) begin
        gx_lex_tok_byte_status = gx_lex_tok_status_s6[2*first_index+:2];
        gx_lex_tok_byte_code   = gx_lex_tok_code_s6[4*first_index+:4];
      end else if (gx_lex_tok_refname_s6[first_index]) begin
        gx_lex_tok_byte_code = GX_MAL_REFNAME;
      end else if (!(gx_lex_tok_semi_num_s6[first_index] &&
                     !(gx_lex_tok_semi_run_s6[first_index] ? gx_lex_tok_run_ok :
                       gx_lex_tok_prev_ok))) begin
        gx_lex_tok_byte_bad = 1'b0;
      end
      if (gx_lex_tok_byte_bad) begin
        gx_lex_tok_found        = 1'b1;
        gx_lex_tok_first        = first_index[2:0];
        gx_lex_tok_first_status = gx_lex_tok_byte_status;
        gx_lex_tok_first_code   = gx_lex_tok_byte_code;
      end
    end
    if (!gx_lex_tok_found && gx_lex_tok_end_s6 && gx_lex_tok_eof_s6) begin
      gx_lex_tok_found = 1'b1;
    end
  end

  // Keep the tokens ahead of the violation, then the exception and the end
  reg gx_lex_tok_failed_q;
  reg [SLOTS-1:0] gx_lex_tok_keep;
  reg [1:0] gx_lex_tok_keep_starts;
  integer keep_index;
  always @(*) begin
    gx_lex_tok_keep_starts = 2'd0;
    for (keep_index = 0; keep_index < GX_W; keep_index = keep_index + 1) begin
      gx_lex_tok_keep[keep_index] = gx_lex_tok_slot_present_s6[keep_index] &&
                                    !gx_lex_tok_failed_q &&
                                    !(gx_lex_tok_found && (keep_index >= gx_lex_tok_first));
      if (gx_lex_tok_keep[keep_index] &&
          ((gx_lex_tok_event_s6[4*keep_index+:4] == GX_EV_STAG_NAME) ||
           (gx_lex_tok_event_s6[4*keep_index+:4] == GX_EV_STAG))) begin
        gx_lex_tok_keep_starts = gx_lex_tok_keep_starts + 2'd1;
      end
    end
    gx_lex_tok_keep[SLOT_EXC] = gx_lex_tok_found && !gx_lex_tok_failed_q;
    gx_lex_tok_keep[SLOT_END] = gx_lex_tok_end_s6;
  end

  // Form each byte offset from the low three bits and a carry into the high part
  reg [GX_OFF_W-1:0] gx_lex_tok_slot_off_s6[0:GX_W];
  integer offset_index;
  always @(*) begin
    for (offset_index = 0; offset_index <= GX_W; offset_index = offset_index + 1) begin
      gx_lex_tok_slot_off_s6[offset_index] = {
        gx_lex_tok_off_low_s6[offset_index][3] ? gx_lex_tok_off_next_s6 : gx_lex_tok_off_high_s6,
        gx_lex_tok_off_low_s6[offset_index][2:0]
      };
    end
  end

  // Clamp the byte positions to the offsets held
  wire [POS_W-1:0] gx_lex_tok_first_pos =
      (gx_lex_tok_first > GX_W) ? GX_W[POS_W-1:0] : gx_lex_tok_first[POS_W-1:0];
  wire [POS_W-1:0] gx_lex_tok_count_pos =
      (gx_lex_tok_count_s6 > GX_W) ? GX_W[POS_W-1:0] : gx_lex_tok_count_s6[POS_W-1:0];

  // Select the offset of the group end
  reg [GX_OFF_W-1:0] gx_lex_tok_end_off;
  integer end_index;
  always @(*) begin
    gx_lex_tok_end_off = gx_lex_tok_slot_off_s6[0];
    for (end_index = 1; end_index <= GX_W; end_index = end_index + 1) begin
      if (gx_lex_tok_count_pos == end_index[POS_W-1:0]) begin
        gx_lex_tok_end_off = gx_lex_tok_slot_off_s6[end_index];
      end
    end
  end

  // Buffer the tokens and drain one a cycle
  reg [SLOTS-1:0] gx_lex_tok_pend_q;
  reg [8*GX_W-1:0] gx_lex_tok_buf_data_q[0:GX_W-1];
  reg [2:0] gx_lex_tok_buf_nbytes_q[0:GX_W-1];
  reg [GX_W-1:0] gx_lex_tok_buf_refmask_q[0:GX_W-1];
  reg [GX_W-1:0] gx_lex_tok_buf_isval_q;
  reg [4*GX_W-1:0] gx_lex_tok_buf_event_q;
  reg [GX_OFF_W-1:0] gx_lex_tok_buf_off_q[0:GX_W-1];
  reg [POS_W-1:0] gx_lex_tok_buf_exc_pos_q;
  reg [1:0] gx_lex_tok_buf_exc_status_q;
  reg [3:0] gx_lex_tok_buf_exc_code_q;
  reg [GX_OFF_W-1:0] gx_lex_tok_buf_end_off_q;

  wire gx_lex_tok_out_free = !gx_lex_tok_valid | gx_sym_tok_ready;
  reg [SLOTS-1:0] gx_lex_tok_pick;
  integer pick_index;
  always @(*) begin
    gx_lex_tok_pick = {SLOTS{1'b0}};
    for (pick_index = SLOTS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (gx_lex_tok_pend_q[pick_index]) begin
        gx_lex_tok_pick = {SLOTS{1'b0}};
        gx_lex_tok_pick[pick_index] = 1'b1;
      end
    end
  end

  // Select the picked token's fields with the one-hot pick
  reg [8*GX_W-1:0] gx_lex_tok_pick_data;
  reg [2:0] gx_lex_tok_pick_nbytes;
  reg gx_lex_tok_pick_isval;
  reg [GX_W-1:0] gx_lex_tok_pick_refmask;
  reg [GX_OFF_W-1:0] gx_lex_tok_pick_off;
  reg [3:0] gx_lex_tok_pick_event;
  integer select_index;
  always @(*) begin
    gx_lex_tok_pick_data    = {8 * GX_W{1'b0}};
    gx_lex_tok_pick_nbytes  = 3'd0;
    gx_lex_tok_pick_isval   = 1'b0;
    gx_lex_tok_pick_refmask = {GX_W{1'b0}};
    gx_lex_tok_pick_off     = {GX_OFF_W{1'b0}};
    gx_lex_tok_pick_event   = 4'd0;
    for (select_index = 0; select_index < GX_W; select_index = select_index + 1) begin
      if (gx_lex_tok_pick[select_index]) begin
        gx_lex_tok_pick_data    = gx_lex_tok_pick_data | gx_lex_tok_buf_data_q[select_index];
        gx_lex_tok_pick_nbytes  = gx_lex_tok_pick_nbytes | gx_lex_tok_buf_nbytes_q[select_index];
        gx_lex_tok_pick_isval   = gx_lex_tok_pick_isval | gx_lex_tok_buf_isval_q[select_index];
        gx_lex_tok_pick_refmask = gx_lex_tok_pick_refmask | gx_lex_tok_buf_refmask_q[select_index];
        gx_lex_tok_pick_off     = gx_lex_tok_pick_off | gx_lex_tok_buf_off_q[select_index];
        gx_lex_tok_pick_event   = gx_lex_tok_pick_event | gx_lex_tok_buf_event_q[4*select_index+:4];
      end
    end
  end

  // Place the exception at a byte of the group, or at the group end for EOF
  reg [GX_OFF_W-1:0] gx_lex_tok_exc_off;
  integer exc_index;
  always @(*) begin
    gx_lex_tok_exc_off = gx_lex_tok_buf_end_off_q;
    for (exc_index = 0; exc_index < GX_W; exc_index = exc_index + 1) begin
      if (gx_lex_tok_buf_exc_pos_q == exc_index[POS_W-1:0]) begin
        gx_lex_tok_exc_off = gx_lex_tok_buf_off_q[exc_index];
      end
    end
  end

  wire gx_lex_tok_drain = gx_lex_tok_out_free & (|gx_lex_tok_pend_q);

  // Find the group's first byte token from the registered slots alone
  reg gx_lex_tok_lead_any;
  reg [IDX_W-1:0] gx_lex_tok_lead;
  integer lead_index;
  always @(*) begin
    gx_lex_tok_lead_any = 1'b0;
    gx_lex_tok_lead = {IDX_W{1'b0}};
    for (lead_index = GX_W - 1; lead_index >= 0; lead_index = lead_index - 1) begin
      if (gx_lex_tok_slot_present_s6[lead_index]) begin
        gx_lex_tok_lead_any = 1'b1;
        gx_lex_tok_lead = lead_index[IDX_W-1:0];
      end
    end
  end

  // Send the group's first token straight to the output when the buffer is empty and the
  // output is free, unless it is the exception, whose offset comes from the buffer. The
  // data is loaded from the registered slots whatever the verdict, so only the valid, the
  // event and the buffer load wait for the violation search.
  wire gx_lex_tok_lead_kept = !gx_lex_tok_failed_q && gx_lex_tok_lead_any &&
      (!gx_lex_tok_found || ({{(3 - IDX_W) {1'b0}}, gx_lex_tok_lead} < gx_lex_tok_first));
  wire gx_lex_tok_end_first = gx_lex_tok_end_s6 &&
      (gx_lex_tok_failed_q || (!gx_lex_tok_lead_any && !gx_lex_tok_found));
  wire gx_lex_tok_open = gx_lex_tok_valid_s6 && gx_lex_tok_out_free && !(|gx_lex_tok_pend_q);
  wire gx_lex_tok_direct = gx_lex_tok_open && (gx_lex_tok_lead_kept || gx_lex_tok_end_first);
  reg [SLOTS-1:0] gx_lex_tok_direct_slot;
  reg [GX_OFF_W-1:0] gx_lex_tok_lead_off;
  integer direct_index;
  always @(*) begin
    gx_lex_tok_direct_slot = {SLOTS{1'b0}};
    gx_lex_tok_direct_slot[SLOT_END] = !gx_lex_tok_lead_kept;
    gx_lex_tok_lead_off = gx_lex_tok_slot_off_s6[0];
    for (direct_index = 0; direct_index < GX_W; direct_index = direct_index + 1) begin
      if (gx_lex_tok_lead == direct_index[IDX_W-1:0]) begin
        gx_lex_tok_direct_slot[direct_index] = gx_lex_tok_lead_kept;
        gx_lex_tok_lead_off = gx_lex_tok_slot_off_s6[direct_index];
      end
    end
  end
  wire [SLOTS-1:0] gx_lex_tok_left = gx_lex_tok_pend_q & ~(gx_lex_tok_drain ? gx_lex_tok_pick :
                                                            {SLOTS{1'b0}});
  assign gx_lex_tok_accept = ~|gx_lex_tok_left;
  assign gx_lex_tok_pending = |gx_lex_tok_pend_q;
  assign gx_lex_tok_spend = (gx_lex_tok_accept && gx_lex_tok_valid_s6) ? gx_lex_tok_keep_starts :
                            2'd0;

  integer load_index;
  always @(posedge clk) begin
    if (gx_lex_tok_accept && gx_lex_tok_valid_s6) begin
      for (load_index = 0; load_index < GX_W; load_index = load_index + 1) begin
        gx_lex_tok_buf_data_q[load_index]    <= gx_lex_tok_slot_data_s6[load_index];
        gx_lex_tok_buf_nbytes_q[load_index]  <= gx_lex_tok_slot_nbytes_s6[load_index];
        gx_lex_tok_buf_refmask_q[load_index] <= gx_lex_tok_slot_refmask_s6[load_index];
        gx_lex_tok_buf_off_q[load_index]     <= gx_lex_tok_slot_off_s6[load_index];
      end
      gx_lex_tok_buf_isval_q      <= gx_lex_tok_slot_isval_s6;
      gx_lex_tok_buf_event_q      <= gx_lex_tok_event_s6;
      gx_lex_tok_buf_exc_pos_q    <= gx_lex_tok_first_pos;
      gx_lex_tok_buf_exc_status_q <= gx_lex_tok_first_status;
      gx_lex_tok_buf_exc_code_q   <= gx_lex_tok_first_code;
      gx_lex_tok_buf_end_off_q    <= gx_lex_tok_end_off;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_lex_tok_pend_q   <= {SLOTS{1'b0}};
      gx_lex_tok_failed_q <= 1'b0;
    end else begin
      if (gx_lex_tok_accept) begin
        if (!gx_lex_tok_valid_s6) begin
          gx_lex_tok_pend_q <= {SLOTS{1'b0}};
        end else if (gx_lex_tok_direct) begin
          gx_lex_tok_pend_q <= gx_lex_tok_keep & ~gx_lex_tok_direct_slot;
        end else begin
          gx_lex_tok_pend_q <= gx_lex_tok_keep;
        end
        if (gx_lex_tok_valid_s6) begin
          gx_lex_tok_failed_q <= !gx_lex_tok_end_s6 && (gx_lex_tok_failed_q || gx_lex_tok_found);
        end
      end else begin
        gx_lex_tok_pend_q <= gx_lex_tok_left;
      end
    end
  end

  // Register the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_lex_tok_valid <= 1'b0;
      gx_lex_tok_event <= GX_EV_NONE;
    end else begin
      if (gx_lex_tok_out_free) gx_lex_tok_valid <= (|gx_lex_tok_pend_q) || gx_lex_tok_direct;
      if (gx_lex_tok_direct || gx_lex_tok_drain) begin
        if (gx_lex_tok_direct) begin
          gx_lex_tok_event <= gx_lex_tok_lead_kept ? gx_lex_tok_event_s6[4*gx_lex_tok_lead+:4] :
                              GX_EV_DOC_END;
        end else if (gx_lex_tok_pick[SLOT_EXC]) begin
          gx_lex_tok_event <= GX_EV_EXC;
        end else if (gx_lex_tok_pick[SLOT_END]) begin
          gx_lex_tok_event <= GX_EV_DOC_END;
        end else begin
          gx_lex_tok_event <= gx_lex_tok_pick_event;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (gx_lex_tok_open || gx_lex_tok_drain) begin
    if (gx_lex_tok_open) begin
      if (gx_lex_tok_failed_q || !gx_lex_tok_lead_any) begin
        gx_lex_tok_data    <= {8 * GX_W{1'b0}};
        gx_lex_tok_nbytes  <= 3'd0;
        gx_lex_tok_isval   <= 1'b0;
        gx_lex_tok_refmask <= {GX_W{1'b0}};
        gx_lex_tok_off     <= gx_lex_tok_end_off;
      end else begin
        gx_lex_tok_data    <= gx_lex_tok_slot_data_s6[gx_lex_tok_lead];
        gx_lex_tok_nbytes  <= gx_lex_tok_slot_nbytes_s6[gx_lex_tok_lead];
        gx_lex_tok_isval   <= gx_lex_tok_slot_isval_s6[gx_lex_tok_lead];
        gx_lex_tok_refmask <= gx_lex_tok_slot_refmask_s6[gx_lex_tok_lead];
        gx_lex_tok_off     <= gx_lex_tok_lead_off;
      end
      gx_lex_tok_status <= GX_ST_OK;
      gx_lex_tok_code   <= 4'd0;
    end else begin
      if (gx_lex_tok_pick[SLOT_EXC] || gx_lex_tok_pick[SLOT_END]) begin
        gx_lex_tok_data <= {8 * GX_W{1'b0}};
        gx_lex_tok_nbytes <= 3'd0;
        gx_lex_tok_isval <= 1'b0;
        gx_lex_tok_refmask <= {GX_W{1'b0}};
        gx_lex_tok_off <= gx_lex_tok_pick[SLOT_EXC] ? gx_lex_tok_exc_off : gx_lex_tok_buf_end_off_q;
      end else begin
        gx_lex_tok_data    <= gx_lex_tok_pick_data;
        gx_lex_tok_nbytes  <= gx_lex_tok_pick_nbytes;
        gx_lex_tok_isval   <= gx_lex_tok_pick_isval;
        gx_lex_tok_refmask <= gx_lex_tok_pick_refmask;
        gx_lex_tok_off     <= gx_lex_tok_pick_off;
      end
      gx_lex_tok_status <= gx_lex_tok_pick[SLOT_EXC] ? gx_lex_tok_buf_exc_status_q : GX_ST_OK;
      gx_lex_tok_code   <= gx_lex_tok_pick[SLOT_EXC] ? gx_lex_tok_buf_exc_code_q : 4'd0;
    end
    end
  end

  // Gate a term by its select bit
  function [VALUE_W-1:0] pick;
    input select;
    input [VALUE_W-1:0] term;
    begin
      pick = {VALUE_W{select}} & term;
    end
  endfunction

  // Check a value against the Char production
  function char_ok;
    input [VALUE_W-1:0] value;
    input sat;
    begin
      char_ok = !sat && ((value == 21'h9) || (value == 21'hA) || (value == 21'hD) ||
                         ((value >= 21'h20) && (value <= 21'hD7FF)) ||
                         ((value >= 21'hE000) && (value <= 21'hFFFD)) ||
                         ((value >= 21'h10000) && (value <= 21'h10FFFF)));
    end
  endfunction

endmodule
