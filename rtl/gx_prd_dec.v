// Predicate unit value decoder
module gx_prd_dec (
    clk,
    rst_n,
    gx_sym_tok_valid,
    gx_sym_tok_data,
    gx_sym_tok_nbytes,
    gx_sym_tok_isval,
    gx_sym_tok_refmask,
    gx_sym_tok_event,
    gx_sym_tok_off,
    gx_sym_tok_status,
    gx_sym_tok_code,
    gx_sym_tok_sym,
    gx_prd_tok_ready,
    gx_prd_dec_hold,
    gx_prd_dec_take,
    gx_prd_dec_valid_q,
    gx_prd_dec_bytes_q,
    gx_prd_dec_count_q,
    gx_prd_dec_event_q,
    gx_prd_dec_sym_q,
    gx_prd_dec_off_q,
    gx_prd_dec_status_q,
    gx_prd_dec_code_q,
    gx_prd_dec_busy,
    gx_prd_credit_ret
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GX_PRD_DEC_N = 4;
  localparam GX_PRD_CP_W = 21;

  localparam [7:0] GX_PRD_CH_TAB = 8'h09;
  localparam [7:0] GX_PRD_CH_LF = 8'h0A;
  localparam [7:0] GX_PRD_CH_CR = 8'h0D;
  localparam [7:0] GX_PRD_CH_SPACE = 8'h20;
  localparam [7:0] GX_PRD_CH_QUOT = 8'h22;
  localparam [7:0] GX_PRD_CH_HASH = 8'h23;
  localparam [7:0] GX_PRD_CH_AMP = 8'h26;
  localparam [7:0] GX_PRD_CH_APOS = 8'h27;
  localparam [7:0] GX_PRD_CH_SEMI = 8'h3B;
  localparam [7:0] GX_PRD_CH_LT = 8'h3C;
  localparam [7:0] GX_PRD_CH_GT = 8'h3E;
  localparam [7:0] GX_PRD_CH_LOWER_G = 8'h67;
  localparam [7:0] GX_PRD_CH_LOWER_L = 8'h6C;
  localparam [7:0] GX_PRD_CH_LOWER_P = 8'h70;
  localparam [7:0] GX_PRD_CH_LOWER_Q = 8'h71;
  localparam [7:0] GX_PRD_CH_LOWER_X = 8'h78;

  // Reference states
  localparam [2:0] GX_PRD_REF_NONE = 3'd0;
  localparam [2:0] GX_PRD_REF_AMP = 3'd1;
  localparam [2:0] GX_PRD_REF_NAME1 = 3'd2;
  localparam [2:0] GX_PRD_REF_NAMEN = 3'd3;
  localparam [2:0] GX_PRD_REF_HASH = 3'd4;
  localparam [2:0] GX_PRD_REF_DEC = 3'd5;
  localparam [2:0] GX_PRD_REF_HEX = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire gx_sym_tok_valid;
  input wire [8*GX_W-1:0] gx_sym_tok_data;
  input wire [2:0] gx_sym_tok_nbytes;
  input wire gx_sym_tok_isval;
  input wire [GX_W-1:0] gx_sym_tok_refmask;
  input wire [3:0] gx_sym_tok_event;
  input wire [GX_OFF_W-1:0] gx_sym_tok_off;
  input wire [1:0] gx_sym_tok_status;
  input wire [3:0] gx_sym_tok_code;
  input wire [GX_SYM_W-1:0] gx_sym_tok_sym;
  output wire gx_prd_tok_ready;
  input wire gx_prd_dec_hold;
  input wire gx_prd_dec_take;
  output reg gx_prd_dec_valid_q;
  output reg [8*GX_PRD_DEC_N-1:0] gx_prd_dec_bytes_q;
  output reg [2:0] gx_prd_dec_count_q;
  output reg [3:0] gx_prd_dec_event_q;
  output reg [GX_SYM_W-1:0] gx_prd_dec_sym_q;
  output reg [GX_OFF_W-1:0] gx_prd_dec_off_q;
  output reg [1:0] gx_prd_dec_status_q;
  output reg [3:0] gx_prd_dec_code_q;
  output wire gx_prd_dec_busy;
  output wire gx_prd_credit_ret;

  reg [2:0] gx_prd_byte_idx_q;
  reg gx_prd_pend_cr_q;
  reg [2:0] gx_prd_ref_state_q;
  reg [GX_PRD_CP_W-1:0] gx_prd_ref_value_q;
  reg [7:0] gx_prd_ref_first_q;
  reg [7:0] gx_prd_ref_second_q;
  reg gx_prd_drop_q;
  reg gx_prd_tag_open_q;
  reg gx_prd_in_doc_q;
  reg gx_prd_credit_q;
  reg gx_prd_run_q;

  integer i;

  // Mark the bytes present
  reg [GX_W-1:0] gx_prd_tok_live;
  always @* begin
    for (i = 0; i < GX_W; i = i + 1) begin
      gx_prd_tok_live[i] = ({29'd0, gx_sym_tok_nbytes} > i);
    end
  end

  // Take a token without reference bytes whole
  wire gx_prd_tok_plain = !gx_sym_tok_isval || ((gx_sym_tok_refmask & gx_prd_tok_live) == {GX_W{1'b0}});

  // Normalize a plain token
  reg [8*GX_PRD_DEC_N-1:0] gx_prd_fast_bytes;
  reg [2:0] gx_prd_fast_count;
  reg gx_prd_fast_cr;
  reg [7:0] gx_prd_fast_char;
  always @* begin
    gx_prd_fast_bytes = {8 * GX_PRD_DEC_N{1'b0}};
    gx_prd_fast_count = 3'd0;
    gx_prd_fast_cr = gx_prd_pend_cr_q;
    gx_prd_fast_char = 8'd0;
    for (i = 0; i < GX_W; i = i + 1) begin
      gx_prd_fast_char = gx_sym_tok_data[8*i+:8];
      if (gx_prd_tok_live[i]) begin
        if (!(gx_prd_fast_char == GX_PRD_CH_LF && gx_prd_fast_cr)) begin
          gx_prd_fast_bytes[8*gx_prd_fast_count+:8] =
              (gx_prd_fast_char == GX_PRD_CH_TAB || gx_prd_fast_char == GX_PRD_CH_LF ||
               gx_prd_fast_char == GX_PRD_CH_CR) ? GX_PRD_CH_SPACE : gx_prd_fast_char;
          gx_prd_fast_count = gx_prd_fast_count + 3'd1;
        end
        gx_prd_fast_cr = (gx_prd_fast_char == GX_PRD_CH_CR);
      end
    end
  end

  // Select the byte for a serial step
  reg [7:0] gx_prd_ser_char;
  reg gx_prd_ser_inref;
  always @* begin
    gx_prd_ser_char  = 8'd0;
    gx_prd_ser_inref = 1'b0;
    for (i = 0; i < GX_W; i = i + 1) begin
      if ({29'd0, gx_prd_byte_idx_q} == i) begin
        gx_prd_ser_char  = gx_sym_tok_data[8*i+:8];
        gx_prd_ser_inref = gx_sym_tok_refmask[i];
      end
    end
  end

  // Encode the character reference as UTF-8
  reg [31:0] gx_prd_utf8_bytes;
  reg [ 2:0] gx_prd_utf8_count;
  always @* begin
    if (gx_prd_ref_value_q[20:7] == 14'd0) begin
      gx_prd_utf8_bytes = {24'd0, 1'b0, gx_prd_ref_value_q[6:0]};
      gx_prd_utf8_count = 3'd1;
    end else if (gx_prd_ref_value_q[20:11] == 10'd0) begin
      gx_prd_utf8_bytes = {16'd0, 2'b10, gx_prd_ref_value_q[5:0], 3'b110, gx_prd_ref_value_q[10:6]};
      gx_prd_utf8_count = 3'd2;
    end else if (gx_prd_ref_value_q[20:16] == 5'd0) begin
      gx_prd_utf8_bytes = {
        8'd0,
        2'b10,
        gx_prd_ref_value_q[5:0],
        2'b10,
        gx_prd_ref_value_q[11:6],
        4'b1110,
        gx_prd_ref_value_q[15:12]
      };
      gx_prd_utf8_count = 3'd3;
    end else begin
      gx_prd_utf8_bytes = {
        2'b10,
        gx_prd_ref_value_q[5:0],
        2'b10,
        gx_prd_ref_value_q[11:6],
        2'b10,
        gx_prd_ref_value_q[17:12],
        5'b11110,
        gx_prd_ref_value_q[20:18]
      };
      gx_prd_utf8_count = 3'd4;
    end
  end

  // Name the predefined entity
  // The lexer has checked the name, so the first letter and, for a, the second decide it.
  reg [7:0] gx_prd_entity_char;
  always @* begin
    if (gx_prd_ref_first_q == GX_PRD_CH_LOWER_L) gx_prd_entity_char = GX_PRD_CH_LT;
    else if (gx_prd_ref_first_q == GX_PRD_CH_LOWER_G) gx_prd_entity_char = GX_PRD_CH_GT;
    else if (gx_prd_ref_first_q == GX_PRD_CH_LOWER_Q) gx_prd_entity_char = GX_PRD_CH_QUOT;
    else if (gx_prd_ref_second_q == GX_PRD_CH_LOWER_P) gx_prd_entity_char = GX_PRD_CH_APOS;
    else gx_prd_entity_char = GX_PRD_CH_AMP;
  end

  // Step one byte of a token with references
  wire [3:0] gx_prd_dec_digit = gx_prd_ser_char[3:0];
  wire [3:0] gx_prd_hex_digit = gx_prd_ser_char[6] ? gx_prd_ser_char[3:0] + 4'd9 : gx_prd_ser_char[3:0];
  reg [8*GX_PRD_DEC_N-1:0] gx_prd_ser_bytes;
  reg [2:0] gx_prd_ser_count;
  reg gx_prd_ser_cr;
  reg [2:0] gx_prd_ref_state_next;
  reg [GX_PRD_CP_W-1:0] gx_prd_ref_value_next;
  reg [7:0] gx_prd_ref_first_next;
  reg [7:0] gx_prd_ref_second_next;
  always @* begin
    gx_prd_ser_bytes = {8 * GX_PRD_DEC_N{1'b0}};
    gx_prd_ser_count = 3'd0;
    gx_prd_ser_cr = gx_prd_pend_cr_q;
    gx_prd_ref_state_next = gx_prd_ref_state_q;
    gx_prd_ref_value_next = gx_prd_ref_value_q;
    gx_prd_ref_first_next = gx_prd_ref_first_q;
    gx_prd_ref_second_next = gx_prd_ref_second_q;
    if (!gx_prd_ser_inref) begin
      if (!(gx_prd_ser_char == GX_PRD_CH_LF && gx_prd_pend_cr_q)) begin
        gx_prd_ser_bytes[7:0] = (gx_prd_ser_char == GX_PRD_CH_TAB ||
                                 gx_prd_ser_char == GX_PRD_CH_LF ||
                                 gx_prd_ser_char == GX_PRD_CH_CR) ? GX_PRD_CH_SPACE : gx_prd_ser_char;
        gx_prd_ser_count = 3'd1;
      end
      gx_prd_ser_cr = (gx_prd_ser_char == GX_PRD_CH_CR);
    end else begin
      gx_prd_ser_cr = 1'b0;
      if (gx_prd_ser_char == GX_PRD_CH_AMP) begin
        gx_prd_ref_state_next = GX_PRD_REF_AMP;
        gx_prd_ref_value_next = {GX_PRD_CP_W{1'b0}};
      end else if (gx_prd_ser_char == GX_PRD_CH_SEMI) begin
        gx_prd_ref_state_next = GX_PRD_REF_NONE;
        if (gx_prd_ref_state_q == GX_PRD_REF_DEC || gx_prd_ref_state_q == GX_PRD_REF_HEX) begin
          gx_prd_ser_bytes = gx_prd_utf8_bytes;
          gx_prd_ser_count = gx_prd_utf8_count;
        end else begin
          gx_prd_ser_bytes[7:0] = gx_prd_entity_char;
          gx_prd_ser_count = 3'd1;
        end
      end else begin
        case (gx_prd_ref_state_q)
          GX_PRD_REF_AMP: begin
            if (gx_prd_ser_char == GX_PRD_CH_HASH) begin
              gx_prd_ref_state_next = GX_PRD_REF_HASH;
            end else begin
              gx_prd_ref_state_next = GX_PRD_REF_NAME1;
              gx_prd_ref_first_next = gx_prd_ser_char;
            end
          end
          GX_PRD_REF_NAME1: begin
            gx_prd_ref_state_next  = GX_PRD_REF_NAMEN;
            gx_prd_ref_second_next = gx_prd_ser_char;
          end
          GX_PRD_REF_HASH: begin
            if (gx_prd_ser_char == GX_PRD_CH_LOWER_X) begin
              gx_prd_ref_state_next = GX_PRD_REF_HEX;
            end else begin
              gx_prd_ref_state_next = GX_PRD_REF_DEC;
              gx_prd_ref_value_next = {{(GX_PRD_CP_W - 4) {1'b0}}, gx_prd_dec_digit};
            end
          end
          GX_PRD_REF_DEC: begin
            gx_prd_ref_value_next = (gx_prd_ref_value_q << 3) + (gx_prd_ref_value_q << 1) +
                {{(GX_PRD_CP_W - 4) {1'b0}}, gx_prd_dec_digit};
          end
          GX_PRD_REF_HEX: begin
            gx_prd_ref_value_next = {gx_prd_ref_value_q[GX_PRD_CP_W-5:0], gx_prd_hex_digit};
          end
          default: begin
            gx_prd_ref_state_next = gx_prd_ref_state_q;
          end
        endcase
      end
    end
  end

  // Keep the input closed while in reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_prd_run_q <= 1'b0;
    else gx_prd_run_q <= 1'b1;
  end

  // Advance through the token
  wire gx_prd_dec_load = !gx_prd_dec_valid_q || gx_prd_dec_take;
  wire gx_prd_step = gx_prd_run_q && gx_sym_tok_valid && !gx_prd_dec_hold && gx_prd_dec_load;
  wire gx_prd_bytes_last = gx_prd_tok_plain ||
      ({1'b0, gx_prd_byte_idx_q} + 4'd1 >= {1'b0, gx_sym_tok_nbytes});
  assign gx_prd_tok_ready = gx_prd_step && (gx_prd_drop_q || gx_prd_bytes_last);

  wire gx_prd_has_event = (gx_sym_tok_event != GX_EV_NONE);
  wire [2:0] gx_prd_step_count = !gx_sym_tok_isval ? 3'd0 :
      gx_prd_tok_plain ? gx_prd_fast_count : gx_prd_ser_count;
  wire [8*GX_PRD_DEC_N-1:0] gx_prd_step_bytes = gx_prd_tok_plain ? gx_prd_fast_bytes : gx_prd_ser_bytes;

  // Track the reference and the literal CR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_prd_byte_idx_q <= 3'd0;
      gx_prd_pend_cr_q <= 1'b0;
      gx_prd_ref_state_q <= GX_PRD_REF_NONE;
      gx_prd_ref_value_q <= {GX_PRD_CP_W{1'b0}};
      gx_prd_ref_first_q <= 8'd0;
      gx_prd_ref_second_q <= 8'd0;
    end else if (gx_prd_step) begin
      if (gx_prd_drop_q || gx_prd_bytes_last) gx_prd_byte_idx_q <= 3'd0;
      else gx_prd_byte_idx_q <= gx_prd_byte_idx_q + 3'd1;
      if (gx_prd_tok_ready && (gx_prd_has_event || gx_prd_drop_q)) begin
        gx_prd_pend_cr_q   <= 1'b0;
        gx_prd_ref_state_q <= GX_PRD_REF_NONE;
      end else if (gx_sym_tok_isval) begin
        if (gx_prd_tok_plain) begin
          gx_prd_pend_cr_q <= gx_prd_fast_cr;
        end else begin
          gx_prd_pend_cr_q <= gx_prd_ser_cr;
          gx_prd_ref_state_q <= gx_prd_ref_state_next;
          gx_prd_ref_value_q <= gx_prd_ref_value_next;
          gx_prd_ref_first_q <= gx_prd_ref_first_next;
          gx_prd_ref_second_q <= gx_prd_ref_second_next;
        end
      end
    end
  end

  // Follow the document, the open tag and the drop
  wire gx_prd_tok_fire = gx_prd_tok_ready;
  wire [3:0] gx_prd_event = gx_sym_tok_event;
  wire gx_prd_is_stag = (gx_prd_event == GX_EV_STAG_NAME) || (gx_prd_event == GX_EV_STAG);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_prd_drop_q <= 1'b0;
      gx_prd_tag_open_q <= 1'b0;
      gx_prd_in_doc_q <= 1'b0;
      gx_prd_credit_q <= 1'b0;
    end else begin
      gx_prd_credit_q <= 1'b0;
      if (gx_prd_tok_fire) begin
        gx_prd_in_doc_q <= (gx_prd_event != GX_EV_DOC_END);
        if (gx_prd_drop_q) begin
          gx_prd_credit_q <= gx_prd_is_stag;
          if (gx_prd_event == GX_EV_DOC_END) gx_prd_drop_q <= 1'b0;
        end else begin
          // Return the credit of a tag left open by the exception, because its START never leaves
          if (gx_prd_event == GX_EV_EXC) begin
            gx_prd_drop_q   <= 1'b1;
            gx_prd_credit_q <= gx_prd_tag_open_q;
          end
          // Open on the tag name and close on the tag end, an exception or the document end
          gx_prd_tag_open_q <= (gx_prd_event == GX_EV_STAG_NAME) ||
              (gx_prd_tag_open_q && gx_prd_event != GX_EV_STAG_CLOSE &&
               gx_prd_event != GX_EV_STAG_EMPTY && gx_prd_event != GX_EV_EXC &&
               gx_prd_event != GX_EV_DOC_END);
        end
      end
    end
  end
  assign gx_prd_credit_ret = gx_prd_credit_q;

  // Hand decoded bytes and events on
  wire gx_prd_item_event = gx_prd_tok_fire && (gx_prd_drop_q ? (gx_prd_event == GX_EV_DOC_END) :
      gx_prd_has_event);
  wire gx_prd_item_valid = gx_prd_step &&
      (gx_prd_item_event || (!gx_prd_drop_q && gx_prd_step_count != 3'd0));
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_prd_dec_valid_q <= 1'b0;
      gx_prd_dec_count_q <= 3'd0;
      gx_prd_dec_event_q <= GX_EV_NONE;
    end else if (gx_prd_dec_load) begin
      gx_prd_dec_valid_q <= gx_prd_item_valid;
      gx_prd_dec_count_q <= gx_prd_drop_q ? 3'd0 : gx_prd_step_count;
      gx_prd_dec_event_q <= gx_prd_item_event ? gx_prd_event : GX_EV_NONE;
    end
  end

  always @(posedge clk) begin
    if (gx_prd_dec_load && gx_prd_item_valid) begin
      gx_prd_dec_bytes_q  <= gx_prd_step_bytes;
      gx_prd_dec_sym_q    <= gx_sym_tok_sym;
      gx_prd_dec_off_q    <= gx_sym_tok_off;
      gx_prd_dec_status_q <= gx_sym_tok_status;
      gx_prd_dec_code_q   <= gx_sym_tok_code;
    end
  end

  assign gx_prd_dec_busy = gx_prd_in_doc_q || gx_prd_dec_valid_q;

endmodule
