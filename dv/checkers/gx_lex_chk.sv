// Lexer checker
module gx_lex_chk #(
    parameter int W = 4,
    parameter int CREDITS = 8
) (
    input logic           clk,
    input logic           rst_n,
    input logic           gx_lex_grp_ready,
    input logic           gx_lex_tok_valid,
    input logic           gx_sym_tok_ready,
    input logic [8*W-1:0] gx_lex_tok_data,
    input logic [    2:0] gx_lex_tok_nbytes,
    input logic           gx_lex_tok_isval,
    input logic [  W-1:0] gx_lex_tok_refmask,
    input logic [    3:0] gx_lex_tok_event,
    input logic [   24:0] gx_lex_tok_off,
    input logic [    1:0] gx_lex_tok_status,
    input logic [    3:0] gx_lex_tok_code,
    input logic [    3:0] gx_lex_credits_q,
    input logic [    3:0] gx_lex_reserved_q,
    input logic [    1:0] gx_lex_fifo_cnt_q,
    input logic           gx_lex_push,
    input logic           gx_lex_pop,
    input logic [    1:0] gx_lex_spend,
    input logic           gx_lex_front,
    input logic           gx_lex_adv
);

  localparam logic [3:0] EV_NONE = 4'd0;
  localparam logic [3:0] EV_STAG_NAME = 4'd1;
  localparam logic [3:0] EV_STAG = 4'd2;
  localparam logic [3:0] EV_ATTR_NAME = 4'd3;
  localparam logic [3:0] EV_ATTR_VALUE = 4'd4;
  localparam logic [3:0] EV_ETAG = 4'd7;
  localparam logic [3:0] EV_DOC_END = 4'd8;
  localparam logic [3:0] EV_EXC = 4'd9;

  // Track the exception of the current document
  logic exc_seen_q;
  wire  tok_fire = gx_lex_tok_valid && gx_sym_tok_ready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) exc_seen_q <= 1'b0;
    else if (tok_fire && gx_lex_tok_event == EV_DOC_END) exc_seen_q <= 1'b0;
    else if (tok_fire && gx_lex_tok_event == EV_EXC) exc_seen_q <= 1'b1;
  end

  // Token handshake
  tok_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_lex_tok_valid && !gx_sym_tok_ready |=> gx_lex_tok_valid);

  tok_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_lex_tok_valid && !gx_sym_tok_ready |=>
                   $stable(
      gx_lex_tok_data
  ) && $stable(
      gx_lex_tok_nbytes
  ) && $stable(
      gx_lex_tok_isval
  ) && $stable(
      gx_lex_tok_refmask
  ) && $stable(
      gx_lex_tok_event
  ) && $stable(
      gx_lex_tok_off
  ) && $stable(
      gx_lex_tok_status
  ) && $stable(
      gx_lex_tok_code
  ));

  // Token format
  tok_nbytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_lex_tok_valid |-> 32'(gx_lex_tok_nbytes) <= W);

  tok_bytes_end_name_or_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_lex_tok_valid && gx_lex_tok_nbytes != 0 |->
                   gx_lex_tok_event inside {EV_NONE, EV_STAG_NAME, EV_STAG, EV_ATTR_NAME,
                                            EV_ATTR_VALUE, EV_ETAG});

  tok_status_only_on_exc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_lex_tok_valid && gx_lex_tok_event != EV_EXC |-> gx_lex_tok_status == 2'd0);

  tok_exc_has_status :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_lex_tok_valid && gx_lex_tok_event == EV_EXC |->
                   gx_lex_tok_status != 2'd0 && gx_lex_tok_nbytes == 0);

  tok_only_end_after_exc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_lex_tok_valid && exc_seen_q |-> gx_lex_tok_event == EV_DOC_END);

  // Input queue
  fifo_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) gx_lex_fifo_cnt_q <= 2);

  fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_lex_push |-> gx_lex_fifo_cnt_q < 2 || gx_lex_pop);

  fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_lex_pop |-> gx_lex_fifo_cnt_q != 0);

  // Skip the power-up edge, which samples state that no reset edge has cleared yet
  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  grp_ready_in_reset :
  assert property (@(posedge clk) disable iff (rst_n) started |-> !gx_lex_grp_ready);

  // Work credits
  credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(gx_lex_credits_q) <= CREDITS);

  credits_cover_reservations :
  assert property (@(posedge clk) disable iff (!rst_n) gx_lex_reserved_q <= gx_lex_credits_q);

  front_follows_back :
  assert property (@(posedge clk) disable iff (!rst_n) gx_lex_front |-> gx_lex_adv);

  spend_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(gx_lex_spend) <= gx_lex_credits_q);

endmodule

bind gx_lex gx_lex_chk #(
    .W      (GX_W),
    .CREDITS(GX_CREDITS)
) u_gx_lex_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .gx_lex_grp_ready  (gx_lex_grp_ready),
    .gx_lex_tok_valid  (gx_lex_tok_valid),
    .gx_sym_tok_ready  (gx_sym_tok_ready),
    .gx_lex_tok_data   (gx_lex_tok_data),
    .gx_lex_tok_nbytes (gx_lex_tok_nbytes),
    .gx_lex_tok_isval  (gx_lex_tok_isval),
    .gx_lex_tok_refmask(gx_lex_tok_refmask),
    .gx_lex_tok_event  (gx_lex_tok_event),
    .gx_lex_tok_off    (gx_lex_tok_off),
    .gx_lex_tok_status (gx_lex_tok_status),
    .gx_lex_tok_code   (gx_lex_tok_code),
    .gx_lex_credits_q  (gx_lex_credits_q),
    .gx_lex_reserved_q (gx_lex_reserved_q),
    .gx_lex_fifo_cnt_q (gx_lex_fifo_cnt_q),
    .gx_lex_push       (gx_lex_push),
    .gx_lex_pop        (gx_lex_pop),
    .gx_lex_spend      (gx_lex_spend),
    .gx_lex_front      (gx_lex_front),
    .gx_lex_adv        (gx_lex_adv)
);
