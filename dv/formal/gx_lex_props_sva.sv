// Lexer credit and token order properties
module gx_lex_props_sva #(
    parameter int CREDITS = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        gx_ing_grp_valid,
    input logic        gx_lex_grp_ready,
    input logic [ 2:0] gx_ing_grp_count,
    input logic [24:0] gx_ing_grp_off,
    input logic        gx_ing_grp_end,
    input logic        gx_lex_tok_valid,
    input logic        gx_sym_tok_ready,
    input logic [ 2:0] gx_lex_tok_nbytes,
    input logic [ 3:0] gx_lex_tok_event,
    input logic [24:0] gx_lex_tok_off,
    input logic        gx_sym_credit_ret,
    input logic        gx_prd_credit_ret,
    input logic        gx_nfa_credit_ret,
    input logic [ 3:0] gx_lex_credits_q
);

  localparam logic [3:0] EV_STAG_NAME = 4'd1;
  localparam logic [3:0] EV_STAG = 4'd2;
  localparam logic [3:0] EV_DOC_END = 4'd8;
  localparam logic [3:0] EV_EXC = 4'd9;

  wire group_take = gx_ing_grp_valid && gx_lex_grp_ready;
  wire tok_take = gx_lex_tok_valid && gx_sym_tok_ready;
  wire start_out = tok_take && gx_lex_tok_event inside {EV_STAG_NAME, EV_STAG};
  wire doc_end_out = tok_take && gx_lex_tok_event == EV_DOC_END;
  wire [1:0] returns = 2'(gx_sym_credit_ret) + 2'(gx_prd_credit_ret) + 2'(gx_nfa_credit_ret);

  // Keep the length of every end group taken. The formatter aligns a queue with the wires
  // above, so it is left out here.
  // verilog_format: off
  logic [24:0] end_lengths[$];
  // verilog_format: on

  // Count start tags sent and not yet returned, and follow the document ends
  logic [ 4:0] starts_out;
  logic        exc_seen;
  logic        length_wrong;
  logic        end_without_group;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_out <= '0;
      exc_seen   <= 1'b0;
      end_lengths.delete();
      length_wrong <= 1'b0;
      end_without_group <= 1'b0;
    end else begin
      starts_out <= starts_out + 5'(start_out) - 5'(returns);
      if (tok_take && gx_lex_tok_event == EV_EXC) exc_seen <= 1'b1;
      length_wrong <= 1'b0;
      end_without_group <= 1'b0;
      if (doc_end_out) begin
        exc_seen <= 1'b0;
        if (end_lengths.size() == 0) end_without_group <= 1'b1;
        else if (end_lengths.pop_front() != gx_lex_tok_off) length_wrong <= 1'b1;
      end
      if (group_take && gx_ing_grp_end)
        end_lengths.push_back(gx_ing_grp_off + 25'(gx_ing_grp_count));
    end
  end

  // Check that the credits stay within zero and the limit and cover the start tags out
  credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(gx_lex_credits_q) <= CREDITS);

  starts_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(gx_lex_credits_q) + 32'(starts_out) <= CREDITS);

  // Check that only the document end follows an exception
  only_doc_end_after_exc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_lex_tok_valid && exc_seen |-> gx_lex_tok_event == EV_DOC_END);

  // Check that the exception and the document end carry no bytes
  end_tokens_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_lex_tok_valid && gx_lex_tok_event inside {EV_EXC, EV_DOC_END} |->
                   gx_lex_tok_nbytes == 3'd0);

  // Check that each document end answers an end group in order and gives its length
  doc_end_has_group :
  assert property (@(posedge clk) disable iff (!rst_n) !end_without_group);

  doc_end_length :
  assert property (@(posedge clk) disable iff (!rst_n) !length_wrong);

endmodule

bind gx_lex gx_lex_props_sva #(
    .CREDITS(GX_CREDITS)
) u_gx_lex_props_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .gx_ing_grp_valid (gx_ing_grp_valid),
    .gx_lex_grp_ready (gx_lex_grp_ready),
    .gx_ing_grp_count (gx_ing_grp_count),
    .gx_ing_grp_off   (gx_ing_grp_off),
    .gx_ing_grp_end   (gx_ing_grp_end),
    .gx_lex_tok_valid (gx_lex_tok_valid),
    .gx_sym_tok_ready (gx_sym_tok_ready),
    .gx_lex_tok_nbytes(gx_lex_tok_nbytes),
    .gx_lex_tok_event (gx_lex_tok_event),
    .gx_lex_tok_off   (gx_lex_tok_off),
    .gx_sym_credit_ret(gx_sym_credit_ret),
    .gx_prd_credit_ret(gx_prd_credit_ret),
    .gx_nfa_credit_ret(gx_nfa_credit_ret),
    .gx_lex_credits_q (gx_lex_credits_q)
);
