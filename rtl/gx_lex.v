// XML lexer
module gx_lex (
    clk,
    rst_n,
    gx_ing_grp_valid,
    gx_lex_grp_ready,
    gx_ing_grp_data,
    gx_ing_grp_count,
    gx_ing_grp_off,
    gx_ing_grp_end,
    gx_ing_grp_mark,
    gx_ing_grp_mark_idx,
    gx_ing_grp_mark_status,
    gx_ing_grp_mark_code,
    gx_lex_tok_valid,
    gx_sym_tok_ready,
    gx_lex_tok_data,
    gx_lex_tok_nbytes,
    gx_lex_tok_isval,
    gx_lex_tok_refmask,
    gx_lex_tok_event,
    gx_lex_tok_off,
    gx_lex_tok_status,
    gx_lex_tok_code,
    gx_sym_credit_ret,
    gx_prd_credit_ret,
    gx_nfa_credit_ret,
    gx_lex_idle
);

  // The shared file holds the sizes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Size the group fields kept beside the bytes
  localparam SIDE_W = 38;
  localparam FIFO_DEPTH = 2;
  localparam CREDIT_W = 4;

  input wire clk;
  input wire rst_n;
  input wire gx_ing_grp_valid;
  output reg gx_lex_grp_ready;
  input wire [8*GX_W-1:0] gx_ing_grp_data;
  input wire [2:0] gx_ing_grp_count;
  input wire [24:0] gx_ing_grp_off;
  input wire gx_ing_grp_end;
  input wire gx_ing_grp_mark;
  input wire [1:0] gx_ing_grp_mark_idx;
  input wire [1:0] gx_ing_grp_mark_status;
  input wire [3:0] gx_ing_grp_mark_code;
  output wire gx_lex_tok_valid;
  input wire gx_sym_tok_ready;
  output wire [8*GX_W-1:0] gx_lex_tok_data;
  output wire [2:0] gx_lex_tok_nbytes;
  output wire gx_lex_tok_isval;
  output wire [GX_W-1:0] gx_lex_tok_refmask;
  output wire [3:0] gx_lex_tok_event;
  output wire [24:0] gx_lex_tok_off;
  output wire [1:0] gx_lex_tok_status;
  output wire [3:0] gx_lex_tok_code;
  input wire gx_sym_credit_ret;
  input wire gx_prd_credit_ret;
  input wire gx_nfa_credit_ret;
  output wire gx_lex_idle;

  // Queue the groups behind the registered ready
  reg [8*GX_W-1:0] gx_lex_fifo_data_q[0:FIFO_DEPTH-1];
  reg [SIDE_W-1:0] gx_lex_fifo_side_q[0:FIFO_DEPTH-1];
  reg gx_lex_fifo_head_q;
  reg gx_lex_fifo_tail_q;
  reg [1:0] gx_lex_fifo_cnt_q;

  // Send a group straight to S1 when the queue is empty, so it only fills behind a stall
  wire gx_lex_take = gx_ing_grp_valid & gx_lex_grp_ready;
  wire gx_lex_front;
  wire gx_lex_adv;
  wire gx_lex_fifo_valid = gx_lex_fifo_cnt_q != 2'd0;
  wire gx_lex_push = gx_lex_take & (gx_lex_fifo_valid | !gx_lex_front);
  wire gx_lex_pop = gx_lex_front & gx_lex_fifo_valid;
  wire [1:0] gx_lex_fifo_cnt_next = gx_lex_fifo_cnt_q + {1'b0, gx_lex_push} - {1'b0, gx_lex_pop};
  wire [SIDE_W-1:0] gx_lex_in_side = {
    gx_ing_grp_mark_code,
    gx_ing_grp_mark_status,
    gx_ing_grp_mark_idx,
    gx_ing_grp_mark,
    gx_ing_grp_end,
    gx_ing_grp_off,
    gx_ing_grp_count
  };
  wire [SIDE_W-1:0] gx_lex_head_side = gx_lex_fifo_valid ? gx_lex_fifo_side_q[gx_lex_fifo_head_q] :
                                        gx_lex_in_side;
  wire [8*GX_W-1:0] gx_lex_head_data = gx_lex_fifo_valid ? gx_lex_fifo_data_q[gx_lex_fifo_head_q] :
                                       gx_ing_grp_data;
  wire gx_lex_head_valid = gx_lex_fifo_valid | gx_lex_take;

  always @(posedge clk) begin
    if (gx_lex_push) begin
      gx_lex_fifo_data_q[gx_lex_fifo_tail_q] <= gx_ing_grp_data;
      gx_lex_fifo_side_q[gx_lex_fifo_tail_q] <= gx_lex_in_side;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_lex_fifo_head_q <= 1'b0;
      gx_lex_fifo_tail_q <= 1'b0;
      gx_lex_fifo_cnt_q  <= 2'd0;
      gx_lex_grp_ready   <= 1'b0;
    end else begin
      if (gx_lex_push) gx_lex_fifo_tail_q <= !gx_lex_fifo_tail_q;
      if (gx_lex_pop) gx_lex_fifo_head_q <= !gx_lex_fifo_head_q;
      gx_lex_fifo_cnt_q <= gx_lex_fifo_cnt_next;
      gx_lex_grp_ready  <= gx_lex_fifo_cnt_next < FIFO_DEPTH;
    end
  end

  // Scan the bytes
  wire gx_lex_scan_busy;
  wire gx_lex_valid_s3;
  wire gx_lex_hold_s3;
  wire [8*GX_W-1:0] gx_lex_data_s3;
  wire [SIDE_W-1:0] gx_lex_side_s3;
  wire [6*GX_W-1:0] gx_lex_state_s3;
  wire [5:0] gx_lex_final_s3;
  wire [1:0] gx_lex_starts_s3;

  gx_lex_scan #(
      .SIDE_W(SIDE_W)
  ) u_scan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .gx_lex_scan_front    (gx_lex_front),
      .gx_lex_scan_in_valid (gx_lex_head_valid),
      .gx_lex_scan_in_data  (gx_lex_head_data),
      .gx_lex_scan_in_count (gx_lex_head_side[2:0]),
      .gx_lex_scan_in_end   (gx_lex_head_side[28]),
      .gx_lex_scan_in_side  (gx_lex_head_side),
      .gx_lex_scan_valid_s3 (gx_lex_valid_s3),
      .gx_lex_scan_data_s3  (gx_lex_data_s3),
      .gx_lex_scan_side_s3  (gx_lex_side_s3),
      .gx_lex_scan_state_s3 (gx_lex_state_s3),
      .gx_lex_scan_final_s3 (gx_lex_final_s3),
      .gx_lex_scan_starts_s3(gx_lex_starts_s3),
      .gx_lex_scan_busy     (gx_lex_scan_busy)
  );

  // Decode the bytes and track the context
  wire gx_lex_valid_s4;
  wire gx_lex_valid_s5;
  wire [8*GX_W-1:0] gx_lex_data_s5;
  wire [SIDE_W-1:0] gx_lex_side_s5;
  wire [1:0] gx_lex_starts_s5;
  wire [4*GX_W-1:0] gx_lex_event_s5;
  wire [GX_W-1:0] gx_lex_err_s5;
  wire [4*GX_W-1:0] gx_lex_code_s5;
  wire [2*GX_W-1:0] gx_lex_status_s5;
  wire [GX_W-1:0] gx_lex_pay_s5;
  wire [GX_W-1:0] gx_lex_isval_s5;
  wire [GX_W-1:0] gx_lex_refin_s5;
  wire [GX_W-1:0] gx_lex_name_first_s5;
  wire [GX_W-1:0] gx_lex_semi_num_s5;
  wire [GX_W-1:0] gx_lex_semi_run_s5;
  wire [GX_W-1:0] gx_lex_refname_s5;
  wire gx_lex_eof_s5;
  wire [8:0] gx_lex_num_sel_s5;
  wire [15:0] gx_lex_num_value_s5;

  gx_lex_ctx #(
      .SIDE_W(SIDE_W)
  ) u_ctx (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .gx_lex_ctx_adv          (gx_lex_adv),
      .gx_lex_ctx_valid_s3     (gx_lex_valid_s3 & !gx_lex_hold_s3),
      .gx_lex_ctx_data_s3      (gx_lex_data_s3),
      .gx_lex_ctx_state_s3     (gx_lex_state_s3),
      .gx_lex_ctx_final_s3     (gx_lex_final_s3),
      .gx_lex_ctx_side_s3      (gx_lex_side_s3),
      .gx_lex_ctx_starts_s3    (gx_lex_starts_s3),
      .gx_lex_ctx_valid_s4     (gx_lex_valid_s4),
      .gx_lex_ctx_valid_s5     (gx_lex_valid_s5),
      .gx_lex_ctx_data_s5      (gx_lex_data_s5),
      .gx_lex_ctx_side_s5      (gx_lex_side_s5),
      .gx_lex_ctx_starts_s5    (gx_lex_starts_s5),
      .gx_lex_ctx_event_s5     (gx_lex_event_s5),
      .gx_lex_ctx_err_s5       (gx_lex_err_s5),
      .gx_lex_ctx_code_s5      (gx_lex_code_s5),
      .gx_lex_ctx_status_s5    (gx_lex_status_s5),
      .gx_lex_ctx_pay_s5       (gx_lex_pay_s5),
      .gx_lex_ctx_isval_s5     (gx_lex_isval_s5),
      .gx_lex_ctx_refin_s5     (gx_lex_refin_s5),
      .gx_lex_ctx_name_first_s5(gx_lex_name_first_s5),
      .gx_lex_ctx_semi_num_s5  (gx_lex_semi_num_s5),
      .gx_lex_ctx_semi_run_s5  (gx_lex_semi_run_s5),
      .gx_lex_ctx_refname_s5   (gx_lex_refname_s5),
      .gx_lex_ctx_eof_s5       (gx_lex_eof_s5),
      .gx_lex_ctx_num_sel_s5   (gx_lex_num_sel_s5),
      .gx_lex_ctx_num_value_s5 (gx_lex_num_value_s5)
  );

  // Assemble and send the tokens
  wire gx_lex_valid_s6;
  wire [1:0] gx_lex_starts_s6;
  wire [1:0] gx_lex_spend;
  wire gx_lex_pending;

  gx_lex_tok #(
      .SIDE_W(SIDE_W)
  ) u_tok (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .gx_lex_tok_adv          (gx_lex_adv),
      .gx_lex_tok_valid_s5     (gx_lex_valid_s5),
      .gx_lex_tok_data_s5      (gx_lex_data_s5),
      .gx_lex_tok_side_s5      (gx_lex_side_s5),
      .gx_lex_tok_starts_s5    (gx_lex_starts_s5),
      .gx_lex_tok_event_s5     (gx_lex_event_s5),
      .gx_lex_tok_err_s5       (gx_lex_err_s5),
      .gx_lex_tok_code_s5      (gx_lex_code_s5),
      .gx_lex_tok_status_s5    (gx_lex_status_s5),
      .gx_lex_tok_pay_s5       (gx_lex_pay_s5),
      .gx_lex_tok_isval_s5     (gx_lex_isval_s5),
      .gx_lex_tok_refin_s5     (gx_lex_refin_s5),
      .gx_lex_tok_name_first_s5(gx_lex_name_first_s5),
      .gx_lex_tok_semi_num_s5  (gx_lex_semi_num_s5),
      .gx_lex_tok_semi_run_s5  (gx_lex_semi_run_s5),
      .gx_lex_tok_refname_s5   (gx_lex_refname_s5),
      .gx_lex_tok_eof_s5       (gx_lex_eof_s5),
      .gx_lex_tok_num_sel_s5   (gx_lex_num_sel_s5),
      .gx_lex_tok_num_value_s5 (gx_lex_num_value_s5),
      .gx_lex_tok_accept       (gx_lex_adv),
      .gx_lex_tok_valid_s6     (gx_lex_valid_s6),
      .gx_lex_tok_starts_s6    (gx_lex_starts_s6),
      .gx_lex_tok_spend        (gx_lex_spend),
      .gx_lex_tok_pending      (gx_lex_pending),
      .gx_sym_tok_ready        (gx_sym_tok_ready),
      .gx_lex_tok_valid        (gx_lex_tok_valid),
      .gx_lex_tok_data         (gx_lex_tok_data),
      .gx_lex_tok_nbytes       (gx_lex_tok_nbytes),
      .gx_lex_tok_isval        (gx_lex_tok_isval),
      .gx_lex_tok_refmask      (gx_lex_tok_refmask),
      .gx_lex_tok_event        (gx_lex_tok_event),
      .gx_lex_tok_off          (gx_lex_tok_off),
      .gx_lex_tok_status       (gx_lex_tok_status),
      .gx_lex_tok_code         (gx_lex_tok_code)
  );

  // Count the work credits. A group waits in S3, where its start tags are known, until the
  // free credits cover them. Its start tags then hold a reservation up to the event buffer,
  // so the spend there can never take the count below zero.
  reg  [CREDIT_W-1:0] gx_lex_credits_q;
  reg  [CREDIT_W-1:0] gx_lex_reserved_q;
  wire [CREDIT_W-1:0] gx_lex_avail = gx_lex_credits_q - gx_lex_reserved_q;
  assign gx_lex_hold_s3 = gx_lex_valid_s3 & ({2'b00, gx_lex_starts_s3} > gx_lex_avail);
  wire [1:0] gx_lex_returns = {1'b0, gx_sym_credit_ret} + {1'b0, gx_prd_credit_ret} +
                              {1'b0, gx_nfa_credit_ret};
  wire [1:0] gx_lex_reserve = (gx_lex_adv & gx_lex_valid_s3 & !gx_lex_hold_s3) ?
                              gx_lex_starts_s3 : 2'd0;
  wire [1:0] gx_lex_release = (gx_lex_adv & gx_lex_valid_s6) ? gx_lex_starts_s6 : 2'd0;

  assign gx_lex_front = gx_lex_adv & !gx_lex_hold_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_lex_credits_q  <= GX_CREDITS[CREDIT_W-1:0];
      gx_lex_reserved_q <= {CREDIT_W{1'b0}};
    end else begin
      gx_lex_credits_q  <= gx_lex_credits_q + {2'b00, gx_lex_returns} - {2'b00, gx_lex_spend};
      gx_lex_reserved_q <= gx_lex_reserved_q + {2'b00, gx_lex_reserve} - {2'b00, gx_lex_release};
    end
  end

  // Keep a document open from its first group to its end group
  reg gx_lex_doc_open_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_lex_doc_open_q <= 1'b0;
    end else if (gx_lex_front && gx_lex_head_valid) begin
      gx_lex_doc_open_q <= !gx_lex_head_side[28];
    end
  end

  assign gx_lex_idle = !gx_lex_fifo_valid && !gx_lex_scan_busy &&
                       !gx_lex_valid_s3 && !gx_lex_valid_s4 && !gx_lex_valid_s5 &&
                       !gx_lex_valid_s6 && !gx_lex_pending && !gx_lex_tok_valid &&
                       !gx_lex_doc_open_q;

endmodule
