// Predicate unit event and match properties
module gx_prd_props_sva #(
    parameter int SYM_W = 14,
    parameter int NSYM_W = 13,
    parameter int SYMS = 8192,
    parameter int PRED_W = 11,
    parameter int PVAL_W = 275
) (
    input logic              clk,
    input logic              rst_n,
    input logic              gx_sym_tok_valid,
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

  typedef struct packed {
    logic [2:0]       kind;
    logic [SYM_W-1:0] sym;
    logic             empty;
    logic [24:0]      off;
    logic [1:0]       status;
    logic [3:0]       code;
  } tag_event_t;

  // The value of one attribute as the entry of its predicate holds it, and whether it is
  // looked up at all (known symbol, at most 32 bytes)
  typedef logic [NSYM_W+6+8*VALUE_MAX:0] value_t;

  wire tok_take = gx_sym_tok_valid && gx_prd_tok_ready;
  wire te_take = gx_prd_te_valid && gx_nfa_te_ready;
  wire item_take = gx_prd_dec_valid_q && gx_prd_acc_take;

  // Queue the expected events and the values of each closed tag. The formatter aligns queues
  // with the wires above, so they are left out of it.
  // verilog_format: off
  tag_event_t  expected[$];
  value_t      open_values[$];
  value_t      closed_values[$];
  int          closed_counts[$];
  logic [PVAL_W-1:0] entries[logic [PRED_W-1:0]];
  // verilog_format: on

  logic        exc_in;
  logic [SYM_W-1:0] tag_sym;
  logic [SYM_W-1:0] value_sym;
  int          value_len;
  logic [8*VALUE_MAX-1:0] value_bytes;
  int          preds_run;
  int          tag_preds;
  logic        read_1;
  logic        read_2;
  logic [PRED_W-1:0] read_addr_1;
  logic [PRED_W-1:0] read_addr_2;
  logic        event_wrong;
  logic        event_unexpected;
  logic        pred_without_tag;
  logic        pred_over_attrs;
  logic        pred_unmatched;

  function automatic value_t pack_value(logic [SYM_W-1:0] sym, int len,
                                        logic [8*VALUE_MAX-1:0] bytes);
    logic [8*VALUE_MAX-1:0] kept = '0;
    for (int k = 0; k < VALUE_MAX && k < len; k++) kept[8*k+:8] = bytes[8*k+:8];
    return {sym < SYM_W'(SYMS) && len <= VALUE_MAX, sym[NSYM_W-1:0], 6'(len), kept};
  endfunction

  // Compare an entry only in the fields the predicate rule names
  function automatic bit entry_equal(value_t value, logic [PVAL_W-1:0] entry);
    int len = int'(entry[8*VALUE_MAX+:6]);
    if (!value[NSYM_W+6+8*VALUE_MAX]) return 1'b0;
    if (entry[8*VALUE_MAX+6+:NSYM_W] != value[8*VALUE_MAX+6+:NSYM_W]) return 1'b0;
    if (entry[8*VALUE_MAX+:6] != value[8*VALUE_MAX+:6] || len > VALUE_MAX) return 1'b0;
    for (int k = 0; k < len; k++) if (entry[8*k+:8] != value[8*k+:8]) return 1'b0;
    return 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      open_values.delete();
      closed_values.delete();
      closed_counts.delete();
      entries.delete();
      exc_in <= 1'b0;
      tag_sym <= '0;
      value_sym <= '0;
      value_len <= 0;
      value_bytes <= '0;
      preds_run <= 0;
      tag_preds <= 0;
      read_1 <= 1'b0;
      read_2 <= 1'b0;
      event_wrong <= 1'b0;
      event_unexpected <= 1'b0;
      pred_without_tag <= 1'b0;
      pred_over_attrs <= 1'b0;
      pred_unmatched <= 1'b0;
    end else begin
      event_wrong <= 1'b0;
      event_unexpected <= 1'b0;
      pred_without_tag <= 1'b0;
      pred_over_attrs <= 1'b0;
      pred_unmatched <= 1'b0;

      // Expect one tag event for each start tag end, end tag, document end and exception
      if (tok_take) begin
        automatic tag_event_t item;
        item = '{kind: TE_START, sym: tag_sym, empty: gx_sym_tok_event == EV_STAG_EMPTY,
                 off: gx_sym_tok_off, status: gx_sym_tok_status, code: gx_sym_tok_code};
        if (exc_in) begin
          if (gx_sym_tok_event == EV_DOC_END) begin
            exc_in <= 1'b0;
            item.kind = TE_DOC_END;
            expected.push_back(item);
          end
        end else begin
          case (gx_sym_tok_event)
            EV_STAG_NAME: tag_sym <= gx_sym_tok_sym;
            EV_STAG: begin
              item.sym = gx_sym_tok_sym;
              expected.push_back(item);
            end
            EV_STAG_CLOSE, EV_STAG_EMPTY: expected.push_back(item);
            EV_ETAG: begin
              item.kind = TE_END;
              expected.push_back(item);
            end
            EV_DOC_END: begin
              item.kind = TE_DOC_END;
              expected.push_back(item);
            end
            EV_EXC: begin
              exc_in <= 1'b1;
              item.kind = TE_EXC;
              expected.push_back(item);
            end
            default: ;
          endcase
        end
      end

      // Collect the decoded values of each tag as the decoder hands them on
      if (item_take) begin
        automatic logic [8*VALUE_MAX-1:0] bytes = value_bytes;
        automatic int len = value_len;
        for (int k = 0; k < 4; k++) begin
          if (k < int'(gx_prd_dec_count_q)) begin
            if (len < VALUE_MAX) bytes[8*len+:8] = gx_prd_dec_bytes_q[8*k+:8];
            len++;
          end
        end
        if (gx_prd_dec_event_q == EV_ATTR_NAME) begin
          value_sym <= gx_prd_dec_sym_q;
          value_len <= 0;
          value_bytes <= '0;
        end else begin
          value_len <= len;
          value_bytes <= bytes;
        end
        case (gx_prd_dec_event_q)
          EV_STAG_NAME, EV_EXC, EV_DOC_END: open_values.delete();
          EV_ATTR_VALUE: open_values.push_back(pack_value(value_sym, len, bytes));
          EV_STAG: closed_counts.push_back(0);
          EV_STAG_CLOSE, EV_STAG_EMPTY: begin
            closed_counts.push_back(open_values.size());
            foreach (open_values[k]) closed_values.push_back(open_values[k]);
            open_values.delete();
          end
          default: ;
        endcase
      end

      // Shadow the value entry that each compare reads
      read_1 <= gx_prd_seq_read;
      read_2 <= read_1;
      read_addr_1 <= gx_prd_seq_pred;
      read_addr_2 <= read_addr_1;
      if (read_2) entries[read_addr_2] = gx_prd_value_rdata;

      // Match each event out with the front of the expected stream, and each PRED item with
      // an attribute of the next start tag whose value equals the entry compared
      if (te_take) begin
        if (gx_prd_te_kind == TE_PRED) begin
          preds_run <= preds_run + 1;
          tag_preds <= tag_preds + 1;
          if (closed_counts.size() == 0) begin
            pred_without_tag <= 1'b1;
          end else begin
            automatic bit found = 1'b0;
            if (tag_preds >= closed_counts[0]) pred_over_attrs <= 1'b1;
            if (entries.exists(gx_prd_te_pred)) begin
              for (int k = 0; k < closed_counts[0]; k++) begin
                if (entry_equal(closed_values[k], entries[gx_prd_te_pred])) found = 1'b1;
              end
            end
            if (!found) pred_unmatched <= 1'b1;
          end
        end else begin
          preds_run <= 0;
          if (expected.size() == 0) begin
            event_unexpected <= 1'b1;
          end else begin
            automatic tag_event_t want = expected.pop_front();
            if (gx_prd_te_kind != want.kind ||
                (want.kind == TE_START && (gx_prd_te_sym != want.sym ||
                                           gx_prd_te_empty != want.empty ||
                                           gx_prd_te_off != want.off)) ||
                (want.kind == TE_DOC_END && gx_prd_te_off != want.off) ||
                (want.kind == TE_EXC && (gx_prd_te_off != want.off ||
                                         gx_prd_te_status != want.status ||
                                         gx_prd_te_code != want.code)))
              event_wrong <= 1'b1;
          end
          if (gx_prd_te_kind == TE_START) begin
            tag_preds <= 0;
            if (closed_counts.size() != 0) begin
              repeat (closed_counts[0]) void'(closed_values.pop_front());
              void'(closed_counts.pop_front());
            end
          end
        end
      end
    end
  end

  // Check that every tag event answers the next expected one, with its fields
  event_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !event_wrong && !event_unexpected);

  // Check that an idle unit owes no event
  nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !gx_prd_idle || expected.size() == 0);

  // Check that no tag gets more than 32 PRED items, nor more than it has attributes
  preds_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) preds_run <= ATTR_MAX);

  preds_per_attribute :
  assert property (@(posedge clk) disable iff (!rst_n) !pred_without_tag && !pred_over_attrs);

  // Check that a PRED item names an entry equal to a decoded value of its tag
  pred_matches_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !pred_unmatched);

endmodule

bind gx_prd gx_prd_props_sva #(
    .SYM_W (GX_SYM_W),
    .NSYM_W(GX_NSYM_W),
    .SYMS  (GX_SYMS),
    .PRED_W(GX_PRED_W),
    .PVAL_W(GX_PVAL_W)
) u_gx_prd_props_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .gx_sym_tok_valid  (gx_sym_tok_valid),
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
