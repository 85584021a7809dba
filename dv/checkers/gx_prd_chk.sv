// Checker of the predicate unit
module gx_prd_chk #(
    parameter SYM_W = 14,
    parameter PRED_W = 11,
    parameter W = 4,
    parameter SLOT_W = 3,
    parameter OUT_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire gx_sym_tok_valid,
    input wire [8*W-1:0] gx_sym_tok_data,
    input wire [2:0] gx_sym_tok_nbytes,
    input wire [3:0] gx_sym_tok_event,
    input wire gx_prd_tok_ready,
    input wire gx_prd_te_valid,
    input wire [2:0] gx_prd_te_kind,
    input wire [SYM_W-1:0] gx_prd_te_sym,
    input wire [PRED_W-1:0] gx_prd_te_pred,
    input wire gx_prd_te_empty,
    input wire [24:0] gx_prd_te_off,
    input wire [1:0] gx_prd_te_status,
    input wire [3:0] gx_prd_te_code,
    input wire gx_nfa_te_ready,
    input wire gx_csr_tbl_req,
    input wire [3:0] gx_csr_tbl_sel,
    input wire gx_prd_tbl_ack,
    input wire [511:0] gx_prd_tbl_rdata,
    input wire gx_prd_credit_ret,
    input wire gx_prd_idle,
    input wire [SLOT_W:0] gx_prd_wr_ptr_q,
    input wire [SLOT_W:0] gx_prd_iss_ptr_q,
    input wire [SLOT_W:0] gx_prd_seq_ptr_q,
    input wire [SLOT_W:0] gx_prd_free_ptr_q,
    input wire gx_prd_slot_write,
    input wire gx_prd_v2_done,
    input wire [OUT_W:0] gx_prd_out_wr_q,
    input wire [OUT_W:0] gx_prd_out_commit_q,
    input wire [OUT_W:0] gx_prd_out_rd_q,
    input wire gx_prd_out_push,
    input wire gx_prd_te_load,
    input wire gx_prd_acc_bypass
);

  localparam [2:0] KIND_PRED = 3'd1;
  localparam [2:0] KIND_START = 3'd2;
  localparam [2:0] KIND_EXC = 3'd5;
  localparam SLOTS = 1 << SLOT_W;
  localparam OUT_N = 1 << OUT_W;

  wire [SLOT_W:0] slot_used = gx_prd_wr_ptr_q - gx_prd_free_ptr_q;
  wire [SLOT_W:0] slot_issued = gx_prd_iss_ptr_q - gx_prd_free_ptr_q;
  wire [SLOT_W:0] slot_sequenced = gx_prd_seq_ptr_q - gx_prd_free_ptr_q;
  wire [OUT_W:0] out_used = gx_prd_out_wr_q - gx_prd_out_rd_q;
  wire [OUT_W:0] out_visible = gx_prd_out_commit_q - gx_prd_out_rd_q;
  wire te_fire = gx_prd_te_valid && gx_nfa_te_ready;
  wire mine = (gx_csr_tbl_sel == 4'd3) || (gx_csr_tbl_sel == 4'd4) || (gx_csr_tbl_sel == 4'd5);

  // Count PRED items since the last START
  reg [6:0] pred_run;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pred_run <= 7'd0;
    else if (te_fire) pred_run <= (gx_prd_te_kind == KIND_PRED) ? pred_run + 7'd1 : 7'd0;
  end

  // Tag event handshake
  te_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_prd_te_valid && !gx_nfa_te_ready |=> gx_prd_te_valid);
  te_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_prd_te_valid && !gx_nfa_te_ready |=> $stable(
      gx_prd_te_kind
  ) && $stable(
      gx_prd_te_sym
  ) && $stable(
      gx_prd_te_pred
  ) && $stable(
      gx_prd_te_empty
  ) && $stable(
      gx_prd_te_off
  ) && $stable(
      gx_prd_te_status
  ) && $stable(
      gx_prd_te_code
  ));
  te_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_prd_te_valid |-> gx_prd_te_kind >= KIND_PRED && gx_prd_te_kind <= KIND_EXC);
  te_pred_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    te_fire && gx_prd_te_kind == KIND_PRED |-> pred_run < 7'd32);
  te_pred_before_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    te_fire && pred_run != 7'd0 |-> gx_prd_te_kind == KIND_PRED || gx_prd_te_kind == KIND_START);

  // Token handshake from the resolver
  tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_sym_tok_valid && !gx_prd_tok_ready |=> gx_sym_tok_valid);
  tok_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_sym_tok_valid && !gx_prd_tok_ready |=> $stable(
      gx_sym_tok_data
  ) && $stable(
      gx_sym_tok_nbytes
  ) && $stable(
      gx_sym_tok_event
  ));
  tok_nbytes_legal :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_tok_valid |-> gx_sym_tok_nbytes <= W);

  // Slot queue
  slot_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) slot_used <= SLOTS);
  slot_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) gx_prd_slot_write |-> slot_used < SLOTS);
  slot_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) gx_prd_v2_done |-> slot_sequenced != 0);
  slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_sequenced <= slot_issued && slot_issued <= slot_used);

  // Tag event queue
  out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_used <= OUT_N);
  out_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_visible <= out_used);
  out_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) gx_prd_out_push |-> out_used < OUT_N);
  out_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) gx_prd_te_load |-> out_visible != 0);

  // A tag event passes the lookup stages only when nothing is between them and the output
  acc_bypass_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_prd_acc_bypass |-> slot_used == 0 && out_visible == 0 && !gx_prd_out_push);

  // Table bus
  tbl_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gx_prd_tbl_ack |=> !gx_prd_tbl_ack);
  tbl_ack_owned :
  assert property (@(posedge clk) disable iff (!rst_n) gx_prd_tbl_ack |-> gx_csr_tbl_req && mine);
  tbl_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !gx_prd_tbl_ack |-> gx_prd_tbl_rdata == 512'd0);
  tbl_no_traffic :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_csr_tbl_req && mine |-> !gx_prd_tok_ready);

  // Credits
  credit_after_token :
  assert property (@(posedge clk) disable iff (!rst_n) gx_prd_credit_ret |-> $past(
      gx_sym_tok_valid && gx_prd_tok_ready
  ));

  // Idle
  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) gx_prd_idle |-> !gx_prd_te_valid);

