// Predicate unit event and match proof
module gx_prd_props #(
    parameter int W = 1,
    parameter int SYM_W = 11,
    parameter int NSYM_W = 10,
    parameter int SYMS = 1024,
    parameter int PRED_W = 8,
    parameter int PVAL_W = 272
) (
    input logic              clk,
    input logic              rst_n,
    input logic              gx_sym_tok_valid,
    input logic [   8*W-1:0] gx_sym_tok_data,
    input logic [       2:0] gx_sym_tok_nbytes,
    input logic              gx_sym_tok_isval,
    input logic [     W-1:0] gx_sym_tok_refmask,
    input logic [       3:0] gx_sym_tok_event,
    input logic [      24:0] gx_sym_tok_off,
    input logic [       1:0] gx_sym_tok_status,
    input logic [       3:0] gx_sym_tok_code,
    input logic [ SYM_W-1:0] gx_sym_tok_sym,
    input logic              gx_prd_tok_ready,
    input logic              gx_prd_te_valid,
    input logic [       2:0] gx_prd_te_kind,
    input logic [ SYM_W-1:0] gx_prd_te_sym,
    input logic [PRED_W-1:0] gx_prd_te_pred,
    input logic              gx_prd_te_empty,
    input logic [      24:0] gx_prd_te_off,
    input logic [       1:0] gx_prd_te_status,
    input logic [       3:0] gx_prd_te_code,
    input logic              gx_nfa_te_ready,
    input logic              gx_csr_tbl_req,
    input logic              gx_prd_idle,
    input logic              gx_prd_dec_valid_q,
    input logic              gx_prd_acc_take,
    input logic [       3:0] gx_prd_dec_event_q,
    input logic [      31:0] gx_prd_dec_bytes_q,
    input logic [       2:0] gx_prd_dec_count_q,
    input logic [ SYM_W-1:0] gx_prd_dec_sym_q,
    input logic              gx_prd_seq_read,
    input logic [PRED_W-1:0] gx_prd_seq_pred,
    input logic [PVAL_W-1:0] gx_prd_value_rdata
);

  localparam logic [3:0] EV_NONE = 4'd0;
  localparam logic [3:0] EV_STAG_NAME = 4'd1;
  localparam logic [3:0] EV_STAG = 4'd2;
  localparam logic [3:0] EV_ATTR_NAME = 4'd3;
  localparam logic [3:0] EV_ATTR_VALUE = 4'd4;
  localparam logic [3:0] EV_STAG_CLOSE = 4'd5;
  localparam logic [3:0] EV_STAG_EMPTY = 4'd6;
  localparam logic [3:0] EV_ETAG = 4'd7;
  localparam logic [3:0] EV_DOC_END = 4'd8;
  localparam logic [3:0] EV_EXC = 4'd9;
  localparam logic [2:0] TE_PRED = 3'd1;
  localparam logic [2:0] TE_START = 3'd2;
  localparam logic [2:0] TE_END = 3'd3;
  localparam logic [2:0] TE_DOC_END = 3'd4;
  localparam logic [2:0] TE_EXC = 3'd5;
  localparam int ATTR_MAX = 32;
  localparam int VALUE_MAX = 32;
  localparam int COUNT_W = 6;

  // Choose the witnesses. The flops have no initial value and hold it, so the solver may pick
  // any value at the start of the trace: an event of the expected stream, a start tag, and a
  // predicate with the value entry that the memory holds for it.
  logic [COUNT_W-1:0] witness_event;
  logic [COUNT_W-1:0] witness_tag;
  logic [ PRED_W-1:0] witness_pred;
  logic [ PVAL_W-1:0] witness_entry;
  always @(posedge clk) begin
    witness_event <= witness_event;
    witness_tag   <= witness_tag;
    witness_pred  <= witness_pred;
    witness_entry <= witness_entry;
  end

  logic [NSYM_W-1:0] entry_sym;
  logic [       5:0] entry_len;
  logic [     255:0] entry_value;
  assign entry_sym   = witness_entry[262+:NSYM_W];
  assign entry_len   = witness_entry[256+:6];
  assign entry_value = witness_entry[255:0];

  // Reset once at the start of the trace
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  restart_once :
  assume property (@(posedge clk) started == rst_n);

  // Leave the table bus idle, because requests come only while the block is drained
  table_idle :
  assume property (@(posedge clk) !gx_csr_tbl_req);

  // Hold a stalled token, as the handshake requires
  logic            tok_take;
  logic            tok_stalled = 1'b0;
  logic [9*W+70:0] tok_fields;
  logic [9*W+70:0] held_fields;
  assign tok_take = gx_sym_tok_valid && gx_prd_tok_ready && rst_n;
  assign tok_fields = {
    gx_sym_tok_data,
    gx_sym_tok_refmask,
    gx_sym_tok_nbytes,
    gx_sym_tok_isval,
    gx_sym_tok_event,
    gx_sym_tok_off,
    gx_sym_tok_status,
    gx_sym_tok_code,
    {(32 - SYM_W) {1'b0}},
    gx_sym_tok_sym
  };
  always @(posedge clk) begin
    tok_stalled <= gx_sym_tok_valid && !gx_prd_tok_ready && rst_n;
    held_fields <= tok_fields;
  end

  tok_held :
  assume property (@(posedge clk) !tok_stalled || (gx_sym_tok_valid && tok_fields == held_fields));

  // Follow the token grammar of a start tag and its attributes
  logic             exc_in = 1'b0;
  logic             tag_open = 1'b0;
  logic             in_value = 1'b0;
  logic [      5:0] attrs_in = '0;
  logic [SYM_W-1:0] tag_sym = '0;

  always @(posedge clk) begin
    if (tok_take) begin
      if (exc_in) begin
        if (gx_sym_tok_event == EV_DOC_END) exc_in <= 1'b0;
      end else begin
        case (gx_sym_tok_event)
          EV_STAG_NAME: begin
            tag_open <= 1'b1;
            attrs_in <= '0;
            tag_sym  <= gx_sym_tok_sym;
          end
          EV_ATTR_NAME: begin
            in_value <= 1'b1;
            attrs_in <= attrs_in + 6'd1;
          end
          EV_ATTR_VALUE: in_value <= 1'b0;
          EV_STAG_CLOSE, EV_STAG_EMPTY: tag_open <= 1'b0;
          EV_EXC: begin
            exc_in   <= 1'b1;
            tag_open <= 1'b0;
            in_value <= 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  // Assume tokens as the resolver forms them, and anything after an exception
  tok_format :
  assume property (@(posedge clk)
      !gx_sym_tok_valid ||
      (gx_sym_tok_event <= EV_EXC && gx_sym_tok_nbytes <= 3'(W) &&
       (gx_sym_tok_nbytes != 3'd0 || (gx_sym_tok_data == '0 && gx_sym_tok_refmask == '0)) &&
       (exc_in ||
        ((gx_sym_tok_nbytes == 3'd0 ||
          (gx_sym_tok_isval && gx_sym_tok_event inside {EV_NONE, EV_ATTR_VALUE})) &&
         (gx_sym_tok_event != EV_NONE || (gx_sym_tok_nbytes != 3'd0 && in_value)) &&
         (!(gx_sym_tok_event inside {EV_STAG_NAME, EV_STAG, EV_ETAG, EV_DOC_END}) ||
          !tag_open) &&
         (gx_sym_tok_event != EV_ATTR_NAME ||
          (tag_open && !in_value && attrs_in < 6'(ATTR_MAX))) &&
         (gx_sym_tok_event != EV_ATTR_VALUE || in_value) &&
         (!(gx_sym_tok_event inside {EV_STAG_CLOSE, EV_STAG_EMPTY}) ||
          (tag_open && !in_value))))));

  // Record the witness event of the expected stream
  logic               expect_event;
  logic [COUNT_W-1:0] events_in = '0;
  logic [COUNT_W-1:0] events_out = '0;
  logic               witness_known = 1'b0;
  logic [        2:0] witness_kind;
  logic [  SYM_W-1:0] witness_sym;
  logic               witness_empty;
  logic [       24:0] witness_off;
  logic [        1:0] witness_status;
  logic [        3:0] witness_code;
  assign expect_event = tok_take && (exc_in ? gx_sym_tok_event == EV_DOC_END :
      gx_sym_tok_event inside {EV_STAG, EV_STAG_CLOSE, EV_STAG_EMPTY, EV_ETAG, EV_DOC_END, EV_EXC});

  always @(posedge clk) begin
    if (expect_event) begin
      events_in <= events_in + 1'b1;
      if (events_in == witness_event) begin
        witness_known <= 1'b1;
        witness_sym <= (gx_sym_tok_event == EV_STAG) ? gx_sym_tok_sym : tag_sym;
        witness_empty <= gx_sym_tok_event == EV_STAG_EMPTY;
        witness_off <= gx_sym_tok_off;
        witness_status <= gx_sym_tok_status;
        witness_code <= gx_sym_tok_code;
        case (gx_sym_tok_event)
          EV_ETAG: witness_kind <= TE_END;
          EV_DOC_END: witness_kind <= TE_DOC_END;
          EV_EXC: witness_kind <= TE_EXC;
          default: witness_kind <= TE_START;
        endcase
      end
    end
  end

  // Count the events out
  logic te_take;
  logic event_out;
  logic pred_out;
  assign te_take   = gx_prd_te_valid && gx_nfa_te_ready && rst_n;
  assign event_out = te_take && gx_prd_te_kind != TE_PRED;
  assign pred_out  = te_take && gx_prd_te_kind == TE_PRED;

  always @(posedge clk) begin
    if (event_out) events_out <= events_out + 1'b1;
  end

  // Check the tag event handshake and kinds
  logic              te_stalled = 1'b0;
  logic [SYM_W+34:0] te_fields;
  logic [SYM_W+34:0] te_held_fields;
  assign te_fields = {
    gx_prd_te_kind,
    gx_prd_te_sym,
    gx_prd_te_empty,
    gx_prd_te_off,
    gx_prd_te_status,
    gx_prd_te_code
  };
  always @(posedge clk) begin
    te_stalled <= gx_prd_te_valid && !gx_nfa_te_ready && rst_n;
    te_held_fields <= te_fields;
  end

  te_held :
  assert property (@(posedge clk)
      !(rst_n && te_stalled) || (gx_prd_te_valid && te_fields == te_held_fields));

  te_kind_known :
  assert property (@(posedge clk)
      !(rst_n && gx_prd_te_valid) || (gx_prd_te_kind >= TE_PRED && gx_prd_te_kind <= TE_EXC));

  // Check that every event out answers one expected event, in order and with its fields
  event_expected :
  assert property (@(posedge clk) !event_out || events_out < events_in);

  event_in_order :
  assert property (@(posedge clk)
      !(event_out && events_out == witness_event) ||
      (witness_known && gx_prd_te_kind == witness_kind &&
       (witness_kind != TE_START ||
        (gx_prd_te_sym == witness_sym && gx_prd_te_empty == witness_empty &&
         gx_prd_te_off == witness_off)) &&
       (witness_kind != TE_DOC_END || gx_prd_te_off == witness_off) &&
       (witness_kind != TE_EXC ||
        (gx_prd_te_off == witness_off && gx_prd_te_status == witness_status &&
         gx_prd_te_code == witness_code))));

  // Check that an idle unit owes no event
  nothing_lost :
  assert property (@(posedge clk) !(rst_n && gx_prd_idle) || events_out == events_in);

  // Decode stage: follow the attributes and the values of each tag
  logic               item_take;
  logic [ SYM_W-1:0]  value_sym = '0;
  logic [        5:0] value_len = '0;
  logic [      255:0] value_bytes = '0;
  logic [        5:0] value_len_next;
  logic [      255:0] value_bytes_next;
  logic               value_is_entry;
  logic [COUNT_W-1:0] tags_in = '0;
  logic [        5:0] tag_attrs = '0;
  logic               tag_has_entry = 1'b0;
  logic               witness_tag_known = 1'b0;
  logic [        5:0] witness_tag_attrs = '0;
  logic               witness_tag_entry = 1'b0;
  assign item_take = gx_prd_dec_valid_q && gx_prd_acc_take && rst_n;

  always @* begin
    value_bytes_next = value_bytes;
    for (int k = 0; k < 4; k++) begin
      if (k < 32'(gx_prd_dec_count_q) && 32'(value_len) + k < VALUE_MAX)
        value_bytes_next[8*(32'(value_len)+k)+:8] = gx_prd_dec_bytes_q[8*k+:8];
    end
    value_len_next = (32'(value_len) + 32'(gx_prd_dec_count_q) > 63) ? 6'd63 :
        value_len + 6'(gx_prd_dec_count_q);
  end

  // A value satisfies the witness predicate when symbol, length and every byte agree
  always @* begin
    value_is_entry = value_sym < SYM_W'(SYMS) && value_sym[NSYM_W-1:0] == entry_sym &&
        value_len_next == entry_len && value_len_next <= 6'(VALUE_MAX);
    for (int k = 0; k < VALUE_MAX; k++) begin
      if (k < 32'(value_len_next) && value_bytes_next[8*k+:8] != entry_value[8*k+:8])
        value_is_entry = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (item_take) begin
      if (gx_prd_dec_event_q == EV_ATTR_NAME) begin
        value_sym   <= gx_prd_dec_sym_q;
        value_len   <= '0;
        value_bytes <= '0;
      end else begin
        value_len   <= value_len_next;
        value_bytes <= value_bytes_next;
      end
      case (gx_prd_dec_event_q)
        EV_STAG_NAME, EV_EXC, EV_DOC_END: begin
          tag_attrs <= '0;
          tag_has_entry <= 1'b0;
        end
        EV_ATTR_VALUE: begin
          tag_attrs <= tag_attrs + 6'd1;
          if (value_is_entry) tag_has_entry <= 1'b1;
        end
        EV_STAG, EV_STAG_CLOSE, EV_STAG_EMPTY: begin
          tags_in <= tags_in + 1'b1;
          if (tags_in == witness_tag) begin
            witness_tag_known <= 1'b1;
            witness_tag_attrs <= (gx_prd_dec_event_q == EV_STAG) ? 6'd0 : tag_attrs;
            witness_tag_entry <= (gx_prd_dec_event_q != EV_STAG) && tag_has_entry;
          end
          tag_attrs <= '0;
          tag_has_entry <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  // Give the witness entry as the memory response to every read of the witness predicate.
  // Responses to reads of other entries and data outside a response stay free.
  logic              read_1 = 1'b0;
  logic              read_2 = 1'b0;
  logic [PRED_W-1:0] read_addr_1;
  logic [PRED_W-1:0] read_addr_2;
  always @(posedge clk) begin
    read_1 <= gx_prd_seq_read && rst_n;
    read_2 <= read_1;
    read_addr_1 <= gx_prd_seq_pred;
    read_addr_2 <= read_addr_1;
  end

  value_entry_stored :
  assume property (@(posedge clk)
      !(read_2 && read_addr_2 == witness_pred) || gx_prd_value_rdata == witness_entry);

  // Count the PRED items of each start tag on the output
  logic [COUNT_W-1:0] starts_out = '0;
  logic [        6:0] preds_run = '0;
  logic [        5:0] witness_tag_preds = '0;
  always @(posedge clk) begin
    if (te_take) begin
      preds_run <= pred_out ? preds_run + 7'd1 : 7'd0;
      if (gx_prd_te_kind == TE_START) starts_out <= starts_out + 1'b1;
      if (pred_out && starts_out == witness_tag) witness_tag_preds <= witness_tag_preds + 6'd1;
    end
  end

  // Check that no tag gets more than 32 PRED items
  preds_within_limit :
  assert property (@(posedge clk) preds_run <= 7'(ATTR_MAX));

  // Check that a PRED item of the witness tag leaves only after the tag closed, and that the
  // tag has more attributes than PRED items sent
  preds_per_attribute :
  assert property (@(posedge clk)
      !(pred_out && starts_out == witness_tag) ||
      (witness_tag_known && witness_tag_preds < witness_tag_attrs));

  // Check that the witness predicate is sent only for a tag with a value equal to its entry
  pred_matches_entry :
  assert property (@(posedge clk)
      !(pred_out && starts_out == witness_tag && gx_prd_te_pred == witness_pred) ||
      witness_tag_entry);

  // Reach a compare against the witness entry, the witness predicate sent, and a document end
  // after an exception
  logic exc_out = 1'b0;
  always @(posedge clk) begin
    if (event_out) exc_out <= gx_prd_te_kind == TE_EXC;
  end

  witness_entry_read :
  cover property (@(posedge clk) read_2 && read_addr_2 == witness_pred);

  witness_pred_sent :
  cover property (@(posedge clk) pred_out && gx_prd_te_pred == witness_pred && witness_tag_entry &&
                  starts_out == witness_tag);

  doc_end_after_exc :
  cover property (@(posedge clk) event_out && gx_prd_te_kind == TE_DOC_END && exc_out);

endmodule

bind gx_prd gx_prd_props #(
    .W     (GX_W),
    .SYM_W (GX_SYM_W),
    .NSYM_W(GX_NSYM_W),
    .SYMS  (GX_SYMS),
    .PRED_W(GX_PRED_W),
    .PVAL_W(GX_PVAL_W)
) u_gx_prd_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .gx_sym_tok_valid  (gx_sym_tok_valid),
    .gx_sym_tok_data   (gx_sym_tok_data),
    .gx_sym_tok_nbytes (gx_sym_tok_nbytes),
    .gx_sym_tok_isval  (gx_sym_tok_isval),
    .gx_sym_tok_refmask(gx_sym_tok_refmask),
    .gx_sym_tok_event  (gx_sym_tok_event),
    .gx_sym_tok_off    (gx_sym_tok_off),
    .gx_sym_tok_status (gx_sym_tok_status),
    .gx_sym_tok_code   (gx_sym_tok_code),
    .gx_sym_tok_sym    (gx_sym_tok_sym),
    .gx_prd_tok_ready  (gx_prd_tok_ready),
    .gx_prd_te_valid   (gx_prd_te_valid),
    .gx_prd_te_kind    (gx_prd_te_kind),
    .gx_prd_te_sym     (gx_prd_te_sym),
    .gx_prd_te_pred    (gx_prd_te_pred),
    .gx_prd_te_empty   (gx_prd_te_empty),
    .gx_prd_te_off     (gx_prd_te_off),
    .gx_prd_te_status  (gx_prd_te_status),
    .gx_prd_te_code    (gx_prd_te_code),
    .gx_nfa_te_ready   (gx_nfa_te_ready),
    .gx_csr_tbl_req    (gx_csr_tbl_req),
    .gx_prd_idle       (gx_prd_idle),
    .gx_prd_dec_valid_q(gx_prd_dec_valid_q),
    .gx_prd_acc_take   (gx_prd_acc_take),
    .gx_prd_dec_event_q(gx_prd_dec_event_q),
    .gx_prd_dec_bytes_q(gx_prd_dec_bytes_q),
    .gx_prd_dec_count_q(gx_prd_dec_count_q),
    .gx_prd_dec_sym_q  (gx_prd_dec_sym_q),
    .gx_prd_seq_read   (gx_prd_seq_read),
    .gx_prd_seq_pred   (gx_prd_seq_pred),
    .gx_prd_value_rdata(gx_prd_value_rdata)
);
