// Lexer syntax step for one byte
module gx_lex_step (
    input  wire [5:0] gx_lex_step_state,
    input  wire [7:0] gx_lex_step_byte,
    output reg  [5:0] gx_lex_step_next,
    output reg  [3:0] gx_lex_step_event,
    output reg        gx_lex_step_err,
    output reg  [3:0] gx_lex_step_code,
    output reg        gx_lex_step_pay,
    output reg        gx_lex_step_isval,
    output reg        gx_lex_step_refin,
    output reg        gx_lex_step_stag_first,
    output reg        gx_lex_step_attr_first,
    output reg        gx_lex_step_name_first,
    output reg        gx_lex_step_root_out,
    output reg        gx_lex_step_xml_end,
    output reg        gx_lex_step_depth_dn,
    output reg        gx_lex_step_amp,
    output reg        gx_lex_step_semi_ent,
    output reg        gx_lex_step_semi_num,
    output reg        gx_lex_step_digit,
    output reg        gx_lex_step_digit_first,
    output reg        gx_lex_step_digit_hex,
    output reg  [3:0] gx_lex_step_digit_value,
    output wire       gx_lex_step_final
);

  // The shared file holds the sizes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Encode the syntax states. Reference states carry their context in bits 5:3.
  localparam [5:0] ST_TEXT = 6'd0;
  localparam [5:0] ST_TEXT_RB1 = 6'd1;
  localparam [5:0] ST_TEXT_RB2 = 6'd2;
  localparam [5:0] ST_LT = 6'd3;
  localparam [5:0] ST_ETAG_START = 6'd4;
  localparam [5:0] ST_ETAG_NAME = 6'd5;
  localparam [5:0] ST_ETAG_WS = 6'd6;
  localparam [5:0] ST_BANG = 6'd7;
  localparam [5:0] ST_BANG_DASH = 6'd8;
  localparam [5:0] ST_CDO0 = 6'd9;
  localparam [5:0] ST_CDO1 = 6'd10;
  localparam [5:0] ST_CDO2 = 6'd11;
  localparam [5:0] ST_CDO3 = 6'd12;
  localparam [5:0] ST_CDO4 = 6'd13;
  localparam [5:0] ST_CDO5 = 6'd14;
  localparam [5:0] ST_COMMENT = 6'd15;
  localparam [5:0] ST_COM_DASH1 = 6'd16;
  localparam [5:0] ST_COM_DASH2 = 6'd17;
  localparam [5:0] ST_PI_START = 6'd18;
  localparam [5:0] ST_PIT_X = 6'd19;
  localparam [5:0] ST_PIT_XM = 6'd20;
  localparam [5:0] ST_PIT_XML = 6'd21;
  localparam [5:0] ST_PIT_NAME = 6'd22;
  localparam [5:0] ST_PI_TQ = 6'd23;
  localparam [5:0] ST_PI_BODY = 6'd24;
  localparam [5:0] ST_PI_Q = 6'd25;
  localparam [5:0] ST_CDATA = 6'd26;
  localparam [5:0] ST_CD_RB1 = 6'd27;
  localparam [5:0] ST_CD_RB2 = 6'd28;
  localparam [5:0] ST_STAG_NAME = 6'd29;
  localparam [5:0] ST_TAG_WS = 6'd30;
  localparam [5:0] ST_AFTER_VAL = 6'd31;
  localparam [5:0] ST_STAG_SLASH = 6'd32;
  localparam [5:0] ST_ATTR_NAME = 6'd33;
  localparam [5:0] ST_ATTR_WS = 6'd34;
  localparam [5:0] ST_ATTR_EQ = 6'd35;
  localparam [5:0] ST_AVAL_D = 6'd36;
  localparam [5:0] ST_AVAL_S = 6'd37;
  localparam [5:0] ST_ERR = 6'd38;

  // Encode the reference contexts and sub-states
  localparam [2:0] REF_TEXT = 3'b101;
  localparam [2:0] REF_DQ = 3'b110;
  localparam [2:0] REF_SQ = 3'b111;
  localparam [2:0] REF_AMP = 3'd0;
  localparam [2:0] REF_NAME = 3'd1;
  localparam [2:0] REF_HASH = 3'd2;
  localparam [2:0] REF_DEC = 3'd3;
  localparam [2:0] REF_HEXX = 3'd4;
  localparam [2:0] REF_HEX = 3'd5;

  wire [7:0] b = gx_lex_step_byte;
  wire [5:0] s = gx_lex_step_state;

  // Classify the byte
  wire is_ws = (b == 8'h20) | (b == 8'h09) | (b == 8'h0A) | (b == 8'h0D);
  wire is_digit = (b >= "0") & (b <= "9");
  wire is_lower_hex = (b >= "a") & (b <= "f");
  wire is_upper_hex = (b >= "A") & (b <= "F");
  wire is_hex = is_digit | is_lower_hex | is_upper_hex;
  wire is_start = ((b >= "A") & (b <= "Z")) | ((b >= "a") & (b <= "z")) | (b == "_") |
                  (b == ":") | b[7];
  wire is_name = is_start | is_digit | (b == ".") | (b == "-");
  wire [3:0] hex_value = is_digit ? b[3:0] : b[3:0] + 4'd9;

  wire in_ref = (s[5:3] == REF_TEXT) | (s[5:3] == REF_DQ) | (s[5:3] == REF_SQ);
  wire [5:0] ref_return = (s[5:3] == REF_TEXT) ? ST_TEXT :
                          (s[5:3] == REF_DQ) ? ST_AVAL_D : ST_AVAL_S;

  assign gx_lex_step_final = s == ST_TEXT;

  always @(*) begin
    gx_lex_step_next        = s;
    gx_lex_step_event       = GX_EV_NONE;
    gx_lex_step_err         = 1'b0;
    gx_lex_step_code        = GX_MAL_SYNTAX;
    gx_lex_step_pay         = 1'b0;
    gx_lex_step_isval       = 1'b0;
    gx_lex_step_refin       = 1'b0;
    gx_lex_step_stag_first  = 1'b0;
    gx_lex_step_attr_first  = 1'b0;
    gx_lex_step_name_first  = 1'b0;
    gx_lex_step_root_out    = 1'b0;
    gx_lex_step_xml_end     = 1'b0;
    gx_lex_step_depth_dn    = 1'b0;
    gx_lex_step_amp         = 1'b0;
    gx_lex_step_semi_ent    = 1'b0;
    gx_lex_step_semi_num    = 1'b0;
    gx_lex_step_digit       = 1'b0;
    gx_lex_step_digit_first = 1'b0;
    gx_lex_step_digit_hex   = 1'b0;
    gx_lex_step_digit_value = hex_value;

    if (in_ref) begin
      // Follow references in text and in both kinds of attribute value
      gx_lex_step_pay   = s[5:3] != REF_TEXT;
      gx_lex_step_isval = s[5:3] != REF_TEXT;
      gx_lex_step_refin = s[5:3] != REF_TEXT;
      gx_lex_step_code  = GX_MAL_REFSYNTAX;
      case (s[2:0])
        REF_AMP: begin
          if (is_start) begin
            gx_lex_step_next = {s[5:3], REF_NAME};
          end else if (b == "#") begin
            gx_lex_step_next = {s[5:3], REF_HASH};
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        REF_NAME: begin
          if (b == ";") begin
            gx_lex_step_next     = ref_return;
            gx_lex_step_semi_ent = 1'b1;
          end else if (!is_name) begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        REF_HASH: begin
          if (is_digit) begin
            gx_lex_step_next        = {s[5:3], REF_DEC};
            gx_lex_step_digit       = 1'b1;
            gx_lex_step_digit_first = 1'b1;
          end else if (b == "x") begin
            gx_lex_step_next = {s[5:3], REF_HEXX};
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        REF_DEC: begin
          if (is_digit) begin
            gx_lex_step_digit = 1'b1;
          end else if (b == ";") begin
            gx_lex_step_next     = ref_return;
            gx_lex_step_semi_num = 1'b1;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        REF_HEXX: begin
          if (is_hex) begin
            gx_lex_step_next        = {s[5:3], REF_HEX};
            gx_lex_step_digit       = 1'b1;
            gx_lex_step_digit_first = 1'b1;
            gx_lex_step_digit_hex   = 1'b1;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        REF_HEX: begin
          if (is_hex) begin
            gx_lex_step_digit     = 1'b1;
            gx_lex_step_digit_hex = 1'b1;
          end else if (b == ";") begin
            gx_lex_step_next     = ref_return;
            gx_lex_step_semi_num = 1'b1;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        default: begin
          gx_lex_step_next = ST_ERR;
        end
      endcase
    end else begin
      case (s)
        ST_TEXT, ST_TEXT_RB1, ST_TEXT_RB2: begin
          gx_lex_step_root_out = !is_ws & (b != "<");
          if (b == "<") begin
            gx_lex_step_next = ST_LT;
          end else if (b == "&") begin
            gx_lex_step_next = {REF_TEXT, REF_AMP};
            gx_lex_step_amp  = 1'b1;
          end else if (b == "]") begin
            gx_lex_step_next = (s == ST_TEXT) ? ST_TEXT_RB1 : ST_TEXT_RB2;
          end else if ((b == ">") && (s == ST_TEXT_RB2)) begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
            gx_lex_step_code = GX_MAL_CDEND;
          end else begin
            gx_lex_step_next = ST_TEXT;
          end
        end
        ST_LT: begin
          if (is_start) begin
            gx_lex_step_next       = ST_STAG_NAME;
            gx_lex_step_pay        = 1'b1;
            gx_lex_step_stag_first = 1'b1;
            gx_lex_step_name_first = 1'b1;
          end else if (b == "/") begin
            gx_lex_step_next     = ST_ETAG_START;
            gx_lex_step_root_out = 1'b1;
          end else if (b == "?") begin
            gx_lex_step_next = ST_PI_START;
          end else if (b == "!") begin
            gx_lex_step_next = ST_BANG;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_ETAG_START: begin
          if (is_start) begin
            gx_lex_step_next       = ST_ETAG_NAME;
            gx_lex_step_pay        = 1'b1;
            gx_lex_step_name_first = 1'b1;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_ETAG_NAME: begin
          if (is_name) begin
            gx_lex_step_pay = 1'b1;
          end else if (is_ws || b == ">") begin
            gx_lex_step_next     = is_ws ? ST_ETAG_WS : ST_TEXT;
            gx_lex_step_event    = GX_EV_ETAG;
            gx_lex_step_depth_dn = 1'b1;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_ETAG_WS: begin
          if (b == ">") begin
            gx_lex_step_next = ST_TEXT;
          end else if (!is_ws) begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_BANG: begin
          if (b == "-") begin
            gx_lex_step_next = ST_BANG_DASH;
          end else if (b == "[") begin
            gx_lex_step_next     = ST_CDO0;
            gx_lex_step_root_out = 1'b1;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
            if (b == "D") gx_lex_step_code = GX_MAL_DOCTYPE;
          end
        end
        ST_BANG_DASH: begin
          gx_lex_step_next = (b == "-") ? ST_COMMENT : ST_ERR;
          gx_lex_step_err  = b != "-";
        end
        ST_CDO0: begin
          gx_lex_step_next = (b == "C") ? ST_CDO1 : ST_ERR;
          gx_lex_step_err  = b != "C";
        end
        ST_CDO1: begin
          gx_lex_step_next = (b == "D") ? ST_CDO2 : ST_ERR;
          gx_lex_step_err  = b != "D";
        end
        ST_CDO2: begin
          gx_lex_step_next = (b == "A") ? ST_CDO3 : ST_ERR;
          gx_lex_step_err  = b != "A";
        end
        ST_CDO3: begin
          gx_lex_step_next = (b == "T") ? ST_CDO4 : ST_ERR;
          gx_lex_step_err  = b != "T";
        end
        ST_CDO4: begin
          gx_lex_step_next = (b == "A") ? ST_CDO5 : ST_ERR;
          gx_lex_step_err  = b != "A";
        end
        ST_CDO5: begin
          gx_lex_step_next = (b == "[") ? ST_CDATA : ST_ERR;
          gx_lex_step_err  = b != "[";
        end
        ST_COMMENT: begin
          if (b == "-") gx_lex_step_next = ST_COM_DASH1;
        end
        ST_COM_DASH1: begin
          gx_lex_step_next = (b == "-") ? ST_COM_DASH2 : ST_COMMENT;
        end
        ST_COM_DASH2: begin
          gx_lex_step_next = (b == ">") ? ST_TEXT : ST_ERR;
          gx_lex_step_err  = b != ">";
          gx_lex_step_code = GX_MAL_COMMENT;
        end
        ST_PI_START: begin
          if (b == "x" || b == "X") begin
            gx_lex_step_next = ST_PIT_X;
          end else if (is_start) begin
            gx_lex_step_next = ST_PIT_NAME;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_PIT_X, ST_PIT_XM, ST_PIT_XML, ST_PIT_NAME: begin
          if ((s == ST_PIT_X) && (b == "m" || b == "M")) begin
            gx_lex_step_next = ST_PIT_XM;
          end else if ((s == ST_PIT_XM) && (b == "l" || b == "L")) begin
            gx_lex_step_next = ST_PIT_XML;
          end else if (is_name) begin
            gx_lex_step_next = ST_PIT_NAME;
          end else if (is_ws || b == "?") begin
            gx_lex_step_next    = is_ws ? ST_PI_BODY : ST_PI_TQ;
            gx_lex_step_xml_end = s == ST_PIT_XML;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_PI_TQ: begin
          gx_lex_step_next = (b == ">") ? ST_TEXT : ST_ERR;
          gx_lex_step_err  = b != ">";
        end
        ST_PI_BODY: begin
          if (b == "?") gx_lex_step_next = ST_PI_Q;
        end
        ST_PI_Q: begin
          gx_lex_step_next = (b == ">") ? ST_TEXT : (b == "?") ? ST_PI_Q : ST_PI_BODY;
        end
        ST_CDATA: begin
          if (b == "]") gx_lex_step_next = ST_CD_RB1;
        end
        ST_CD_RB1: begin
          gx_lex_step_next = (b == "]") ? ST_CD_RB2 : ST_CDATA;
        end
        ST_CD_RB2: begin
          gx_lex_step_next = (b == ">") ? ST_TEXT : (b == "]") ? ST_CD_RB2 : ST_CDATA;
        end
        ST_STAG_NAME: begin
          if (is_name) begin
            gx_lex_step_pay = 1'b1;
          end else if (is_ws || b == "/") begin
            gx_lex_step_next  = is_ws ? ST_TAG_WS : ST_STAG_SLASH;
            gx_lex_step_event = GX_EV_STAG_NAME;
          end else if (b == ">") begin
            gx_lex_step_next  = ST_TEXT;
            gx_lex_step_event = GX_EV_STAG;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_TAG_WS, ST_AFTER_VAL: begin
          if (is_ws) begin
            gx_lex_step_next = ST_TAG_WS;
          end else if (is_start && s == ST_TAG_WS) begin
            gx_lex_step_next       = ST_ATTR_NAME;
            gx_lex_step_pay        = 1'b1;
            gx_lex_step_attr_first = 1'b1;
            gx_lex_step_name_first = 1'b1;
          end else if (b == "/") begin
            gx_lex_step_next = ST_STAG_SLASH;
          end else if (b == ">") begin
            gx_lex_step_next  = ST_TEXT;
            gx_lex_step_event = GX_EV_STAG_CLOSE;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_STAG_SLASH: begin
          if (b == ">") begin
            gx_lex_step_next     = ST_TEXT;
            gx_lex_step_event    = GX_EV_STAG_EMPTY;
            gx_lex_step_depth_dn = 1'b1;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_ATTR_NAME: begin
          if (is_name) begin
            gx_lex_step_pay = 1'b1;
          end else if (is_ws || b == "=") begin
            gx_lex_step_next  = is_ws ? ST_ATTR_WS : ST_ATTR_EQ;
            gx_lex_step_event = GX_EV_ATTR_NAME;
          end else begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_ATTR_WS: begin
          if (b == "=") begin
            gx_lex_step_next = ST_ATTR_EQ;
          end else if (!is_ws) begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_ATTR_EQ: begin
          if (b == 8'h22) begin
            gx_lex_step_next = ST_AVAL_D;
          end else if (b == 8'h27) begin
            gx_lex_step_next = ST_AVAL_S;
          end else if (!is_ws) begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end
        end
        ST_AVAL_D, ST_AVAL_S: begin
          if (b == ((s == ST_AVAL_D) ? 8'h22 : 8'h27)) begin
            gx_lex_step_next  = ST_AFTER_VAL;
            gx_lex_step_event = GX_EV_ATTR_VALUE;
          end else if (b == "<") begin
            gx_lex_step_next = ST_ERR;
            gx_lex_step_err  = 1'b1;
          end else begin
            gx_lex_step_pay   = 1'b1;
            gx_lex_step_isval = 1'b1;
            if (b == "&") begin
              gx_lex_step_next  = {(s == ST_AVAL_D) ? REF_DQ : REF_SQ, REF_AMP};
              gx_lex_step_refin = 1'b1;
              gx_lex_step_amp   = 1'b1;
            end
          end
        end
        default: begin
          gx_lex_step_next = ST_ERR;
        end
      endcase
    end
  end

endmodule