endmodule

bind gx_prd gx_prd_chk #(
    .SYM_W(GX_SYM_W),
    .PRED_W(GX_PRED_W),
    .W(GX_W),
    .SLOT_W(GX_PRD_SLOT_W),
    .OUT_W(GX_PRD_OUT_W)
) u_gx_prd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gx_sym_tok_valid(gx_sym_tok_valid),
    .gx_sym_tok_data(gx_sym_tok_data),
    .gx_sym_tok_nbytes(gx_sym_tok_nbytes),
    .gx_sym_tok_event(gx_sym_tok_event),
    .gx_prd_tok_ready(gx_prd_tok_ready),
    .gx_prd_te_valid(gx_prd_te_valid),
    .gx_prd_te_kind(gx_prd_te_kind),
    .gx_prd_te_sym(gx_prd_te_sym),
    .gx_prd_te_pred(gx_prd_te_pred),
    .gx_prd_te_empty(gx_prd_te_empty),
    .gx_prd_te_off(gx_prd_te_off),
    .gx_prd_te_status(gx_prd_te_status),
    .gx_prd_te_code(gx_prd_te_code),
    .gx_nfa_te_ready(gx_nfa_te_ready),
    .gx_csr_tbl_req(gx_csr_tbl_req),
    .gx_csr_tbl_sel(gx_csr_tbl_sel),
    .gx_prd_tbl_ack(gx_prd_tbl_ack),
    .gx_prd_tbl_rdata(gx_prd_tbl_rdata),
    .gx_prd_credit_ret(gx_prd_credit_ret),
    .gx_prd_idle(gx_prd_idle),
    .gx_prd_wr_ptr_q(gx_prd_wr_ptr_q),
    .gx_prd_iss_ptr_q(gx_prd_iss_ptr_q),
    .gx_prd_seq_ptr_q(gx_prd_seq_ptr_q),
    .gx_prd_free_ptr_q(gx_prd_free_ptr_q),
    .gx_prd_slot_write(gx_prd_slot_write),
    .gx_prd_v2_done(gx_prd_v2_done),
    .gx_prd_out_wr_q(gx_prd_out_wr_q),
    .gx_prd_out_commit_q(gx_prd_out_commit_q),
    .gx_prd_out_rd_q(gx_prd_out_rd_q),
    .gx_prd_out_push(gx_prd_out_push),
    .gx_prd_te_load(gx_prd_te_load),
    .gx_prd_acc_bypass(gx_prd_acc_bypass)
);
