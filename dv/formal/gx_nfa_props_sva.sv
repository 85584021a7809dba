// NFA step order, credit and exception properties
module gx_nfa_props_sva #(
    parameter int OFF_W = 25
) (
    input logic             clk,
    input logic             rst_n,
    input logic             gx_prd_te_valid,
    input logic             gx_nfa_te_ready,
    input logic [      2:0] gx_prd_te_kind,
    input logic             gx_prd_te_empty,
    input logic [OFF_W-1:0] gx_prd_te_off,
    input logic [      1:0] gx_prd_te_status,
    input logic [      3:0] gx_prd_te_code,
    input logic             gx_nfa_ae_valid,
    input logic             gx_res_ae_ready,
    input logic [      1:0] gx_nfa_ae_kind,
    input logic [OFF_W-1:0] gx_nfa_ae_off,
    input logic [      1:0] gx_nfa_ae_status,
    input logic [      3:0] gx_nfa_ae_code,
    input logic             gx_nfa_credit_ret,
    input logic             gx_nfa_idle,
    input logic             gx_nfa_table_fault,
    input logic             gx_nfa_op_valid,
    input logic             gx_stk_op_ready,
    input logic             gx_nfa_op_commit,
    input logic             gx_stk_cm_valid,
    input logic             gx_stk_cm_ovf,
    input logic             gx_nfa_rd_req,
    input logic             gx_stk_pw_valid,
    input logic             gx_nfa_pw_ready,
    input logic             gx_stk_pw_last,
    input logic             gx_nfa_tq_pop,
    input logic [      2:0] gx_nfa_ev_kind,
    input logic             gx_nfa_pred_write,
    input logic             gx_nfa_launch,
    input logic [      5:0] gx_nfa_fr_preds
);

  localparam logic [2:0] TE_START = 3'd2;
  localparam logic [2:0] TE_DOC_END = 3'd4;
  localparam logic [2:0] TE_EXC = 3'd5;
  localparam logic [1:0] AE_DOC_END = 2'd2;
  localparam logic [1:0] AE_EXC = 2'd3;
  localparam logic [1:0] ST_OVERFLOW = 2'd2;
  localparam logic [3:0] OVF_ACTIVE = 4'd5;

  typedef struct {
    int               doc;
    logic [OFF_W-1:0] off;
  } start_t;

  typedef struct {
    bit               step;
    logic [OFF_W-1:0] off;
    logic [1:0]       status;
    logic [3:0]       code;
  } exc_t;

  wire te_take = gx_prd_te_valid && gx_nfa_te_ready;
  wire start_in = te_take && gx_prd_te_kind == TE_START;
  wire ae_take = gx_nfa_ae_valid && gx_res_ae_ready;
  wire op_take = gx_nfa_op_valid && gx_stk_op_ready;
  wire [32:0] ae_fields = {gx_nfa_ae_kind, gx_nfa_ae_off, gx_nfa_ae_status, gx_nfa_ae_code};

  // Count start tags, credits, commits and responses
  int starts_in;
  int credits_out;
  int commits_out;
  int responses;
  logic read_open;

  // Map each commit response to its start tag. The map holds in order until a step fails,
  // because only a failed document drops start tags, and it starts again when the unit is
  // idle. A document whose steps were answered while the map was lost is marked unsure.
  // verilog_format: off
  start_t starts[$];
  int     start_docs[$];
  exc_t   expected[int];
  bit     unsure[int];
  bit     exc_sent[int];
  // verilog_format: on
  int     mapped;
  int     credited;
  bit     lost;
  int     te_doc;
  int     ae_doc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_in   <= 0;
      credits_out <= 0;
      commits_out <= 0;
      responses   <= 0;
      read_open   <= 1'b0;
      starts.delete();
      expected.delete();
      unsure.delete();
      exc_sent.delete();
      start_docs.delete();
      mapped    <= 0;
      credited  <= 0;
      lost      <= 1'b0;
      te_doc    <= 0;
      ae_doc    <= 0;
    end else begin
      starts_in   <= starts_in + int'(start_in);
      credits_out <= credits_out + int'(gx_nfa_credit_ret);
      commits_out <= commits_out + int'(op_take && gx_nfa_op_commit);
      responses   <= responses + int'(gx_stk_cm_valid);
      if (gx_stk_pw_valid && gx_nfa_pw_ready && gx_stk_pw_last) read_open <= 1'b0;
      if (gx_nfa_rd_req) read_open <= 1'b1;

      // Expect the upstream exception unless a failing step comes first
      if (te_take && gx_prd_te_kind == TE_EXC && !expected.exists(te_doc))
        expected[te_doc] = '{1'b0, gx_prd_te_off, gx_prd_te_status, gx_prd_te_code};
      if (start_in) start_docs.push_back(te_doc);
      if (gx_nfa_credit_ret) credited <= credited + 1;
      if (start_in && !gx_prd_te_empty) starts.push_back('{te_doc, gx_prd_te_off});

      // An empty element's step can fail on a table fault too
      if (start_in && lost) unsure[te_doc] = 1'b1;
      if (te_take && gx_prd_te_kind == TE_DOC_END) te_doc <= te_doc + 1;

      // Take the first failing step while the map holds
      if (gx_stk_cm_valid && !lost) begin
        if (gx_stk_cm_ovf && mapped < starts.size()) begin
          start_t failed;
          failed = starts[mapped];
          if (!expected.exists(failed.doc) || !expected[failed.doc].step ||
              expected[failed.doc].off > failed.off)
            expected[failed.doc] = '{1'b1, failed.off, ST_OVERFLOW, OVF_ACTIVE};
          for (int doc = failed.doc + 1; doc <= te_doc; doc++) unsure[doc] = 1'b1;
          lost <= 1'b1;
        end
        mapped <= mapped + 1;
      end

      // A table fault fails a step that the map cannot name. Steps resolve and return their
      // credits in order until then, so the step lies in a document whose credits are not all
      // back.
      if (gx_nfa_table_fault && !lost) begin
        int oldest;
        oldest = te_doc;
        if (credited > 0 && credited <= start_docs.size()) oldest = start_docs[credited-1];
        else if (start_docs.size() != 0) oldest = start_docs[0];
        for (int doc = oldest; doc <= te_doc; doc++) unsure[doc] = 1'b1;
        lost <= 1'b1;
      end

      if (ae_take && gx_nfa_ae_kind == AE_EXC) exc_sent[ae_doc] = 1'b1;
      if (ae_take && gx_nfa_ae_kind == AE_DOC_END) ae_doc <= ae_doc + 1;

      if (gx_nfa_idle) begin
        starts.delete();
        start_docs.delete();
        mapped   <= 0;
        credited <= 0;
        lost     <= 1'b0;
      end
    end
  end

  wire first_exc = ae_take && gx_nfa_ae_kind == AE_EXC && !exc_sent.exists(ae_doc);
  wire known = !unsure.exists(ae_doc);
  wire due = expected.exists(ae_doc);
  exc_t want;
  always_comb begin
    want = '{1'b0, '0, 2'd0, 4'd0};
    if (expected.exists(ae_doc)) want = expected[ae_doc];
  end

  // Check that a stalled accept event is held
  ae_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_nfa_ae_valid && !gx_res_ae_ready |=> gx_nfa_ae_valid && $stable(ae_fields));

  // Check that steps resolve in order: the first exception names the first failing step's
  // start tag, or the upstream exception when no step failed. Where a failure may have gone
  // unnamed, it lies no later than the upstream exception.
  first_exc_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   first_exc |-> known ? (due && gx_nfa_ae_off == want.off) :
                                         (!due || gx_nfa_ae_off <= want.off));

  first_exc_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   first_exc && known && due |->
                   gx_nfa_ae_status == want.status && gx_nfa_ae_code == want.code);

  // Check that nothing of the document but its end follows the exception
  only_end_after_exc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ae_take && exc_sent.exists(ae_doc) |-> gx_nfa_ae_kind == AE_DOC_END);

  // Check that the exception leaves before the document end, and only when one is due
  exc_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ae_take && gx_nfa_ae_kind == AE_DOC_END |->
                   known ? exc_sent.exists(ae_doc) == due : (!due || exc_sent.exists(ae_doc)));

  // Check that no credit comes back twice. A step that cannot pass ACTIVE returns its credit
  // at its close, ahead of its commit response.
  credits_owed :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_credit_ret |-> credits_out < starts_in);

  // Check that every credit is back once the unit is idle
  credits_back_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_idle |-> credits_out == starts_in);

  // Check that the stack sees one read at a time
  one_read_open :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_rd_req |-> !read_open);

  // Check that a step launches with the predicates of its own start tag only
  logic [5:0] tag_preds;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_preds <= '0;
    else if (gx_nfa_tq_pop && (gx_nfa_ev_kind == TE_START || gx_nfa_ev_kind == TE_DOC_END))
      tag_preds <= '0;
    else if (gx_nfa_pred_write) tag_preds <= tag_preds + 1'b1;
  end
  launch_own_preds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_nfa_launch |-> gx_nfa_fr_preds == tag_preds);

