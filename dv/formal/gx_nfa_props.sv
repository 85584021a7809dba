// NFA step order, credit and exception proof
module gx_nfa_props #(
    parameter int OFF_W   = 25,
    parameter int SYM_W   = 11,
    parameter int PRED_W  = 8,
    parameter int STATE_W = 11,
    parameter int UNKNOWN = 1024,
    parameter int DEPTH   = 64,
    parameter int CREDITS = 8,
    parameter int SPW     = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             gx_prd_te_valid,
    input logic             gx_nfa_te_ready,
    input logic [      2:0] gx_prd_te_kind,
    input logic [SYM_W-1:0] gx_prd_te_sym,
    input logic [PRED_W-1:0] gx_prd_te_pred,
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
    input logic [STATE_W-1:0] gx_csr_start_state,
    input logic [STATE_W:0] gx_csr_accept_count,
    input logic [STATE_W:0] gx_csr_spread_first,
    input logic             gx_csr_tbl_req,
    input logic             gx_nfa_op_valid,
    input logic             gx_stk_op_ready,
    input logic             gx_nfa_op_commit,
    input logic [  SPW-1:0] gx_nfa_op_mask,
    input logic [  SPW-1:0] gx_nfa_op_marks,
    input logic             gx_stk_dv_valid,
    input logic [  SPW-1:0] gx_stk_dv_dup,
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

  localparam logic [2:0] TE_PRED = 3'd1;
  localparam logic [2:0] TE_START = 3'd2;
  localparam logic [2:0] TE_END = 3'd3;
  localparam logic [2:0] TE_DOC_END = 3'd4;
  localparam logic [2:0] TE_EXC = 3'd5;
  localparam logic [1:0] AE_ACCEPT = 2'd1;
  localparam logic [1:0] AE_DOC_END = 2'd2;
  localparam logic [1:0] AE_EXC = 2'd3;
  localparam logic [1:0] ST_OVERFLOW = 2'd2;
  localparam logic [3:0] OVF_ACTIVE = 4'd5;
  localparam int CNT_W = 6;
  localparam int DOC_W = 3;
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  // Reset once at the start of the trace
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  restart_once :
  assume property (@(posedge clk) started == rst_n);

  // Choose the witness document. The flop has no initial value and holds it, so the solver
  // may pick any document.
  logic [DOC_W-1:0] witness_doc;
  always @(posedge clk) witness_doc <= witness_doc;

  // Leave the tables and registers alone while documents stream
  logic                 config_held = 1'b0;
  logic [STATE_W-1:0] start_held;
  logic [  STATE_W:0] accept_held;
  logic [  STATE_W:0] spread_held;
  always @(posedge clk) begin
    config_held <= 1'b1;
    start_held  <= gx_csr_start_state;
    accept_held <= gx_csr_accept_count;
    spread_held <= gx_csr_spread_first;
  end

  no_table_access :
  assume property (@(posedge clk) !gx_csr_tbl_req);

  config_stable :
  assume property (@(posedge clk)
      !config_held || (gx_csr_start_state == start_held && gx_csr_accept_count == accept_held &&
                       gx_csr_spread_first == spread_held));

  // Follow the tag events as the predicate unit sends them
  logic             te_take;
  logic             start_in;
  logic [LEVEL_W-1:0] level = '0;
  logic             after_exc = 1'b0;
  logic             te_stalled = 1'b0;
  logic [     40:0] te_held;
  logic [     40:0] te_fields;
  assign te_take  = rst_n && gx_prd_te_valid && gx_nfa_te_ready;
  assign start_in = te_take && gx_prd_te_kind == TE_START;
  assign te_fields = {
    gx_prd_te_kind, gx_prd_te_empty, gx_prd_te_off, gx_prd_te_status, gx_prd_te_code, 6'd0
  };

  always @(posedge clk) begin
    te_stalled <= rst_n && gx_prd_te_valid && !gx_nfa_te_ready;
    te_held <= te_fields;
    if (te_take) begin
      case (gx_prd_te_kind)
        TE_START: if (!gx_prd_te_empty) level <= level + 1'b1;
        TE_END: level <= level - 1'b1;
        TE_EXC: after_exc <= 1'b1;
        TE_DOC_END: begin
          level <= '0;
          after_exc <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  // Hold a stalled event, keep the kinds and nesting of a document, and follow an exception
  // only with the document end
  te_held_stable :
  assume property (@(posedge clk) !te_stalled || (gx_prd_te_valid && te_fields == te_held));

  te_kind_known :
  assume property (@(posedge clk)
      !gx_prd_te_valid || gx_prd_te_kind inside {TE_PRED, TE_START, TE_END, TE_DOC_END, TE_EXC});

  // Leave predicates out and keep two accepting states, for a shorter proof
  te_no_pred :
  assume property (@(posedge clk) !gx_prd_te_valid || gx_prd_te_kind != TE_PRED);

  accept_small :
  assume property (@(posedge clk) gx_csr_accept_count <= (STATE_W + 1)'(2));

  te_nesting :
  assume property (@(posedge clk)
      !gx_prd_te_valid ||
      (gx_prd_te_kind != TE_END || level != '0) &&
      (gx_prd_te_kind != TE_START || gx_prd_te_empty || level != LEVEL_W'(DEPTH)));

  // Give every event its own offset, and fix the symbol and predicate values to a known and
  // an unknown name and one predicate. The unit only carries offsets, and it compares symbols
  // and predicates only with table entries, which are free here, so no behaviour is lost.
  logic [OFF_W-1:0] te_count = '0;
  always @(posedge clk) te_count <= te_count + OFF_W'(te_take);

  te_fields_fixed :
  assume property (@(posedge clk)
      !gx_prd_te_valid || (gx_prd_te_off == te_count && gx_prd_te_pred == '0 &&
                           gx_prd_te_sym inside {'0, SYM_W'(UNKNOWN)}));

  te_after_exc :
  assume property (@(posedge clk) !(gx_prd_te_valid && after_exc) || gx_prd_te_kind == TE_DOC_END);

  // Count start tags in and credits out; the lexer sends no start tag without a credit
  logic [CNT_W-1:0] starts_in = '0;
  logic [CNT_W-1:0] credits_out = '0;
  always @(posedge clk) begin
    starts_in   <= starts_in + CNT_W'(start_in);
    credits_out <= credits_out + CNT_W'(rst_n && gx_nfa_credit_ret);
  end

  te_within_credits :
  assume property (@(posedge clk) !start_in || starts_in - credits_out < CNT_W'(CREDITS));

  // Model the stack: a commit response answers a commit already sent, in order, and parent
  // words come only for an open read
  logic             op_take;
  logic [CNT_W-1:0] commits_out = '0;
  logic [CNT_W-1:0] responses = '0;
  logic             read_open = 1'b0;
  assign op_take = rst_n && gx_nfa_op_valid && gx_stk_op_ready;

  always @(posedge clk) begin
    commits_out <= commits_out + CNT_W'(op_take && gx_nfa_op_commit);
    responses   <= responses + CNT_W'(rst_n && gx_stk_cm_valid);
    if (rst_n && gx_stk_pw_valid && gx_nfa_pw_ready && gx_stk_pw_last) read_open <= 1'b0;
    if (rst_n && gx_nfa_rd_req) read_open <= 1'b1;
  end

  // The dedup verdict of each operation with appends comes three cycles after it, and it
  // names marked slots only
  logic [2:0] adds_hist = '0;
  logic [SPW-1:0] marks_hist0;
  logic [SPW-1:0] marks_hist1;
  logic [SPW-1:0] marks_hist2;
  always @(posedge clk) begin
    adds_hist   <= {adds_hist[1:0], op_take && gx_nfa_op_mask != '0};
    marks_hist0 <= gx_nfa_op_mask & gx_nfa_op_marks;
    marks_hist1 <= marks_hist0;
    marks_hist2 <= marks_hist1;
  end

  dv_in_order :
  assume property (@(posedge clk) gx_stk_dv_valid == (rst_n && adds_hist[2]));

  dv_marked_only :
  assume property (@(posedge clk) (gx_stk_dv_dup & ~marks_hist2) == '0);

  cm_answers_commit :
  assume property (@(posedge clk) !gx_stk_cm_valid || commits_out != responses);

  pw_for_open_read :
  assume property (@(posedge clk) !gx_stk_pw_valid || read_open);

  // Choose at most one failing step, a start tag with content picked as it comes in. The
  // commits follow those start tags in order until the failure is known, so the solver's
  // pick fixes which commit response carries the overflow.
  logic             pick_fail;
  logic             fail_chosen = 1'b0;
  logic [CNT_W-1:0] contents_in = '0;
  logic [CNT_W-1:0] fail_seq;
  logic [DOC_W-1:0] fail_doc;
  logic [OFF_W-1:0] fail_off;
  logic [DOC_W-1:0] te_doc = '0;
  logic             te_lapped = 1'b0;
  logic             fail_now;
  assign fail_now = start_in && !gx_prd_te_empty && pick_fail && !fail_chosen;

  always @(posedge clk) begin
    if (start_in && !gx_prd_te_empty) contents_in <= contents_in + 1'b1;
    if (fail_now) begin
      fail_chosen <= 1'b1;
      fail_seq <= contents_in;
      fail_doc <= te_doc;
      fail_off <= gx_prd_te_off;
    end
    if (te_take && gx_prd_te_kind == TE_DOC_END) begin
      te_doc <= te_doc + 1'b1;
      if (te_doc == {DOC_W{1'b1}}) te_lapped <= 1'b1;
    end
  end

  overflow_on_pick :
  assume property (@(posedge clk)
      !gx_stk_cm_valid || gx_stk_cm_ovf == (fail_chosen && responses == fail_seq));

  // Expect the witness document's first exception from its failing step, else from upstream
  logic             exc_due = 1'b0;
  logic [OFF_W-1:0] exc_off;
  logic             exc_step = 1'b0;
  logic [      1:0] exc_status;
  logic [      3:0] exc_code;
  always @(posedge clk) begin
    if (!te_lapped && te_doc == witness_doc) begin
      if (fail_now) begin
        exc_due <= 1'b1;
        exc_step <= 1'b1;
        exc_off <= gx_prd_te_off;
      end
      if (te_take && gx_prd_te_kind == TE_EXC && !exc_due) begin
        exc_due <= 1'b1;
        exc_off <= gx_prd_te_off;
        exc_status <= gx_prd_te_status;
        exc_code <= gx_prd_te_code;
      end
    end
  end

  // Follow the accept events per document
  logic             ae_take;
  logic             ae_witness;
  logic [DOC_W-1:0] ae_doc = '0;
  logic             ae_lapped = 1'b0;
  logic             exc_sent = 1'b0;
  logic             ae_stalled = 1'b0;
  logic [     32:0] ae_held;
  logic [     32:0] ae_fields;
  assign ae_take = rst_n && gx_nfa_ae_valid && gx_res_ae_ready;
  assign ae_witness = !ae_lapped && ae_doc == witness_doc;
  assign ae_fields = {gx_nfa_ae_kind, gx_nfa_ae_off, gx_nfa_ae_status, gx_nfa_ae_code};

  always @(posedge clk) begin
    ae_stalled <= rst_n && gx_nfa_ae_valid && !gx_res_ae_ready;
    ae_held <= ae_fields;
    if (ae_take && ae_witness && gx_nfa_ae_kind == AE_EXC) exc_sent <= 1'b1;
    if (ae_take && gx_nfa_ae_kind == AE_DOC_END) begin
      ae_doc <= ae_doc + 1'b1;
      if (ae_doc == {DOC_W{1'b1}}) ae_lapped <= 1'b1;
    end
  end

  // Check that a stalled accept event is held
  ae_held_stable :
  assert property (@(posedge clk)
      !(rst_n && ae_stalled) || (gx_nfa_ae_valid && ae_fields == ae_held));

  // Check that steps resolve in order: the first exception names the failing step's start tag,
  // or the upstream exception when no step failed
  first_exc_offset :
  assert property (@(posedge clk)
      !(ae_take && ae_witness && gx_nfa_ae_kind == AE_EXC && !exc_sent) ||
      (exc_due && gx_nfa_ae_off == exc_off));

  first_exc_kind :
  assert property (@(posedge clk)
      !(ae_take && ae_witness && gx_nfa_ae_kind == AE_EXC && !exc_sent) ||
      (exc_step ? (gx_nfa_ae_status == ST_OVERFLOW && gx_nfa_ae_code == OVF_ACTIVE) :
                  (gx_nfa_ae_status == exc_status && gx_nfa_ae_code == exc_code)));

  // Check that nothing of the document but its end follows the exception
  only_end_after_exc :
  assert property (@(posedge clk)
      !(ae_take && ae_witness && exc_sent) || gx_nfa_ae_kind == AE_DOC_END);

  // Check that the exception leaves before the document end, and only when one is due
  exc_before_end :
  assert property (@(posedge clk)
      !(ae_take && ae_witness && gx_nfa_ae_kind == AE_DOC_END) || exc_sent == exc_due);

  // Check that no credit comes back twice. A step that cannot pass ACTIVE returns its credit
  // at its close, ahead of its commit response.
  credits_owed :
  assert property (@(posedge clk) !(rst_n && gx_nfa_credit_ret) || credits_out < starts_in);

  // Check that every credit is back once the unit is idle
  credits_back_when_idle :
  assert property (@(posedge clk) !(rst_n && gx_nfa_idle) || credits_out == starts_in);

  // Check that the stack sees one read at a time
  one_read_open :
  assert property (@(posedge clk) !(rst_n && gx_nfa_rd_req) || !read_open);

  // Count the predicates written since the last start tag or document end left the front.
  // This check reads the front's queue and predicate bank, not only the ports.
  logic [5:0] tag_preds = '0;
  always @(posedge clk) begin
    if (!rst_n) tag_preds <= '0;
    else if (gx_nfa_tq_pop && (gx_nfa_ev_kind == TE_START || gx_nfa_ev_kind == TE_DOC_END))
      tag_preds <= '0;
    else if (gx_nfa_pred_write) tag_preds <= tag_preds + 1'b1;
  end

  // Check that a step launches with the predicates of its own start tag only, so that a tag
  // dropped after a failure passes none to a later step
  launch_own_preds :
  assert property (@(posedge clk) !(rst_n && gx_nfa_launch) || gx_nfa_fr_preds == tag_preds);

  // Reach the failing step's exception, and idle with a credit back
  step_exc_sent :
  cover property (@(posedge clk) ae_take && ae_witness && gx_nfa_ae_kind == AE_EXC && exc_step);

  idle_after_step :
  cover property (@(posedge clk) rst_n && gx_nfa_idle && starts_in != '0);

endmodule

bind gx_nfa gx_nfa_props #(
    .OFF_W  (GX_OFF_W),
    .SYM_W  (GX_SYM_W),
    .PRED_W (GX_PRED_W),
    .STATE_W(GX_STATE_W),
    .UNKNOWN(GX_SYM_UNKNOWN),
    .DEPTH  (GX_DEPTH),
    .CREDITS(GX_CREDITS),
    .SPW    (GX_SPW)
) u_gx_nfa_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .gx_prd_te_valid  (gx_prd_te_valid),
    .gx_nfa_te_ready  (gx_nfa_te_ready),
    .gx_prd_te_kind   (gx_prd_te_kind),
    .gx_prd_te_sym    (gx_prd_te_sym),
    .gx_prd_te_pred   (gx_prd_te_pred),
    .gx_prd_te_empty  (gx_prd_te_empty),
    .gx_prd_te_off    (gx_prd_te_off),
    .gx_prd_te_status (gx_prd_te_status),
    .gx_prd_te_code   (gx_prd_te_code),
    .gx_nfa_ae_valid  (gx_nfa_ae_valid),
    .gx_res_ae_ready  (gx_res_ae_ready),
    .gx_nfa_ae_kind   (gx_nfa_ae_kind),
    .gx_nfa_ae_off    (gx_nfa_ae_off),
    .gx_nfa_ae_status (gx_nfa_ae_status),
    .gx_nfa_ae_code   (gx_nfa_ae_code),
    .gx_nfa_credit_ret(gx_nfa_credit_ret),
    .gx_nfa_idle      (gx_nfa_idle),
    .gx_csr_start_state (gx_csr_start_state),
    .gx_csr_accept_count(gx_csr_accept_count),
    .gx_csr_spread_first(gx_csr_spread_first),
    .gx_csr_tbl_req   (gx_csr_tbl_req),
    .gx_nfa_op_valid  (gx_nfa_op_valid),
    .gx_stk_op_ready  (gx_stk_op_ready),
    .gx_nfa_op_commit (gx_nfa_op_commit),
    .gx_nfa_op_mask   (gx_nfa_op_mask),
    .gx_nfa_op_marks  (gx_nfa_op_marks),
    .gx_stk_dv_valid  (gx_stk_dv_valid),
    .gx_stk_dv_dup    (gx_stk_dv_dup),
    .gx_stk_cm_valid  (gx_stk_cm_valid),
    .gx_stk_cm_ovf    (gx_stk_cm_ovf),
    .gx_nfa_rd_req    (gx_nfa_rd_req),
    .gx_stk_pw_valid  (gx_stk_pw_valid),
    .gx_nfa_pw_ready  (gx_nfa_pw_ready),
    .gx_stk_pw_last   (gx_stk_pw_last),
    .gx_nfa_tq_pop    (gx_nfa_tq_pop),
    .gx_nfa_ev_kind   (gx_nfa_ev_kind),
    .gx_nfa_pred_write(gx_nfa_pred_write),
    .gx_nfa_launch    (gx_nfa_launch),
    .gx_nfa_fr_preds  (gx_nfa_pb_count_q[gx_nfa_fr_s])
);
