// Lexer credit and token order proof
module gx_lex_props #(
    parameter int W = 1,
    parameter int CREDITS = 8
) (
    input logic           clk,
    input logic           rst_n,
    input logic           gx_ing_grp_valid,
    input logic           gx_lex_grp_ready,
    input logic [8*W-1:0] gx_ing_grp_data,
    input logic [    2:0] gx_ing_grp_count,
    input logic [   24:0] gx_ing_grp_off,
    input logic           gx_ing_grp_end,
    input logic           gx_ing_grp_mark,
    input logic [    1:0] gx_ing_grp_mark_idx,
    input logic [    1:0] gx_ing_grp_mark_status,
    input logic [    3:0] gx_ing_grp_mark_code,
    input logic           gx_lex_tok_valid,
    input logic           gx_sym_tok_ready,
    input logic [    2:0] gx_lex_tok_nbytes,
    input logic [    3:0] gx_lex_tok_event,
    input logic [   24:0] gx_lex_tok_off,
    input logic           gx_sym_credit_ret,
    input logic           gx_prd_credit_ret,
    input logic           gx_nfa_credit_ret,
    input logic [    3:0] gx_lex_credits_q
);

  localparam logic [3:0] EV_STAG_NAME = 4'd1;
  localparam logic [3:0] EV_STAG = 4'd2;
  localparam logic [3:0] EV_DOC_END = 4'd8;
  localparam logic [3:0] EV_EXC = 4'd9;
  localparam int DOC_W = 2;

  // Choose one document as the witness. The flop has no initial value and holds it, so the
  // solver may pick any value at the start of the trace.
  logic [DOC_W-1:0] witness_doc;
  always @(posedge clk) witness_doc <= witness_doc;

  // Reset once at the start of the trace
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  restart_once :
  assume property (@(posedge clk) started == rst_n);

  // Hold a stalled group, as the handshake requires
  logic           group_stalled = 1'b0;
  logic [8*W-1:0] held_data;
  logic [   43:0] held_side;
  logic [   43:0] group_side;
  assign group_side = {
    gx_ing_grp_count,
    gx_ing_grp_off,
    gx_ing_grp_end,
    gx_ing_grp_mark,
    gx_ing_grp_mark_idx,
    gx_ing_grp_mark_status,
    gx_ing_grp_mark_code,
    6'd0
  };
  always @(posedge clk) begin
    group_stalled <= gx_ing_grp_valid && !gx_lex_grp_ready && rst_n;
    held_data <= gx_ing_grp_data;
    held_side <= group_side;
  end

  group_held :
  assume property (@(posedge clk)
      !group_stalled || (gx_ing_grp_valid && gx_ing_grp_data == held_data &&
                         group_side == held_side));

  // Assume groups as the ingress forms them: consecutive offsets, a mark on the last byte with
  // only the empty end group after it, and one of the three ingress results
  logic        group_take;
  logic [24:0] next_off = '0;
  logic        after_mark = 1'b0;
  assign group_take = gx_ing_grp_valid && gx_lex_grp_ready && rst_n;

  always @(posedge clk) begin
    if (group_take) begin
      next_off   <= gx_ing_grp_end ? 25'd0 : gx_ing_grp_off + 25'(gx_ing_grp_count);
      after_mark <= gx_ing_grp_mark;
    end
  end

  group_format :
  assume property (@(posedge clk)
      !gx_ing_grp_valid ||
      (gx_ing_grp_count <= 3'(W) && (gx_ing_grp_count != 3'd0 || gx_ing_grp_end) &&
       gx_ing_grp_off == next_off &&
       (!gx_ing_grp_mark || (!gx_ing_grp_end &&
                             gx_ing_grp_count == 3'(gx_ing_grp_mark_idx) + 3'd1)) &&
       (!after_mark || (gx_ing_grp_end && gx_ing_grp_count == 3'd0)) &&
       (!gx_ing_grp_mark ||
        (gx_ing_grp_mark_status == 2'd1 && gx_ing_grp_mark_code inside {4'd1, 4'd2}) ||
        (gx_ing_grp_mark_status == 2'd2 && gx_ing_grp_mark_code == 4'd3))));

  // Count start tags sent and credits returned
  logic       tok_take;
  logic [4:0] starts_out = '0;
  logic [1:0] returns;
  assign tok_take = gx_lex_tok_valid && gx_sym_tok_ready && rst_n;
  assign returns  = 2'(gx_sym_credit_ret) + 2'(gx_prd_credit_ret) + 2'(gx_nfa_credit_ret);

  always @(posedge clk) begin
    if (rst_n) begin
      starts_out <= starts_out - 5'(returns) +
          5'(tok_take && gx_lex_tok_event inside {EV_STAG_NAME, EV_STAG});
    end
  end

  // Assume that units return only the credits of start tags already sent
  returns_owed :
  assume property (@(posedge clk) !rst_n || 5'(returns) <= starts_out);

  // Check that the credits stay within zero and the limit and cover the start tags out
  credits_in_range :
  assert property (@(posedge clk) !rst_n || gx_lex_credits_q <= 4'(CREDITS));

  starts_within_credits :
  assert property (@(posedge clk) !rst_n || 5'(gx_lex_credits_q) + starts_out <= 5'(CREDITS));

  // Follow the documents through the token stream
  logic             exc_seen = 1'b0;
  logic [DOC_W-1:0] in_doc = '0;
  logic [DOC_W-1:0] out_doc = '0;
  logic [      4:0] ends_open = '0;
  logic [     24:0] witness_len = '0;
  logic             witness_len_known = 1'b0;
  logic             out_lapped = 1'b0;
  logic             doc_end_out;
  assign doc_end_out = tok_take && gx_lex_tok_event == EV_DOC_END;

  always @(posedge clk) begin
    if (tok_take && gx_lex_tok_event == EV_EXC) exc_seen <= 1'b1;
    if (doc_end_out) begin
      exc_seen <= 1'b0;
      out_doc  <= out_doc + 1'b1;
      if (out_doc == {DOC_W{1'b1}}) out_lapped <= 1'b1;
    end
    if (group_take && gx_ing_grp_end) begin
      in_doc <= in_doc + 1'b1;
      if (in_doc == witness_doc && !witness_len_known) begin
        witness_len <= gx_ing_grp_off + 25'(gx_ing_grp_count);
        witness_len_known <= 1'b1;
      end
    end
    ends_open <= ends_open + 5'(group_take && gx_ing_grp_end) - 5'(doc_end_out);
  end

  // Check that only the document end follows an exception
  only_doc_end_after_exc :
  assert property (@(posedge clk)
      !(rst_n && gx_lex_tok_valid && exc_seen) || gx_lex_tok_event == EV_DOC_END);

  // Check that the exception and the document end carry no bytes
  end_tokens_empty :
  assert property (@(posedge clk)
      !(rst_n && gx_lex_tok_valid && gx_lex_tok_event inside {EV_EXC, EV_DOC_END}) ||
      gx_lex_tok_nbytes == 3'd0);

  // Check that each document end answers an end group in order and gives its length
  doc_end_has_group :
  assert property (@(posedge clk) !(rst_n && gx_lex_tok_valid &&
                                    gx_lex_tok_event == EV_DOC_END) || ends_open != 5'd0);

  doc_end_length :
  assert property (@(posedge clk)
      !(rst_n && gx_lex_tok_valid && gx_lex_tok_event == EV_DOC_END && out_doc == witness_doc &&
        !out_lapped) || (witness_len_known && gx_lex_tok_off == witness_len));

  // Reach a start tag whose credit came back, and a document end after an exception
  logic credit_returned = 1'b0;
  always @(posedge clk) if (rst_n && returns != 2'd0) credit_returned <= 1'b1;

  start_tag_returned :
  cover property (@(posedge clk) credit_returned && starts_out == 5'd0);

  doc_end_after_exc :
  cover property (@(posedge clk) doc_end_out && exc_seen);

endmodule

bind gx_lex gx_lex_props #(
    .W      (GX_W),
    .CREDITS(GX_CREDITS)
) u_gx_lex_props (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .gx_ing_grp_valid      (gx_ing_grp_valid),
    .gx_lex_grp_ready      (gx_lex_grp_ready),
    .gx_ing_grp_data       (gx_ing_grp_data),
    .gx_ing_grp_count      (gx_ing_grp_count),
    .gx_ing_grp_off        (gx_ing_grp_off),
    .gx_ing_grp_end        (gx_ing_grp_end),
    .gx_ing_grp_mark       (gx_ing_grp_mark),
    .gx_ing_grp_mark_idx   (gx_ing_grp_mark_idx),
    .gx_ing_grp_mark_status(gx_ing_grp_mark_status),
    .gx_ing_grp_mark_code  (gx_ing_grp_mark_code),
    .gx_lex_tok_valid      (gx_lex_tok_valid),
    .gx_sym_tok_ready      (gx_sym_tok_ready),
    .gx_lex_tok_nbytes     (gx_lex_tok_nbytes),
    .gx_lex_tok_event      (gx_lex_tok_event),
    .gx_lex_tok_off        (gx_lex_tok_off),
    .gx_sym_credit_ret     (gx_sym_credit_ret),
    .gx_prd_credit_ret     (gx_prd_credit_ret),
    .gx_nfa_credit_ret     (gx_nfa_credit_ret),
    .gx_lex_credits_q      (gx_lex_credits_q)
);