endmodule

bind gx_nfa gx_nfa_props_sva #(
    .OFF_W(GX_OFF_W)
) u_gx_nfa_props_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .gx_prd_te_valid   (gx_prd_te_valid),
    .gx_nfa_te_ready   (gx_nfa_te_ready),
    .gx_prd_te_kind    (gx_prd_te_kind),
    .gx_prd_te_empty   (gx_prd_te_empty),
    .gx_prd_te_off     (gx_prd_te_off),
    .gx_prd_te_status  (gx_prd_te_status),
    .gx_prd_te_code    (gx_prd_te_code),
    .gx_nfa_ae_valid   (gx_nfa_ae_valid),
    .gx_res_ae_ready   (gx_res_ae_ready),
    .gx_nfa_ae_kind    (gx_nfa_ae_kind),
    .gx_nfa_ae_off     (gx_nfa_ae_off),
    .gx_nfa_ae_status  (gx_nfa_ae_status),
    .gx_nfa_ae_code    (gx_nfa_ae_code),
    .gx_nfa_credit_ret (gx_nfa_credit_ret),
    .gx_nfa_idle       (gx_nfa_idle),
    .gx_nfa_table_fault(gx_nfa_table_fault),
    .gx_nfa_op_valid   (gx_nfa_op_valid),
    .gx_stk_op_ready   (gx_stk_op_ready),
    .gx_nfa_op_commit  (gx_nfa_op_commit),
    .gx_stk_cm_valid   (gx_stk_cm_valid),
    .gx_stk_cm_ovf     (gx_stk_cm_ovf),
    .gx_nfa_rd_req     (gx_nfa_rd_req),
    .gx_stk_pw_valid   (gx_stk_pw_valid),
    .gx_nfa_pw_ready   (gx_nfa_pw_ready),
    .gx_stk_pw_last    (gx_stk_pw_last),
    .gx_nfa_tq_pop     (gx_nfa_tq_pop),
    .gx_nfa_ev_kind    (gx_nfa_ev_kind),
    .gx_nfa_pred_write (gx_nfa_pred_write),
    .gx_nfa_launch     (gx_nfa_launch),
    .gx_nfa_fr_preds   (gx_nfa_pb_count_q[gx_nfa_fr_s])
);
