// NFA step engine
module gx_nfa (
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

  localparam SPW = 2 * GX_LANES;
  localparam SLOTS = 12;
  localparam GROUP_W = SLOTS * GX_TGT_W;
  localparam NPRED = 32;
  localparam USED_W = GX_ACT_W + 1;
  localparam SEQ_W = 2;
  localparam GI_W = 4;
  localparam PC_WORDS = 4;
  localparam PC_IW = 2;
  localparam SLOT_IW = (SPW == 4) ? 2 : 1;
  localparam DOC_W = 4;
  localparam CNT_W = 16;
  localparam TQ_W = 3 + GX_SYM_W + GX_PRED_W + 1 + GX_OFF_W + 2 + 4;
  localparam BQ_DEPTH = 8;
  localparam BQ_W = 2 + 1 + 1 + GX_OFF_W + 2 + 4;
  localparam AQ_DEPTH = 32;
  localparam AQ_IW = 5;
  localparam OC_DEPTH = 4;
  localparam OC_W = 1 + 1 + GX_OFF_W + 2 * CNT_W + DOC_W;
  localparam OBS_DEPTH = 8;
  localparam OBS_IW = 3;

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
  output reg gx_nfa_credit_ret;
  output reg gx_nfa_idle;
  output reg gx_nfa_table_fault;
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
  always @(posedge clk) begin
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
  reg gx_nfa_fr_parity_q;
  reg gx_nfa_fr_newest_q;
  reg [SEQ_W-1:0] gx_nfa_fr_seq_q;
  reg [DOC_W-1:0] gx_nfa_fr_doc_q;
  reg [1:0] gx_nfa_pb_busy_q;
  reg [5:0] gx_nfa_pb_count_q[0:1];
  reg [NPRED*GX_PRED_W-1:0] gx_nfa_pb_ids_q[0:1];
  reg [GX_SYM_W-1:0] gx_nfa_pb_sym_q[0:1];
  reg [1:0] gx_nfa_is_done_q;
  reg gx_nfa_is_active_q;
  reg gx_nfa_is_parity_q;
  reg gx_nfa_is_stk_q;
  reg gx_nfa_is_pc_q;
  reg gx_nfa_is_wvalid_q;
  reg [SPW-1:0] gx_nfa_is_mask_q;
  reg [SPW*GX_STATE_W-1:0] gx_nfa_is_states_q;
  reg gx_nfa_is_last_q;
  reg gx_nfa_is_started_q;
  reg [CNT_W-1:0] gx_nfa_st_count_q[0:1];
  reg [CNT_W-1:0] gx_nfa_st_probes_q[0:1];

  // Back state seen by the front
  reg gx_nfa_drop_v_q;
  reg [DOC_W-1:0] gx_nfa_drop_doc_q;
  reg [DOC_W-1:0] gx_nfa_bk_doc_q;
  reg [3:0] gx_nfa_bq_count_q;
  wire gx_nfa_bq_room = gx_nfa_bq_count_q != BQ_DEPTH;

  // Handle the head tag event
  wire gx_nfa_fr_drop = gx_nfa_drop_v_q && gx_nfa_drop_doc_q == gx_nfa_fr_doc_q;
  wire gx_nfa_fr_p = gx_nfa_fr_parity_q;
  wire gx_nfa_ev_pred_ok = gx_nfa_ev_valid && gx_nfa_ev_kind == GX_TE_PRED && !gx_nfa_fr_drop &&
      !gx_nfa_pb_busy_q[gx_nfa_fr_p];

  // A predicate past the 32nd is dropped rather than stalling the queue
  wire gx_nfa_pred_write = gx_nfa_ev_pred_ok && !gx_nfa_pb_count_q[gx_nfa_fr_p][5];
  wire gx_nfa_ev_start = gx_nfa_ev_valid && gx_nfa_ev_kind == GX_TE_START;
  wire gx_nfa_launch = gx_nfa_ev_start && !gx_nfa_fr_drop && !gx_nfa_is_active_q &&
      !gx_nfa_pb_busy_q[gx_nfa_fr_p] && gx_nfa_bq_room;
  wire gx_nfa_fr_dropped_start = gx_nfa_ev_start && gx_nfa_fr_drop;
  wire gx_nfa_ev_other = gx_nfa_ev_valid && (gx_nfa_ev_kind == GX_TE_END ||
      gx_nfa_ev_kind == GX_TE_DOC_END || gx_nfa_ev_kind == GX_TE_EXC);
  wire gx_nfa_ev_other_drop = gx_nfa_fr_drop && gx_nfa_ev_kind != GX_TE_DOC_END;
  wire gx_nfa_ev_other_go = gx_nfa_ev_other && (gx_nfa_ev_other_drop || gx_nfa_bq_room);
  wire gx_nfa_ev_pred_drop = gx_nfa_ev_valid && (gx_nfa_ev_kind == GX_TE_PRED) && gx_nfa_fr_drop;
  wire gx_nfa_ev_unknown = gx_nfa_ev_valid && !(gx_nfa_ev_kind == GX_TE_PRED ||
      gx_nfa_ev_kind == GX_TE_START || gx_nfa_ev_kind == GX_TE_END ||
      gx_nfa_ev_kind == GX_TE_DOC_END || gx_nfa_ev_kind == GX_TE_EXC);
  assign gx_nfa_tq_pop = gx_nfa_ev_pred_ok || gx_nfa_launch || gx_nfa_fr_dropped_start ||
      gx_nfa_ev_other_go || gx_nfa_ev_pred_drop || gx_nfa_ev_unknown;
  wire gx_nfa_bq_push_fr = gx_nfa_launch || (gx_nfa_ev_other_go && !gx_nfa_ev_other_drop);
  reg [1:0] gx_nfa_bq_kind_fr;
  always @* begin
    case (gx_nfa_ev_kind)
      GX_TE_END: gx_nfa_bq_kind_fr = BQ_POP;
      GX_TE_DOC_END: gx_nfa_bq_kind_fr = BQ_DOC_END;
      GX_TE_EXC: gx_nfa_bq_kind_fr = BQ_EXC;
      default: gx_nfa_bq_kind_fr = BQ_STEP;
    endcase
  end
  wire [BQ_W-1:0] gx_nfa_bq_entry_fr = {
    gx_nfa_ev_code, gx_nfa_ev_status, gx_nfa_ev_off, gx_nfa_ev_empty, gx_nfa_fr_p, gx_nfa_bq_kind_fr
  };

  // Issue stage: steer parent states to their lanes
  wire [GX_LANES-1:0] gx_nfa_ln_ready;
  reg [GX_LANES-1:0] gx_nfa_ln_valid;
  reg [GX_STATE_W-1:0] gx_nfa_ln_state[0:GX_LANES-1];
  reg [SPW-1:0] gx_nfa_is_pick;
  reg [1:0] gx_nfa_is_npick;
  reg [SLOT_IW-1:0] gx_nfa_is_sel;
  always @* begin
    gx_nfa_is_pick  = {SPW{1'b0}};
    gx_nfa_is_npick = 2'd0;
    for (l = 0; l < GX_LANES; l = l + 1) begin
      gx_nfa_ln_valid[l] = 1'b0;
      gx_nfa_is_sel = {SLOT_IW{1'b0}};
      for (i = SPW - 1; i >= 0; i = i - 1) begin
        if (gx_nfa_is_active_q && gx_nfa_is_wvalid_q && gx_nfa_is_mask_q[i] &&
            (GX_LANES == 1 || gx_nfa_is_states_q[i*GX_STATE_W] == l[0])) begin
          gx_nfa_ln_valid[l] = 1'b1;
          gx_nfa_is_sel = i[SLOT_IW-1:0];
        end
      end
      gx_nfa_ln_state[l] = gx_nfa_is_states_q[gx_nfa_is_sel*GX_STATE_W+:GX_STATE_W];
      if (gx_nfa_ln_valid[l] && gx_nfa_ln_ready[l]) begin
        gx_nfa_is_pick[gx_nfa_is_sel] = 1'b1;
        gx_nfa_is_npick = gx_nfa_is_npick + 1'b1;
      end
    end
  end

  wire [SPW-1:0] gx_nfa_is_rem = gx_nfa_is_mask_q & ~gx_nfa_is_pick;
  wire gx_nfa_is_word_done = gx_nfa_is_wvalid_q && gx_nfa_is_rem == {SPW{1'b0}};
  wire gx_nfa_is_finish = gx_nfa_is_active_q && gx_nfa_is_word_done && gx_nfa_is_last_q;
  wire gx_nfa_is_need = gx_nfa_is_active_q && (gx_nfa_is_stk_q || gx_nfa_is_pc_q) &&
      (!gx_nfa_is_wvalid_q || (gx_nfa_is_word_done && !gx_nfa_is_last_q));
  assign gx_nfa_pw_ready = gx_nfa_is_need && gx_nfa_is_stk_q;
  wire gx_nfa_is_load = gx_nfa_is_need && gx_nfa_is_stk_q && gx_stk_pw_valid;
  wire gx_nfa_pc_load = gx_nfa_is_need && gx_nfa_is_pc_q;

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

  // A pop of the cached depth or a document end makes the cache stale
  wire gx_nfa_pc_stale = gx_nfa_ev_other_go && !gx_nfa_ev_other_drop &&
      (gx_nfa_ev_kind != GX_TE_END || gx_nfa_fr_depth_q <= gx_nfa_pc_depth_q);
  wire gx_nfa_ln_step = gx_nfa_is_parity_q;

  // Step context for the lanes
  reg [2*GX_SYM_W-1:0] gx_nfa_ctx_sym;
  reg [2*NPRED*GX_PRED_W-1:0] gx_nfa_ctx_preds;
  reg [2*NPRED-1:0] gx_nfa_ctx_pvalid;
  always @* begin
    for (l = 0; l < 2; l = l + 1) begin
      gx_nfa_ctx_sym[l*GX_SYM_W+:GX_SYM_W] = gx_nfa_pb_sym_q[l];
      gx_nfa_ctx_preds[l*NPRED*GX_PRED_W+:NPRED*GX_PRED_W] = gx_nfa_pb_ids_q[l];
      for (i = 0; i < NPRED; i = i + 1) gx_nfa_ctx_pvalid[l*NPRED+i] = i < gx_nfa_pb_count_q[l];
    end
  end

  // Back state
  reg [BQ_W-1:0] gx_nfa_bq_q[0:BQ_DEPTH-1];
  reg [2:0] gx_nfa_bq_rd_q, gx_nfa_bq_wr_q;
  wire gx_nfa_bq_pop;
  wire [BQ_W-1:0] gx_nfa_bq_head = gx_nfa_bq_q[gx_nfa_bq_rd_q];

  // Hold the current command in a register ahead of the queue
  reg gx_nfa_cmd_valid_q;
  reg [BQ_W-1:0] gx_nfa_cmd_q;
  wire gx_nfa_cmd_done;
  wire gx_nfa_bq_take = gx_nfa_bq_count_q != 4'd0 && (!gx_nfa_cmd_valid_q || gx_nfa_cmd_done);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_cmd_valid_q <= 1'b0;
      gx_nfa_cmd_q <= {BQ_W{1'b0}};
    end else if (gx_nfa_bq_take) begin
      gx_nfa_cmd_valid_q <= 1'b1;
      gx_nfa_cmd_q <= gx_nfa_bq_head;
    end else if (gx_nfa_cmd_done) begin
      gx_nfa_cmd_valid_q <= 1'b0;
    end
  end
  always @(posedge clk) begin
    if (gx_nfa_bq_push_fr) gx_nfa_bq_q[gx_nfa_bq_wr_q] <= gx_nfa_bq_entry_fr;
  end
  wire gx_nfa_cmd_valid = gx_nfa_cmd_valid_q;
  wire [1:0] gx_nfa_cmd_kind = gx_nfa_cmd_q[1:0];
  wire gx_nfa_cmd_p = gx_nfa_cmd_q[2];
  wire gx_nfa_cmd_empty = gx_nfa_cmd_q[3];
  wire [GX_OFF_W-1:0] gx_nfa_cmd_off = gx_nfa_cmd_q[4+:GX_OFF_W];
  wire [1:0] gx_nfa_cmd_status = gx_nfa_cmd_q[4+GX_OFF_W+:2];
  wire [3:0] gx_nfa_cmd_code = gx_nfa_cmd_q[6+GX_OFF_W+:4];
  reg gx_nfa_bk_begun_q;

  // Lanes
  wire [GX_LANES*2-1:0] gx_nfa_hd_valid;
  wire [GX_LANES*2-1:0] gx_nfa_hd_single;
  wire [GROUP_W-1:0] gx_nfa_hd_group[0:GX_LANES-1][0:1];
  wire [SLOTS-1:0] gx_nfa_hd_acc[0:GX_LANES-1][0:1];
  wire [GX_LANES*2-1:0] gx_nfa_pend_zero;
  wire [GX_LANES*2-1:0] gx_nfa_lane_fault;
  reg [GX_LANES-1:0] gx_nfa_take_valid;
  reg [SLOTS-1:0] gx_nfa_take_mask[0:GX_LANES-1];
  reg [1:0] gx_nfa_fault_clear;
  wire [GX_LANES-1:0] gx_nfa_probe;
  wire [GX_LANES-1:0] gx_nfa_probe_step;
  reg gx_nfa_lt_req;
  reg gx_nfa_lt_trans;
  reg gx_nfa_lt_bank;
  reg gx_nfa_lt_we;
  wire [GX_TBUCKET_W-1:0] gx_nfa_lt_rdata[0:GX_LANES-1];

  generate
    for (gl = 0; gl < GX_LANES; gl = gl + 1) begin : g_lane
      gx_nfa_lane #(
          .BANKS(2 / GX_LANES)
      ) u_lane (
          .clk                (clk),
          .rst_n              (rst_n),
          .gx_nfa_in_valid    (gx_nfa_ln_valid[gl]),
          .gx_nfa_in_ready    (gx_nfa_ln_ready[gl]),
          .gx_nfa_in_state    (gx_nfa_ln_state[gl]),
          .gx_nfa_in_step     (gx_nfa_ln_step),
          .gx_nfa_ctx_sym     (gx_nfa_ctx_sym),
          .gx_nfa_ctx_preds   (gx_nfa_ctx_preds),
          .gx_nfa_ctx_pvalid  (gx_nfa_ctx_pvalid),
          .gx_nfa_hd_valid    (gx_nfa_hd_valid[2*gl+:2]),
          .gx_nfa_hd_single   (gx_nfa_hd_single[2*gl+:2]),
          .gx_nfa_hd_group0   (gx_nfa_hd_group[gl][0]),
          .gx_nfa_hd_group1   (gx_nfa_hd_group[gl][1]),
          .gx_nfa_hd_acc0     (gx_nfa_hd_acc[gl][0]),
          .gx_nfa_hd_acc1     (gx_nfa_hd_acc[gl][1]),
          .gx_nfa_accept_count(gx_csr_accept_count),
          .gx_nfa_take_valid  (gx_nfa_take_valid[gl]),
          .gx_nfa_take_step   (gx_nfa_cmd_p),
          .gx_nfa_take_mask   (gx_nfa_take_mask[gl]),
          .gx_nfa_pend_zero   (gx_nfa_pend_zero[2*gl+:2]),
          .gx_nfa_fault       (gx_nfa_lane_fault[2*gl+:2]),
          .gx_nfa_fault_clear (gx_nfa_fault_clear),
          .gx_nfa_probe       (gx_nfa_probe[gl]),
          .gx_nfa_probe_step  (gx_nfa_probe_step[gl]),
          .gx_nfa_lt_req      (gx_nfa_lt_req && (GX_LANES == 1 || gx_nfa_lt_bank == gl[0])),
          .gx_nfa_lt_we       (gx_nfa_lt_we),
          .gx_nfa_lt_trans    (gx_nfa_lt_trans),
          .gx_nfa_lt_bank     (gx_nfa_lt_bank),
          .gx_nfa_lt_addr     (gx_csr_tbl_addr),
          .gx_nfa_lt_wdata    (gx_csr_tbl_wdata[GX_TBUCKET_W-1:0]),
          .gx_nfa_lt_rdata    (gx_nfa_lt_rdata[gl])
      );
    end
  endgenerate

  // Accept queue space
  wire [AQ_IW:0] gx_nfa_aq_count_q;
  // Keep the room flag in a register, reserving the pushes of the current cycle
  reg gx_nfa_aq_room;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_nfa_aq_room <= 1'b1;
    else gx_nfa_aq_room <= {1'b0, gx_nfa_aq_count_q} + SPW <= AQ_DEPTH - SPW;
  end
  wire gx_nfa_op_free = !gx_nfa_op_valid || gx_stk_op_ready;

  // Collect targets: two slots per lane, at most one marked state per dedup bank
  wire gx_nfa_cmd_step = gx_nfa_cmd_valid && gx_nfa_cmd_kind == BQ_STEP;
  wire gx_nfa_col_en = gx_nfa_cmd_step && gx_nfa_aq_room && (gx_nfa_cmd_empty || gx_nfa_op_free);
  reg [SPW-1:0] gx_nfa_col_mask;
  reg [SPW-1:0] gx_nfa_col_marks;
  reg [SPW-1:0] gx_nfa_col_acc;
  reg [SPW*GX_STATE_W-1:0] gx_nfa_col_states;
  reg [SLOTS-1:0] gx_nfa_col_valid;
  reg [SLOTS-1:0] gx_nfa_col_first;
  reg [SLOTS-1:0] gx_nfa_col_other;
  reg [GI_W-1:0] gx_nfa_col_a;
  reg [GI_W-1:0] gx_nfa_col_b;
  reg gx_nfa_col_a_v;
  reg gx_nfa_col_b_v;
  reg [GX_TGT_W-1:1] gx_nfa_col_sa;
  reg [GX_TGT_W-1:1] gx_nfa_col_sb;
  reg [2:1] gx_nfa_col_slot;
  reg gx_nfa_col_keep_a;
  reg gx_nfa_col_keep_b;
  reg [1:0] gx_nfa_col_used;
  always @* begin
    gx_nfa_col_mask = {SPW{1'b0}};
    gx_nfa_col_marks = {SPW{1'b0}};
    gx_nfa_col_acc = {SPW{1'b0}};
    gx_nfa_col_states = {SPW * GX_STATE_W{1'b0}};
    gx_nfa_col_used = 2'b00;
    for (l = 0; l < GX_LANES; l = l + 1) begin
      // Find the first target of the lane's head group
      for (i = 0; i < SLOTS; i = i + 1) begin
        gx_nfa_col_valid[i] = gx_nfa_col_en && gx_nfa_hd_valid[2*l+gx_nfa_cmd_p] &&
            gx_nfa_hd_group[l][gx_nfa_cmd_p][i*GX_TGT_W];
      end
      gx_nfa_col_a_v = 1'b0;
      gx_nfa_col_a   = {GI_W{1'b0}};
      for (i = SLOTS - 1; i >= 0; i = i - 1) begin
        if (gx_nfa_col_valid[i]) begin
          gx_nfa_col_a_v = 1'b1;
          gx_nfa_col_a   = i[GI_W-1:0];
        end
      end
      gx_nfa_col_sa = gx_nfa_hd_group[l][gx_nfa_cmd_p][gx_nfa_col_a*GX_TGT_W+1+:GX_TGT_W-1];
      gx_nfa_col_first = {{(SLOTS - 1) {1'b0}}, gx_nfa_col_a_v} << gx_nfa_col_a;

      // Find a second one that does not share the first one's dedup bank
      for (i = 0; i < SLOTS; i = i + 1) begin
        gx_nfa_col_slot = gx_nfa_hd_group[l][gx_nfa_cmd_p][i*GX_TGT_W+1+:2];
        gx_nfa_col_other[i] = gx_nfa_col_valid[i] && !gx_nfa_col_first[i] &&
            (gx_nfa_cmd_empty || !(gx_nfa_col_slot[1] && gx_nfa_col_sa[1] &&
                                   gx_nfa_col_slot[2] == gx_nfa_col_sa[2]));
      end
      gx_nfa_col_b_v = 1'b0;
      gx_nfa_col_b   = {GI_W{1'b0}};
      for (i = SLOTS - 1; i >= 0; i = i - 1) begin
        if (gx_nfa_col_other[i]) begin
          gx_nfa_col_b_v = 1'b1;
          gx_nfa_col_b   = i[GI_W-1:0];
        end
      end
      gx_nfa_col_sb = gx_nfa_hd_group[l][gx_nfa_cmd_p][gx_nfa_col_b*GX_TGT_W+1+:GX_TGT_W-1];

      // Leave a marked state for later when an earlier lane took its bank
      gx_nfa_col_keep_a = gx_nfa_col_a_v &&
          (gx_nfa_cmd_empty || !gx_nfa_col_sa[1] || !gx_nfa_col_used[gx_nfa_col_sa[2]]);
      gx_nfa_col_keep_b = gx_nfa_col_b_v &&
          (gx_nfa_cmd_empty || !gx_nfa_col_sb[1] || !gx_nfa_col_used[gx_nfa_col_sb[2]]);
      if (gx_nfa_col_keep_a && gx_nfa_col_sa[1]) gx_nfa_col_used[gx_nfa_col_sa[2]] = 1'b1;
      if (gx_nfa_col_keep_b && gx_nfa_col_sb[1]) gx_nfa_col_used[gx_nfa_col_sb[2]] = 1'b1;

      gx_nfa_take_valid[l] = gx_nfa_col_keep_a || gx_nfa_col_keep_b;
      gx_nfa_take_mask[l] = ({{(SLOTS - 1) {1'b0}}, gx_nfa_col_keep_a} << gx_nfa_col_a) |
          ({{(SLOTS - 1) {1'b0}}, gx_nfa_col_keep_b} << gx_nfa_col_b);
      gx_nfa_col_mask[2*l] = gx_nfa_col_keep_a;
      gx_nfa_col_marks[2*l] = gx_nfa_col_sa[1];
      gx_nfa_col_acc[2*l] = gx_nfa_col_keep_a && gx_nfa_hd_acc[l][gx_nfa_cmd_p][gx_nfa_col_a];
      gx_nfa_col_states[2*l*GX_STATE_W+:GX_STATE_W] = gx_nfa_col_sa[GX_TGT_W-1:2];
      gx_nfa_col_mask[2*l+1] = gx_nfa_col_keep_b;
      gx_nfa_col_marks[2*l+1] = gx_nfa_col_sb[1];
      gx_nfa_col_acc[2*l+1] = gx_nfa_col_keep_b && gx_nfa_hd_acc[l][gx_nfa_cmd_p][gx_nfa_col_b];
      gx_nfa_col_states[(2*l+1)*GX_STATE_W+:GX_STATE_W] = gx_nfa_col_sb[GX_TGT_W-1:2];
    end
  end

  // The step closes in the cycle that takes its last targets
  reg gx_nfa_after_empty;
  reg [SLOTS-1:0] gx_nfa_hd_rem;
  always @* begin
    gx_nfa_after_empty = gx_nfa_is_done_q[gx_nfa_cmd_p];
    for (l = 0; l < GX_LANES; l = l + 1) begin
      for (i = 0; i < SLOTS; i = i + 1)
      gx_nfa_hd_rem[i] = gx_nfa_hd_group[l][gx_nfa_cmd_p][i*GX_TGT_W] && !gx_nfa_take_mask[l][i];
      if (!gx_nfa_pend_zero[2*l+gx_nfa_cmd_p] || (gx_nfa_hd_valid[2*l+gx_nfa_cmd_p] &&
          !(gx_nfa_hd_single[2*l+gx_nfa_cmd_p] && gx_nfa_hd_rem == {SLOTS{1'b0}})))
        gx_nfa_after_empty = 1'b0;
    end
  end

  // Outcome and commit response queues
  reg [OC_W-1:0] gx_nfa_oc_q[0:OC_DEPTH-1];
  reg [2:0] gx_nfa_oc_count_q;
  reg [1:0] gx_nfa_oc_rd_q, gx_nfa_oc_wr_q;
  reg [USED_W:0] gx_nfa_rs_q[0:OC_DEPTH-1];
  reg [2:0] gx_nfa_rs_count_q;
  reg [1:0] gx_nfa_rs_rd_q, gx_nfa_rs_wr_q;
  wire gx_nfa_oc_room = gx_nfa_oc_count_q != OC_DEPTH;

  // Back command progress
  wire gx_nfa_step_begin = gx_nfa_cmd_step && !gx_nfa_cmd_empty && !gx_nfa_bk_begun_q &&
      gx_nfa_op_free && gx_nfa_col_en;
  wire gx_nfa_step_close = gx_nfa_col_en && gx_nfa_after_empty && gx_nfa_oc_room;
  wire gx_nfa_pexc_v_q;
  wire gx_nfa_cmd_pop = gx_nfa_cmd_valid && gx_nfa_cmd_kind == BQ_POP && gx_nfa_op_free;

  // Hold an upstream exception until the earlier steps have resolved, because
  // one of them may still fail at a lower offset
  wire gx_nfa_cmd_end = gx_nfa_cmd_valid && gx_nfa_cmd_kind[1] && gx_nfa_aq_room && gx_nfa_op_free &&
      (gx_nfa_cmd_kind == BQ_DOC_END || gx_nfa_oc_count_q == 3'd0);
  assign gx_nfa_cmd_done = gx_nfa_step_close || gx_nfa_cmd_pop || gx_nfa_cmd_end;
  assign gx_nfa_bq_pop   = gx_nfa_bq_take;
  wire gx_nfa_picked = gx_nfa_col_mask != {SPW{1'b0}};
  wire gx_nfa_op_load = (!gx_nfa_cmd_empty && gx_nfa_cmd_step &&
      (gx_nfa_picked || gx_nfa_step_begin || gx_nfa_step_close)) || gx_nfa_cmd_pop || gx_nfa_cmd_end;

  // Operation register towards the stack
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_op_valid <= 1'b0;
      gx_nfa_op_begin <= 1'b0;
      gx_nfa_op_commit <= 1'b0;
      gx_nfa_op_pop <= 1'b0;
      gx_nfa_op_reset <= 1'b0;
      gx_nfa_op_mask <= {SPW{1'b0}};
      gx_nfa_op_marks <= {SPW{1'b0}};
      gx_nfa_op_states <= {SPW * GX_STATE_W{1'b0}};
    end else if (gx_nfa_op_free) begin
      gx_nfa_op_valid <= gx_nfa_op_load;
      gx_nfa_op_begin <= gx_nfa_step_begin;
      gx_nfa_op_commit <= gx_nfa_step_close && !gx_nfa_cmd_empty;
      gx_nfa_op_pop <= gx_nfa_cmd_pop;
      gx_nfa_op_reset <= gx_nfa_cmd_end;
      gx_nfa_op_mask <= (gx_nfa_cmd_step && !gx_nfa_cmd_empty) ? gx_nfa_col_mask : {SPW{1'b0}};
      gx_nfa_op_marks <= gx_nfa_col_marks;
      gx_nfa_op_states <= gx_nfa_col_states;
    end
  end

  // Back step bookkeeping
  reg [1:0] gx_nfa_is_done_clr;
  always @* begin
    gx_nfa_fault_clear = 2'b00;
    gx_nfa_is_done_clr = 2'b00;
    if (gx_nfa_step_close) begin
      gx_nfa_fault_clear[gx_nfa_cmd_p] = 1'b1;
      gx_nfa_is_done_clr[gx_nfa_cmd_p] = 1'b1;
    end
  end
  reg gx_nfa_step_table;
  always @* begin
    gx_nfa_step_table = 1'b0;
    for (l = 0; l < GX_LANES; l = l + 1)
    if (gx_nfa_lane_fault[2*l+gx_nfa_cmd_p]) gx_nfa_step_table = 1'b1;
  end

  // Resolve steps in order
  wire [OC_W-1:0] gx_nfa_oc_head = gx_nfa_oc_q[gx_nfa_oc_rd_q];
  wire gx_nfa_oc_commit = gx_nfa_oc_head[0];
  wire gx_nfa_oc_table = gx_nfa_oc_head[1];
  wire [GX_OFF_W-1:0] gx_nfa_oc_off = gx_nfa_oc_head[2+:GX_OFF_W];
  wire [CNT_W-1:0] gx_nfa_oc_count = gx_nfa_oc_head[2+GX_OFF_W+:CNT_W];
  wire [CNT_W-1:0] gx_nfa_oc_probes = gx_nfa_oc_head[2+GX_OFF_W+CNT_W+:CNT_W];
  wire [DOC_W-1:0] gx_nfa_oc_doc = gx_nfa_oc_head[2+GX_OFF_W+2*CNT_W+:DOC_W];
  reg [DOC_W-1:0] gx_nfa_res_doc_q;
  reg gx_nfa_res_faulted_q;
  wire gx_nfa_res_known = gx_nfa_res_faulted_q && gx_nfa_res_doc_q == gx_nfa_oc_doc;
  // Resolve on the commit response as it arrives when none is queued
  wire gx_nfa_rs_queued = gx_nfa_rs_count_q != 3'd0;
  wire [USED_W:0] gx_nfa_rs_head = gx_nfa_rs_queued ? gx_nfa_rs_q[gx_nfa_rs_rd_q] :
      {gx_stk_cm_ovf, gx_stk_cm_count};
  wire gx_nfa_oc_ready = gx_nfa_oc_count_q != 3'd0 &&
      (!gx_nfa_oc_commit || gx_nfa_rs_queued || gx_stk_cm_valid);
  wire gx_nfa_res_ovf = gx_nfa_oc_commit && gx_nfa_rs_head[USED_W];
  wire gx_nfa_res_fail = gx_nfa_oc_ready && (gx_nfa_oc_table || gx_nfa_res_ovf);
  wire gx_nfa_res_report_try = gx_nfa_res_fail && !gx_nfa_res_known;

  // Hold a second document's fault until the first one's exception has gone out
  wire gx_nfa_resolve = gx_nfa_oc_ready && !(gx_nfa_res_report_try && gx_nfa_pexc_v_q);
  wire gx_nfa_res_report = gx_nfa_resolve && gx_nfa_res_report_try;

  // Observation registers for the step-cycle check, read by testbenches only
  /* verilator lint_off UNUSEDSIGNAL */
  reg gx_nfa_obs_first_q;
  reg gx_nfa_obs_done_q;
  reg [DOC_W-1:0] gx_nfa_obs_doc_q;
  reg [CNT_W-1:0] gx_nfa_obs_count_q;
  reg [CNT_W-1:0] gx_nfa_obs_probes_q;
  reg [USED_W-1:0] gx_nfa_obs_set_q;
  reg [CNT_W-1:0] gx_nfa_obs_cycles_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stamp each step's first issue, to time it at its resolve
  reg [CNT_W-1:0] gx_nfa_obs_clock_q;
  reg [CNT_W-1:0] gx_nfa_obs_stamp_q[0:OBS_DEPTH-1];
  reg [OBS_IW-1:0] gx_nfa_obs_wr_q;
  reg [OBS_IW-1:0] gx_nfa_obs_rd_q;
  wire gx_nfa_obs_start = gx_nfa_is_active_q && !gx_nfa_is_started_q &&
      (gx_nfa_is_npick != 2'd0 || gx_nfa_is_finish);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_obs_clock_q <= {CNT_W{1'b0}};
      gx_nfa_obs_wr_q <= {OBS_IW{1'b0}};
      gx_nfa_obs_rd_q <= {OBS_IW{1'b0}};
      gx_nfa_obs_cycles_q <= {CNT_W{1'b0}};
    end else begin
      gx_nfa_obs_clock_q <= gx_nfa_obs_clock_q + 1'b1;
      if (gx_nfa_obs_start) gx_nfa_obs_wr_q <= gx_nfa_obs_wr_q + 1'b1;
      if (gx_nfa_resolve) begin
        gx_nfa_obs_rd_q <= gx_nfa_obs_rd_q + 1'b1;
        gx_nfa_obs_cycles_q <= gx_nfa_obs_clock_q - gx_nfa_obs_stamp_q[gx_nfa_obs_rd_q];
      end
    end
  end
  always @(posedge clk) begin
    if (gx_nfa_obs_start) gx_nfa_obs_stamp_q[gx_nfa_obs_wr_q] <= gx_nfa_obs_clock_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_obs_done_q <= 1'b0;
      gx_nfa_obs_doc_q <= {DOC_W{1'b0}};
      gx_nfa_obs_count_q <= {CNT_W{1'b0}};
      gx_nfa_obs_probes_q <= {CNT_W{1'b0}};
      gx_nfa_obs_set_q <= {USED_W{1'b0}};
    end else begin
      gx_nfa_obs_done_q <= gx_nfa_resolve;
      if (gx_nfa_resolve) begin
        gx_nfa_obs_count_q <= gx_nfa_oc_count;
        gx_nfa_obs_doc_q <= gx_nfa_oc_doc;
        gx_nfa_obs_probes_q <= gx_nfa_oc_probes;
        gx_nfa_obs_set_q <= gx_nfa_oc_commit ? gx_nfa_rs_head[USED_W-1:0] : {USED_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (gx_nfa_step_close)
      gx_nfa_oc_q[gx_nfa_oc_wr_q] <= {
        gx_nfa_bk_doc_q,
        gx_nfa_st_probes_q[gx_nfa_cmd_p],
        gx_nfa_st_count_q[gx_nfa_cmd_p],
        gx_nfa_cmd_off,
        gx_nfa_step_table,
        !gx_nfa_cmd_empty
      };
    if (gx_stk_cm_valid) gx_nfa_rs_q[gx_nfa_rs_wr_q] <= {gx_stk_cm_ovf, gx_stk_cm_count};
  end

  // Accept events
  wire gx_nfa_cmd_exc_out = gx_nfa_cmd_end && gx_nfa_cmd_kind == BQ_EXC &&
      !(gx_nfa_res_faulted_q && gx_nfa_res_doc_q == gx_nfa_bk_doc_q);
  wire gx_nfa_cmd_doc_out = gx_nfa_cmd_end && gx_nfa_cmd_kind == BQ_DOC_END;
  wire [SPW-1:0] gx_nfa_acc_push = gx_nfa_col_en ? gx_nfa_col_acc : {SPW{1'b0}};

  gx_nfa_out u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .gx_nfa_acc_push    (gx_nfa_acc_push),
      .gx_nfa_acc_states  (gx_nfa_col_states),
      .gx_nfa_ev_push     (gx_nfa_cmd_exc_out || gx_nfa_cmd_doc_out),
      .gx_nfa_ev_kind     (gx_nfa_cmd_doc_out ? GX_AE_DOC_END : GX_AE_EXC),
      .gx_nfa_ev_off      (gx_nfa_cmd_off),
      .gx_nfa_ev_status   (gx_nfa_cmd_status),
      .gx_nfa_ev_code     (gx_nfa_cmd_code),
      .gx_nfa_fail_set    (gx_nfa_res_report),
      .gx_nfa_fail_doc    (gx_nfa_oc_doc),
      .gx_nfa_fail_off    (gx_nfa_oc_off),
      .gx_nfa_fail_code   (gx_nfa_oc_table ? GX_OVF_TABLE : GX_OVF_ACTIVE),
      .gx_nfa_unres_valid (gx_nfa_oc_count_q != 3'd0),
      .gx_nfa_unres_doc   (gx_nfa_oc_doc),
      .gx_nfa_aq_count    (gx_nfa_aq_count_q),
      .gx_nfa_fail_pending(gx_nfa_pexc_v_q),
      .gx_nfa_ae_valid    (gx_nfa_ae_valid),
      .gx_res_ae_ready    (gx_res_ae_ready),
      .gx_nfa_ae_kind     (gx_nfa_ae_kind),
      .gx_nfa_ae_state    (gx_nfa_ae_state),
      .gx_nfa_ae_off      (gx_nfa_ae_off),
      .gx_nfa_ae_status   (gx_nfa_ae_status),
      .gx_nfa_ae_code     (gx_nfa_ae_code)
  );

  // Queue pointers and back control
  reg  [3:0] gx_nfa_credit_q;
  wire [3:0] gx_nfa_credit_sum = gx_nfa_credit_q + gx_nfa_resolve + gx_nfa_fr_dropped_start;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_bq_count_q <= 4'd0;
      gx_nfa_bq_rd_q <= 3'd0;
      gx_nfa_bq_wr_q <= 3'd0;
      gx_nfa_bk_begun_q <= 1'b0;
      gx_nfa_drop_v_q <= 1'b0;
      gx_nfa_drop_doc_q <= {DOC_W{1'b0}};
      gx_nfa_res_doc_q <= {DOC_W{1'b0}};
      gx_nfa_res_faulted_q <= 1'b0;
      gx_nfa_bk_doc_q <= {DOC_W{1'b0}};
      gx_nfa_oc_count_q <= 3'd0;
      gx_nfa_oc_rd_q <= 2'd0;
      gx_nfa_oc_wr_q <= 2'd0;
      gx_nfa_rs_count_q <= 3'd0;
      gx_nfa_rs_rd_q <= 2'd0;
      gx_nfa_rs_wr_q <= 2'd0;
      gx_nfa_credit_q <= 4'd0;
      gx_nfa_credit_ret <= 1'b0;
      gx_nfa_table_fault <= 1'b0;
    end else begin
      gx_nfa_bq_count_q <= gx_nfa_bq_count_q + gx_nfa_bq_push_fr - gx_nfa_bq_pop;
      if (gx_nfa_bq_push_fr) gx_nfa_bq_wr_q <= gx_nfa_bq_wr_q + 1'b1;
      if (gx_nfa_bq_pop) gx_nfa_bq_rd_q <= gx_nfa_bq_rd_q + 1'b1;
      if (gx_nfa_step_close) gx_nfa_bk_begun_q <= 1'b0;
      else if (gx_nfa_step_begin) gx_nfa_bk_begun_q <= 1'b1;

      gx_nfa_oc_count_q <= gx_nfa_oc_count_q + gx_nfa_step_close - gx_nfa_resolve;
      if (gx_nfa_step_close) gx_nfa_oc_wr_q <= gx_nfa_oc_wr_q + 1'b1;
      if (gx_nfa_resolve) gx_nfa_oc_rd_q <= gx_nfa_oc_rd_q + 1'b1;
      gx_nfa_rs_count_q <= gx_nfa_rs_count_q + gx_stk_cm_valid - (gx_nfa_resolve && gx_nfa_oc_commit);
      if (gx_stk_cm_valid) gx_nfa_rs_wr_q <= gx_nfa_rs_wr_q + 1'b1;
      if (gx_nfa_resolve && gx_nfa_oc_commit) gx_nfa_rs_rd_q <= gx_nfa_rs_rd_q + 1'b1;

      // Raise the document's overflow once
      gx_nfa_table_fault <= gx_nfa_res_report && gx_nfa_oc_table;
      if (gx_nfa_resolve) begin
        gx_nfa_res_doc_q <= gx_nfa_oc_doc;
        gx_nfa_res_faulted_q <= gx_nfa_res_known || gx_nfa_res_fail;
      end
      if (gx_nfa_cmd_exc_out) begin
        gx_nfa_res_doc_q <= gx_nfa_bk_doc_q;
        gx_nfa_res_faulted_q <= 1'b1;
      end
      if (gx_nfa_cmd_doc_out) gx_nfa_bk_doc_q <= gx_nfa_bk_doc_q + 1'b1;

      // Let the front drop the rest of a failed document
      if (gx_nfa_res_report) begin
        gx_nfa_drop_v_q   <= 1'b1;
        gx_nfa_drop_doc_q <= gx_nfa_oc_doc;
      end else if (gx_nfa_cmd_exc_out) begin
        gx_nfa_drop_v_q   <= 1'b1;
        gx_nfa_drop_doc_q <= gx_nfa_bk_doc_q;
      end else if (gx_nfa_drop_doc_q != gx_nfa_fr_doc_q) begin
        gx_nfa_drop_v_q <= 1'b0;
      end


      gx_nfa_credit_ret <= gx_nfa_credit_sum != 4'd0;
      gx_nfa_credit_q   <= gx_nfa_credit_sum - (gx_nfa_credit_sum != 4'd0);
    end
  end

  // Probes issued this cycle per step parity
  reg [CNT_W-1:0] gx_nfa_probe_n[0:1];
  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      gx_nfa_probe_n[i] = {CNT_W{1'b0}};
      for (l = 0; l < GX_LANES; l = l + 1)
      if (gx_nfa_probe[l] && gx_nfa_probe_step[l] == i[0])
        gx_nfa_probe_n[i] = gx_nfa_probe_n[i] + 1'b1;
    end
  end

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
      if (gx_nfa_launch && gx_nfa_fr_depth_q != {GX_DEPTH_W{1'b0}} && !gx_nfa_pc_hit) begin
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
      if (gx_nfa_launch) gx_nfa_pc_idx_q <= {PC_IW{1'b0}};
      else if (gx_nfa_pc_load) gx_nfa_pc_idx_q <= gx_nfa_pc_idx_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gx_nfa_is_load && gx_nfa_pc_fill_q && !gx_nfa_pc_count_q[PC_IW])
      gx_nfa_pc_words_q[gx_nfa_pc_count_q[PC_IW-1:0]] <= gx_nfa_pw_word;
  end

  // Front and issue registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_fr_depth_q <= {GX_DEPTH_W{1'b0}};
      gx_nfa_fr_parity_q <= 1'b0;
      gx_nfa_fr_newest_q <= 1'b0;
      gx_nfa_fr_seq_q <= {SEQ_W{1'b0}};
      gx_nfa_fr_doc_q <= {DOC_W{1'b0}};
      gx_nfa_pb_busy_q <= 2'b00;
      gx_nfa_pb_count_q[0] <= 6'd0;
      gx_nfa_pb_count_q[1] <= 6'd0;
      gx_nfa_is_done_q <= 2'b00;
      gx_nfa_is_active_q <= 1'b0;
      gx_nfa_is_parity_q <= 1'b0;
      gx_nfa_is_stk_q <= 1'b0;
      gx_nfa_is_pc_q <= 1'b0;
      gx_nfa_is_wvalid_q <= 1'b0;
      gx_nfa_is_mask_q <= {SPW{1'b0}};
      gx_nfa_is_states_q <= {SPW * GX_STATE_W{1'b0}};
      gx_nfa_is_last_q <= 1'b0;
      gx_nfa_is_started_q <= 1'b0;
      gx_nfa_rd_req <= 1'b0;
      gx_nfa_rd_depth <= {GX_DEPTH_W{1'b0}};
      gx_nfa_rd_live <= 1'b0;
      gx_nfa_rd_seq <= {SEQ_W{1'b0}};
      gx_nfa_obs_first_q <= 1'b0;
      for (l = 0; l < 2; l = l + 1) begin
        gx_nfa_st_count_q[l]  <= {CNT_W{1'b0}};
        gx_nfa_st_probes_q[l] <= {CNT_W{1'b0}};
      end
    end else begin
      gx_nfa_rd_req <= 1'b0;
      gx_nfa_obs_first_q <= 1'b0;

      // Collect the predicates of the next start tag
      if (gx_nfa_pred_write)
        gx_nfa_pb_count_q[gx_nfa_fr_p] <= gx_nfa_pb_count_q[gx_nfa_fr_p] + 1'b1;

      // Launch a step
      if (gx_nfa_launch) begin
        gx_nfa_pb_busy_q[gx_nfa_fr_p] <= 1'b1;
        gx_nfa_fr_parity_q <= !gx_nfa_fr_p;
        gx_nfa_is_active_q <= 1'b1;
        gx_nfa_is_parity_q <= gx_nfa_fr_p;
        gx_nfa_is_started_q <= 1'b0;
        gx_nfa_st_count_q[gx_nfa_fr_p] <= {CNT_W{1'b0}};
        gx_nfa_is_pc_q <= 1'b0;
        if (gx_nfa_fr_depth_q == {GX_DEPTH_W{1'b0}}) begin
          gx_nfa_is_stk_q <= 1'b0;
          gx_nfa_is_states_q <= {{(SPW - 1) * GX_STATE_W{1'b0}}, gx_csr_start_state};
          gx_nfa_is_wvalid_q <= 1'b1;
          gx_nfa_is_mask_q <= {{(SPW - 1) {1'b0}}, 1'b1};
          gx_nfa_is_last_q <= 1'b1;
        end else if (gx_nfa_pc_hit) begin
          gx_nfa_is_stk_q <= 1'b0;
          gx_nfa_is_pc_q <= 1'b1;
          gx_nfa_is_wvalid_q <= 1'b0;
        end else begin
          gx_nfa_is_stk_q <= 1'b1;
          gx_nfa_is_wvalid_q <= 1'b0;
          gx_nfa_rd_req <= 1'b1;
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
        if (gx_nfa_ev_kind == GX_TE_DOC_END) gx_nfa_fr_doc_q <= gx_nfa_fr_doc_q + 1'b1;
      end

      // Issue parent states
      if (gx_nfa_is_npick != 2'd0) begin
        gx_nfa_is_mask_q <= gx_nfa_is_rem;
        gx_nfa_st_count_q[gx_nfa_is_parity_q] <= gx_nfa_st_count_q[gx_nfa_is_parity_q] +
            {{(CNT_W - 2) {1'b0}}, gx_nfa_is_npick};
      end
      if (gx_nfa_obs_start) begin
        gx_nfa_is_started_q <= 1'b1;
        gx_nfa_obs_first_q  <= 1'b1;
      end
      if (gx_nfa_is_load) begin
        gx_nfa_is_wvalid_q <= 1'b1;
        gx_nfa_is_mask_q   <= gx_stk_pw_mask;
        gx_nfa_is_states_q <= gx_stk_pw_states;
        gx_nfa_is_last_q   <= gx_stk_pw_last;
      end else if (gx_nfa_pc_load) begin
        gx_nfa_is_wvalid_q <= 1'b1;
        gx_nfa_is_mask_q   <= gx_nfa_pc_mask;
        gx_nfa_is_states_q <= gx_nfa_pc_states;
        gx_nfa_is_last_q   <= gx_nfa_pc_last;
      end else if (gx_nfa_is_need) begin
        gx_nfa_is_wvalid_q <= 1'b0;
      end
      if (gx_nfa_is_finish) begin
        gx_nfa_is_active_q <= 1'b0;
        gx_nfa_is_wvalid_q <= 1'b0;
        gx_nfa_is_done_q[gx_nfa_is_parity_q] <= 1'b1;
      end

      // Release a finished step's context
      for (l = 0; l < 2; l = l + 1) begin
        if (gx_nfa_is_done_clr[l]) begin
          gx_nfa_is_done_q[l]  <= 1'b0;
          gx_nfa_pb_busy_q[l]  <= 1'b0;
          gx_nfa_pb_count_q[l] <= 6'd0;
        end
      end

      // Count probes per step
      for (i = 0; i < 2; i = i + 1) begin
        if (gx_nfa_launch && gx_nfa_fr_p == i[0]) gx_nfa_st_probes_q[i] <= {CNT_W{1'b0}};
        else gx_nfa_st_probes_q[i] <= gx_nfa_st_probes_q[i] + gx_nfa_probe_n[i];
      end
    end
  end

  always @(posedge clk) begin
    if (gx_nfa_launch) begin
      gx_nfa_pb_sym_q[gx_nfa_fr_p] <= gx_nfa_ev_sym;
    end
    if (gx_nfa_pred_write)
      gx_nfa_pb_ids_q[gx_nfa_fr_p][gx_nfa_pb_count_q[gx_nfa_fr_p][4:0]*GX_PRED_W+:GX_PRED_W] <=
          gx_nfa_ev_pred;
  end

  // Table bus, registered towards the RAMs so that no port path reaches them
  reg [2:0] gx_nfa_tb_state_q;
  wire [GX_TBUCKET_W-1:0] gx_nfa_lt_pick;
  generate
    if (GX_LANES == 2) begin : g_lt2
      assign gx_nfa_lt_pick = gx_nfa_lt_bank ? gx_nfa_lt_rdata[1] : gx_nfa_lt_rdata[0];
    end else begin : g_lt1
      assign gx_nfa_lt_pick = gx_nfa_lt_rdata[0];
    end
  endgenerate
  wire gx_nfa_tb_mine = gx_csr_tbl_sel == GX_TBL_NFA_HDR0 || gx_csr_tbl_sel == GX_TBL_NFA_HDR1 ||
      gx_csr_tbl_sel == GX_TBL_NFA_TRANS0 || gx_csr_tbl_sel == GX_TBL_NFA_TRANS1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_tb_state_q <= TB_IDLE;
      gx_nfa_lt_req <= 1'b0;
      gx_nfa_lt_we <= 1'b0;
      gx_nfa_lt_trans <= 1'b0;
      gx_nfa_lt_bank <= 1'b0;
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
            gx_nfa_lt_trans <= gx_csr_tbl_sel[3];
            gx_nfa_lt_bank <= gx_csr_tbl_sel[0];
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
  reg gx_nfa_lanes_idle;
  always @* begin
    gx_nfa_lanes_idle = 1'b1;
    for (l = 0; l < 2 * GX_LANES; l = l + 1)
    if (!gx_nfa_pend_zero[l] || gx_nfa_hd_valid[l]) gx_nfa_lanes_idle = 1'b0;
  end
  wire gx_nfa_idle_now = gx_nfa_tq_count_q == 2'd0 && !gx_nfa_is_active_q &&
      gx_nfa_bq_count_q == 4'd0 && !gx_nfa_cmd_valid_q && gx_nfa_oc_count_q == 3'd0 &&
      gx_nfa_aq_count_q == {(AQ_IW + 1) {1'b0}} && !gx_nfa_ae_valid && !gx_nfa_op_valid && gx_nfa_lanes_idle &&
      gx_nfa_credit_q == 4'd0 && !gx_nfa_credit_ret && !gx_nfa_pexc_v_q &&
      gx_nfa_tb_state_q == TB_IDLE;

  // Register the flag, and drop it at once for an arriving tag event so that
  // the unit never looks idle in the cycle after it took one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_nfa_idle <= 1'b1;
    else gx_nfa_idle <= gx_nfa_idle_now && !gx_prd_te_valid;
  end

endmodule
