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
  localparam PC_WORDS = 16;
  localparam PC_IW = 4;
  localparam TQ_W = 3 + GX_SYM_W + GX_PRED_W + 1 + GX_OFF_W + 2 + 4;
  localparam TAG_W = 3;
  localparam SC_IW = (SPW >= 8) ? 4 : 5;
  localparam SC_DEPTH = 1 << SC_IW;
  localparam SC_W = SEQ_W + 3 + TAG_W + 2 * SPW + SPW * GX_STATE_W;
  localparam VQ_DEPTH = 4;
  localparam VQ_IW = 2;
  localparam VQ_W = 1 + SEQ_W + SPW;
  localparam SKIP_W = GX_ACT_W + 2;
  localparam PC_W = (SPW >= 8) ? 4 : (SPW >= 4) ? 3 : 2;
  localparam BQ_W = 2 + STEP_W + 1 + GX_OFF_W + 2 + 4;
  localparam OWE_W = 4;
  localparam BANKS = GX_NBANKS / GX_LANES;
  localparam LANE_W = GX_NBANK_W - ((BANKS == 2) ? 1 : 0);
  localparam [GX_STATE_W-1:0] LANE_MASK = GX_LANES - 1;
  localparam [GX_NBANK_W-1:0] BANK_LANE_MASK = GX_LANES[GX_NBANK_W-1:0] - 1'b1;

  localparam [1:0] BQ_STEP = 2'd0;
  localparam [1:0] BQ_POP = 2'd1;
  localparam [1:0] BQ_DOC_END = 2'd2;
  localparam [1:0] BQ_EXC = 2'd3;

  localparam [2:0] TB_IDLE = 3'd0;
  localparam [2:0] TB_ISSUE = 3'd1;
  localparam [2:0] TB_WAIT1 = 3'd2;
  localparam [2:0] TB_WAIT2 = 3'd3;
  localparam [2:0] TB_ACK = 3'd4;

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
  output reg gx_nfa_tbl_ack;
  output reg [GX_TBL_DATA_W-1:0] gx_nfa_tbl_rdata;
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
  output reg gx_nfa_rd_req;
  output reg [GX_DEPTH_W-1:0] gx_nfa_rd_depth;
  output reg gx_nfa_rd_live;
  output reg [SEQ_W-1:0] gx_nfa_rd_seq;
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
  reg [NSTEP-1:0] gx_nfa_is_done_q;
  reg gx_nfa_is_active_q;
  reg [STEP_W-1:0] gx_nfa_is_step_q;
  reg gx_nfa_is_stk_q;
  reg gx_nfa_is_pc_q;
  reg gx_nfa_is_wvalid_q;
  reg [SPW-1:0] gx_nfa_is_mask_q;
  reg [SPW*GX_STATE_W-1:0] gx_nfa_is_states_q;
  reg [SPW*GX_TBKT_W-1:0] gx_nfa_is_bkts_q;
  reg gx_nfa_is_last_q;

  // Streamed parent words carry their dedup marks until the stack's verdict
  reg gx_nfa_is_pend_q;
  reg [SPW-1:0] gx_nfa_is_marks_q;
  reg [TAG_W-1:0] gx_nfa_is_tag_q;
  reg gx_nfa_is_stream_q;
  reg gx_nfa_is_broken_q;
  reg [SEQ_W-1:0] gx_nfa_is_pseq_q;
  reg [GX_DEPTH_W-1:0] gx_nfa_is_pdepth_q;
  reg [SKIP_W-1:0] gx_nfa_is_skip_q;
  reg gx_nfa_is_own_q;
  wire gx_nfa_dv_valid = gx_stk_dv_valid;
  wire [SPW-1:0] gx_nfa_dv_dup = gx_stk_dv_dup;
  reg [TAG_W-1:0] gx_nfa_dv_tag;

  // Back signals seen by the front
  wire gx_nfa_bq_room;
  wire gx_nfa_step_close;
  wire [STEP_W-1:0] gx_nfa_take_step;
  wire gx_nfa_fail_now;
  wire gx_nfa_doc_done;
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

  // Operations towards the stack, seen as they are accepted
  wire gx_nfa_op_take = gx_nfa_op_valid && gx_stk_op_ready;
  wire gx_nfa_op_adds = gx_nfa_op_take && gx_nfa_op_mask != {SPW{1'b0}};
  reg [TAG_W-1:0] gx_nfa_op_tag_q;
  reg [SEQ_W-1:0] gx_nfa_cap_seq_q;

  // Stream queue: the operations of the newest segment, captured from its begin up to its
  // commit, for a first child that issues them as they leave. A begin empties the queue
  // unless the issue stage still streams the segment that the queue holds.
  reg [SC_W-1:0] gx_nfa_sc_q[0:SC_DEPTH-1];
  reg [SC_DEPTH-1:0] gx_nfa_sc_pend_q;
  reg [SPW-1:0] gx_nfa_sc_mask_q[0:SC_DEPTH-1];
  reg [SC_IW:0] gx_nfa_sc_count_q;
  reg [SC_IW-1:0] gx_nfa_sc_rd_q, gx_nfa_sc_wr_q;
  reg [SEQ_W-1:0] gx_nfa_sc_seg_q;
  reg gx_nfa_sc_open_q;
  reg gx_nfa_sc_intact_q;
  reg [SEQ_W-1:0] gx_nfa_sc_prev_seg_q;
  reg [SKIP_W-1:0] gx_nfa_sc_kept_q;
  reg [SKIP_W-1:0] gx_nfa_sc_prev_kept_q;
  wire gx_nfa_sc_needed = gx_nfa_is_active_q && gx_nfa_is_stream_q &&
      gx_nfa_is_pseq_q == gx_nfa_sc_seg_q;
  wire gx_nfa_sc_flush = gx_nfa_op_take && gx_nfa_op_begin && !gx_nfa_sc_needed;
  wire gx_nfa_sc_in = gx_nfa_op_take && (gx_nfa_op_begin || gx_nfa_sc_open_q) &&
      !gx_nfa_op_pop && !gx_nfa_op_reset &&
      (gx_nfa_op_mask != {SPW{1'b0}} || gx_nfa_op_commit);
  wire [SC_IW:0] gx_nfa_sc_held = gx_nfa_sc_flush ? {(SC_IW + 1) {1'b0}} : gx_nfa_sc_count_q;
  wire gx_nfa_sc_room = gx_nfa_sc_held != SC_DEPTH;
  wire gx_nfa_sc_intact_in = gx_nfa_op_begin ? 1'b1 : gx_nfa_sc_intact_q;
  wire gx_nfa_sc_write = gx_nfa_sc_in && gx_nfa_sc_room && gx_nfa_sc_intact_in;
  wire [SEQ_W-1:0] gx_nfa_sc_seg_in = gx_nfa_op_begin ? gx_nfa_cap_seq_q + 1'b1 : gx_nfa_sc_seg_q;
  wire gx_nfa_sc_pop;

  // Head of the stream queue, with a verdict that arrives in this cycle applied
  wire [SC_W-1:0] gx_nfa_sc_head = gx_nfa_sc_q[gx_nfa_sc_rd_q];
  wire [SEQ_W-1:0] gx_nfa_sc_head_seq = gx_nfa_sc_head[0+:SEQ_W];
  wire gx_nfa_sc_head_last = gx_nfa_sc_head[SEQ_W];
  wire [TAG_W-1:0] gx_nfa_sc_head_tag = gx_nfa_sc_head[SEQ_W+3+:TAG_W];
  wire [SPW-1:0] gx_nfa_sc_head_marks = gx_nfa_sc_head[SEQ_W+3+TAG_W+SPW+:SPW];
  wire [SPW*GX_STATE_W-1:0] gx_nfa_sc_head_states = gx_nfa_sc_head[SEQ_W+3+TAG_W+2*SPW+:SPW*GX_STATE_W];
  wire gx_nfa_sc_head_pend = gx_nfa_sc_pend_q[gx_nfa_sc_rd_q];
  wire gx_nfa_sc_head_hit = gx_nfa_sc_head_pend && gx_nfa_dv_valid &&
      gx_nfa_dv_tag == gx_nfa_sc_head_tag;
  wire [SPW-1:0] gx_nfa_sc_head_mask = gx_nfa_sc_mask_q[gx_nfa_sc_rd_q] &
      ~(gx_nfa_sc_head_hit ? gx_nfa_dv_dup : {SPW{1'b0}});
  wire gx_nfa_sc_head_ok = gx_nfa_sc_count_q != {(SC_IW + 1) {1'b0}} &&
      gx_nfa_sc_head_seq == gx_nfa_is_pseq_q;

  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_op_tag_q <= {TAG_W{1'b0}};
      gx_nfa_dv_tag <= {TAG_W{1'b0}};
      gx_nfa_cap_seq_q <= {SEQ_W{1'b0}};
      gx_nfa_sc_count_q <= {(SC_IW + 1) {1'b0}};
      gx_nfa_sc_rd_q <= {SC_IW{1'b0}};
      gx_nfa_sc_wr_q <= {SC_IW{1'b0}};
      gx_nfa_sc_seg_q <= {SEQ_W{1'b0}};
      gx_nfa_sc_open_q <= 1'b0;
      gx_nfa_sc_intact_q <= 1'b0;
      gx_nfa_sc_prev_seg_q <= {SEQ_W{1'b0}};
      gx_nfa_sc_pend_q <= {SC_DEPTH{1'b0}};
      for (e = 0; e < SC_DEPTH; e = e + 1) begin
        gx_nfa_sc_q[e] <= {SC_W{1'b0}};
        gx_nfa_sc_mask_q[e] <= {SPW{1'b0}};
      end
    end else begin
      if (gx_nfa_op_adds) gx_nfa_op_tag_q <= gx_nfa_op_tag_q + 1'b1;
      if (gx_nfa_dv_valid) gx_nfa_dv_tag <= gx_nfa_dv_tag + 1'b1;

      // Apply each verdict to the words still queued
      for (e = 0; e < SC_DEPTH; e = e + 1) begin
        if (gx_nfa_sc_pend_q[e] && gx_nfa_dv_valid &&
            gx_nfa_dv_tag == gx_nfa_sc_q[e][SEQ_W+3+:TAG_W]) begin
          gx_nfa_sc_pend_q[e] <= 1'b0;
          gx_nfa_sc_mask_q[e] <= gx_nfa_sc_mask_q[e] & ~gx_nfa_dv_dup;
        end
      end

      // Follow the segments as their operations leave
      if (gx_nfa_op_take && gx_nfa_op_begin) begin
        gx_nfa_cap_seq_q <= gx_nfa_cap_seq_q + 1'b1;
        gx_nfa_sc_seg_q <= gx_nfa_sc_seg_in;
        gx_nfa_sc_prev_seg_q <= gx_nfa_sc_seg_q;
        gx_nfa_sc_intact_q <= 1'b1;
      end
      if (gx_nfa_op_take) begin
        if (gx_nfa_op_commit || gx_nfa_op_reset) gx_nfa_sc_open_q <= 1'b0;
        else if (gx_nfa_op_begin) gx_nfa_sc_open_q <= 1'b1;
      end
      if (gx_nfa_sc_in && !(gx_nfa_sc_room && gx_nfa_sc_intact_in)) gx_nfa_sc_intact_q <= 1'b0;

      // Queue the captured word and take the issued one
      gx_nfa_sc_count_q <= gx_nfa_sc_held + gx_nfa_sc_write - (gx_nfa_sc_pop && !gx_nfa_sc_flush);
      if (gx_nfa_sc_flush) begin
        gx_nfa_sc_rd_q <= gx_nfa_sc_wr_q;
        gx_nfa_sc_wr_q <= gx_nfa_sc_wr_q + {{(SC_IW - 1) {1'b0}}, gx_nfa_sc_write};
      end else begin
        if (gx_nfa_sc_pop) gx_nfa_sc_rd_q <= gx_nfa_sc_rd_q + 1'b1;
        if (gx_nfa_sc_write) gx_nfa_sc_wr_q <= gx_nfa_sc_wr_q + 1'b1;
      end
      if (gx_nfa_sc_write) begin
        gx_nfa_sc_q[gx_nfa_sc_wr_q] <= {
          gx_nfa_op_states,
          gx_nfa_op_marks,
          gx_nfa_op_mask,
          gx_nfa_op_tag_q,
          2'b00,
          gx_nfa_op_commit,
          gx_nfa_sc_seg_in
        };
        gx_nfa_sc_mask_q[gx_nfa_sc_wr_q] <= gx_nfa_op_mask;
        gx_nfa_sc_pend_q[gx_nfa_sc_wr_q] <= (gx_nfa_op_mask & gx_nfa_op_marks) != {SPW{1'b0}};
      end
    end
  end

  assign gx_nfa_cap_seq = gx_nfa_cap_seq_q;
  assign gx_nfa_sc_seg = gx_nfa_sc_seg_q;
  assign gx_nfa_sc_intact = gx_nfa_sc_intact_q;

  // Verdicts still to come for the operations with appends, to count the states that each
  // captured segment kept
  reg [VQ_W-1:0] gx_nfa_vq_q[0:VQ_DEPTH-1];
  reg [VQ_IW:0] gx_nfa_vq_count_q;
  reg [VQ_IW-1:0] gx_nfa_vq_rd_q, gx_nfa_vq_wr_q;
  wire [VQ_W-1:0] gx_nfa_vq_head = gx_nfa_vq_q[gx_nfa_vq_rd_q];
  wire gx_nfa_vq_captured = gx_nfa_vq_head[0];
  wire [SEQ_W-1:0] gx_nfa_vq_seq = gx_nfa_vq_head[1+:SEQ_W];
  wire [SPW-1:0] gx_nfa_vq_kept = gx_nfa_vq_head[1+SEQ_W+:SPW] & ~gx_nfa_dv_dup;
  reg [PC_W-1:0] gx_nfa_vq_kept_n;
  always @* begin
    gx_nfa_vq_kept_n = {PC_W{1'b0}};
    for (e = 0; e < SPW; e = e + 1) gx_nfa_vq_kept_n = gx_nfa_vq_kept_n + gx_nfa_vq_kept[e];
  end
  wire gx_nfa_vq_add = gx_nfa_dv_valid && gx_nfa_vq_captured;
  wire [SKIP_W-1:0] gx_nfa_vq_add_n = {{(SKIP_W - PC_W) {1'b0}}, gx_nfa_vq_kept_n};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_vq_count_q <= {(VQ_IW + 1) {1'b0}};
      gx_nfa_vq_rd_q <= {VQ_IW{1'b0}};
      gx_nfa_vq_wr_q <= {VQ_IW{1'b0}};
      gx_nfa_sc_kept_q <= {SKIP_W{1'b0}};
      gx_nfa_sc_prev_kept_q <= {SKIP_W{1'b0}};
      for (e = 0; e < VQ_DEPTH; e = e + 1) gx_nfa_vq_q[e] <= {VQ_W{1'b0}};
    end else begin
      gx_nfa_vq_count_q <= gx_nfa_vq_count_q + gx_nfa_op_adds - gx_nfa_dv_valid;
      if (gx_nfa_op_adds) begin
        gx_nfa_vq_q[gx_nfa_vq_wr_q] <= {gx_nfa_op_mask, gx_nfa_sc_seg_in, gx_nfa_sc_write};
        gx_nfa_vq_wr_q <= gx_nfa_vq_wr_q + 1'b1;
      end
      if (gx_nfa_dv_valid) gx_nfa_vq_rd_q <= gx_nfa_vq_rd_q + 1'b1;
      if (gx_nfa_op_take && gx_nfa_op_begin) begin
        gx_nfa_sc_prev_kept_q <= gx_nfa_sc_kept_q +
            ((gx_nfa_vq_add && gx_nfa_vq_seq == gx_nfa_sc_seg_q) ? gx_nfa_vq_add_n : {SKIP_W{1'b0}});
        gx_nfa_sc_kept_q <= {SKIP_W{1'b0}};
      end else if (gx_nfa_vq_add) begin
        if (gx_nfa_vq_seq == gx_nfa_sc_seg_q)
          gx_nfa_sc_kept_q <= gx_nfa_sc_kept_q + gx_nfa_vq_add_n;
        else if (gx_nfa_vq_seq == gx_nfa_sc_prev_seg_q)
          gx_nfa_sc_prev_kept_q <= gx_nfa_sc_prev_kept_q + gx_nfa_vq_add_n;
      end
    end
  end

  // Issue stage: every state of a word goes to its lane's queue in the same cycle, and a
  // spread state to every lane
  reg [SPW-1:0] gx_nfa_is_spread_q;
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
  wire gx_nfa_is_take = gx_nfa_is_active_q && gx_nfa_is_wvalid_q && (&gx_nfa_iq_ready);
  wire gx_nfa_is_finish = gx_nfa_is_take && gx_nfa_is_last_q;
  wire gx_nfa_is_need = gx_nfa_is_active_q &&
      (gx_nfa_is_stk_q || gx_nfa_is_pc_q || gx_nfa_is_stream_q) &&
      (!gx_nfa_is_wvalid_q || (gx_nfa_is_take && !gx_nfa_is_last_q));
  assign gx_nfa_pw_ready = gx_nfa_is_need && gx_nfa_is_stk_q;
  wire gx_nfa_is_load = gx_nfa_is_need && gx_nfa_is_stk_q && gx_stk_pw_valid;
  wire gx_nfa_pc_load = gx_nfa_is_need && gx_nfa_is_pc_q;

  // Take streamed words of the parent's segment. When the capture lost words, the child
  // reads the committed segment from the stack instead, past the states it already took.
  wire gx_nfa_sc_load = gx_nfa_is_need && gx_nfa_is_stream_q && gx_nfa_sc_head_ok;
  assign gx_nfa_sc_pop = gx_nfa_sc_load;
  wire gx_nfa_commit_wait;
  // The parent's commit has been answered once no commit but the child's own is owed
  wire gx_nfa_fall_back = gx_nfa_is_need && gx_nfa_is_stream_q && gx_nfa_is_broken_q &&
      !gx_nfa_sc_head_ok && gx_nfa_commits_owed_q == {{(OWE_W - 1) {1'b0}}, gx_nfa_is_own_q} &&
      !gx_nfa_commit_wait && !gx_nfa_rd_req;
  wire [SKIP_W-1:0] gx_nfa_kept_of_parent = (gx_nfa_is_pseq_q == gx_nfa_sc_seg_q) ?
      gx_nfa_sc_kept_q : gx_nfa_sc_prev_kept_q;

  // Drop the states of a stack word that the stream already gave
  reg [SPW-1:0] gx_nfa_pw_keep;
  reg [SKIP_W-1:0] gx_nfa_pw_seen;
  always @* begin
    gx_nfa_pw_seen = {SKIP_W{1'b0}};
    for (i = 0; i < SPW; i = i + 1) begin
      gx_nfa_pw_keep[i] = gx_stk_pw_mask[i] && gx_nfa_pw_seen >= gx_nfa_is_skip_q;
      gx_nfa_pw_seen = gx_nfa_pw_seen + gx_stk_pw_mask[i];
    end
  end
  wire [SKIP_W-1:0] gx_nfa_skip_left = (gx_nfa_pw_seen >= gx_nfa_is_skip_q) ? {SKIP_W{1'b0}} :
      gx_nfa_is_skip_q - gx_nfa_pw_seen;

  // Parent cache: a sibling reuses its parent's words without reading the stack
  reg gx_nfa_pc_valid_q;
  reg gx_nfa_pc_fill_q;
  reg gx_nfa_pc_spoiled_q;
  reg [GX_DEPTH_W-1:0] gx_nfa_pc_depth_q;
  reg [PC_IW:0] gx_nfa_pc_count_q;
  reg [PC_IW-1:0] gx_nfa_pc_idx_q;
  reg [SPW*(GX_STATE_W+1)-1:0] gx_nfa_pc_words_q[0:PC_WORDS-1];
  wire [SPW*(GX_STATE_W+1)-1:0] gx_nfa_pc_word = gx_nfa_pc_words_q[gx_nfa_pc_idx_q];
  wire gx_nfa_pc_last = {1'b0, gx_nfa_pc_idx_q} + 1'b1 == gx_nfa_pc_count_q;
  wire gx_nfa_pc_hit = gx_nfa_pc_valid_q && gx_nfa_pc_depth_q == gx_nfa_fr_depth_q;
  wire gx_nfa_launch_stream = gx_nfa_launch && gx_nfa_fr_depth_q != {GX_DEPTH_W{1'b0}} &&
      !gx_nfa_pc_hit && gx_nfa_stream_ok;

  // A pop of the cached depth or a document end makes the cache stale
  wire gx_nfa_pc_stale = gx_nfa_ev_other_go && !gx_nfa_ev_other_drop &&
      (gx_nfa_ev_kind != GX_TE_END || gx_nfa_fr_depth_q <= gx_nfa_pc_depth_q);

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

  // Lanes
  wire [2*GX_LANES-1:0] gx_nfa_offer_valid;
  wire [2*GX_LANES*GX_TGT_W-1:0] gx_nfa_offer_tgt;
  wire [2*GX_LANES-1:0] gx_nfa_offer_acc;
  wire [GX_LANES-1:0] gx_nfa_drained;
  wire [GX_LANES-1:0] gx_nfa_lane_fault;
  wire [GX_LANES-1:0] gx_nfa_lane_busy;
  wire [2*GX_LANES-1:0] gx_nfa_take;
  reg gx_nfa_lt_req;
  reg gx_nfa_lt_trans;
  reg gx_nfa_lt_we;
  reg [GX_NBANK_W-1:0] gx_nfa_lt_lane;
  reg gx_nfa_lt_bank;
  reg [GX_TBL_ADDR_W-1:0] gx_nfa_lt_row;
  wire [GX_TBUCKET_W-1:0] gx_nfa_lt_rdata[0:GX_LANES-1];

  generate
    for (gl = 0; gl < GX_LANES; gl = gl + 1) begin : g_lane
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
          .gx_nfa_lt_rdata    (gx_nfa_lt_rdata[gl])
      );
    end
  endgenerate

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

  // Parent words in cache format
  reg [SPW*(GX_STATE_W+1)-1:0] gx_nfa_pw_word;
  always @* begin
    for (i = 0; i < SPW; i = i + 1) begin
      gx_nfa_pw_word[i*(GX_STATE_W+1)] = gx_stk_pw_mask[i];
      gx_nfa_pw_word[i*(GX_STATE_W+1)+1+:GX_STATE_W] = gx_stk_pw_states[i*GX_STATE_W+:GX_STATE_W];
    end
  end

  // Cache slots as mask and states
  reg [SPW-1:0] gx_nfa_pc_mask;
  reg [SPW*GX_STATE_W-1:0] gx_nfa_pc_states;
  always @* begin
    for (i = 0; i < SPW; i = i + 1) begin
      gx_nfa_pc_mask[i] = gx_nfa_pc_word[i*(GX_STATE_W+1)];
      gx_nfa_pc_states[i*GX_STATE_W+:GX_STATE_W] = gx_nfa_pc_word[i*(GX_STATE_W+1)+1+:GX_STATE_W];
    end
  end

  // First cached word, which a launch loads at once
  reg [SPW-1:0] gx_nfa_pc_mask0;
  reg [SPW*GX_STATE_W-1:0] gx_nfa_pc_states0;
  always @* begin
    for (i = 0; i < SPW; i = i + 1) begin
      gx_nfa_pc_mask0[i] = gx_nfa_pc_words_q[0][i*(GX_STATE_W+1)];
      gx_nfa_pc_states0[i*GX_STATE_W+:GX_STATE_W] =
          gx_nfa_pc_words_q[0][i*(GX_STATE_W+1)+1+:GX_STATE_W];
    end
  end

  // Fill the cache from a stack read, and keep it while the segment lives
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_pc_valid_q <= 1'b0;
      gx_nfa_pc_fill_q <= 1'b0;
      gx_nfa_pc_spoiled_q <= 1'b0;
      gx_nfa_pc_depth_q <= {GX_DEPTH_W{1'b0}};
      gx_nfa_pc_count_q <= {(PC_IW + 1) {1'b0}};
      gx_nfa_pc_idx_q <= {PC_IW{1'b0}};
    end else begin
      if (gx_nfa_launch && gx_nfa_fr_depth_q != {GX_DEPTH_W{1'b0}} && !gx_nfa_pc_hit &&
          !gx_nfa_stream_ok) begin
        gx_nfa_pc_valid_q <= 1'b0;
        gx_nfa_pc_fill_q <= 1'b1;
        gx_nfa_pc_spoiled_q <= 1'b0;
        gx_nfa_pc_depth_q <= gx_nfa_fr_depth_q;
        gx_nfa_pc_count_q <= {(PC_IW + 1) {1'b0}};
      end else begin
        if (gx_nfa_pc_stale) begin
          gx_nfa_pc_valid_q   <= 1'b0;
          gx_nfa_pc_spoiled_q <= 1'b1;
        end
        if (gx_nfa_is_load && gx_nfa_pc_fill_q) begin
          if (!gx_nfa_pc_count_q[PC_IW]) gx_nfa_pc_count_q <= gx_nfa_pc_count_q + 1'b1;
          if (gx_stk_pw_last) begin
            gx_nfa_pc_fill_q <= 1'b0;
            gx_nfa_pc_valid_q <= !gx_nfa_pc_spoiled_q && !gx_nfa_pc_stale &&
                !gx_nfa_pc_count_q[PC_IW];
          end
        end
      end
      if (gx_nfa_launch || gx_nfa_pc_load)
        gx_nfa_pc_idx_q <= gx_nfa_launch ? {{(PC_IW - 1) {1'b0}}, 1'b1} : gx_nfa_pc_idx_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < PC_WORDS; l = l + 1) gx_nfa_pc_words_q[l] <= {SPW * (GX_STATE_W + 1) {1'b0}};
    end else begin
      if (gx_nfa_is_load && gx_nfa_pc_fill_q && !gx_nfa_pc_count_q[PC_IW])
        gx_nfa_pc_words_q[gx_nfa_pc_count_q[PC_IW-1:0]] <= gx_nfa_pw_word;
    end
  end

  // Hash each state of the next word with its step's element symbol, so that a lane reads
  // the state's header and bucket in the same cycle
  `include "gx_nfa_hash.vh"

  reg [SPW*GX_STATE_W-1:0] gx_nfa_nx_states;
  reg [GX_SYM_W-1:0] gx_nfa_nx_sym;
  reg [SPW*GX_TBKT_W-1:0] gx_nfa_nx_bkts;
  wire gx_nfa_nx_write = (gx_nfa_launch && (gx_nfa_fr_depth_q == {GX_DEPTH_W{1'b0}} ||
      gx_nfa_pc_hit)) || gx_nfa_is_load || gx_nfa_pc_load || gx_nfa_sc_load;
  always @* begin
    gx_nfa_nx_sym = gx_nfa_launch ? gx_nfa_ev_sym : gx_nfa_pb_sym_q[gx_nfa_is_step_q];
    if (gx_nfa_launch)
      gx_nfa_nx_states = (gx_nfa_fr_depth_q == {GX_DEPTH_W{1'b0}}) ?
          {{(SPW - 1) * GX_STATE_W{1'b0}}, gx_csr_start_state} : gx_nfa_pc_states0;
    else if (gx_nfa_is_load) gx_nfa_nx_states = gx_stk_pw_states;
    else if (gx_nfa_sc_load) gx_nfa_nx_states = gx_nfa_sc_head_states;
    else gx_nfa_nx_states = gx_nfa_pc_states;
    for (i = 0; i < SPW; i = i + 1)
    gx_nfa_nx_bkts[i*GX_TBKT_W+:GX_TBKT_W] = gx_nfa_bucket_of(
        {{(16 - GX_STATE_W) {1'b0}}, gx_nfa_nx_states[i*GX_STATE_W+:GX_STATE_W]},
        {{(16 - GX_SYM_W) {1'b0}}, gx_nfa_nx_sym}
    );
  end

  // Mark the spread states of the next word
  reg [SPW-1:0] gx_nfa_nx_spread;
  always @* begin
    for (i = 0; i < SPW; i = i + 1)
    gx_nfa_nx_spread[i] = {1'b0, gx_nfa_nx_states[i*GX_STATE_W+:GX_STATE_W]} >= gx_csr_spread_first;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_is_bkts_q   <= {SPW * GX_TBKT_W{1'b0}};
      gx_nfa_is_spread_q <= {SPW{1'b0}};
    end else if (gx_nfa_nx_write) begin
      gx_nfa_is_bkts_q   <= gx_nfa_nx_bkts;
      gx_nfa_is_spread_q <= gx_nfa_nx_spread;
    end
  end

  // Front and issue registers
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
      gx_nfa_is_done_q <= {NSTEP{1'b0}};
      gx_nfa_is_active_q <= 1'b0;
      gx_nfa_is_step_q <= {STEP_W{1'b0}};
      gx_nfa_is_stk_q <= 1'b0;
      gx_nfa_is_pc_q <= 1'b0;
      gx_nfa_is_wvalid_q <= 1'b0;
      gx_nfa_is_mask_q <= {SPW{1'b0}};
      gx_nfa_is_states_q <= {SPW * GX_STATE_W{1'b0}};
      gx_nfa_is_last_q <= 1'b0;
      gx_nfa_is_pend_q <= 1'b0;
      gx_nfa_is_marks_q <= {SPW{1'b0}};
      gx_nfa_is_tag_q <= {TAG_W{1'b0}};
      gx_nfa_is_stream_q <= 1'b0;
      gx_nfa_is_broken_q <= 1'b0;
      gx_nfa_is_pseq_q <= {SEQ_W{1'b0}};
      gx_nfa_is_pdepth_q <= {GX_DEPTH_W{1'b0}};
      gx_nfa_is_skip_q <= {SKIP_W{1'b0}};
      gx_nfa_is_own_q <= 1'b0;
      gx_nfa_claim_v_q <= 1'b0;
      gx_nfa_claim_seq_q <= {SEQ_W{1'b0}};
      gx_nfa_rd_req <= 1'b0;
      gx_nfa_rd_depth <= {GX_DEPTH_W{1'b0}};
      gx_nfa_rd_live <= 1'b0;
      gx_nfa_rd_seq <= {SEQ_W{1'b0}};
    end else begin
      gx_nfa_rd_req <= 1'b0;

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
      if (gx_nfa_pre_read) begin
        gx_nfa_pre_read_q <= 1'b1;
        gx_nfa_rd_req <= 1'b1;
        gx_nfa_rd_depth <= gx_nfa_fr_depth_q;
        gx_nfa_rd_live <= gx_nfa_fr_newest_q;
        gx_nfa_rd_seq <= gx_nfa_fr_seq_q;
      end

      // Launch a step
      if (gx_nfa_launch) begin
        gx_nfa_pre_read_q <= 1'b0;
        gx_nfa_pb_busy_q[gx_nfa_fr_s] <= 1'b1;
        gx_nfa_fr_step_q <= gx_nfa_fr_s + 1'b1;
        gx_nfa_is_active_q <= 1'b1;
        gx_nfa_is_step_q <= gx_nfa_fr_s;
        gx_nfa_is_pc_q <= 1'b0;
        gx_nfa_is_stream_q <= 1'b0;
        gx_nfa_is_broken_q <= 1'b0;
        gx_nfa_is_pend_q <= 1'b0;
        gx_nfa_is_skip_q <= {SKIP_W{1'b0}};
        gx_nfa_is_pseq_q <= gx_nfa_fr_seq_q;
        gx_nfa_is_pdepth_q <= gx_nfa_fr_depth_q;
        gx_nfa_is_own_q <= !gx_nfa_ev_empty;
        if (gx_nfa_launch_stream) begin
          gx_nfa_claim_v_q <= 1'b1;
          gx_nfa_claim_seq_q <= gx_nfa_fr_seq_q;
        end else if (!gx_nfa_ev_empty) begin
          gx_nfa_claim_v_q <= 1'b0;
        end
        if (gx_nfa_fr_depth_q == {GX_DEPTH_W{1'b0}}) begin
          gx_nfa_is_stk_q <= 1'b0;
          gx_nfa_is_states_q <= {{(SPW - 1) * GX_STATE_W{1'b0}}, gx_csr_start_state};
          gx_nfa_is_wvalid_q <= 1'b1;
          gx_nfa_is_mask_q <= {{(SPW - 1) {1'b0}}, 1'b1};
          gx_nfa_is_last_q <= 1'b1;
        end else if (gx_nfa_pc_hit) begin
          gx_nfa_is_stk_q <= 1'b0;
          gx_nfa_is_pc_q <= 1'b1;
          gx_nfa_is_wvalid_q <= 1'b1;
          gx_nfa_is_mask_q <= gx_nfa_pc_mask0;
          gx_nfa_is_states_q <= gx_nfa_pc_states0;
          gx_nfa_is_last_q <= gx_nfa_pc_count_q == {{PC_IW{1'b0}}, 1'b1};
        end else if (gx_nfa_stream_ok) begin
          gx_nfa_is_stk_q <= 1'b0;
          gx_nfa_is_stream_q <= 1'b1;
          gx_nfa_is_wvalid_q <= 1'b0;
        end else begin
          gx_nfa_is_stk_q <= 1'b1;
          gx_nfa_is_wvalid_q <= 1'b0;
          gx_nfa_rd_req <= !gx_nfa_pre_read_q;
          gx_nfa_rd_depth <= gx_nfa_fr_depth_q;
          gx_nfa_rd_live <= gx_nfa_fr_newest_q;
          gx_nfa_rd_seq <= gx_nfa_fr_seq_q;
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

      // Apply a verdict to the word in the issue stage
      if (gx_nfa_is_pend_q && gx_nfa_dv_valid && gx_nfa_dv_tag == gx_nfa_is_tag_q &&
          !gx_nfa_launch && !gx_nfa_is_take) begin
        gx_nfa_is_pend_q <= 1'b0;
        gx_nfa_is_mask_q <= gx_nfa_is_mask_q & ~gx_nfa_dv_dup;
      end

      // Note a capture that lost words of the streamed segment
      if (gx_nfa_is_stream_q && gx_nfa_sc_in && !(gx_nfa_sc_room && gx_nfa_sc_intact_in) &&
          gx_nfa_sc_seg_in == gx_nfa_is_pseq_q)
        gx_nfa_is_broken_q <= 1'b1;

      // Issue parent words
      if (gx_nfa_is_load) begin
        gx_nfa_is_wvalid_q <= 1'b1;
        gx_nfa_is_mask_q   <= gx_nfa_pw_keep;
        gx_nfa_is_states_q <= gx_stk_pw_states;
        gx_nfa_is_last_q   <= gx_stk_pw_last;
        gx_nfa_is_pend_q   <= 1'b0;
        gx_nfa_is_skip_q   <= gx_nfa_skip_left;
      end else if (gx_nfa_pc_load) begin
        gx_nfa_is_wvalid_q <= 1'b1;
        gx_nfa_is_mask_q   <= gx_nfa_pc_mask;
        gx_nfa_is_states_q <= gx_nfa_pc_states;
        gx_nfa_is_last_q   <= gx_nfa_pc_last;
        gx_nfa_is_pend_q   <= 1'b0;
      end else if (gx_nfa_sc_load) begin
        gx_nfa_is_wvalid_q <= 1'b1;
        gx_nfa_is_mask_q   <= gx_nfa_sc_head_mask;
        gx_nfa_is_marks_q  <= gx_nfa_sc_head_marks;
        gx_nfa_is_states_q <= gx_nfa_sc_head_states;
        gx_nfa_is_last_q   <= gx_nfa_sc_head_last;
        gx_nfa_is_pend_q   <= gx_nfa_sc_head_pend && !gx_nfa_sc_head_hit;
        gx_nfa_is_tag_q    <= gx_nfa_sc_head_tag;
      end else if (gx_nfa_fall_back) begin
        gx_nfa_is_wvalid_q <= 1'b0;
        gx_nfa_is_stream_q <= 1'b0;
        gx_nfa_is_stk_q <= 1'b1;
        gx_nfa_is_skip_q <= gx_nfa_kept_of_parent;
        gx_nfa_rd_req <= 1'b1;
        gx_nfa_rd_depth <= gx_nfa_is_pdepth_q;
        gx_nfa_rd_live <= 1'b0;
        gx_nfa_rd_seq <= gx_nfa_is_pseq_q;
      end else if (gx_nfa_is_need) begin
        gx_nfa_is_wvalid_q <= 1'b0;
        gx_nfa_is_pend_q   <= 1'b0;
      end
      if (gx_nfa_is_finish) begin
        gx_nfa_is_active_q <= 1'b0;
        gx_nfa_is_wvalid_q <= 1'b0;
        gx_nfa_is_done_q[gx_nfa_is_step_q] <= 1'b1;
      end

      // Release a closed step's context
      if (gx_nfa_step_close) begin
        gx_nfa_is_done_q[gx_nfa_take_step]  <= 1'b0;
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

  // Table bus: find the lane, its bank and the row, and register them towards the RAMs
  reg [2:0] gx_nfa_tb_state_q;
  wire gx_nfa_tb_trans = gx_csr_tbl_sel == GX_TBL_NFA_TRANS;
  wire gx_nfa_tb_mine = gx_csr_tbl_sel == GX_TBL_NFA_HDR || gx_nfa_tb_trans;
  wire [GX_NBANK_W-1:0] gx_nfa_tb_bank = gx_nfa_tb_trans ?
      gx_csr_tbl_addr[GX_TBKT_W+:GX_NBANK_W] : gx_csr_tbl_addr[GX_NBANK_W-1:0];
  wire [GX_TBL_ADDR_W-1:0] gx_nfa_tb_row = gx_nfa_tb_trans ?
      {{(GX_TBL_ADDR_W - GX_TBKT_W) {1'b0}}, gx_csr_tbl_addr[GX_TBKT_W-1:0]} :
      (gx_csr_tbl_addr >> GX_NBANK_W);
  wire [GX_NBANK_W-1:0] gx_nfa_tb_lane = gx_nfa_tb_bank & BANK_LANE_MASK;
  // A lane of the large build owns one bank, and the small build's lane two
  wire gx_nfa_tb_lbank = (BANKS == 2) ? gx_nfa_tb_bank[LANE_W%GX_NBANK_W] : 1'b0;

  // Select the read data of the accessed lane
  reg [GX_TBUCKET_W-1:0] gx_nfa_lt_pick;
  always @* begin
    gx_nfa_lt_pick = {GX_TBUCKET_W{1'b0}};
    for (l = 0; l < GX_LANES; l = l + 1)
    if (gx_nfa_lt_lane == l[GX_NBANK_W-1:0]) gx_nfa_lt_pick = gx_nfa_lt_rdata[l];
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_tb_state_q <= TB_IDLE;
      gx_nfa_lt_req <= 1'b0;
      gx_nfa_lt_we <= 1'b0;
      gx_nfa_lt_trans <= 1'b0;
      gx_nfa_lt_lane <= {GX_NBANK_W{1'b0}};
      gx_nfa_lt_bank <= 1'b0;
      gx_nfa_lt_row <= {GX_TBL_ADDR_W{1'b0}};
      gx_nfa_tbl_ack <= 1'b0;
      gx_nfa_tbl_rdata <= {GX_TBL_DATA_W{1'b0}};
    end else begin
      gx_nfa_lt_req <= 1'b0;
      gx_nfa_tbl_ack <= 1'b0;
      gx_nfa_tbl_rdata <= {GX_TBL_DATA_W{1'b0}};
      case (gx_nfa_tb_state_q)
        TB_IDLE: begin
          if (gx_csr_tbl_req && gx_nfa_tb_mine) begin
            gx_nfa_tb_state_q <= TB_ISSUE;
            gx_nfa_lt_req <= 1'b1;
            gx_nfa_lt_we <= gx_csr_tbl_we;
            gx_nfa_lt_trans <= gx_nfa_tb_trans;
            gx_nfa_lt_lane <= gx_nfa_tb_lane;
            gx_nfa_lt_bank <= gx_nfa_tb_lbank;
            gx_nfa_lt_row <= gx_nfa_tb_row;
          end
        end
        TB_ISSUE: gx_nfa_tb_state_q <= TB_WAIT1;
        TB_WAIT1: gx_nfa_tb_state_q <= TB_WAIT2;
        TB_WAIT2: begin
          gx_nfa_tb_state_q <= TB_ACK;
          gx_nfa_tbl_ack <= 1'b1;
          if (!gx_nfa_lt_we)
            gx_nfa_tbl_rdata <= {{(GX_TBL_DATA_W - GX_TBUCKET_W) {1'b0}}, gx_nfa_lt_pick};
        end
        default:  gx_nfa_tb_state_q <= TB_IDLE;
      endcase
    end
  end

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
