// NFA collector and step outcome
module gx_nfa_col #(
    // Resolve a step at its close when it cannot pass ACTIVE
    parameter EARLY_RESOLVE = 1
) (
    clk,
    rst_n,
    gx_nfa_bq_push,
    gx_nfa_bq_entry,
    gx_nfa_bq_room,
    gx_nfa_is_done,
    gx_nfa_step_close,
    gx_nfa_take_step,
    gx_nfa_offer_valid,
    gx_nfa_offer_tgt,
    gx_nfa_offer_acc,
    gx_nfa_drained,
    gx_nfa_lane_fault,
    gx_nfa_take,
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
    gx_nfa_ae_valid,
    gx_res_ae_ready,
    gx_nfa_ae_kind,
    gx_nfa_ae_state,
    gx_nfa_ae_off,
    gx_nfa_ae_status,
    gx_nfa_ae_code,
    gx_nfa_fail_now,
    gx_nfa_doc_done,
    gx_nfa_start_drop,
    gx_nfa_commit_sent,
    gx_nfa_op_blocked,
    gx_nfa_credit_ret,
    gx_nfa_table_fault,
    gx_nfa_commit_wait,
    gx_nfa_busy
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPW = GX_SPW;
  localparam NSTEP = 2;
  localparam STEP_W = 1;
  localparam NCAND = 2 * GX_LANES;
  localparam CW = 5;
  localparam DB_W = (GX_DBANKS >= 8) ? 3 : (GX_DBANKS >= 4) ? 2 : 1;
  localparam USED_W = GX_ACT_W + 1;
  localparam BQ_DEPTH = 8;
  localparam BQ_IW = 3;
  localparam BQ_W = 2 + STEP_W + 1 + GX_OFF_W + 2 + 4;
  localparam OC_DEPTH = 8;
  localparam OC_IW = 3;
  localparam OC_W = 2 + GX_OFF_W;
  localparam AQ_IW = (SPW >= 8) ? 6 : 5;
  localparam AQ_DEPTH = 1 << AQ_IW;
  localparam CR_W = 6;
  localparam BOUND_W = USED_W + 2;
  localparam [BOUND_W-1:0] BOUND_MAX = {BOUND_W{1'b1}};
  localparam [BOUND_W-1:0] ACTIVE_B = GX_ACTIVE;
  localparam CQ_DEPTH = 8;
  localparam CQ_IW = 3;

  localparam [1:0] BQ_STEP = 2'd0;
  localparam [1:0] BQ_POP = 2'd1;
  localparam [1:0] BQ_DOC_END = 2'd2;
  localparam [1:0] BQ_EXC = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire gx_nfa_bq_push;
  input wire [BQ_W-1:0] gx_nfa_bq_entry;
  output wire gx_nfa_bq_room;
  input wire [NSTEP-1:0] gx_nfa_is_done;
  output wire gx_nfa_step_close;
  output wire [STEP_W-1:0] gx_nfa_take_step;
  input wire [NCAND-1:0] gx_nfa_offer_valid;
  input wire [NCAND*GX_TGT_W-1:0] gx_nfa_offer_tgt;
  input wire [NCAND-1:0] gx_nfa_offer_acc;
  input wire [GX_LANES-1:0] gx_nfa_drained;
  input wire [GX_LANES-1:0] gx_nfa_lane_fault;
  output wire [NCAND-1:0] gx_nfa_take;
  output reg gx_nfa_op_valid;
  input wire gx_stk_op_ready;
  output reg gx_nfa_op_begin;
  output reg gx_nfa_op_commit;
  output reg gx_nfa_op_pop;
  output reg gx_nfa_op_reset;
  output reg [SPW-1:0] gx_nfa_op_mask;
  output reg [SPW-1:0] gx_nfa_op_marks;
  output reg [SPW*GX_STATE_W-1:0] gx_nfa_op_states;
  input wire gx_stk_cm_valid;
  input wire gx_stk_cm_ovf;
  input wire [USED_W-1:0] gx_stk_cm_count;
  output wire gx_nfa_ae_valid;
  input wire gx_res_ae_ready;
  output wire [1:0] gx_nfa_ae_kind;
  output wire [GX_QID_W-1:0] gx_nfa_ae_state;
  output wire [GX_OFF_W-1:0] gx_nfa_ae_off;
  output wire [1:0] gx_nfa_ae_status;
  output wire [3:0] gx_nfa_ae_code;
  output wire gx_nfa_fail_now;
  output wire gx_nfa_doc_done;
  input wire gx_nfa_start_drop;
  output wire gx_nfa_commit_sent;
  output wire gx_nfa_op_blocked;
  output reg gx_nfa_credit_ret;
  output reg gx_nfa_table_fault;
  output wire gx_nfa_commit_wait;
  output wire gx_nfa_busy;

  integer i;
  integer j;

  // Command queue from the front
  reg [BQ_W-1:0] gx_nfa_bq_q[0:BQ_DEPTH-1];
  reg [BQ_IW:0] gx_nfa_bq_count_q;
  reg [BQ_IW-1:0] gx_nfa_bq_rd_q, gx_nfa_bq_wr_q;
  assign gx_nfa_bq_room = gx_nfa_bq_count_q != BQ_DEPTH;
  wire [BQ_W-1:0] gx_nfa_bq_head = gx_nfa_bq_q[gx_nfa_bq_rd_q];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BQ_DEPTH; i = i + 1) gx_nfa_bq_q[i] <= {BQ_W{1'b0}};
    end else begin
      if (gx_nfa_bq_push) gx_nfa_bq_q[gx_nfa_bq_wr_q] <= gx_nfa_bq_entry;
    end
  end

  // Hold the current command in a register ahead of the queue
  reg gx_nfa_cmd_valid_q;
  reg [BQ_W-1:0] gx_nfa_cmd_q;
  wire gx_nfa_cmd_done;
  wire gx_nfa_bq_pop = gx_nfa_bq_count_q != {(BQ_IW + 1) {1'b0}} &&
      (!gx_nfa_cmd_valid_q || gx_nfa_cmd_done);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_cmd_valid_q <= 1'b0;
      gx_nfa_cmd_q <= {BQ_W{1'b0}};
    end else if (gx_nfa_bq_pop) begin
      gx_nfa_cmd_valid_q <= 1'b1;
      gx_nfa_cmd_q <= gx_nfa_bq_head;
    end else if (gx_nfa_cmd_done) begin
      gx_nfa_cmd_valid_q <= 1'b0;
    end
  end
  wire [1:0] gx_nfa_cmd_kind = gx_nfa_cmd_q[1:0];
  wire [STEP_W-1:0] gx_nfa_cmd_step_id = gx_nfa_cmd_q[2+:STEP_W];
  wire gx_nfa_cmd_empty = gx_nfa_cmd_q[2+STEP_W];
  wire [GX_OFF_W-1:0] gx_nfa_cmd_off = gx_nfa_cmd_q[3+STEP_W+:GX_OFF_W];
  wire [1:0] gx_nfa_cmd_status = gx_nfa_cmd_q[3+STEP_W+GX_OFF_W+:2];
  wire [3:0] gx_nfa_cmd_code = gx_nfa_cmd_q[5+STEP_W+GX_OFF_W+:4];
  assign gx_nfa_take_step = gx_nfa_cmd_step_id;

  // Accept queue space, kept in a register that reserves the pushes of the current cycle
  wire [AQ_IW:0] gx_nfa_aq_count;
  reg gx_nfa_aq_room;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_nfa_aq_room <= 1'b1;
    else gx_nfa_aq_room <= {1'b0, gx_nfa_aq_count} + 2 * SPW + 2 <= AQ_DEPTH;
  end
  // The collector sees only the registered state of the skid register, so no path runs
  // from the stack's ready into its choice of targets
  reg  gx_nfa_sk_valid_q;
  wire gx_nfa_op_free = !gx_nfa_sk_valid_q;
  assign gx_nfa_op_blocked = gx_nfa_sk_valid_q;

  // A document end whose steps have not all resolved
  reg gx_nfa_end_wait_q;
  reg [OC_IW:0] gx_nfa_end_owed_q;
  reg [GX_OFF_W-1:0] gx_nfa_end_off_q;
  reg [1:0] gx_nfa_end_status_q;
  reg [3:0] gx_nfa_end_code_q;

  // Two candidates per lane, taken from its offer registers. While a document end waits,
  // the accepting targets of the next document stay in the lanes, so that none of them
  // reaches the accept queue ahead of that document end.
  wire gx_nfa_cmd_step = gx_nfa_cmd_valid_q && gx_nfa_cmd_kind == BQ_STEP;
  wire gx_nfa_col_en = gx_nfa_cmd_step && gx_nfa_aq_room && (gx_nfa_cmd_empty || gx_nfa_op_free);
  reg [NCAND-1:0] gx_nfa_cd_v;
  reg [GX_TGT_W-1:0] gx_nfa_cd_tgt[0:NCAND-1];
  reg [NCAND-1:0] gx_nfa_cd_acc;
  always @* begin
    for (i = 0; i < NCAND; i = i + 1) begin
      gx_nfa_cd_tgt[i] = gx_nfa_offer_tgt[i*GX_TGT_W+:GX_TGT_W];
      gx_nfa_cd_acc[i] = gx_nfa_offer_acc[i];
      gx_nfa_cd_v[i] = gx_nfa_col_en && gx_nfa_offer_valid[i] &&
          !(gx_nfa_end_wait_q && gx_nfa_offer_acc[i]);
    end
  end

  // Keep the first claim on each dedup bank; a later marked target of that bank waits.
  // A candidate is compared with every earlier one, so no chain runs across the lanes.
  reg [NCAND-1:0] gx_nfa_cd_keep;
  reg [NCAND-1:0] gx_nfa_cd_take;
  reg [CW-1:0] gx_nfa_cd_pos[0:NCAND-1];
  reg [CW-1:0] gx_nfa_cd_sum;
  always @* begin
    for (i = 0; i < NCAND; i = i + 1) begin
      gx_nfa_cd_keep[i] = gx_nfa_cd_v[i];
      for (j = 0; j < i; j = j + 1) begin
        if (!gx_nfa_cmd_empty && gx_nfa_cd_v[j] && gx_nfa_cd_tgt[j][1] && gx_nfa_cd_tgt[i][1] &&
            gx_nfa_cd_tgt[j][2+:DB_W] == gx_nfa_cd_tgt[i][2+:DB_W])
          gx_nfa_cd_keep[i] = 1'b0;
      end
    end
    gx_nfa_cd_sum = {CW{1'b0}};
    for (i = 0; i < NCAND; i = i + 1) begin
      gx_nfa_cd_pos[i] = gx_nfa_cd_sum;
      gx_nfa_cd_take[i] = gx_nfa_cd_keep[i] && gx_nfa_cd_sum < SPW;
      gx_nfa_cd_sum = gx_nfa_cd_sum + gx_nfa_cd_keep[i];
    end
  end

  // Place the taken candidates in the operation slots in order
  reg [SPW-1:0] gx_nfa_col_mask;
  reg [SPW-1:0] gx_nfa_col_marks;
  reg [SPW-1:0] gx_nfa_col_acc;
  reg [SPW*GX_STATE_W-1:0] gx_nfa_col_states;
  always @* begin
    gx_nfa_col_mask = {SPW{1'b0}};
    gx_nfa_col_marks = {SPW{1'b0}};
    gx_nfa_col_acc = {SPW{1'b0}};
    gx_nfa_col_states = {SPW * GX_STATE_W{1'b0}};
    for (j = 0; j < SPW; j = j + 1) begin
      for (i = 0; i < NCAND; i = i + 1) begin
        if (gx_nfa_cd_take[i] && gx_nfa_cd_pos[i] == j[CW-1:0]) begin
          gx_nfa_col_mask[j] = 1'b1;
          gx_nfa_col_marks[j] = gx_nfa_cd_tgt[i][1];
          gx_nfa_col_acc[j] = gx_nfa_cd_acc[i];
          gx_nfa_col_states[j*GX_STATE_W+:GX_STATE_W] = gx_nfa_cd_tgt[i][2+:GX_STATE_W];
        end
      end
    end
  end

  // Tell each lane which of its offers left
  assign gx_nfa_take = gx_nfa_cd_take;

  // The step closes in the cycle that takes its last targets
  reg gx_nfa_after_empty;
  always @* begin
    gx_nfa_after_empty = gx_nfa_is_done[gx_nfa_cmd_step_id] && gx_nfa_drained == {GX_LANES{1'b1}} &&
        (gx_nfa_offer_valid & ~gx_nfa_cd_take) == {NCAND{1'b0}};
  end

  // Outcome and commit response queues
  reg [OC_W-1:0] gx_nfa_oc_q[0:OC_DEPTH-1];
  reg [OC_IW:0] gx_nfa_oc_count_q;
  reg [OC_IW-1:0] gx_nfa_oc_rd_q, gx_nfa_oc_wr_q;
  reg [USED_W:0] gx_nfa_rs_q[0:OC_DEPTH-1];
  reg [OC_IW:0] gx_nfa_rs_count_q;
  reg [OC_IW-1:0] gx_nfa_rs_rd_q, gx_nfa_rs_wr_q;
  reg [CQ_DEPTH-1:0] gx_nfa_cq_early_q;
  reg [CQ_IW:0] gx_nfa_cq_count_q;
  reg [CQ_IW-1:0] gx_nfa_cq_rd_q, gx_nfa_cq_wr_q;
  wire gx_nfa_oc_room = gx_nfa_oc_count_q != OC_DEPTH && gx_nfa_cq_count_q != CQ_DEPTH;
  wire gx_nfa_oc_none = gx_nfa_oc_count_q == {(OC_IW + 1) {1'b0}};

  // Back command progress
  reg gx_nfa_bk_begun_q;
  wire gx_nfa_step_begin = gx_nfa_cmd_step && !gx_nfa_cmd_empty && !gx_nfa_bk_begun_q &&
      gx_nfa_op_free && gx_nfa_col_en;
  assign gx_nfa_step_close = gx_nfa_col_en && gx_nfa_after_empty && gx_nfa_oc_room;
  wire gx_nfa_cmd_pop = gx_nfa_cmd_valid_q && gx_nfa_cmd_kind == BQ_POP && gx_nfa_op_free;

  // A document end sends its reset at once and then waits in its own register until the
  // steps of its document have resolved, so the back can go on with the next document. An
  // upstream exception waits for every earlier step, because one of them may still fail at
  // a lower offset.
  wire gx_nfa_fail_pending;
  wire gx_nfa_cmd_end = gx_nfa_cmd_valid_q && gx_nfa_cmd_kind[1] && gx_nfa_aq_room &&
      gx_nfa_op_free && !gx_nfa_end_wait_q && (gx_nfa_cmd_kind == BQ_DOC_END || gx_nfa_oc_none);
  assign gx_nfa_cmd_done = gx_nfa_step_close || gx_nfa_cmd_pop || gx_nfa_cmd_end;
  assign gx_nfa_commit_sent = gx_nfa_step_close && !gx_nfa_cmd_empty;
  wire gx_nfa_picked = gx_nfa_col_mask != {SPW{1'b0}};
  wire gx_nfa_op_load = (!gx_nfa_cmd_empty && gx_nfa_cmd_step &&
      (gx_nfa_picked || gx_nfa_step_begin || gx_nfa_step_close)) || gx_nfa_cmd_pop || gx_nfa_cmd_end;

  // Operation register towards the stack, with a skid register behind it
  localparam OP_W = 4 + 2 * SPW + SPW * GX_STATE_W;
  wire [OP_W-1:0] gx_nfa_op_new = {
    gx_nfa_step_begin,
    gx_nfa_step_close && !gx_nfa_cmd_empty,
    gx_nfa_cmd_pop,
    gx_nfa_cmd_end,
    (gx_nfa_cmd_step && !gx_nfa_cmd_empty) ? gx_nfa_col_mask : {SPW{1'b0}},
    gx_nfa_col_marks,
    gx_nfa_col_states
  };
  reg [OP_W-1:0] gx_nfa_sk_q;
  wire gx_nfa_op_move = !gx_nfa_op_valid || gx_stk_op_ready;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_op_valid <= 1'b0;
      gx_nfa_sk_valid_q <= 1'b0;
      gx_nfa_sk_q <= {OP_W{1'b0}};
      {gx_nfa_op_begin, gx_nfa_op_commit, gx_nfa_op_pop, gx_nfa_op_reset, gx_nfa_op_mask,
       gx_nfa_op_marks, gx_nfa_op_states} <= {OP_W{1'b0}};
    end else if (gx_nfa_op_move) begin
      if (gx_nfa_sk_valid_q) begin
        gx_nfa_op_valid <= 1'b1;
        {gx_nfa_op_begin, gx_nfa_op_commit, gx_nfa_op_pop, gx_nfa_op_reset, gx_nfa_op_mask,
         gx_nfa_op_marks, gx_nfa_op_states} <= gx_nfa_sk_q;
        gx_nfa_sk_valid_q <= 1'b0;
      end else begin
        gx_nfa_op_valid <= gx_nfa_op_load;
        {gx_nfa_op_begin, gx_nfa_op_commit, gx_nfa_op_pop, gx_nfa_op_reset, gx_nfa_op_mask,
         gx_nfa_op_marks, gx_nfa_op_states} <= gx_nfa_op_new;
      end
    end else if (gx_nfa_op_load && !gx_nfa_sk_valid_q) begin
      gx_nfa_sk_valid_q <= 1'b1;
      gx_nfa_sk_q <= gx_nfa_op_new;
    end
  end

  // Bound on the stack's used count: one for the start state plus the targets each open
  // segment took before dedup, so that a step whose bound stays within ACTIVE resolves at
  // its close without the stack's answer. A bound that saturated stays off until the reset.
  reg [GX_DEPTH_W-1:0] gx_nfa_ub_depth_q;
  reg [BOUND_W-1:0] gx_nfa_ub_used_q;
  reg gx_nfa_ub_sat_q;
  reg [BOUND_W-1:0] gx_nfa_ub_step_q;
  reg [BOUND_W-1:0] gx_nfa_ub_seg_q[0:GX_DEPTH];

  // Count the targets taken in a cycle from the take bits and add them a cycle later, and
  // count the close cycle's own takes as a full operation, which keeps the collector's
  // choice of targets off the path into the bound
  reg [CW-1:0] gx_nfa_ub_picks;
  reg [CW-1:0] gx_nfa_ub_picks_q;
  always @* begin
    gx_nfa_ub_picks = {CW{1'b0}};
    for (i = 0; i < NCAND; i = i + 1) gx_nfa_ub_picks = gx_nfa_ub_picks + gx_nfa_cd_take[i];
  end
  wire [BOUND_W:0] gx_nfa_ub_run_sum = {1'b0, gx_nfa_ub_step_q} +
      {{(BOUND_W + 1 - CW) {1'b0}}, gx_nfa_ub_picks_q};
  wire [BOUND_W:0] gx_nfa_ub_step_sum = gx_nfa_ub_run_sum + SPW;
  wire [BOUND_W-1:0] gx_nfa_ub_step_all = gx_nfa_ub_step_sum[BOUND_W] ? BOUND_MAX :
      gx_nfa_ub_step_sum[BOUND_W-1:0];
  wire [BOUND_W:0] gx_nfa_ub_after_sum = {1'b0, gx_nfa_ub_used_q} + {1'b0, gx_nfa_ub_step_all};
  wire gx_nfa_ub_after_sat = gx_nfa_ub_after_sum[BOUND_W] || gx_nfa_ub_step_sum[BOUND_W];
  wire [BOUND_W-1:0] gx_nfa_ub_after = gx_nfa_ub_after_sat ? BOUND_MAX :
      gx_nfa_ub_after_sum[BOUND_W-1:0];
  wire gx_nfa_early = EARLY_RESOLVE != 0 && !gx_nfa_ub_sat_q && !gx_nfa_ub_after_sat && gx_nfa_ub_after <= ACTIVE_B;

  // Count of the segment that a pop removes
  reg [BOUND_W-1:0] gx_nfa_ub_top;
  integer row;
  always @* begin
    gx_nfa_ub_top = {BOUND_W{1'b0}};
    for (row = 0; row <= GX_DEPTH; row = row + 1)
    if (gx_nfa_ub_depth_q == row[GX_DEPTH_W-1:0]) gx_nfa_ub_top = gx_nfa_ub_seg_q[row];
  end

  // Table fault of the step being closed
  wire gx_nfa_step_table = |gx_nfa_lane_fault;

  // Resolve steps in order
  wire [OC_W-1:0] gx_nfa_oc_head = gx_nfa_oc_q[gx_nfa_oc_rd_q];
  wire gx_nfa_oc_commit = gx_nfa_oc_head[0];
  wire gx_nfa_oc_table = gx_nfa_oc_head[1];
  wire [GX_OFF_W-1:0] gx_nfa_oc_off = gx_nfa_oc_head[2+:GX_OFF_W];
  reg gx_nfa_doc_failed_q;

  // Drop the commit response of a step that resolved at its close
  wire gx_nfa_cq_early = gx_nfa_cq_early_q[gx_nfa_cq_rd_q];
  wire gx_nfa_rs_push = gx_stk_cm_valid && !gx_nfa_cq_early;

  // Resolve on the commit response as it arrives when none is queued
  wire gx_nfa_rs_queued = gx_nfa_rs_count_q != {(OC_IW + 1) {1'b0}};
  wire [USED_W:0] gx_nfa_rs_head = gx_nfa_rs_queued ? gx_nfa_rs_q[gx_nfa_rs_rd_q] :
      {gx_stk_cm_ovf, gx_stk_cm_count};
  wire gx_nfa_oc_ready = !gx_nfa_oc_none &&
      (!gx_nfa_oc_commit || gx_nfa_rs_queued || gx_nfa_rs_push);
  wire gx_nfa_res_ovf = gx_nfa_oc_commit && gx_nfa_rs_head[USED_W];
  wire gx_nfa_res_fail = gx_nfa_oc_ready && (gx_nfa_oc_table || gx_nfa_res_ovf);
  // While a document end waits, every step that resolves belongs to that document
  reg gx_nfa_end_failed_q;
  wire gx_nfa_res_known = gx_nfa_end_wait_q ? gx_nfa_end_failed_q : gx_nfa_doc_failed_q;
  wire gx_nfa_res_report_try = gx_nfa_res_fail && !gx_nfa_res_known;

  // Hold a second document's fault until the first one's exception has gone out
  wire gx_nfa_resolve = gx_nfa_oc_ready && !(gx_nfa_res_report_try && gx_nfa_fail_pending);
  wire gx_nfa_res_report = gx_nfa_resolve && gx_nfa_res_report_try;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < OC_DEPTH; i = i + 1) begin
        gx_nfa_oc_q[i] <= {OC_W{1'b0}};
        gx_nfa_rs_q[i] <= {(USED_W + 1) {1'b0}};
      end
    end else begin
      if (gx_nfa_step_close)
        gx_nfa_oc_q[gx_nfa_oc_wr_q] <= {
          gx_nfa_cmd_off, gx_nfa_step_table, !gx_nfa_cmd_empty && !gx_nfa_early
        };
      if (gx_nfa_rs_push) gx_nfa_rs_q[gx_nfa_rs_wr_q] <= {gx_stk_cm_ovf, gx_stk_cm_count};
    end
  end

  // Document end and exception towards the output
  wire gx_nfa_cmd_exc_out = gx_nfa_cmd_end && gx_nfa_cmd_kind == BQ_EXC && !gx_nfa_doc_failed_q;
  wire gx_nfa_cmd_doc_end = gx_nfa_cmd_end && gx_nfa_cmd_kind == BQ_DOC_END;
  wire [OC_IW:0] gx_nfa_oc_left = gx_nfa_oc_count_q - gx_nfa_resolve;
  wire gx_nfa_end_now = gx_nfa_cmd_doc_end && gx_nfa_oc_left == {(OC_IW + 1) {1'b0}};
  wire gx_nfa_end_later = gx_nfa_end_wait_q && gx_nfa_resolve &&
      gx_nfa_end_owed_q == {{OC_IW{1'b0}}, 1'b1};
  wire gx_nfa_cmd_doc_out = gx_nfa_end_now || gx_nfa_end_later;
  assign gx_nfa_fail_now = gx_nfa_res_report || gx_nfa_cmd_exc_out;
  assign gx_nfa_doc_done = gx_nfa_cmd_doc_out;
  wire [SPW-1:0] gx_nfa_acc_push = gx_nfa_col_en ? (gx_nfa_col_acc & gx_nfa_col_mask) : {SPW{1'b0}};

  gx_nfa_out u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .gx_nfa_acc_push    (gx_nfa_acc_push),
      .gx_nfa_acc_states  (gx_nfa_col_states),
      .gx_nfa_ev_push     (gx_nfa_cmd_exc_out || gx_nfa_cmd_doc_out),
      .gx_nfa_ev_kind     (gx_nfa_cmd_doc_out ? GX_AE_DOC_END : GX_AE_EXC),
      .gx_nfa_ev_off      (gx_nfa_end_later ? gx_nfa_end_off_q : gx_nfa_cmd_off),
      .gx_nfa_ev_status   (gx_nfa_end_later ? gx_nfa_end_status_q : gx_nfa_cmd_status),
      .gx_nfa_ev_code     (gx_nfa_end_later ? gx_nfa_end_code_q : gx_nfa_cmd_code),
      .gx_nfa_fail_set    (gx_nfa_res_report),
      .gx_nfa_fail_off    (gx_nfa_oc_off),
      .gx_nfa_fail_code   (gx_nfa_oc_table ? GX_OVF_TABLE : GX_OVF_ACTIVE),
      .gx_nfa_aq_count    (gx_nfa_aq_count),
      .gx_nfa_fail_pending(gx_nfa_fail_pending),
      .gx_nfa_ae_valid    (gx_nfa_ae_valid),
      .gx_res_ae_ready    (gx_res_ae_ready),
      .gx_nfa_ae_kind     (gx_nfa_ae_kind),
      .gx_nfa_ae_state    (gx_nfa_ae_state),
      .gx_nfa_ae_off      (gx_nfa_ae_off),
      .gx_nfa_ae_status   (gx_nfa_ae_status),
      .gx_nfa_ae_code     (gx_nfa_ae_code)
  );

  // Queue pointers and back control
  reg  [CR_W-1:0] gx_nfa_credit_q;
  wire [CR_W-1:0] gx_nfa_credit_sum = gx_nfa_credit_q + gx_nfa_resolve + gx_nfa_start_drop;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_bq_count_q <= {(BQ_IW + 1) {1'b0}};
      gx_nfa_bq_rd_q <= {BQ_IW{1'b0}};
      gx_nfa_bq_wr_q <= {BQ_IW{1'b0}};
      gx_nfa_bk_begun_q <= 1'b0;
      gx_nfa_doc_failed_q <= 1'b0;
      gx_nfa_end_failed_q <= 1'b0;
      gx_nfa_end_wait_q <= 1'b0;
      gx_nfa_end_owed_q <= {(OC_IW + 1) {1'b0}};
      gx_nfa_end_off_q <= {GX_OFF_W{1'b0}};
      gx_nfa_end_status_q <= 2'd0;
      gx_nfa_end_code_q <= 4'd0;
      gx_nfa_oc_count_q <= {(OC_IW + 1) {1'b0}};
      gx_nfa_oc_rd_q <= {OC_IW{1'b0}};
      gx_nfa_oc_wr_q <= {OC_IW{1'b0}};
      gx_nfa_rs_count_q <= {(OC_IW + 1) {1'b0}};
      gx_nfa_rs_rd_q <= {OC_IW{1'b0}};
      gx_nfa_rs_wr_q <= {OC_IW{1'b0}};
      gx_nfa_cq_early_q <= {CQ_DEPTH{1'b0}};
      gx_nfa_cq_count_q <= {(CQ_IW + 1) {1'b0}};
      gx_nfa_cq_rd_q <= {CQ_IW{1'b0}};
      gx_nfa_cq_wr_q <= {CQ_IW{1'b0}};
      gx_nfa_ub_depth_q <= {GX_DEPTH_W{1'b0}};
      gx_nfa_ub_used_q <= {{(BOUND_W - 1) {1'b0}}, 1'b1};
      gx_nfa_ub_sat_q <= 1'b0;
      gx_nfa_ub_step_q <= {BOUND_W{1'b0}};
      gx_nfa_ub_picks_q <= {CW{1'b0}};
      for (row = 0; row <= GX_DEPTH; row = row + 1) gx_nfa_ub_seg_q[row] <= {BOUND_W{1'b0}};
      gx_nfa_credit_q <= {CR_W{1'b0}};
      gx_nfa_credit_ret <= 1'b0;
      gx_nfa_table_fault <= 1'b0;
    end else begin
      gx_nfa_bq_count_q <= gx_nfa_bq_count_q + gx_nfa_bq_push - gx_nfa_bq_pop;
      if (gx_nfa_bq_push) gx_nfa_bq_wr_q <= gx_nfa_bq_wr_q + 1'b1;
      if (gx_nfa_bq_pop) gx_nfa_bq_rd_q <= gx_nfa_bq_rd_q + 1'b1;
      if (gx_nfa_step_close) gx_nfa_bk_begun_q <= 1'b0;
      else if (gx_nfa_step_begin) gx_nfa_bk_begun_q <= 1'b1;

      gx_nfa_oc_count_q <= gx_nfa_oc_count_q + gx_nfa_step_close - gx_nfa_resolve;
      if (gx_nfa_step_close) gx_nfa_oc_wr_q <= gx_nfa_oc_wr_q + 1'b1;
      if (gx_nfa_resolve) gx_nfa_oc_rd_q <= gx_nfa_oc_rd_q + 1'b1;
      gx_nfa_rs_count_q <= gx_nfa_rs_count_q + gx_nfa_rs_push -
          (gx_nfa_resolve && gx_nfa_oc_commit);
      if (gx_nfa_rs_push) gx_nfa_rs_wr_q <= gx_nfa_rs_wr_q + 1'b1;

      // Note for each commit whether its step resolved at the close
      gx_nfa_cq_count_q <= gx_nfa_cq_count_q + gx_nfa_commit_sent - gx_stk_cm_valid;
      if (gx_nfa_commit_sent) begin
        gx_nfa_cq_early_q[gx_nfa_cq_wr_q] <= gx_nfa_early;
        gx_nfa_cq_wr_q <= gx_nfa_cq_wr_q + 1'b1;
      end
      if (gx_stk_cm_valid) gx_nfa_cq_rd_q <= gx_nfa_cq_rd_q + 1'b1;

      // Follow the stack's depth and the bound on its used count
      gx_nfa_ub_picks_q <= (gx_nfa_step_close || !gx_nfa_cmd_step) ? {CW{1'b0}} :
          gx_nfa_ub_picks;
      if (gx_nfa_step_close) gx_nfa_ub_step_q <= {BOUND_W{1'b0}};
      else
        gx_nfa_ub_step_q <= gx_nfa_ub_run_sum[BOUND_W] ? BOUND_MAX :
            gx_nfa_ub_run_sum[BOUND_W-1:0];
      if (gx_nfa_cmd_end) begin
        gx_nfa_ub_depth_q <= {GX_DEPTH_W{1'b0}};
        gx_nfa_ub_used_q <= {{(BOUND_W - 1) {1'b0}}, 1'b1};
        gx_nfa_ub_sat_q <= 1'b0;
      end else if (gx_nfa_cmd_pop) begin
        gx_nfa_ub_depth_q <= gx_nfa_ub_depth_q - 1'b1;
        gx_nfa_ub_used_q <= gx_nfa_ub_used_q - gx_nfa_ub_top;
      end else if (gx_nfa_commit_sent) begin
        gx_nfa_ub_depth_q <= gx_nfa_ub_depth_q + 1'b1;
        gx_nfa_ub_used_q <= gx_nfa_ub_after;
        if (gx_nfa_ub_after_sat) gx_nfa_ub_sat_q <= 1'b1;
        for (row = 0; row <= GX_DEPTH; row = row + 1)
        if (gx_nfa_ub_depth_q + 1'b1 == row[GX_DEPTH_W-1:0]) gx_nfa_ub_seg_q[row] <= gx_nfa_ub_step_all;
      end
      if (gx_nfa_resolve && gx_nfa_oc_commit) gx_nfa_rs_rd_q <= gx_nfa_rs_rd_q + 1'b1;

      // Raise each document's failure once
      gx_nfa_table_fault <= gx_nfa_res_report && gx_nfa_oc_table;
      if (gx_nfa_cmd_doc_end || gx_nfa_end_wait_q && gx_nfa_res_fail && gx_nfa_resolve)
        gx_nfa_end_failed_q <= !gx_nfa_cmd_doc_end || gx_nfa_doc_failed_q ||
            (gx_nfa_res_fail && gx_nfa_resolve);
      if (gx_nfa_cmd_doc_end) begin
        gx_nfa_doc_failed_q <= 1'b0;
      end else if (gx_nfa_end_wait_q) begin
        if (gx_nfa_cmd_exc_out) gx_nfa_doc_failed_q <= 1'b1;
      end else if (gx_nfa_res_fail && gx_nfa_resolve || gx_nfa_cmd_exc_out) begin
        gx_nfa_doc_failed_q <= 1'b1;
      end

      // Hold the document end until its last step resolves
      if (gx_nfa_cmd_doc_end && !gx_nfa_end_now) begin
        gx_nfa_end_wait_q <= 1'b1;
        gx_nfa_end_owed_q <= gx_nfa_oc_left;
        gx_nfa_end_off_q <= gx_nfa_cmd_off;
        gx_nfa_end_status_q <= gx_nfa_cmd_status;
        gx_nfa_end_code_q <= gx_nfa_cmd_code;
      end else if (gx_nfa_end_wait_q && gx_nfa_resolve) begin
        gx_nfa_end_owed_q <= gx_nfa_end_owed_q - 1'b1;
        if (gx_nfa_end_later) gx_nfa_end_wait_q <= 1'b0;
      end

      gx_nfa_credit_ret <= gx_nfa_credit_sum != {CR_W{1'b0}};
      gx_nfa_credit_q   <= gx_nfa_credit_sum - (gx_nfa_credit_sum != {CR_W{1'b0}});
    end
  end

  assign gx_nfa_commit_wait = gx_nfa_cq_count_q != {(CQ_IW + 1) {1'b0}};
  assign gx_nfa_busy = gx_nfa_bq_count_q != {(BQ_IW + 1) {1'b0}} || gx_nfa_cmd_valid_q ||
      !gx_nfa_oc_none || gx_nfa_aq_count != {(AQ_IW + 1) {1'b0}} || gx_nfa_ae_valid ||
      gx_nfa_op_valid || gx_nfa_sk_valid_q || gx_nfa_credit_q != {CR_W{1'b0}} || gx_nfa_credit_ret ||
      gx_nfa_fail_pending || gx_nfa_end_wait_q || gx_nfa_cq_count_q != {(CQ_IW + 1) {1'b0}};

endmodule
