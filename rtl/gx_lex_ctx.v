// Lexer byte decode and document context
module gx_lex_ctx #(
    parameter SIDE_W = 38
) (
    clk,
    rst_n,
    gx_lex_ctx_adv,
    gx_lex_ctx_valid_s3,
    gx_lex_ctx_data_s3,
    gx_lex_ctx_state_s3,
    gx_lex_ctx_final_s3,
    gx_lex_ctx_side_s3,
    gx_lex_ctx_starts_s3,
    gx_lex_ctx_valid_s4,
    gx_lex_ctx_valid_s5,
    gx_lex_ctx_data_s5,
    gx_lex_ctx_side_s5,
    gx_lex_ctx_starts_s5,
    gx_lex_ctx_event_s5,
    gx_lex_ctx_err_s5,
    gx_lex_ctx_code_s5,
    gx_lex_ctx_status_s5,
    gx_lex_ctx_pay_s5,
    gx_lex_ctx_isval_s5,
    gx_lex_ctx_refin_s5,
    gx_lex_ctx_name_first_s5,
    gx_lex_ctx_semi_num_s5,
    gx_lex_ctx_semi_run_s5,
    gx_lex_ctx_refname_s5,
    gx_lex_ctx_eof_s5,
    gx_lex_ctx_num_sel_s5,
    gx_lex_ctx_num_value_s5
);

  // The shared file holds the sizes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STATE_W = 6;
  localparam [STATE_W-1:0] ST_TEXT = 6'd0;

  // Place the side fields of a group
  localparam SIDE_COUNT = 0;
  localparam SIDE_OFF = 3;
  localparam SIDE_END = 28;

  // Name the document regions around the root element
  localparam [1:0] REGION_BEFORE = 2'd0;
  localparam [1:0] REGION_IN = 2'd1;
  localparam [1:0] REGION_AFTER = 2'd2;

  localparam NAME_LEN_W = 9;
  localparam [NAME_LEN_W-1:0] NAME_LEN_SAT = 9'd256;
  localparam ATTR_CNT_W = 6;
  localparam [ATTR_CNT_W-1:0] ATTR_CNT_SAT = 6'd33;
  localparam DEPTH_W = GX_DEPTH_W;
  localparam [DEPTH_W-1:0] DEPTH_SAT = GX_DEPTH + 1;
  localparam [DEPTH_W-1:0] DEPTH_TWO = 2;
  localparam ENT_LEN_W = 3;
  localparam [ENT_LEN_W-1:0] ENT_LEN_SAT = 3'd5;
  localparam [39:0] DECL_PREFIX = "lmx?<";

  // Encode the step of the reference value, to hold or to append one to four digits
  localparam NUM_SEL_W = 9;
  localparam NUM_HOLD = 0;
  localparam NUM_DEC = 1;
  localparam NUM_HEX = 5;

  input wire clk;
  input wire rst_n;
  input wire gx_lex_ctx_adv;
  input wire gx_lex_ctx_valid_s3;
  input wire [8*GX_W-1:0] gx_lex_ctx_data_s3;
  input wire [STATE_W*GX_W-1:0] gx_lex_ctx_state_s3;
  input wire [STATE_W-1:0] gx_lex_ctx_final_s3;
  input wire [SIDE_W-1:0] gx_lex_ctx_side_s3;
  input wire [1:0] gx_lex_ctx_starts_s3;
  output reg gx_lex_ctx_valid_s4;
  output reg gx_lex_ctx_valid_s5;
  output reg [8*GX_W-1:0] gx_lex_ctx_data_s5;
  output reg [SIDE_W-1:0] gx_lex_ctx_side_s5;
  output reg [1:0] gx_lex_ctx_starts_s5;
  output reg [4*GX_W-1:0] gx_lex_ctx_event_s5;
  output reg [GX_W-1:0] gx_lex_ctx_err_s5;
  output reg [4*GX_W-1:0] gx_lex_ctx_code_s5;
  output reg [2*GX_W-1:0] gx_lex_ctx_status_s5;
  output reg [GX_W-1:0] gx_lex_ctx_pay_s5;
  output reg [GX_W-1:0] gx_lex_ctx_isval_s5;
  output reg [GX_W-1:0] gx_lex_ctx_refin_s5;
  output reg [GX_W-1:0] gx_lex_ctx_name_first_s5;
  output reg [GX_W-1:0] gx_lex_ctx_semi_num_s5;
  output reg [GX_W-1:0] gx_lex_ctx_semi_run_s5;
  output reg [GX_W-1:0] gx_lex_ctx_refname_s5;
  output reg gx_lex_ctx_eof_s5;
  output reg [NUM_SEL_W-1:0] gx_lex_ctx_num_sel_s5;
  output reg [15:0] gx_lex_ctx_num_value_s5;

  // Decode every byte against its own state
  wire [2:0] gx_lex_ctx_count_s3 = gx_lex_ctx_side_s3[SIDE_COUNT+:3];
  wire [3:0] gx_lex_ctx_step_event[0:GX_W-1];
  wire [GX_W-1:0] gx_lex_ctx_step_err;
  wire [3:0] gx_lex_ctx_step_code[0:GX_W-1];
  wire [GX_W-1:0] gx_lex_ctx_step_pay;
  wire [GX_W-1:0] gx_lex_ctx_step_isval;
  wire [GX_W-1:0] gx_lex_ctx_step_refin;
  wire [GX_W-1:0] gx_lex_ctx_step_stag_first;
  wire [GX_W-1:0] gx_lex_ctx_step_attr_first;
  wire [GX_W-1:0] gx_lex_ctx_step_name_first;
  wire [GX_W-1:0] gx_lex_ctx_step_root_out;
  wire [GX_W-1:0] gx_lex_ctx_step_xml_end;
  wire [GX_W-1:0] gx_lex_ctx_step_depth_dn;
  wire [GX_W-1:0] gx_lex_ctx_step_amp;
  wire [GX_W-1:0] gx_lex_ctx_step_semi_ent;
  wire [GX_W-1:0] gx_lex_ctx_step_semi_num;
  wire [GX_W-1:0] gx_lex_ctx_step_digit;
  wire [GX_W-1:0] gx_lex_ctx_step_digit_first;
  wire [GX_W-1:0] gx_lex_ctx_step_digit_hex;
  wire [3:0] gx_lex_ctx_step_digit_value[0:GX_W-1];

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < GX_W; byte_index = byte_index + 1) begin : g_step
      wire [6:0] gx_lex_ctx_unused_step;
      gx_lex_step u_step (
          .gx_lex_step_state      (gx_lex_ctx_state_s3[STATE_W*byte_index+:STATE_W]),
          .gx_lex_step_byte       (gx_lex_ctx_data_s3[8*byte_index+:8]),
          .gx_lex_step_next       (gx_lex_ctx_unused_step[5:0]),
          .gx_lex_step_event      (gx_lex_ctx_step_event[byte_index]),
          .gx_lex_step_err        (gx_lex_ctx_step_err[byte_index]),
          .gx_lex_step_code       (gx_lex_ctx_step_code[byte_index]),
          .gx_lex_step_pay        (gx_lex_ctx_step_pay[byte_index]),
          .gx_lex_step_isval      (gx_lex_ctx_step_isval[byte_index]),
          .gx_lex_step_refin      (gx_lex_ctx_step_refin[byte_index]),
          .gx_lex_step_stag_first (gx_lex_ctx_step_stag_first[byte_index]),
          .gx_lex_step_attr_first (gx_lex_ctx_step_attr_first[byte_index]),
          .gx_lex_step_name_first (gx_lex_ctx_step_name_first[byte_index]),
          .gx_lex_step_root_out   (gx_lex_ctx_step_root_out[byte_index]),
          .gx_lex_step_xml_end    (gx_lex_ctx_step_xml_end[byte_index]),
          .gx_lex_step_depth_dn   (gx_lex_ctx_step_depth_dn[byte_index]),
          .gx_lex_step_amp        (gx_lex_ctx_step_amp[byte_index]),
          .gx_lex_step_semi_ent   (gx_lex_ctx_step_semi_ent[byte_index]),
          .gx_lex_step_semi_num   (gx_lex_ctx_step_semi_num[byte_index]),
          .gx_lex_step_digit      (gx_lex_ctx_step_digit[byte_index]),
          .gx_lex_step_digit_first(gx_lex_ctx_step_digit_first[byte_index]),
          .gx_lex_step_digit_hex  (gx_lex_ctx_step_digit_hex[byte_index]),
          .gx_lex_step_digit_value(gx_lex_ctx_step_digit_value[byte_index]),
          .gx_lex_step_final      (gx_lex_ctx_unused_step[6])
      );
    end
  endgenerate

  // Register the decoded bytes, cleared past the count
  reg [8*GX_W-1:0] gx_lex_ctx_data_s4;
  reg [1:0] gx_lex_ctx_starts_s4;
  reg [SIDE_W-1:0] gx_lex_ctx_side_s4;
  reg gx_lex_ctx_final_s4;
  reg [4*GX_W-1:0] gx_lex_ctx_event_s4;
  reg [GX_W-1:0] gx_lex_ctx_err_s4;
  reg [4*GX_W-1:0] gx_lex_ctx_code_s4;
  reg [GX_W-1:0] gx_lex_ctx_pay_s4;
  reg [GX_W-1:0] gx_lex_ctx_isval_s4;
  reg [GX_W-1:0] gx_lex_ctx_refin_s4;
  reg [GX_W-1:0] gx_lex_ctx_stag_first_s4;
  reg [GX_W-1:0] gx_lex_ctx_attr_first_s4;
  reg [GX_W-1:0] gx_lex_ctx_name_first_s4;
  reg [GX_W-1:0] gx_lex_ctx_root_out_s4;
  reg [GX_W-1:0] gx_lex_ctx_xml_end_s4;
  reg [GX_W-1:0] gx_lex_ctx_depth_dn_s4;
  reg [GX_W-1:0] gx_lex_ctx_amp_s4;
  reg [GX_W-1:0] gx_lex_ctx_semi_ent_s4;
  reg [GX_W-1:0] gx_lex_ctx_semi_num_s4;
  reg [GX_W-1:0] gx_lex_ctx_digit_s4;
  reg [GX_W-1:0] gx_lex_ctx_digit_first_s4;
  reg [GX_W-1:0] gx_lex_ctx_digit_hex_s4;
  reg [16*GX_W-1:0] gx_lex_ctx_digit_term_s4;

  // Weigh each digit by the digits behind it in the group
  reg [2*GX_W-1:0] gx_lex_ctx_digit_after;
  reg [16*GX_W-1:0] gx_lex_ctx_digit_term;
  integer after_index;
  integer behind_index;
  always @(*) begin
    for (after_index = 0; after_index < GX_W; after_index = after_index + 1) begin
      gx_lex_ctx_digit_after[2*after_index+:2] = 2'd0;
      for (
          behind_index = after_index + 1; behind_index < GX_W; behind_index = behind_index + 1
      ) begin
        if (gx_lex_ctx_step_digit[behind_index] && behind_index < gx_lex_ctx_count_s3) begin
          gx_lex_ctx_digit_after[2*after_index+:2] = gx_lex_ctx_digit_after[2*after_index+:2] +
                                                     2'd1;
        end
      end
      if (!gx_lex_ctx_step_digit[after_index]) begin
        gx_lex_ctx_digit_term[16*after_index+:16] = 16'd0;
      end else if (gx_lex_ctx_step_digit_hex[after_index]) begin
        gx_lex_ctx_digit_term[16*after_index+:16] =
            {12'd0, gx_lex_ctx_step_digit_value[after_index]} <<
            (4 * gx_lex_ctx_digit_after[2*after_index+:2]);
      end else begin
        gx_lex_ctx_digit_term[16*after_index+:16] = decimal_weight(
            gx_lex_ctx_step_digit_value[after_index], gx_lex_ctx_digit_after[2*after_index+:2]);
      end
    end
  end

  integer decode_index;
  always @(posedge clk) begin
    if (gx_lex_ctx_adv) begin
      gx_lex_ctx_data_s4 <= gx_lex_ctx_data_s3;
      gx_lex_ctx_side_s4 <= gx_lex_ctx_side_s3;
      gx_lex_ctx_final_s4 <= gx_lex_ctx_final_s3 == ST_TEXT;
      gx_lex_ctx_digit_term_s4 <= gx_lex_ctx_digit_term;
      for (decode_index = 0; decode_index < GX_W; decode_index = decode_index + 1) begin
        if (decode_index < gx_lex_ctx_count_s3) begin
          gx_lex_ctx_event_s4[4*decode_index+:4] <= gx_lex_ctx_step_event[decode_index];
          gx_lex_ctx_err_s4[decode_index] <= gx_lex_ctx_step_err[decode_index];
          gx_lex_ctx_pay_s4[decode_index] <= gx_lex_ctx_step_pay[decode_index];
          gx_lex_ctx_stag_first_s4[decode_index] <= gx_lex_ctx_step_stag_first[decode_index];
          gx_lex_ctx_attr_first_s4[decode_index] <= gx_lex_ctx_step_attr_first[decode_index];
          gx_lex_ctx_name_first_s4[decode_index] <= gx_lex_ctx_step_name_first[decode_index];
          gx_lex_ctx_root_out_s4[decode_index] <= gx_lex_ctx_step_root_out[decode_index];
          gx_lex_ctx_xml_end_s4[decode_index] <= gx_lex_ctx_step_xml_end[decode_index];
          gx_lex_ctx_depth_dn_s4[decode_index] <= gx_lex_ctx_step_depth_dn[decode_index];
          gx_lex_ctx_amp_s4[decode_index] <= gx_lex_ctx_step_amp[decode_index];
          gx_lex_ctx_semi_ent_s4[decode_index] <= gx_lex_ctx_step_semi_ent[decode_index];
          gx_lex_ctx_semi_num_s4[decode_index] <= gx_lex_ctx_step_semi_num[decode_index];
          gx_lex_ctx_digit_s4[decode_index] <= gx_lex_ctx_step_digit[decode_index];
        end else begin
          gx_lex_ctx_event_s4[4*decode_index+:4] <= GX_EV_NONE;
          gx_lex_ctx_err_s4[decode_index] <= 1'b0;
          gx_lex_ctx_pay_s4[decode_index] <= 1'b0;
          gx_lex_ctx_stag_first_s4[decode_index] <= 1'b0;
          gx_lex_ctx_attr_first_s4[decode_index] <= 1'b0;
          gx_lex_ctx_name_first_s4[decode_index] <= 1'b0;
          gx_lex_ctx_root_out_s4[decode_index] <= 1'b0;
          gx_lex_ctx_xml_end_s4[decode_index] <= 1'b0;
          gx_lex_ctx_depth_dn_s4[decode_index] <= 1'b0;
          gx_lex_ctx_amp_s4[decode_index] <= 1'b0;
          gx_lex_ctx_semi_ent_s4[decode_index] <= 1'b0;
          gx_lex_ctx_semi_num_s4[decode_index] <= 1'b0;
          gx_lex_ctx_digit_s4[decode_index] <= 1'b0;
        end
        gx_lex_ctx_code_s4[4*decode_index+:4] <= gx_lex_ctx_step_code[decode_index];
        gx_lex_ctx_isval_s4[decode_index] <= gx_lex_ctx_step_isval[decode_index];
        gx_lex_ctx_refin_s4[decode_index] <= gx_lex_ctx_step_refin[decode_index];
        gx_lex_ctx_digit_first_s4[decode_index] <= gx_lex_ctx_step_digit_first[decode_index];
        gx_lex_ctx_digit_hex_s4[decode_index] <= gx_lex_ctx_step_digit_hex[decode_index];
      end
    end
  end

  // Unpack the group fields
  wire [2:0] gx_lex_ctx_count_s4 = gx_lex_ctx_side_s4[SIDE_COUNT+:3];
  wire [GX_OFF_W-1:0] gx_lex_ctx_off_s4 = gx_lex_ctx_side_s4[SIDE_OFF+:GX_OFF_W];
  wire gx_lex_ctx_end_s4 = gx_lex_ctx_side_s4[SIDE_END];

  // Carry the document context
  reg [1:0] gx_lex_ctx_region_q;
  reg [DEPTH_W-1:0] gx_lex_ctx_depth_q;
  reg [NAME_LEN_W-1:0] gx_lex_ctx_name_len_q;
  reg [ATTR_CNT_W-1:0] gx_lex_ctx_attr_cnt_q;
  reg [31:0] gx_lex_ctx_ent_q;
  reg [ENT_LEN_W-1:0] gx_lex_ctx_ent_len_q;
  reg gx_lex_ctx_decl_q;

  // Track the root element through the depth changes of the group
  reg [1:0] gx_lex_ctx_region;
  reg [1:0] gx_lex_ctx_region_before[0:GX_W-1];
  reg signed [3:0] gx_lex_ctx_delta;
  reg gx_lex_ctx_closes;
  wire gx_lex_ctx_depth_eq0 = gx_lex_ctx_depth_q == 0;
  wire gx_lex_ctx_depth_eq1 = gx_lex_ctx_depth_q == 1;
  wire gx_lex_ctx_depth_eq2 = gx_lex_ctx_depth_q == 2;
  wire gx_lex_ctx_depth_eq3 = gx_lex_ctx_depth_q == 3;
  integer region_index;
  always @(*) begin
    gx_lex_ctx_region = gx_lex_ctx_region_q;
    gx_lex_ctx_delta  = 4'sd0;
    gx_lex_ctx_closes = 1'b0;
    for (region_index = 0; region_index < GX_W; region_index = region_index + 1) begin
      gx_lex_ctx_region_before[region_index] = gx_lex_ctx_region;
      if (gx_lex_ctx_stag_first_s4[region_index]) begin
        if (gx_lex_ctx_region == REGION_BEFORE) gx_lex_ctx_region = REGION_IN;
        gx_lex_ctx_delta = gx_lex_ctx_delta + 4'sd1;
      end
      if (gx_lex_ctx_depth_dn_s4[region_index]) begin
        gx_lex_ctx_closes = ((gx_lex_ctx_delta == 4'sd1) & gx_lex_ctx_depth_eq0) |
                            ((gx_lex_ctx_delta == 4'sd0) & gx_lex_ctx_depth_eq1) |
                            ((gx_lex_ctx_delta == -4'sd1) & gx_lex_ctx_depth_eq2) |
                            ((gx_lex_ctx_delta == -4'sd2) & gx_lex_ctx_depth_eq3);
        if (gx_lex_ctx_region == REGION_IN && gx_lex_ctx_closes) begin
          gx_lex_ctx_region = REGION_AFTER;
        end
        gx_lex_ctx_delta = gx_lex_ctx_delta - 4'sd1;
      end
    end
  end

  // Step the depth by the group's start tags less its ends. One group holds at most two
  // tag events, so the candidates from two down to two up are built beside the event
  // count, each saturating at zero and at one past the nesting limit.
  reg [2:0] gx_lex_ctx_ups;
  reg [2:0] gx_lex_ctx_downs;
  integer count_index;
  always @(*) begin
    gx_lex_ctx_ups   = 3'd0;
    gx_lex_ctx_downs = 3'd0;
    for (count_index = 0; count_index < GX_W; count_index = count_index + 1) begin
      gx_lex_ctx_ups   = gx_lex_ctx_ups + {2'd0, gx_lex_ctx_stag_first_s4[count_index]};
      gx_lex_ctx_downs = gx_lex_ctx_downs + {2'd0, gx_lex_ctx_depth_dn_s4[count_index]};
    end
  end

  wire [DEPTH_W-1:0] gx_lex_ctx_depth_up1 =
      (gx_lex_ctx_depth_q >= DEPTH_SAT) ? DEPTH_SAT : gx_lex_ctx_depth_q + 1'b1;
  wire [DEPTH_W-1:0] gx_lex_ctx_depth_up2 =
      (gx_lex_ctx_depth_q >= DEPTH_SAT - 1'b1) ? DEPTH_SAT : gx_lex_ctx_depth_q + DEPTH_TWO;
  wire [DEPTH_W-1:0] gx_lex_ctx_depth_down1 =
      gx_lex_ctx_depth_eq0 ? {DEPTH_W{1'b0}} : gx_lex_ctx_depth_q - 1'b1;
  wire [DEPTH_W-1:0] gx_lex_ctx_depth_down2 =
      (gx_lex_ctx_depth_eq0 | gx_lex_ctx_depth_eq1) ? {DEPTH_W{1'b0}} :
      gx_lex_ctx_depth_q - DEPTH_TWO;
  wire [DEPTH_W-1:0] gx_lex_ctx_depth_next =
      (gx_lex_ctx_ups >= gx_lex_ctx_downs + 3'd2) ? gx_lex_ctx_depth_up2 :
      (gx_lex_ctx_ups == gx_lex_ctx_downs + 3'd1) ? gx_lex_ctx_depth_up1 :
      (gx_lex_ctx_downs >= gx_lex_ctx_ups + 3'd2) ? gx_lex_ctx_depth_down2 :
      (gx_lex_ctx_downs == gx_lex_ctx_ups + 3'd1) ? gx_lex_ctx_depth_down1 : gx_lex_ctx_depth_q;

  // Check name length, attribute count and the declaration prefix per byte
  reg [GX_W-1:0] gx_lex_ctx_namelen_hit;
  reg [GX_W-1:0] gx_lex_ctx_attrs_hit;
  reg [GX_W-1:0] gx_lex_ctx_decl_ok;
  reg gx_lex_ctx_run_carried;
  reg gx_lex_ctx_stag_seen;
  reg gx_lex_ctx_decl;
  reg [NAME_LEN_W-1:0] gx_lex_ctx_name_len_next;
  reg [ATTR_CNT_W-1:0] gx_lex_ctx_attr_cnt_next;
  reg [3:0] gx_lex_ctx_byte_off;
  wire gx_lex_ctx_off_small = gx_lex_ctx_off_s4[GX_OFF_W-1:3] == 0;
  integer limit_index;
  integer prefix_index;
  always @(*) begin
    gx_lex_ctx_run_carried   = 1'b1;
    gx_lex_ctx_stag_seen     = 1'b0;
    gx_lex_ctx_decl          = gx_lex_ctx_decl_q;
    gx_lex_ctx_name_len_next = gx_lex_ctx_name_len_q;
    gx_lex_ctx_attr_cnt_next = gx_lex_ctx_attr_cnt_q;
    for (limit_index = 0; limit_index < GX_W; limit_index = limit_index + 1) begin
      // Follow the name bytes that continue the previous group's name
      if (gx_lex_ctx_name_first_s4[limit_index] ||
          !(gx_lex_ctx_pay_s4[limit_index] && !gx_lex_ctx_isval_s4[limit_index])) begin
        gx_lex_ctx_run_carried = 1'b0;
      end
      gx_lex_ctx_namelen_hit[limit_index] =
          gx_lex_ctx_run_carried &&
          (gx_lex_ctx_name_len_q == NAME_LEN_SAT - 1 - limit_index[NAME_LEN_W-1:0]);
      if (gx_lex_ctx_pay_s4[limit_index] && !gx_lex_ctx_isval_s4[limit_index]) begin
        if (gx_lex_ctx_name_first_s4[limit_index]) begin
          gx_lex_ctx_name_len_next = {{NAME_LEN_W - 1{1'b0}}, 1'b1};
        end else if (gx_lex_ctx_name_len_next != NAME_LEN_SAT) begin
          gx_lex_ctx_name_len_next = gx_lex_ctx_name_len_next + 1'b1;
        end
      end else begin
        gx_lex_ctx_name_len_next = {NAME_LEN_W{1'b0}};
      end

      // Count attributes, of which at most one starts in a group
      if (gx_lex_ctx_stag_first_s4[limit_index]) begin
        gx_lex_ctx_stag_seen     = 1'b1;
        gx_lex_ctx_attr_cnt_next = {ATTR_CNT_W{1'b0}};
      end
      gx_lex_ctx_attrs_hit[limit_index] =
          gx_lex_ctx_attr_first_s4[limit_index] && !gx_lex_ctx_stag_seen &&
          (gx_lex_ctx_attr_cnt_q == GX_ATTR_MAX);
      if (gx_lex_ctx_attr_first_s4[limit_index] && gx_lex_ctx_attr_cnt_next != ATTR_CNT_SAT) begin
        gx_lex_ctx_attr_cnt_next = gx_lex_ctx_attr_cnt_next + 1'b1;
      end

      // Match bytes 0 to 4 against "<?xml" for the declaration
      gx_lex_ctx_byte_off = {1'b0, gx_lex_ctx_off_s4[2:0]} + limit_index[3:0];
      gx_lex_ctx_decl_ok[limit_index] = gx_lex_ctx_decl && gx_lex_ctx_off_small &&
                                        (gx_lex_ctx_byte_off == 4'd5);
      for (prefix_index = 0; prefix_index < 5; prefix_index = prefix_index + 1) begin
        if (gx_lex_ctx_off_small && (gx_lex_ctx_byte_off == prefix_index[3:0]) &&
            (limit_index < gx_lex_ctx_count_s4) &&
            (gx_lex_ctx_data_s4[8*limit_index+:8] != DECL_PREFIX[8*prefix_index+:8])) begin
          gx_lex_ctx_decl = 1'b0;
        end
      end
    end
  end

  // Judge entity names at the ';'. The name bytes are the last bytes of the stream before
  // it, so the window is a slice of the previous four bytes and the group, and only the
  // name length needs logic.
  reg [8*GX_W-1:0] gx_lex_ctx_stream;
  wire [8*GX_W+31:0] gx_lex_ctx_history = {gx_lex_ctx_ent_q, gx_lex_ctx_stream};
  reg [GX_W-1:0] gx_lex_ctx_refname_hit;
  reg [31:0] gx_lex_ctx_window;
  reg [ENT_LEN_W-1:0] gx_lex_ctx_ent_len;
  reg [ENT_LEN_W-1:0] gx_lex_ctx_ent_len_next;
  integer entity_index;
  integer amp_index;
  always @(*) begin
    for (entity_index = 0; entity_index < GX_W; entity_index = entity_index + 1) begin
      gx_lex_ctx_stream[8*(GX_W-1-entity_index)+:8] = gx_lex_ctx_data_s4[8*entity_index+:8];
    end
    for (entity_index = 0; entity_index <= GX_W; entity_index = entity_index + 1) begin
      gx_lex_ctx_ent_len = sat_add(gx_lex_ctx_ent_len_q, entity_index[ENT_LEN_W-1:0]);
      for (amp_index = 0; amp_index < entity_index; amp_index = amp_index + 1) begin
        if (gx_lex_ctx_amp_s4[amp_index]) begin
          gx_lex_ctx_ent_len = entity_index[ENT_LEN_W-1:0] - amp_index[ENT_LEN_W-1:0] - 1'b1;
        end
      end
      if (entity_index == GX_W) begin
        gx_lex_ctx_ent_len_next = gx_lex_ctx_ent_len;
      end else begin
        gx_lex_ctx_window = gx_lex_ctx_history[8*(GX_W-entity_index)+:32];
        gx_lex_ctx_refname_hit[entity_index] =
            gx_lex_ctx_semi_ent_s4[entity_index] &&
            !(((gx_lex_ctx_ent_len == 3'd2) &&
               ((gx_lex_ctx_window[15:0] == "lt") || (gx_lex_ctx_window[15:0] == "gt"))) ||
              ((gx_lex_ctx_ent_len == 3'd3) && (gx_lex_ctx_window[23:0] == "amp")) ||
              ((gx_lex_ctx_ent_len == 3'd4) &&
               ((gx_lex_ctx_window == "apos") || (gx_lex_ctx_window == "quot"))));
      end
    end
  end

  // Add up the digit terms of the group's numeric run
  reg [15:0] gx_lex_ctx_num_value;
  reg [GX_W-1:0] gx_lex_ctx_semi_run;
  reg [2:0] gx_lex_ctx_num_count;
  reg gx_lex_ctx_num_first;
  integer digit_index;
  always @(*) begin
    gx_lex_ctx_num_value = 16'd0;
    gx_lex_ctx_num_count = 3'd0;
    gx_lex_ctx_num_first = 1'b0;
    for (digit_index = 0; digit_index < GX_W; digit_index = digit_index + 1) begin
      // Mark a ';' ahead of the group's digits, which ends the previous group's reference
      gx_lex_ctx_semi_run[digit_index] = gx_lex_ctx_num_count != 3'd0;
      gx_lex_ctx_num_value = gx_lex_ctx_num_value + gx_lex_ctx_digit_term_s4[16*digit_index+:16];
      if (gx_lex_ctx_digit_s4[digit_index]) begin
        gx_lex_ctx_num_count = gx_lex_ctx_num_count + 3'd1;
        if (gx_lex_ctx_digit_first_s4[digit_index]) gx_lex_ctx_num_first = 1'b1;
      end
    end
  end

  // Select the step of the reference value. A run that starts in the group selects nothing,
  // which leaves the digits alone.
  reg [NUM_SEL_W-1:0] gx_lex_ctx_num_sel;
  wire gx_lex_ctx_num_hex = |(gx_lex_ctx_digit_s4 & gx_lex_ctx_digit_hex_s4);
  integer select_index;
  always @(*) begin
    gx_lex_ctx_num_sel = {NUM_SEL_W{1'b0}};
    gx_lex_ctx_num_sel[NUM_HOLD] = gx_lex_ctx_num_count == 3'd0;
    for (select_index = 1; select_index <= 4; select_index = select_index + 1) begin
      if (gx_lex_ctx_num_count == select_index[2:0] && !gx_lex_ctx_num_first) begin
        gx_lex_ctx_num_sel[(gx_lex_ctx_num_hex?NUM_HEX : NUM_DEC)+select_index-1] = 1'b1;
      end
    end
  end

  // Resolve region checks and register the context results
  reg [GX_W-1:0] gx_lex_ctx_root_hit;
  reg [4*GX_W-1:0] gx_lex_ctx_code;
  integer resolve_index;
  always @(*) begin
    for (resolve_index = 0; resolve_index < GX_W; resolve_index = resolve_index + 1) begin
      gx_lex_ctx_root_hit[resolve_index] =
          (gx_lex_ctx_root_out_s4[resolve_index] &&
           (gx_lex_ctx_region_before[resolve_index] != REGION_IN)) ||
          (gx_lex_ctx_stag_first_s4[resolve_index] &&
           (gx_lex_ctx_region_before[resolve_index] == REGION_AFTER));
      gx_lex_ctx_code[4*resolve_index+:4] =
          ((gx_lex_ctx_code_s4[4*resolve_index+:4] == GX_MAL_DOCTYPE) &&
           (gx_lex_ctx_region_before[resolve_index] != REGION_BEFORE)) ?
          GX_MAL_SYNTAX : gx_lex_ctx_code_s4[4*resolve_index+:4];
    end
  end

  // Order the checks of one byte
  reg [GX_W-1:0] gx_lex_ctx_err;
  reg [4*GX_W-1:0] gx_lex_ctx_err_code;
  reg [2*GX_W-1:0] gx_lex_ctx_err_status;
  integer order_index;
  always @(*) begin
    for (order_index = 0; order_index < GX_W; order_index = order_index + 1) begin
      gx_lex_ctx_err[order_index] = 1'b1;
      gx_lex_ctx_err_status[2*order_index+:2] = GX_ST_MALFORMED;
      if (gx_lex_ctx_root_hit[order_index]) begin
        gx_lex_ctx_err_code[4*order_index+:4] = GX_MAL_ROOT;
      end else if (gx_lex_ctx_err_s4[order_index]) begin
        gx_lex_ctx_err_code[4*order_index+:4] = gx_lex_ctx_code[4*order_index+:4];
      end else if (gx_lex_ctx_xml_end_s4[order_index] && !gx_lex_ctx_decl_ok[order_index]) begin
        gx_lex_ctx_err_code[4*order_index+:4] = GX_MAL_XMLDECL;
      end else if (gx_lex_ctx_namelen_hit[order_index] && gx_lex_ctx_pay_s4[order_index] &&
                   !gx_lex_ctx_isval_s4[order_index]) begin
        gx_lex_ctx_err_code[4*order_index+:4]   = GX_OVF_NAMELEN;
        gx_lex_ctx_err_status[2*order_index+:2] = GX_ST_OVERFLOW;
      end else if (gx_lex_ctx_attrs_hit[order_index]) begin
        gx_lex_ctx_err_code[4*order_index+:4]   = GX_OVF_ATTRS;
        gx_lex_ctx_err_status[2*order_index+:2] = GX_ST_OVERFLOW;
      end else begin
        gx_lex_ctx_err[order_index] = 1'b0;
        gx_lex_ctx_err_code[4*order_index+:4] = GX_MAL_SYNTAX;
      end
    end
  end

  always @(posedge clk) begin
    if (gx_lex_ctx_adv) begin
      gx_lex_ctx_data_s5 <= gx_lex_ctx_data_s4;
      gx_lex_ctx_side_s5 <= gx_lex_ctx_side_s4;
      gx_lex_ctx_event_s5 <= gx_lex_ctx_event_s4;
      gx_lex_ctx_err_s5 <= gx_lex_ctx_err;
      gx_lex_ctx_code_s5 <= gx_lex_ctx_err_code;
      gx_lex_ctx_status_s5 <= gx_lex_ctx_err_status;
      gx_lex_ctx_pay_s5 <= gx_lex_ctx_pay_s4;
      gx_lex_ctx_isval_s5 <= gx_lex_ctx_isval_s4;
      gx_lex_ctx_refin_s5 <= gx_lex_ctx_refin_s4;
      gx_lex_ctx_name_first_s5 <= gx_lex_ctx_name_first_s4;
      gx_lex_ctx_semi_num_s5 <= gx_lex_ctx_semi_num_s4;
      gx_lex_ctx_semi_run_s5 <= gx_lex_ctx_semi_run;
      gx_lex_ctx_refname_s5 <= gx_lex_ctx_refname_hit;
      gx_lex_ctx_eof_s5 <= !(gx_lex_ctx_final_s4 && (gx_lex_ctx_region == REGION_AFTER));
      gx_lex_ctx_num_sel_s5 <= gx_lex_ctx_num_sel;
      // Add the ones of the negated copies of the value step
      gx_lex_ctx_num_value_s5  <= gx_lex_ctx_num_value +
                                  (gx_lex_ctx_num_sel[NUM_DEC+2] ? 16'd2 :
                                   gx_lex_ctx_num_sel[NUM_DEC+3] ? 16'd1 : 16'd0);
    end
  end

  // Advance the carried context and clear it at the document end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_lex_ctx_valid_s4   <= 1'b0;
      gx_lex_ctx_valid_s5   <= 1'b0;
      gx_lex_ctx_starts_s4  <= 2'd0;
      gx_lex_ctx_starts_s5  <= 2'd0;
      gx_lex_ctx_region_q   <= REGION_BEFORE;
      gx_lex_ctx_depth_q    <= {DEPTH_W{1'b0}};
      gx_lex_ctx_name_len_q <= {NAME_LEN_W{1'b0}};
      gx_lex_ctx_attr_cnt_q <= {ATTR_CNT_W{1'b0}};
      gx_lex_ctx_ent_q      <= 32'd0;
      gx_lex_ctx_ent_len_q  <= {ENT_LEN_W{1'b0}};
      gx_lex_ctx_decl_q     <= 1'b1;
    end else if (gx_lex_ctx_adv) begin
      gx_lex_ctx_valid_s4  <= gx_lex_ctx_valid_s3;
      gx_lex_ctx_valid_s5  <= gx_lex_ctx_valid_s4;
      gx_lex_ctx_starts_s4 <= gx_lex_ctx_valid_s3 ? gx_lex_ctx_starts_s3 : 2'd0;
      gx_lex_ctx_starts_s5 <= gx_lex_ctx_starts_s4;
      if (gx_lex_ctx_valid_s4) begin
        if (gx_lex_ctx_end_s4) begin
          gx_lex_ctx_region_q   <= REGION_BEFORE;
          gx_lex_ctx_depth_q    <= {DEPTH_W{1'b0}};
          gx_lex_ctx_name_len_q <= {NAME_LEN_W{1'b0}};
          gx_lex_ctx_attr_cnt_q <= {ATTR_CNT_W{1'b0}};
          gx_lex_ctx_ent_len_q  <= {ENT_LEN_W{1'b0}};
          gx_lex_ctx_decl_q     <= 1'b1;
        end else begin
          gx_lex_ctx_region_q   <= gx_lex_ctx_region;
          gx_lex_ctx_depth_q    <= gx_lex_ctx_depth_next;
          gx_lex_ctx_name_len_q <= gx_lex_ctx_name_len_next;
          gx_lex_ctx_attr_cnt_q <= gx_lex_ctx_attr_cnt_next;
          gx_lex_ctx_ent_len_q  <= gx_lex_ctx_ent_len_next;
          gx_lex_ctx_decl_q     <= gx_lex_ctx_decl;
        end
        gx_lex_ctx_ent_q <= gx_lex_ctx_history[31:0];
      end
    end
  end

  // Add to an entity name length, saturating where no known name is left
  function [ENT_LEN_W-1:0] sat_add;
    input [ENT_LEN_W-1:0] length;
    input [ENT_LEN_W-1:0] more;
    begin
      sat_add = ({1'b0, length} + {1'b0, more} >= {1'b0, ENT_LEN_SAT}) ? ENT_LEN_SAT :
                length + more;
    end
  endfunction

  // Weigh a digit by ten to the power of its place
  function [15:0] decimal_weight;
    input [3:0] digit;
    input [1:0] place;
    begin
      case (place)
        2'd0: decimal_weight = {12'd0, digit};
        2'd1: decimal_weight = {12'd0, digit} * 16'd10;
        2'd2: decimal_weight = {12'd0, digit} * 16'd100;
        default: decimal_weight = {12'd0, digit} * 16'd1000;
      endcase
    end
  endfunction

endmodule
