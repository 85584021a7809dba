// NFA issue stage
module gx_nfa_issue (
    clk,
    rst_n,
    gx_nfa_launch,
    gx_nfa_fr_s,
    gx_nfa_fr_depth_q,
    gx_nfa_fr_newest_q,
    gx_nfa_fr_seq_q,
    gx_nfa_pre_read,
    gx_nfa_pre_read_q,
    gx_nfa_stream_ok,
    gx_nfa_commits_owed_q,
    gx_nfa_ev_empty,
    gx_nfa_ev_sym,
    gx_nfa_ev_kind,
    gx_nfa_ev_other_go,
    gx_nfa_ev_other_drop,
    gx_nfa_ctx_sym,
    gx_csr_start_state,
    gx_csr_spread_first,
    gx_nfa_rd_req,
    gx_nfa_rd_depth,
    gx_nfa_rd_live,
    gx_nfa_rd_seq,
    gx_stk_pw_valid,
    gx_nfa_pw_ready,
    gx_stk_pw_mask,
    gx_stk_pw_states,
    gx_stk_pw_last,
    gx_nfa_dv_valid,
    gx_nfa_dv_tag,
    gx_nfa_dv_dup,
    gx_nfa_sc_in,
    gx_nfa_sc_room,
    gx_nfa_sc_intact_in,
    gx_nfa_sc_seg_in,
    gx_nfa_sc_head_ok,
    gx_nfa_sc_head_last,
    gx_nfa_sc_head_tag,
    gx_nfa_sc_head_marks,
    gx_nfa_sc_head_states,
    gx_nfa_sc_head_pend,
    gx_nfa_sc_head_hit,
    gx_nfa_sc_head_mask,
    gx_nfa_kept_of_parent,
    gx_nfa_sc_pop,
    gx_nfa_commit_wait,
    gx_nfa_step_close,
    gx_nfa_take_step,
    gx_nfa_iq_ready,
    gx_nfa_pc_hit,
    gx_nfa_is_done_q,
    gx_nfa_is_active_q,
    gx_nfa_is_step_q,
    gx_nfa_is_mask_q,
    gx_nfa_is_states_q,
    gx_nfa_is_bkts_q,
    gx_nfa_is_spread_q,
    gx_nfa_is_pend_q,
    gx_nfa_is_marks_q,
    gx_nfa_is_tag_q,
    gx_nfa_is_stream_q,
    gx_nfa_is_pseq_q,
    gx_nfa_is_take
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPW = GX_SPW;
  localparam NSTEP = 2;
  localparam STEP_W = 1;
  localparam SEQ_W = 2;
  localparam PC_WORDS = 16;
  localparam PC_IW = 4;
  localparam TAG_W = 3;
  localparam SKIP_W = GX_ACT_W + 2;
  localparam OWE_W = 4;

  input wire clk;
  input wire rst_n;
  input wire gx_nfa_launch;
  input wire [STEP_W-1:0] gx_nfa_fr_s;
  input wire [GX_DEPTH_W-1:0] gx_nfa_fr_depth_q;
  input wire gx_nfa_fr_newest_q;
  input wire [SEQ_W-1:0] gx_nfa_fr_seq_q;
  input wire gx_nfa_pre_read;
  input wire gx_nfa_pre_read_q;
  input wire gx_nfa_stream_ok;
  input wire [OWE_W-1:0] gx_nfa_commits_owed_q;
  input wire gx_nfa_ev_empty;
  input wire [GX_SYM_W-1:0] gx_nfa_ev_sym;
  input wire [2:0] gx_nfa_ev_kind;
  input wire gx_nfa_ev_other_go;
  input wire gx_nfa_ev_other_drop;
  input wire [NSTEP*GX_SYM_W-1:0] gx_nfa_ctx_sym;
  input wire [GX_STATE_W-1:0] gx_csr_start_state;
  input wire [GX_STATE_W:0] gx_csr_spread_first;
  output reg gx_nfa_rd_req;
  output reg [GX_DEPTH_W-1:0] gx_nfa_rd_depth;
  output reg gx_nfa_rd_live;
  output reg [SEQ_W-1:0] gx_nfa_rd_seq;
  input wire gx_stk_pw_valid;
  output wire gx_nfa_pw_ready;
  input wire [SPW-1:0] gx_stk_pw_mask;
  input wire [SPW*GX_STATE_W-1:0] gx_stk_pw_states;
  input wire gx_stk_pw_last;
  input wire gx_nfa_dv_valid;
  input wire [TAG_W-1:0] gx_nfa_dv_tag;
  input wire [SPW-1:0] gx_nfa_dv_dup;
  input wire gx_nfa_sc_in;
  input wire gx_nfa_sc_room;
  input wire gx_nfa_sc_intact_in;
  input wire [SEQ_W-1:0] gx_nfa_sc_seg_in;
  input wire gx_nfa_sc_head_ok;
  input wire gx_nfa_sc_head_last;
  input wire [TAG_W-1:0] gx_nfa_sc_head_tag;
  input wire [SPW-1:0] gx_nfa_sc_head_marks;
  input wire [SPW*GX_STATE_W-1:0] gx_nfa_sc_head_states;
  input wire gx_nfa_sc_head_pend;
  input wire gx_nfa_sc_head_hit;
  input wire [SPW-1:0] gx_nfa_sc_head_mask;
  input wire [SKIP_W-1:0] gx_nfa_kept_of_parent;
  output wire gx_nfa_sc_pop;
  input wire gx_nfa_commit_wait;
  input wire gx_nfa_step_close;
  input wire [STEP_W-1:0] gx_nfa_take_step;
  input wire [GX_LANES-1:0] gx_nfa_iq_ready;
  output wire gx_nfa_pc_hit;
  output reg [NSTEP-1:0] gx_nfa_is_done_q;
  output reg gx_nfa_is_active_q;
  output reg [STEP_W-1:0] gx_nfa_is_step_q;
  output reg [SPW-1:0] gx_nfa_is_mask_q;
  output reg [SPW*GX_STATE_W-1:0] gx_nfa_is_states_q;
  output reg [SPW*GX_TBKT_W-1:0] gx_nfa_is_bkts_q;
  output reg [SPW-1:0] gx_nfa_is_spread_q;
  output reg gx_nfa_is_pend_q;
  output reg [SPW-1:0] gx_nfa_is_marks_q;
  output reg [TAG_W-1:0] gx_nfa_is_tag_q;
  output reg gx_nfa_is_stream_q;
  output reg [SEQ_W-1:0] gx_nfa_is_pseq_q;
  output wire gx_nfa_is_take;

  integer i;
  integer l;

  // Issue state
  reg gx_nfa_is_stk_q;
  reg gx_nfa_is_pc_q;
  reg gx_nfa_is_wvalid_q;
  reg gx_nfa_is_last_q;
  reg gx_nfa_is_broken_q;
  reg [GX_DEPTH_W-1:0] gx_nfa_is_pdepth_q;
  reg [SKIP_W-1:0] gx_nfa_is_skip_q;
  reg gx_nfa_is_own_q;

  assign gx_nfa_is_take = gx_nfa_is_active_q && gx_nfa_is_wvalid_q && (&gx_nfa_iq_ready);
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
  // A capture that cannot take a word of the segment that comes in, so that segment is broken
  wire gx_nfa_sc_lost = gx_nfa_sc_in && !(gx_nfa_sc_room && gx_nfa_sc_intact_in);

  // The parent's commit has been answered once no commit but the child's own is owed
  wire gx_nfa_fall_back = gx_nfa_is_need && gx_nfa_is_stream_q && gx_nfa_is_broken_q &&
      !gx_nfa_sc_head_ok && gx_nfa_commits_owed_q == {{(OWE_W - 1) {1'b0}}, gx_nfa_is_own_q} &&
      !gx_nfa_commit_wait && !gx_nfa_rd_req;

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
  assign gx_nfa_pc_hit = gx_nfa_pc_valid_q && gx_nfa_pc_depth_q == gx_nfa_fr_depth_q;

  // A pop of the cached depth or a document end makes the cache stale
  wire gx_nfa_pc_stale = gx_nfa_ev_other_go && !gx_nfa_ev_other_drop &&
      (gx_nfa_ev_kind != GX_TE_END || gx_nfa_fr_depth_q <= gx_nfa_pc_depth_q);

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
    gx_nfa_nx_sym = gx_nfa_launch ? gx_nfa_ev_sym :
        gx_nfa_ctx_sym[gx_nfa_is_step_q*GX_SYM_W+:GX_SYM_W];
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

  // Issue registers and stack reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
      gx_nfa_rd_req <= 1'b0;
      gx_nfa_rd_depth <= {GX_DEPTH_W{1'b0}};
      gx_nfa_rd_live <= 1'b0;
      gx_nfa_rd_seq <= {SEQ_W{1'b0}};
    end else begin
      gx_nfa_rd_req <= 1'b0;

      // Read a first child's parent ahead of its launch
      if (gx_nfa_pre_read) begin
        gx_nfa_rd_req <= 1'b1;
        gx_nfa_rd_depth <= gx_nfa_fr_depth_q;
        gx_nfa_rd_live <= gx_nfa_fr_newest_q;
        gx_nfa_rd_seq <= gx_nfa_fr_seq_q;
      end

      // Launch a step
      if (gx_nfa_launch) begin
        gx_nfa_is_active_q <= 1'b1;
        gx_nfa_is_step_q <= gx_nfa_fr_s;
        gx_nfa_is_pc_q <= 1'b0;
        gx_nfa_is_stream_q <= 1'b0;
        // A child that launches in the cycle its parent's capture loses a word was let in by
        // the intact flag of the cycle before, so it notes the loss here and falls back
        gx_nfa_is_broken_q <= gx_nfa_sc_lost && gx_nfa_sc_seg_in == gx_nfa_fr_seq_q;
        gx_nfa_is_pend_q <= 1'b0;
        gx_nfa_is_skip_q <= {SKIP_W{1'b0}};
        gx_nfa_is_pseq_q <= gx_nfa_fr_seq_q;
        gx_nfa_is_pdepth_q <= gx_nfa_fr_depth_q;
        gx_nfa_is_own_q <= !gx_nfa_ev_empty;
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
      end

      // Apply a verdict to the word in the issue stage
      if (gx_nfa_is_pend_q && gx_nfa_dv_valid && gx_nfa_dv_tag == gx_nfa_is_tag_q &&
          !gx_nfa_launch && !gx_nfa_is_take) begin
        gx_nfa_is_pend_q <= 1'b0;
        gx_nfa_is_mask_q <= gx_nfa_is_mask_q & ~gx_nfa_dv_dup;
      end

      // Note a capture that lost words of the streamed segment
      if (gx_nfa_is_stream_q && gx_nfa_sc_lost && gx_nfa_sc_seg_in == gx_nfa_is_pseq_q)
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
        gx_nfa_is_done_q[gx_nfa_take_step] <= 1'b0;
      end
    end
  end

endmodule
