// NFA step engine
module gx_nfa #(
    // Resolve a step at its close when it cannot pass ACTIVE
    parameter EARLY_RESOLVE = 1
) (
    clk,
    rst_n,
    gx_prd_te_valid,
    gx_nfa_te_ready,
    gx_prd_te_kind,
    gx_prd_te_sym,
    gx_prd_te_pred,
    gx_prd_te_empty,
    gx_prd_te_off,
    gx_prd_te_status,
    gx_prd_te_code,
    gx_nfa_ae_valid,
    gx_res_ae_ready,
    gx_nfa_ae_kind,
    gx_nfa_ae_state,
    gx_nfa_ae_off,
    gx_nfa_ae_status,
    gx_nfa_ae_code,
    gx_csr_start_state,
    gx_csr_accept_count,
    gx_csr_spread_first,
    gx_csr_tbl_req,
    gx_csr_tbl_we,
    gx_csr_tbl_sel,
    gx_csr_tbl_addr,
    gx_csr_tbl_wdata,
    gx_nfa_tbl_ack,
    gx_nfa_tbl_rdata,
    gx_nfa_credit_ret,
    gx_nfa_idle,
    gx_nfa_table_fault,
    gx_nfa_op_valid,
    gx_stk_op_ready,
    gx_nfa_op_begin,
    gx_nfa_op_commit,
    gx_nfa_op_pop,
    gx_nfa_op_reset,
    gx_nfa_op_mask,
    gx_nfa_op_marks,
    gx_nfa_op_states,
    gx_stk_cm_valid,
    gx_stk_cm_ovf,
    gx_stk_cm_count,
    gx_stk_dv_valid,
    gx_stk_dv_dup,
    gx_nfa_rd_req,
    gx_nfa_rd_depth,
    gx_nfa_rd_live,
    gx_nfa_rd_seq,
    gx_stk_pw_valid,
    gx_nfa_pw_ready,
    gx_stk_pw_mask,
    gx_stk_pw_states,
    gx_stk_pw_last
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPW = GX_SPW;
  localparam NSTEP = 2;
  localparam STEP_W = 1;
  localparam LAUNCH_AHEAD = 2;
  localparam NPRED = 32;
  localparam USED_W = GX_ACT_W + 1;
  localparam SEQ_W = 2;
  localparam TQ_W = 3 + GX_SYM_W + GX_PRED_W + 1 + GX_OFF_W + 2 + 4;
  localparam TAG_W = 3;
  localparam VQ_IW = 2;
  localparam SKIP_W = GX_ACT_W + 2;
  localparam BQ_W = 2 + STEP_W + 1 + GX_OFF_W + 2 + 4;
  localparam OWE_W = 4;
  localparam [GX_STATE_W-1:0] LANE_MASK = GX_LANES - 1;

  localparam [1:0] BQ_STEP = 2'd0;
  localparam [1:0] BQ_POP = 2'd1;
  localparam [1:0] BQ_DOC_END = 2'd2;
  localparam [1:0] BQ_EXC = 2'd3;

  localparam [2:0] TB_IDLE = 3'd0;

  input wire clk;
  input wire rst_n;
  input wire gx_prd_te_valid;
  output wire gx_nfa_te_ready;
  input wire [2:0] gx_prd_te_kind;
  input wire [GX_SYM_W-1:0] gx_prd_te_sym;
  input wire [GX_PRED_W-1:0] gx_prd_te_pred;
  input wire gx_prd_te_empty;
  input wire [GX_OFF_W-1:0] gx_prd_te_off;
  input wire [1:0] gx_prd_te_status;
  input wire [3:0] gx_prd_te_code;
  output wire gx_nfa_ae_valid;
  input wire gx_res_ae_ready;
  output wire [1:0] gx_nfa_ae_kind;
  output wire [GX_QID_W-1:0] gx_nfa_ae_state;
  output wire [GX_OFF_W-1:0] gx_nfa_ae_off;
  output wire [1:0] gx_nfa_ae_status;
  output wire [3:0] gx_nfa_ae_code;
  input wire [GX_STATE_W-1:0] gx_csr_start_state;
  input wire [GX_STATE_W:0] gx_csr_accept_count;
  input wire [GX_STATE_W:0] gx_csr_spread_first;
  input wire gx_csr_tbl_req;
  input wire gx_csr_tbl_we;
  input wire [3:0] gx_csr_tbl_sel;
  input wire [GX_TBL_ADDR_W-1:0] gx_csr_tbl_addr;
  // Entries are narrower than the bus
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GX_TBL_DATA_W-1:0] gx_csr_tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire gx_nfa_tbl_ack;
  output wire [GX_TBL_DATA_W-1:0] gx_nfa_tbl_rdata;
  output wire gx_nfa_credit_ret;
  output reg gx_nfa_idle;
  output wire gx_nfa_table_fault;
  output wire gx_nfa_op_valid;
  input wire gx_stk_op_ready;
  output wire gx_nfa_op_begin;
  output wire gx_nfa_op_commit;
  output wire gx_nfa_op_pop;
  output wire gx_nfa_op_reset;
  output wire [SPW-1:0] gx_nfa_op_mask;
  output wire [SPW-1:0] gx_nfa_op_marks;
  output wire [SPW*GX_STATE_W-1:0] gx_nfa_op_states;
  input wire gx_stk_cm_valid;
  input wire gx_stk_cm_ovf;
  input wire [USED_W-1:0] gx_stk_cm_count;
  input wire gx_stk_dv_valid;
  input wire [SPW-1:0] gx_stk_dv_dup;
  output wire gx_nfa_rd_req;
  output wire [GX_DEPTH_W-1:0] gx_nfa_rd_depth;
  output wire gx_nfa_rd_live;
  output wire [SEQ_W-1:0] gx_nfa_rd_seq;
  input wire gx_stk_pw_valid;
  output wire gx_nfa_pw_ready;
  input wire [SPW-1:0] gx_stk_pw_mask;
  input wire [SPW*GX_STATE_W-1:0] gx_stk_pw_states;
  input wire gx_stk_pw_last;

  integer i;
  integer l;
  genvar gl;

  // Tag event queue
  reg [TQ_W-1:0] gx_nfa_tq_q[0:1];
  reg [1:0] gx_nfa_tq_count_q;
  reg gx_nfa_tq_rd_q, gx_nfa_tq_wr_q;
  wire gx_nfa_tq_pop;
  assign gx_nfa_te_ready = gx_nfa_tq_count_q != 2'd2;
  wire gx_nfa_tq_push = gx_prd_te_valid && gx_nfa_te_ready;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_tq_count_q <= 2'd0;
      gx_nfa_tq_rd_q <= 1'b0;
      gx_nfa_tq_wr_q <= 1'b0;
    end else begin
      gx_nfa_tq_count_q <= gx_nfa_tq_count_q + gx_nfa_tq_push - gx_nfa_tq_pop;
      if (gx_nfa_tq_push) gx_nfa_tq_wr_q <= !gx_nfa_tq_wr_q;
      if (gx_nfa_tq_pop) gx_nfa_tq_rd_q <= !gx_nfa_tq_rd_q;
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < 2; l = l + 1) gx_nfa_tq_q[l] <= {TQ_W{1'b0}};
    end else begin
      if (gx_nfa_tq_push)
        gx_nfa_tq_q[gx_nfa_tq_wr_q] <= {
          gx_prd_te_code,
          gx_prd_te_status,
          gx_prd_te_off,
          gx_prd_te_empty,
          gx_prd_te_pred,
          gx_prd_te_sym,
          gx_prd_te_kind
        };
    end
  end
  wire [TQ_W-1:0] gx_nfa_tq_head = gx_nfa_tq_q[gx_nfa_tq_rd_q];
  wire gx_nfa_ev_valid = gx_nfa_tq_count_q != 2'd0;
  wire [2:0] gx_nfa_ev_kind = gx_nfa_tq_head[2:0];
  wire [GX_SYM_W-1:0] gx_nfa_ev_sym = gx_nfa_tq_head[3+:GX_SYM_W];
  wire [GX_PRED_W-1:0] gx_nfa_ev_pred = gx_nfa_tq_head[3+GX_SYM_W+:GX_PRED_W];
  wire gx_nfa_ev_empty = gx_nfa_tq_head[3+GX_SYM_W+GX_PRED_W];
  wire [GX_OFF_W-1:0] gx_nfa_ev_off = gx_nfa_tq_head[4+GX_SYM_W+GX_PRED_W+:GX_OFF_W];
  wire [1:0] gx_nfa_ev_status = gx_nfa_tq_head[4+GX_SYM_W+GX_PRED_W+GX_OFF_W+:2];
  wire [3:0] gx_nfa_ev_code = gx_nfa_tq_head[6+GX_SYM_W+GX_PRED_W+GX_OFF_W+:4];

  // Front state
  reg [GX_DEPTH_W-1:0] gx_nfa_fr_depth_q;
  reg [STEP_W-1:0] gx_nfa_fr_step_q;
  reg gx_nfa_fr_newest_q;
  reg [SEQ_W-1:0] gx_nfa_fr_seq_q;
  reg gx_nfa_fr_drop_q;
  reg [OWE_W-1:0] gx_nfa_ends_owed_q;
  reg [OWE_W-1:0] gx_nfa_commits_owed_q;
  reg gx_nfa_pre_read_q;
  wire gx_nfa_commit_out;
  reg [NSTEP-1:0] gx_nfa_pb_busy_q;
  reg [5:0] gx_nfa_pb_count_q[0:NSTEP-1];
  reg [NPRED*GX_PRED_W-1:0] gx_nfa_pb_ids_q[0:NSTEP-1];
  reg [GX_SYM_W-1:0] gx_nfa_pb_sym_q[0:NSTEP-1];

  // Issue stage
  wire gx_nfa_pc_hit;
  wire [NSTEP-1:0] gx_nfa_is_done_q;
  wire gx_nfa_is_active_q;
  wire [STEP_W-1:0] gx_nfa_is_step_q;
  wire [SPW-1:0] gx_nfa_is_mask_q;
  wire [SPW*GX_STATE_W-1:0] gx_nfa_is_states_q;
  wire [SPW*GX_TBKT_W-1:0] gx_nfa_is_bkts_q;
  wire [SPW-1:0] gx_nfa_is_spread_q;
  wire gx_nfa_is_pend_q;
  wire [SPW-1:0] gx_nfa_is_marks_q;
  wire [TAG_W-1:0] gx_nfa_is_tag_q;
  wire gx_nfa_is_stream_q;
  wire [SEQ_W-1:0] gx_nfa_is_pseq_q;
  wire gx_nfa_is_take;
  wire gx_nfa_sc_pop;

  // Dedup verdicts and the stream queue
  wire gx_nfa_dv_valid = gx_stk_dv_valid;
  wire [SPW-1:0] gx_nfa_dv_dup = gx_stk_dv_dup;
  wire [TAG_W-1:0] gx_nfa_dv_tag;
  wire gx_nfa_sc_in;
  wire gx_nfa_sc_room;
  wire gx_nfa_sc_intact_in;
  wire [SEQ_W-1:0] gx_nfa_sc_seg_in;
  wire gx_nfa_sc_head_ok;
  wire gx_nfa_sc_head_last;
  wire [TAG_W-1:0] gx_nfa_sc_head_tag;
  wire [SPW-1:0] gx_nfa_sc_head_marks;
  wire [SPW*GX_STATE_W-1:0] gx_nfa_sc_head_states;
  wire gx_nfa_sc_head_pend;
  wire gx_nfa_sc_head_hit;
  wire [SPW-1:0] gx_nfa_sc_head_mask;
  wire [SKIP_W-1:0] gx_nfa_kept_of_parent;
  wire [VQ_IW:0] gx_nfa_vq_count_q;

  // Back signals seen by the front
  wire gx_nfa_bq_room;
  wire gx_nfa_step_close;
  wire [STEP_W-1:0] gx_nfa_take_step;
  wire gx_nfa_fail_now;
  wire gx_nfa_doc_done;
  wire gx_nfa_commit_wait;
  wire gx_nfa_col_busy;

  // Handle the head tag event
  wire [STEP_W-1:0] gx_nfa_fr_s = gx_nfa_fr_step_q;
  wire gx_nfa_ev_pred_ok = gx_nfa_ev_valid && gx_nfa_ev_kind == GX_TE_PRED && !gx_nfa_fr_drop_q &&
      !gx_nfa_pb_busy_q[gx_nfa_fr_s];

  // A predicate past the 32nd is dropped rather than stalling the queue
  wire gx_nfa_pred_write = gx_nfa_ev_pred_ok && !gx_nfa_pb_count_q[gx_nfa_fr_s][5];

  // A first child waits until its parent's commit has left for the stack, and then takes
  // the parent's words from the stack's forwarding buffer
  wire gx_nfa_parent_open = gx_nfa_fr_newest_q && gx_nfa_commits_owed_q != {OWE_W{1'b0}};

  // A first child streams its parent's targets from the stack operations instead, when the
  // capture of the parent's segment is whole or has not begun, and no sibling took it
  reg gx_nfa_claim_v_q;
  reg [SEQ_W-1:0] gx_nfa_claim_seq_q;
  wire [SEQ_W-1:0] gx_nfa_cap_seq;
  wire [SEQ_W-1:0] gx_nfa_sc_seg;
  wire gx_nfa_sc_intact;
  wire gx_nfa_stream_ok = gx_nfa_fr_newest_q && !gx_nfa_pre_read_q &&
      gx_nfa_fr_depth_q != {GX_DEPTH_W{1'b0}} &&
      !(gx_nfa_claim_v_q && gx_nfa_claim_seq_q == gx_nfa_fr_seq_q) &&
      (gx_nfa_cap_seq != gx_nfa_fr_seq_q ||
       (gx_nfa_sc_seg == gx_nfa_fr_seq_q && gx_nfa_sc_intact));
  wire gx_nfa_ev_start = gx_nfa_ev_valid && gx_nfa_ev_kind == GX_TE_START;
  // A step launches only while the stack takes operations, because one that starts behind a
  // stalled back would only carry that stall in its own time
  wire gx_nfa_back_stalled;

  // A document's root step waits until the back has finished the document before, for the
  // same reason: it would otherwise carry that document's last pops and its end
  wire gx_nfa_root_wait = gx_nfa_fr_depth_q == {GX_DEPTH_W{1'b0}} &&
      gx_nfa_ends_owed_q != {OWE_W{1'b0}};
  // Steps launched and not yet closed by the collector
  reg [2:0] gx_nfa_open_steps;
  always @* begin
    gx_nfa_open_steps = 3'd0;
    for (i = 0; i < NSTEP; i = i + 1) gx_nfa_open_steps = gx_nfa_open_steps + gx_nfa_pb_busy_q[i];
  end
  wire gx_nfa_ahead_ok = gx_nfa_open_steps < LAUNCH_AHEAD;

  wire gx_nfa_launch = gx_nfa_ev_start && (!gx_nfa_fr_drop_q || gx_nfa_pre_read_q) &&
      gx_nfa_ahead_ok &&
      !gx_nfa_is_active_q && !gx_nfa_pb_busy_q[gx_nfa_fr_s] && gx_nfa_bq_room &&
      (!gx_nfa_parent_open || gx_nfa_stream_ok) && !gx_nfa_back_stalled && !gx_nfa_root_wait;
  wire gx_nfa_fr_dropped_start = gx_nfa_ev_start && gx_nfa_fr_drop_q && !gx_nfa_pre_read_q;

  // While a first child waits for its parent's commit, ask the stack for the parent words
  // already, so that they wait at the stack's output when the child launches. A child whose
  // read has gone out launches even if its document fails meanwhile, so the read is drained.
  wire gx_nfa_pre_read = gx_nfa_ev_start && !gx_nfa_fr_drop_q && !gx_nfa_is_active_q &&
      gx_nfa_parent_open && !gx_nfa_stream_ok && !gx_nfa_pre_read_q && !gx_nfa_rd_req;
  wire gx_nfa_ev_other = gx_nfa_ev_valid && (gx_nfa_ev_kind == GX_TE_END ||
      gx_nfa_ev_kind == GX_TE_DOC_END || gx_nfa_ev_kind == GX_TE_EXC);
  wire gx_nfa_ev_other_drop = gx_nfa_fr_drop_q && gx_nfa_ev_kind != GX_TE_DOC_END;
  wire gx_nfa_ev_other_go = gx_nfa_ev_other && (gx_nfa_ev_other_drop || gx_nfa_bq_room);
  wire gx_nfa_ev_pred_drop = gx_nfa_ev_valid && (gx_nfa_ev_kind == GX_TE_PRED) && gx_nfa_fr_drop_q;
  wire gx_nfa_ev_unknown = gx_nfa_ev_valid && !(gx_nfa_ev_kind == GX_TE_PRED ||
      gx_nfa_ev_kind == GX_TE_START || gx_nfa_ev_kind == GX_TE_END ||
      gx_nfa_ev_kind == GX_TE_DOC_END || gx_nfa_ev_kind == GX_TE_EXC);
  assign gx_nfa_tq_pop = gx_nfa_ev_pred_ok || gx_nfa_launch || gx_nfa_fr_dropped_start ||
      gx_nfa_ev_other_go || gx_nfa_ev_pred_drop || gx_nfa_ev_unknown;
  wire gx_nfa_bq_push = gx_nfa_launch || (gx_nfa_ev_other_go && !gx_nfa_ev_other_drop);
  wire gx_nfa_fr_end_go = gx_nfa_ev_other_go && gx_nfa_ev_kind == GX_TE_DOC_END;

  // A start tag dropped after a failure leaves the predicates that were collected for it before
  // the failure arrived in the front's bank. Empty the bank when the tag is dropped and again at
  // the document end, because the next launch, the next document's root, would take them.
  wire gx_nfa_pb_flush = (gx_nfa_fr_dropped_start || gx_nfa_fr_end_go) &&
      !gx_nfa_pb_busy_q[gx_nfa_fr_s];

  reg [1:0] gx_nfa_bq_kind;
  always @* begin
    case (gx_nfa_ev_kind)
      GX_TE_END: gx_nfa_bq_kind = BQ_POP;
      GX_TE_DOC_END: gx_nfa_bq_kind = BQ_DOC_END;
      GX_TE_EXC: gx_nfa_bq_kind = BQ_EXC;
      default: gx_nfa_bq_kind = BQ_STEP;
    endcase
  end
  wire [BQ_W-1:0] gx_nfa_bq_entry = {
    gx_nfa_ev_code, gx_nfa_ev_status, gx_nfa_ev_off, gx_nfa_ev_empty, gx_nfa_fr_s, gx_nfa_bq_kind
  };

  // Operations towards the stack, the stream queue and the verdicts
  gx_nfa_stream u_stream (
      .clk                  (clk),
      .rst_n                (rst_n),
      .gx_nfa_op_valid      (gx_nfa_op_valid),
      .gx_stk_op_ready      (gx_stk_op_ready),
      .gx_nfa_op_begin      (gx_nfa_op_begin),
      .gx_nfa_op_commit     (gx_nfa_op_commit),
      .gx_nfa_op_pop        (gx_nfa_op_pop),
      .gx_nfa_op_reset      (gx_nfa_op_reset),
      .gx_nfa_op_mask       (gx_nfa_op_mask),
      .gx_nfa_op_marks      (gx_nfa_op_marks),
      .gx_nfa_op_states     (gx_nfa_op_states),
      .gx_nfa_dv_valid      (gx_nfa_dv_valid),
      .gx_nfa_dv_dup        (gx_nfa_dv_dup),
      .gx_nfa_dv_tag        (gx_nfa_dv_tag),
      .gx_nfa_is_active_q   (gx_nfa_is_active_q),
      .gx_nfa_is_stream_q   (gx_nfa_is_stream_q),
      .gx_nfa_is_pseq_q     (gx_nfa_is_pseq_q),
      .gx_nfa_cap_seq       (gx_nfa_cap_seq),
      .gx_nfa_sc_seg        (gx_nfa_sc_seg),
      .gx_nfa_sc_intact     (gx_nfa_sc_intact),
      .gx_nfa_sc_in         (gx_nfa_sc_in),
      .gx_nfa_sc_room       (gx_nfa_sc_room),
      .gx_nfa_sc_intact_in  (gx_nfa_sc_intact_in),
      .gx_nfa_sc_seg_in     (gx_nfa_sc_seg_in),
      .gx_nfa_sc_pop        (gx_nfa_sc_pop),
      .gx_nfa_sc_head_ok    (gx_nfa_sc_head_ok),
      .gx_nfa_sc_head_last  (gx_nfa_sc_head_last),
      .gx_nfa_sc_head_tag   (gx_nfa_sc_head_tag),
      .gx_nfa_sc_head_marks (gx_nfa_sc_head_marks),
      .gx_nfa_sc_head_states(gx_nfa_sc_head_states),
      .gx_nfa_sc_head_pend  (gx_nfa_sc_head_pend),
      .gx_nfa_sc_head_hit   (gx_nfa_sc_head_hit),
      .gx_nfa_sc_head_mask  (gx_nfa_sc_head_mask),
      .gx_nfa_kept_of_parent(gx_nfa_kept_of_parent),
      .gx_nfa_vq_count_q    (gx_nfa_vq_count_q)
  );

  // Issue stage: every state of a word goes to its lane's queue in the same cycle, and a
  // spread state to every lane
  wire [GX_LANES-1:0] gx_nfa_iq_ready;
  reg [SPW-1:0] gx_nfa_iq_home[0:GX_LANES-1];
  reg [SPW-1:0] gx_nfa_iq_want[0:GX_LANES-1];
  always @* begin
    for (l = 0; l < GX_LANES; l = l + 1) begin
      for (i = 0; i < SPW; i = i + 1) begin
        gx_nfa_iq_home[l][i] =
            (gx_nfa_is_states_q[i*GX_STATE_W+:GX_STATE_W] & LANE_MASK) == l[GX_STATE_W-1:0];
        gx_nfa_iq_want[l][i] = gx_nfa_is_mask_q[i] &&
            ((gx_nfa_is_states_q[i*GX_STATE_W+:GX_STATE_W] & LANE_MASK) == l[GX_STATE_W-1:0] ||
             (GX_LANES > 1 && gx_nfa_is_spread_q[i]));
      end
    end
  end

  // Step context for the lanes
  reg [NSTEP*GX_SYM_W-1:0] gx_nfa_ctx_sym;
  reg [NSTEP*NPRED*GX_PRED_W-1:0] gx_nfa_ctx_preds;
  reg [NSTEP*NPRED-1:0] gx_nfa_ctx_pvalid;
  always @* begin
    for (l = 0; l < NSTEP; l = l + 1) begin
      gx_nfa_ctx_sym[l*GX_SYM_W+:GX_SYM_W] = gx_nfa_pb_sym_q[l];
      gx_nfa_ctx_preds[l*NPRED*GX_PRED_W+:NPRED*GX_PRED_W] = gx_nfa_pb_ids_q[l];
      for (i = 0; i < NPRED; i = i + 1) gx_nfa_ctx_pvalid[l*NPRED+i] = i < gx_nfa_pb_count_q[l];
    end
  end

  // Issue registers, parent cache and bucket hash
  gx_nfa_issue u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .gx_nfa_launch        (gx_nfa_launch),
      .gx_nfa_fr_s          (gx_nfa_fr_s),
      .gx_nfa_fr_depth_q    (gx_nfa_fr_depth_q),
      .gx_nfa_fr_newest_q   (gx_nfa_fr_newest_q),
      .gx_nfa_fr_seq_q      (gx_nfa_fr_seq_q),
      .gx_nfa_pre_read      (gx_nfa_pre_read),
      .gx_nfa_pre_read_q    (gx_nfa_pre_read_q),
      .gx_nfa_stream_ok     (gx_nfa_stream_ok),
      .gx_nfa_commits_owed_q(gx_nfa_commits_owed_q),
      .gx_nfa_ev_empty      (gx_nfa_ev_empty),
      .gx_nfa_ev_sym        (gx_nfa_ev_sym),
      .gx_nfa_ev_kind       (gx_nfa_ev_kind),
      .gx_nfa_ev_other_go   (gx_nfa_ev_other_go),
      .gx_nfa_ev_other_drop (gx_nfa_ev_other_drop),
      .gx_nfa_ctx_sym       (gx_nfa_ctx_sym),
      .gx_csr_start_state   (gx_csr_start_state),
      .gx_csr_spread_first  (gx_csr_spread_first),
      .gx_nfa_rd_req        (gx_nfa_rd_req),
      .gx_nfa_rd_depth      (gx_nfa_rd_depth),
      .gx_nfa_rd_live       (gx_nfa_rd_live),
      .gx_nfa_rd_seq        (gx_nfa_rd_seq),
      .gx_stk_pw_valid      (gx_stk_pw_valid),
      .gx_nfa_pw_ready      (gx_nfa_pw_ready),
      .gx_stk_pw_mask       (gx_stk_pw_mask),
      .gx_stk_pw_states     (gx_stk_pw_states),
      .gx_stk_pw_last       (gx_stk_pw_last),
      .gx_nfa_dv_valid      (gx_nfa_dv_valid),
      .gx_nfa_dv_tag        (gx_nfa_dv_tag),
      .gx_nfa_dv_dup        (gx_nfa_dv_dup),
      .gx_nfa_sc_in         (gx_nfa_sc_in),
      .gx_nfa_sc_room       (gx_nfa_sc_room),
      .gx_nfa_sc_intact_in  (gx_nfa_sc_intact_in),
      .gx_nfa_sc_seg_in     (gx_nfa_sc_seg_in),
      .gx_nfa_sc_head_ok    (gx_nfa_sc_head_ok),
      .gx_nfa_sc_head_last  (gx_nfa_sc_head_last),
      .gx_nfa_sc_head_tag   (gx_nfa_sc_head_tag),
      .gx_nfa_sc_head_marks (gx_nfa_sc_head_marks),
      .gx_nfa_sc_head_states(gx_nfa_sc_head_states),
      .gx_nfa_sc_head_pend  (gx_nfa_sc_head_pend),
      .gx_nfa_sc_head_hit   (gx_nfa_sc_head_hit),
      .gx_nfa_sc_head_mask  (gx_nfa_sc_head_mask),
      .gx_nfa_kept_of_parent(gx_nfa_kept_of_parent),
      .gx_nfa_sc_pop        (gx_nfa_sc_pop),
      .gx_nfa_commit_wait   (gx_nfa_commit_wait),
      .gx_nfa_step_close    (gx_nfa_step_close),
      .gx_nfa_take_step     (gx_nfa_take_step),
      .gx_nfa_iq_ready      (gx_nfa_iq_ready),
      .gx_nfa_pc_hit        (gx_nfa_pc_hit),
      .gx_nfa_is_done_q     (gx_nfa_is_done_q),
      .gx_nfa_is_active_q   (gx_nfa_is_active_q),
      .gx_nfa_is_step_q     (gx_nfa_is_step_q),
      .gx_nfa_is_mask_q     (gx_nfa_is_mask_q),
      .gx_nfa_is_states_q   (gx_nfa_is_states_q),
      .gx_nfa_is_bkts_q     (gx_nfa_is_bkts_q),
      .gx_nfa_is_spread_q   (gx_nfa_is_spread_q),
      .gx_nfa_is_pend_q     (gx_nfa_is_pend_q),
      .gx_nfa_is_marks_q    (gx_nfa_is_marks_q),
      .gx_nfa_is_tag_q      (gx_nfa_is_tag_q),
      .gx_nfa_is_stream_q   (gx_nfa_is_stream_q),
      .gx_nfa_is_pseq_q     (gx_nfa_is_pseq_q),
      .gx_nfa_is_take       (gx_nfa_is_take)
  );

  // A first child that streams its parent claims the parent's segment
  wire gx_nfa_launch_stream = gx_nfa_launch && gx_nfa_fr_depth_q != {GX_DEPTH_W{1'b0}} &&
      !gx_nfa_pc_hit && gx_nfa_stream_ok;

  // Lanes
  wire [2*GX_LANES-1:0] gx_nfa_offer_valid;
  wire [2*GX_LANES*GX_TGT_W-1:0] gx_nfa_offer_tgt;
  wire [2*GX_LANES-1:0] gx_nfa_offer_acc;
  wire [GX_LANES-1:0] gx_nfa_drained;
  wire [GX_LANES-1:0] gx_nfa_lane_fault;
  wire [GX_LANES-1:0] gx_nfa_lane_busy;
  wire [2*GX_LANES-1:0] gx_nfa_take;
  wire gx_nfa_lt_req;
  wire gx_nfa_lt_trans;
  wire gx_nfa_lt_we;
  wire [GX_NBANK_W-1:0] gx_nfa_lt_lane;
  wire gx_nfa_lt_bank;
  wire [GX_TBL_ADDR_W-1:0] gx_nfa_lt_row;
  wire [GX_TBUCKET_W-1:0] gx_nfa_lt_rdata[0:GX_LANES-1];
  wire [GX_LANES-1:0] gx_nfa_sv_valid;
  wire [2*GX_LANES-1:0] gx_nfa_sv_allow;

  generate
    for (gl = 0; gl < GX_LANES; gl = gl + 1) begin : g_lane
      // A lane takes the verdicts of the other lanes only
      localparam [31:0] OWN_BIT = 32'd1 << gl;
      gx_nfa_lane u_lane (
          .clk                (clk),
          .rst_n              (rst_n),
          .gx_nfa_iq_want     (gx_nfa_iq_want[gl]),
          .gx_nfa_iq_states   (gx_nfa_is_states_q),
          .gx_nfa_iq_bkts     (gx_nfa_is_bkts_q),
          .gx_nfa_iq_step     (gx_nfa_is_step_q),
          .gx_nfa_iq_pend     (gx_nfa_is_pend_q),
          .gx_nfa_iq_marks    (gx_nfa_is_marks_q),
          .gx_nfa_iq_home     (gx_nfa_iq_home[gl]),
          .gx_nfa_iq_spread   (gx_nfa_is_spread_q),
          .gx_nfa_iq_tag      (gx_nfa_is_tag_q),
          .gx_nfa_dv_valid    (gx_nfa_dv_valid),
          .gx_nfa_dv_tag      (gx_nfa_dv_tag),
          .gx_nfa_dv_dup      (gx_nfa_dv_dup),
          .gx_nfa_iq_push     (gx_nfa_is_take),
          .gx_nfa_iq_ready    (gx_nfa_iq_ready[gl]),
          .gx_nfa_ctx_sym     (gx_nfa_ctx_sym),
          .gx_nfa_ctx_preds   (gx_nfa_ctx_preds),
          .gx_nfa_ctx_pvalid  (gx_nfa_ctx_pvalid),
          .gx_nfa_accept_count(gx_csr_accept_count),
          .gx_nfa_take_step   (gx_nfa_take_step),
          .gx_nfa_take        (gx_nfa_take[gl*2+:2]),
          .gx_nfa_offer_valid (gx_nfa_offer_valid[gl*2+:2]),
          .gx_nfa_offer_tgt   (gx_nfa_offer_tgt[gl*2*GX_TGT_W+:2*GX_TGT_W]),
          .gx_nfa_offer_acc   (gx_nfa_offer_acc[gl*2+:2]),
          .gx_nfa_drained     (gx_nfa_drained[gl]),
          .gx_nfa_fault       (gx_nfa_lane_fault[gl]),
          .gx_nfa_fault_clear (gx_nfa_step_close),
          .gx_nfa_busy        (gx_nfa_lane_busy[gl]),
          .gx_nfa_lt_req      (gx_nfa_lt_req && gx_nfa_lt_lane == gl),
          .gx_nfa_lt_we       (gx_nfa_lt_we),
          .gx_nfa_lt_trans    (gx_nfa_lt_trans),
          .gx_nfa_lt_bank     (gx_nfa_lt_bank),
          .gx_nfa_lt_row      (gx_nfa_lt_row),
          .gx_nfa_lt_wdata    (gx_csr_tbl_wdata[GX_TBUCKET_W-1:0]),
          .gx_nfa_lt_rdata    (gx_nfa_lt_rdata[gl]),
          .gx_nfa_sv_valid    (gx_nfa_sv_valid & ~OWN_BIT[GX_LANES-1:0]),
          .gx_nfa_sv_allow    (gx_nfa_sv_allow),
          .gx_nfa_sv_out_valid(gx_nfa_sv_valid[gl]),
          .gx_nfa_sv_out_allow(gx_nfa_sv_allow[gl*2+:2])
      );
    end
  endgenerate
  wire [2:0] gx_nfa_tb_state_q;

  // Collector, outcome and accept events
  gx_nfa_col #(
      .EARLY_RESOLVE(EARLY_RESOLVE)
  ) u_col (
      .clk               (clk),
      .rst_n             (rst_n),
      .gx_nfa_bq_push    (gx_nfa_bq_push),
      .gx_nfa_bq_entry   (gx_nfa_bq_entry),
      .gx_nfa_bq_room    (gx_nfa_bq_room),
      .gx_nfa_is_done    (gx_nfa_is_done_q),
      .gx_nfa_step_close (gx_nfa_step_close),
      .gx_nfa_take_step  (gx_nfa_take_step),
      .gx_nfa_offer_valid(gx_nfa_offer_valid),
      .gx_nfa_offer_tgt  (gx_nfa_offer_tgt),
      .gx_nfa_offer_acc  (gx_nfa_offer_acc),
      .gx_nfa_drained    (gx_nfa_drained),
      .gx_nfa_lane_fault (gx_nfa_lane_fault),
      .gx_nfa_take       (gx_nfa_take),
      .gx_nfa_op_valid   (gx_nfa_op_valid),
      .gx_stk_op_ready   (gx_stk_op_ready),
      .gx_nfa_op_begin   (gx_nfa_op_begin),
      .gx_nfa_op_commit  (gx_nfa_op_commit),
      .gx_nfa_op_pop     (gx_nfa_op_pop),
      .gx_nfa_op_reset   (gx_nfa_op_reset),
      .gx_nfa_op_mask    (gx_nfa_op_mask),
      .gx_nfa_op_marks   (gx_nfa_op_marks),
      .gx_nfa_op_states  (gx_nfa_op_states),
      .gx_stk_cm_valid   (gx_stk_cm_valid),
      .gx_stk_cm_ovf     (gx_stk_cm_ovf),
      .gx_stk_cm_count   (gx_stk_cm_count),
      .gx_nfa_ae_valid   (gx_nfa_ae_valid),
      .gx_res_ae_ready   (gx_res_ae_ready),
      .gx_nfa_ae_kind    (gx_nfa_ae_kind),
      .gx_nfa_ae_state   (gx_nfa_ae_state),
      .gx_nfa_ae_off     (gx_nfa_ae_off),
      .gx_nfa_ae_status  (gx_nfa_ae_status),
      .gx_nfa_ae_code    (gx_nfa_ae_code),
      .gx_nfa_fail_now   (gx_nfa_fail_now),
      .gx_nfa_doc_done   (gx_nfa_doc_done),
      .gx_nfa_start_drop (gx_nfa_fr_dropped_start),
      .gx_nfa_commit_sent(gx_nfa_commit_out),
      .gx_nfa_op_blocked (gx_nfa_back_stalled),
      .gx_nfa_credit_ret (gx_nfa_credit_ret),
      .gx_nfa_table_fault(gx_nfa_table_fault),
      .gx_nfa_commit_wait(gx_nfa_commit_wait),
      .gx_nfa_busy       (gx_nfa_col_busy)
  );

  // Front registers
  wire gx_nfa_commit_in = gx_nfa_launch && !gx_nfa_ev_empty;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_fr_depth_q <= {GX_DEPTH_W{1'b0}};
      gx_nfa_fr_step_q <= {STEP_W{1'b0}};
      gx_nfa_fr_newest_q <= 1'b0;
      gx_nfa_fr_seq_q <= {SEQ_W{1'b0}};
      gx_nfa_fr_drop_q <= 1'b0;
      gx_nfa_ends_owed_q <= {OWE_W{1'b0}};
      gx_nfa_commits_owed_q <= {OWE_W{1'b0}};
      gx_nfa_pre_read_q <= 1'b0;
      gx_nfa_pb_busy_q <= {NSTEP{1'b0}};
      for (l = 0; l < NSTEP; l = l + 1) gx_nfa_pb_count_q[l] <= 6'd0;
      gx_nfa_claim_v_q <= 1'b0;
      gx_nfa_claim_seq_q <= {SEQ_W{1'b0}};
    end else begin
      // Track the commits and document ends that have not yet left the back
      gx_nfa_commits_owed_q <= gx_nfa_commits_owed_q + gx_nfa_commit_in - gx_nfa_commit_out;
      gx_nfa_ends_owed_q <= gx_nfa_ends_owed_q + gx_nfa_fr_end_go - gx_nfa_doc_done;

      // Drop the rest of a failed document, which is the front's own only while none of its
      // document ends is still on the way to the back
      if (gx_nfa_fr_end_go) gx_nfa_fr_drop_q <= 1'b0;
      else if (gx_nfa_fail_now && gx_nfa_ends_owed_q == {OWE_W{1'b0}}) gx_nfa_fr_drop_q <= 1'b1;

      // Collect the predicates of the next start tag
      if (gx_nfa_pred_write)
        gx_nfa_pb_count_q[gx_nfa_fr_s] <= gx_nfa_pb_count_q[gx_nfa_fr_s] + 1'b1;

      // Read a first child's parent ahead of its launch
      if (gx_nfa_pre_read) gx_nfa_pre_read_q <= 1'b1;

      // Launch a step
      if (gx_nfa_launch) begin
        gx_nfa_pre_read_q <= 1'b0;
        gx_nfa_pb_busy_q[gx_nfa_fr_s] <= 1'b1;
        gx_nfa_fr_step_q <= gx_nfa_fr_s + 1'b1;
        if (gx_nfa_launch_stream) begin
          gx_nfa_claim_v_q <= 1'b1;
          gx_nfa_claim_seq_q <= gx_nfa_fr_seq_q;
        end else if (!gx_nfa_ev_empty) begin
          gx_nfa_claim_v_q <= 1'b0;
        end
        if (!gx_nfa_ev_empty) begin
          gx_nfa_fr_depth_q <= gx_nfa_fr_depth_q + 1'b1;
          gx_nfa_fr_newest_q <= 1'b1;
          gx_nfa_fr_seq_q <= gx_nfa_fr_seq_q + 1'b1;
        end
      end

      // Track depth on the other events
      if (gx_nfa_ev_other_go && !gx_nfa_ev_other_drop) begin
        gx_nfa_fr_newest_q <= 1'b0;
        if (gx_nfa_ev_kind == GX_TE_END) gx_nfa_fr_depth_q <= gx_nfa_fr_depth_q - 1'b1;
        else gx_nfa_fr_depth_q <= {GX_DEPTH_W{1'b0}};
      end

      // Forget the predicates of a dropped start tag
      if (gx_nfa_pb_flush) gx_nfa_pb_count_q[gx_nfa_fr_s] <= 6'd0;

      // Release a closed step's context
      if (gx_nfa_step_close) begin
        gx_nfa_pb_busy_q[gx_nfa_take_step]  <= 1'b0;
        gx_nfa_pb_count_q[gx_nfa_take_step] <= 6'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < NSTEP; l = l + 1) begin
        gx_nfa_pb_sym_q[l] <= {GX_SYM_W{1'b0}};
        gx_nfa_pb_ids_q[l] <= {NPRED * GX_PRED_W{1'b0}};
      end
    end else begin
      if (gx_nfa_launch) gx_nfa_pb_sym_q[gx_nfa_fr_s] <= gx_nfa_ev_sym;
      if (gx_nfa_pred_write)
        gx_nfa_pb_ids_q[gx_nfa_fr_s][gx_nfa_pb_count_q[gx_nfa_fr_s][4:0]*GX_PRED_W+:GX_PRED_W] <=
            gx_nfa_ev_pred;
    end
  end

  // Select the read data of the accessed lane
  reg [GX_TBUCKET_W-1:0] gx_nfa_lt_pick;
  always @* begin
    gx_nfa_lt_pick = {GX_TBUCKET_W{1'b0}};
    for (l = 0; l < GX_LANES; l = l + 1)
    if (gx_nfa_lt_lane == l[GX_NBANK_W-1:0]) gx_nfa_lt_pick = gx_nfa_lt_rdata[l];
  end

  // Table bus
  gx_nfa_tbus u_tbus (
      .clk              (clk),
      .rst_n            (rst_n),
      .gx_csr_tbl_req   (gx_csr_tbl_req),
      .gx_csr_tbl_we    (gx_csr_tbl_we),
      .gx_csr_tbl_sel   (gx_csr_tbl_sel),
      .gx_csr_tbl_addr  (gx_csr_tbl_addr),
      .gx_nfa_tbl_ack   (gx_nfa_tbl_ack),
      .gx_nfa_tbl_rdata (gx_nfa_tbl_rdata),
      .gx_nfa_lt_req    (gx_nfa_lt_req),
      .gx_nfa_lt_trans  (gx_nfa_lt_trans),
      .gx_nfa_lt_we     (gx_nfa_lt_we),
      .gx_nfa_lt_lane   (gx_nfa_lt_lane),
      .gx_nfa_lt_bank   (gx_nfa_lt_bank),
      .gx_nfa_lt_row    (gx_nfa_lt_row),
      .gx_nfa_lt_pick   (gx_nfa_lt_pick),
      .gx_nfa_tb_state_q(gx_nfa_tb_state_q)
  );

  // Idle when nothing is queued or in flight
  wire gx_nfa_idle_now = gx_nfa_tq_count_q == 2'd0 && !gx_nfa_is_active_q && !gx_nfa_col_busy &&
      gx_nfa_vq_count_q == {(VQ_IW + 1) {1'b0}} &&
      gx_nfa_lane_busy == {GX_LANES{1'b0}} && gx_nfa_tb_state_q == TB_IDLE;

  // Register the flag, and drop it at once for an arriving tag event so that
  // the unit never looks idle in the cycle after it took one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_nfa_idle <= 1'b1;
    else gx_nfa_idle <= gx_nfa_idle_now && !gx_prd_te_valid;
  end

endmodule
