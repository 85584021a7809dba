// NFA probe lane
module gx_nfa_lane (
    clk,
    rst_n,
    gx_nfa_iq_want,
    gx_nfa_iq_states,
    gx_nfa_iq_bkts,
    gx_nfa_iq_step,
    gx_nfa_iq_pend,
    gx_nfa_iq_marks,
    gx_nfa_iq_home,
    gx_nfa_iq_spread,
    gx_nfa_iq_tag,
    gx_nfa_dv_valid,
    gx_nfa_dv_tag,
    gx_nfa_dv_dup,
    gx_nfa_iq_push,
    gx_nfa_iq_ready,
    gx_nfa_ctx_sym,
    gx_nfa_ctx_preds,
    gx_nfa_ctx_pvalid,
    gx_nfa_accept_count,
    gx_nfa_take_step,
    gx_nfa_take,
    gx_nfa_offer_valid,
    gx_nfa_offer_tgt,
    gx_nfa_offer_acc,
    gx_nfa_drained,
    gx_nfa_fault,
    gx_nfa_fault_clear,
    gx_nfa_busy,
    gx_nfa_lt_req,
    gx_nfa_lt_we,
    gx_nfa_lt_trans,
    gx_nfa_lt_bank,
    gx_nfa_lt_row,
    gx_nfa_lt_wdata,
    gx_nfa_lt_rdata,
    gx_nfa_sv_valid,
    gx_nfa_sv_allow,
    gx_nfa_sv_out_valid,
    gx_nfa_sv_out_allow
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPW = GX_SPW;
  localparam BANKS = GX_NBANKS / GX_LANES;
  localparam LANE_W = GX_NBANK_W - ((BANKS == 2) ? 1 : 0);
  localparam NSTEP = 2;
  localparam STEP_W = 1;
  localparam SLOTS = 12;
  localparam GROUP_W = SLOTS * GX_TGT_W;
  localparam IQ_IW = 3;
  localparam PQ_DEPTH = 8;
  localparam OF_DEPTH = 8;
  localparam OF_IW = 3;
  localparam CHAINS = 4;
  localparam NPRED = 32;
  localparam HOP_W = 6;
  localparam PEND_W = 6;
  localparam HA_W = GX_STATE_W - GX_NBANK_W;
  localparam PQ_W = STEP_W + GX_STATE_W + 2 * GX_TBKT_W + 6;
  localparam TAG_W = 3;
  localparam SLOT_IW = (SPW >= 8) ? 3 : (SPW >= 4) ? 2 : 1;
  localparam [GX_STATE_W-1:0] LANE_MASK = GX_LANES - 1;

  input wire clk;
  input wire rst_n;
  input wire [SPW-1:0] gx_nfa_iq_want;
  input wire [SPW*GX_STATE_W-1:0] gx_nfa_iq_states;
  input wire [SPW*GX_TBKT_W-1:0] gx_nfa_iq_bkts;
  input wire [STEP_W-1:0] gx_nfa_iq_step;
  input wire gx_nfa_iq_pend;
  input wire [SPW-1:0] gx_nfa_iq_marks;
  input wire [SPW-1:0] gx_nfa_iq_home;
  input wire [SPW-1:0] gx_nfa_iq_spread;
  input wire [TAG_W-1:0] gx_nfa_iq_tag;
  input wire gx_nfa_dv_valid;
  input wire [TAG_W-1:0] gx_nfa_dv_tag;
  input wire [SPW-1:0] gx_nfa_dv_dup;
  input wire gx_nfa_iq_push;
  output wire gx_nfa_iq_ready;
  input wire [NSTEP*GX_SYM_W-1:0] gx_nfa_ctx_sym;
  input wire [NSTEP*NPRED*GX_PRED_W-1:0] gx_nfa_ctx_preds;
  input wire [NSTEP*NPRED-1:0] gx_nfa_ctx_pvalid;
  input wire [GX_STATE_W:0] gx_nfa_accept_count;
  input wire [STEP_W-1:0] gx_nfa_take_step;
  input wire [1:0] gx_nfa_take;
  output wire [1:0] gx_nfa_offer_valid;
  output wire [2*GX_TGT_W-1:0] gx_nfa_offer_tgt;
  output wire [1:0] gx_nfa_offer_acc;
  output wire gx_nfa_drained;
  output wire gx_nfa_fault;
  input wire gx_nfa_fault_clear;
  output reg gx_nfa_busy;
  input wire gx_nfa_lt_req;
  input wire gx_nfa_lt_we;
  input wire gx_nfa_lt_trans;
  input wire gx_nfa_lt_bank;
  // Only the low bits address a bank
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GX_TBL_ADDR_W-1:0] gx_nfa_lt_row;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [GX_TBUCKET_W-1:0] gx_nfa_lt_wdata;
  output wire [GX_TBUCKET_W-1:0] gx_nfa_lt_rdata;
  input wire [GX_LANES-1:0] gx_nfa_sv_valid;
  input wire [2*GX_LANES-1:0] gx_nfa_sv_allow;
  output reg gx_nfa_sv_out_valid;
  output reg [1:0] gx_nfa_sv_out_allow;

  integer i;
  integer k;
  genvar gb;

  // Issue queue and the head of the lane input
  wire [IQ_IW:0] gx_nfa_iq_count_q;
  wire [IQ_IW:0] gx_nfa_iq_all;
  wire gx_nfa_in_fire;
  wire [GX_STATE_W-1:0] gx_nfa_in_state;
  wire [GX_TBKT_W-1:0] gx_nfa_in_bkt;
  wire [STEP_W-1:0] gx_nfa_in_step;
  wire gx_nfa_in_pend;
  wire gx_nfa_in_dead;
  wire [TAG_W-1:0] gx_nfa_in_tag;
  wire [SLOT_IW-1:0] gx_nfa_in_pos;
  wire gx_nfa_in_home;
  wire gx_nfa_in_spread;
  wire gx_nfa_in_other;
  wire gx_nfa_tk_take;
  wire [GX_LANES-1:0] gx_nfa_sv_ready;
  wire [2*GX_LANES-1:0] gx_nfa_sv_head;
  wire [GX_LANES-1:0] gx_nfa_sv_take;

  // Verdict of the stack's dedup for a marked state that is still on its way
  `include "gx_nfa_cancel.vh"
  wire gx_nfa_dv_here = gx_nfa_dv_valid;

  // Probe queue, which holds the wildcard probes that follow a header and the tokens of
  // spread states that other lanes own
  reg [3:0] gx_nfa_pq_count_q;
  reg gx_nfa_r1_v, gx_nfa_r2_v;
  reg gx_nfa_r1_hdr, gx_nfa_r2_hdr;
  wire [4:0] gx_nfa_pq_used = {1'b0, gx_nfa_pq_count_q} + (gx_nfa_r1_v && gx_nfa_r1_hdr) +
      (gx_nfa_r2_v && gx_nfa_r2_hdr);
  wire gx_nfa_in_room = gx_nfa_pq_used < PQ_DEPTH;

  // Chain continuations
  reg [CHAINS-1:0] gx_nfa_cs_v_q;
  reg [STEP_W-1:0] gx_nfa_cs_step_q[0:CHAINS-1];
  reg [CHAINS-1:0] gx_nfa_cs_wild_q;
  reg [CHAINS-1:0] gx_nfa_cs_other_q;
  reg [GX_STATE_W-1:0] gx_nfa_cs_state_q[0:CHAINS-1];
  reg [GX_TBKT_W-1:0] gx_nfa_cs_bkt_q[0:CHAINS-1];
  reg [HOP_W-1:0] gx_nfa_cs_hop_q[0:CHAINS-1];

  // Output FIFO counts and held offers of each step
  wire [NSTEP*(OF_IW+1)-1:0] gx_nfa_of_counts;
  wire [NSTEP*2-1:0] gx_nfa_offers_held;
  wire [OF_IW:0] gx_nfa_of_count_q[0:NSTEP-1];
  wire [1:0] gx_nfa_offer_v[0:NSTEP-1];
  genvar gs;
  generate
    for (gs = 0; gs < NSTEP; gs = gs + 1) begin : g_count
      assign gx_nfa_of_count_q[gs] = gx_nfa_of_counts[gs*(OF_IW+1)+:OF_IW+1];
      assign gx_nfa_offer_v[gs] = gx_nfa_offers_held[gs*2+:2];
    end
  endgenerate

  // Count groups headed for each step's FIFO
  // Sum in a plain variable, because an array that a combinational block reads back reads
  // as a loop to the proof's SMT writer
  reg [3:0] gx_nfa_infl;
  reg [2:0] gx_nfa_cs_busy;
  reg [NSTEP-1:0] gx_nfa_credit;
  reg [STEP_W-1:0] gx_nfa_r1_step, gx_nfa_r2_step;
  always @* begin
    gx_nfa_cs_busy = 3'd0;
    gx_nfa_infl = 4'd0;
    for (k = 0; k < NSTEP; k = k + 1) begin
      gx_nfa_infl = gx_nfa_of_count_q[k];
      if (gx_nfa_r1_v && gx_nfa_r1_step == k[STEP_W-1:0]) gx_nfa_infl = gx_nfa_infl + 1'b1;
      if (gx_nfa_r2_v && gx_nfa_r2_step == k[STEP_W-1:0]) gx_nfa_infl = gx_nfa_infl + 1'b1;
      for (i = 0; i < CHAINS; i = i + 1)
      if (gx_nfa_cs_v_q[i] && gx_nfa_cs_step_q[i] == k[STEP_W-1:0])
        gx_nfa_infl = gx_nfa_infl + 1'b1;
      gx_nfa_credit[k] = gx_nfa_infl < OF_DEPTH;
    end
    for (i = 0; i < CHAINS; i = i + 1) if (gx_nfa_cs_v_q[i]) gx_nfa_cs_busy = gx_nfa_cs_busy + 1'b1;
    if (gx_nfa_r1_v) gx_nfa_cs_busy = gx_nfa_cs_busy + 1'b1;
    if (gx_nfa_r2_v) gx_nfa_cs_busy = gx_nfa_cs_busy + 1'b1;
  end
  wire gx_nfa_chain_room = gx_nfa_cs_busy < CHAINS;

  // Pick a continuation first
  reg gx_nfa_cs_pick_v;
  reg [1:0] gx_nfa_cs_pick;
  always @* begin
    gx_nfa_cs_pick_v = 1'b0;
    gx_nfa_cs_pick   = 2'd0;
    for (i = CHAINS - 1; i >= 0; i = i - 1) begin
      if (gx_nfa_cs_v_q[i] && gx_nfa_credit[gx_nfa_cs_step_q[i]]) begin
        gx_nfa_cs_pick_v = 1'b1;
        gx_nfa_cs_pick   = i[1:0];
      end
    end
  end

  // Take the next state into the header and bucket reads when no continuation needs the
  // transition bank
  // A queued probe goes ahead of the next state, because it belongs to an older state and
  // possibly an older step, which a streaming child's states must not hold back. The probe
  // of a token yields to a state of its own step instead, because the token left the issue
  // queue without a read and the two would otherwise cost the step two cycles.
  wire gx_nfa_pq_ready;
  wire gx_nfa_pq_yield;
  wire gx_nfa_in_go = !gx_nfa_cs_pick_v && (!gx_nfa_pq_ready || gx_nfa_pq_yield) &&
      gx_nfa_in_room && gx_nfa_chain_room && gx_nfa_credit[gx_nfa_in_step];

  gx_nfa_iq u_iq (
      .clk              (clk),
      .rst_n            (rst_n),
      .gx_nfa_iq_want   (gx_nfa_iq_want),
      .gx_nfa_iq_states (gx_nfa_iq_states),
      .gx_nfa_iq_bkts   (gx_nfa_iq_bkts),
      .gx_nfa_iq_step   (gx_nfa_iq_step),
      .gx_nfa_iq_pend   (gx_nfa_iq_pend),
      .gx_nfa_iq_marks  (gx_nfa_iq_marks),
      .gx_nfa_iq_home   (gx_nfa_iq_home),
      .gx_nfa_iq_spread (gx_nfa_iq_spread),
      .gx_nfa_iq_tag    (gx_nfa_iq_tag),
      .gx_nfa_dv_valid  (gx_nfa_dv_valid),
      .gx_nfa_dv_tag    (gx_nfa_dv_tag),
      .gx_nfa_dv_dup    (gx_nfa_dv_dup),
      .gx_nfa_iq_push   (gx_nfa_iq_push),
      .gx_nfa_iq_ready  (gx_nfa_iq_ready),
      .gx_nfa_iq_count_q(gx_nfa_iq_count_q),
      .gx_nfa_iq_all    (gx_nfa_iq_all),
      .gx_nfa_in_go     (gx_nfa_in_go),
      .gx_nfa_in_fire   (gx_nfa_in_fire),
      .gx_nfa_in_state  (gx_nfa_in_state),
      .gx_nfa_in_bkt    (gx_nfa_in_bkt),
      .gx_nfa_in_step   (gx_nfa_in_step),
      .gx_nfa_in_pend   (gx_nfa_in_pend),
      .gx_nfa_in_dead   (gx_nfa_in_dead),
      .gx_nfa_in_tag    (gx_nfa_in_tag),
      .gx_nfa_in_pos    (gx_nfa_in_pos),
      .gx_nfa_in_home   (gx_nfa_in_home),
      .gx_nfa_in_spread (gx_nfa_in_spread),
      .gx_nfa_in_other  (gx_nfa_in_other),
      .gx_nfa_tk_take   (gx_nfa_tk_take),
      .gx_nfa_sv_valid  (gx_nfa_sv_valid),
      .gx_nfa_sv_allow  (gx_nfa_sv_allow),
      .gx_nfa_sv_ready  (gx_nfa_sv_ready),
      .gx_nfa_sv_head   (gx_nfa_sv_head),
      .gx_nfa_sv_take   (gx_nfa_sv_take)
  );

  // Probe queue entries
  reg [PQ_W-1:0] gx_nfa_pq_q[0:PQ_DEPTH-1];
  reg [2:0] gx_nfa_pq_rd_q, gx_nfa_pq_wr_q;
  wire gx_nfa_pq_nonempty = gx_nfa_pq_count_q != 4'd0;
  wire [PQ_W-1:0] gx_nfa_pq_head = gx_nfa_pq_q[gx_nfa_pq_rd_q];
  wire [STEP_W-1:0] gx_nfa_pq_step = gx_nfa_pq_head[0+:STEP_W];
  wire [GX_STATE_W-1:0] gx_nfa_pq_state = gx_nfa_pq_head[STEP_W+:GX_STATE_W];
  wire [GX_TBKT_W-1:0] gx_nfa_pq_bkt_n = gx_nfa_pq_head[STEP_W+GX_STATE_W+:GX_TBKT_W];
  wire [GX_TBKT_W-1:0] gx_nfa_pq_bkt_w = gx_nfa_pq_head[STEP_W+GX_STATE_W+GX_TBKT_W+:GX_TBKT_W];
  wire [2:0] gx_nfa_pq_flags = gx_nfa_pq_head[STEP_W+GX_STATE_W+2*GX_TBKT_W+:3];
  wire gx_nfa_pq_home = gx_nfa_pq_head[STEP_W+GX_STATE_W+2*GX_TBKT_W+3];
  wire gx_nfa_pq_token = gx_nfa_pq_head[STEP_W+GX_STATE_W+2*GX_TBKT_W+4];
  wire gx_nfa_pq_dead = gx_nfa_pq_head[STEP_W+GX_STATE_W+2*GX_TBKT_W+5];
  wire [PQ_W-1:0] gx_nfa_pq_next = gx_nfa_pq_q[gx_nfa_pq_rd_q+1'b1];
  wire [GX_STATE_W-1:0] gx_nfa_pq_next_state = gx_nfa_pq_next[STEP_W+:GX_STATE_W];
  wire gx_nfa_pq_next_token = gx_nfa_pq_next[STEP_W+GX_STATE_W+2*GX_TBKT_W+4];
  wire gx_nfa_pq_next_dead = gx_nfa_pq_next[STEP_W+GX_STATE_W+2*GX_TBKT_W+5];

  // A queued entry holds up to three probes: the wildcard key in the lane's own bank, and
  // for a spread state of a lane with two banks the named and wildcard keys in the other. A
  // resolved token uses the first two for its wildcard and named keys in the lane's own bank.
  reg [2:0] gx_nfa_pq_issued_q;
  wire [2:0] gx_nfa_pq_left = gx_nfa_pq_flags & ~gx_nfa_pq_issued_q;
  wire [2:0] gx_nfa_pq_pick = gx_nfa_pq_left[0] ? 3'b001 : gx_nfa_pq_left[1] ? 3'b010 : 3'b100;
  wire gx_nfa_pq_final = (gx_nfa_pq_left & ~gx_nfa_pq_pick) == 3'b000;
  assign gx_nfa_pq_ready = gx_nfa_pq_nonempty && !gx_nfa_pq_token && gx_nfa_pq_flags != 3'b000 &&
      gx_nfa_credit[gx_nfa_pq_step] && gx_nfa_chain_room;
  assign gx_nfa_pq_yield = !gx_nfa_pq_home && gx_nfa_pq_step == gx_nfa_in_step;
  wire gx_nfa_head_go = !gx_nfa_cs_pick_v && gx_nfa_pq_ready && !gx_nfa_in_fire;
  wire gx_nfa_pq_pop = gx_nfa_head_go && gx_nfa_pq_final;

  // A token whose verdict allowed no probe leaves without a read
  wire gx_nfa_pq_void = gx_nfa_pq_nonempty && !gx_nfa_pq_token && gx_nfa_pq_flags == 3'b000;

  // Resolve the oldest token, at the head or behind a head that is no token, when its owner's
  // verdict is here. It turns into the probes that the verdict allows, and none when the state
  // was cancelled.
  wire gx_nfa_rs_head = gx_nfa_pq_nonempty && gx_nfa_pq_token;
  wire gx_nfa_rs_next = gx_nfa_pq_nonempty && !gx_nfa_pq_token && gx_nfa_pq_count_q > 4'd1 &&
      gx_nfa_pq_next_token;
  wire [2:0] gx_nfa_rs_at = gx_nfa_rs_head ? gx_nfa_pq_rd_q : gx_nfa_pq_rd_q + 1'b1;
  wire [GX_STATE_W-1:0] gx_nfa_rs_state = gx_nfa_rs_head ? gx_nfa_pq_state : gx_nfa_pq_next_state;
  wire gx_nfa_rs_dead = gx_nfa_rs_head ? gx_nfa_pq_dead : gx_nfa_pq_next_dead;
  reg [GX_LANES-1:0] gx_nfa_rs_owner;
  reg gx_nfa_rs_ready;
  reg [1:0] gx_nfa_rs_allow;
  always @* begin
    gx_nfa_rs_ready = 1'b0;
    gx_nfa_rs_allow = 2'b00;
    for (k = 0; k < GX_LANES; k = k + 1) begin
      gx_nfa_rs_owner[k] = (gx_nfa_rs_state & LANE_MASK) == k[GX_STATE_W-1:0];
      if (gx_nfa_rs_owner[k]) begin
        gx_nfa_rs_ready = gx_nfa_sv_ready[k];
        gx_nfa_rs_allow = gx_nfa_sv_head[k*2+:2];
      end
    end
  end
  wire gx_nfa_tk_resolve = (gx_nfa_rs_head || gx_nfa_rs_next) && gx_nfa_rs_ready;
  wire [2:0] gx_nfa_rs_flags = gx_nfa_rs_dead ? 3'b000 :
      {1'b0, gx_nfa_rs_allow[0], gx_nfa_rs_allow[1]};
  assign gx_nfa_sv_take = gx_nfa_tk_resolve ? gx_nfa_rs_owner : {GX_LANES{1'b0}};
  wire gx_nfa_pq_wild = !gx_nfa_pq_pick[1];
  wire gx_nfa_pq_other = !gx_nfa_pq_pick[0];
  wire [GX_TBKT_W-1:0] gx_nfa_pq_bkt = gx_nfa_pq_wild ? gx_nfa_pq_bkt_w : gx_nfa_pq_bkt_n;

  // Issue slot: a continuation, a state with its header, or a queued wildcard probe
  wire gx_nfa_p_v = gx_nfa_cs_pick_v || gx_nfa_in_fire || gx_nfa_head_go;
  wire [STEP_W-1:0] gx_nfa_p_step = gx_nfa_cs_pick_v ? gx_nfa_cs_step_q[gx_nfa_cs_pick] :
      gx_nfa_in_fire ? gx_nfa_in_step : gx_nfa_pq_step;
  wire gx_nfa_p_wild = gx_nfa_cs_pick_v ? gx_nfa_cs_wild_q[gx_nfa_cs_pick] :
      (!gx_nfa_in_fire && gx_nfa_pq_wild);
  wire [GX_STATE_W-1:0] gx_nfa_p_state = gx_nfa_cs_pick_v ? gx_nfa_cs_state_q[gx_nfa_cs_pick] :
      gx_nfa_in_fire ? gx_nfa_in_state : gx_nfa_pq_state;
  wire [GX_TBKT_W-1:0] gx_nfa_p_bkt = gx_nfa_cs_pick_v ? gx_nfa_cs_bkt_q[gx_nfa_cs_pick] :
      gx_nfa_in_fire ? gx_nfa_in_bkt : gx_nfa_pq_bkt;
  wire [HOP_W-1:0] gx_nfa_p_hop = gx_nfa_cs_pick_v ? gx_nfa_cs_hop_q[gx_nfa_cs_pick] : {HOP_W{1'b0}};
  wire gx_nfa_p_hdr = gx_nfa_in_fire && gx_nfa_in_home;
  wire gx_nfa_p_other = gx_nfa_cs_pick_v ? gx_nfa_cs_other_q[gx_nfa_cs_pick] :
      (!gx_nfa_in_fire && gx_nfa_pq_other);

  // Banks of this lane
  wire [GX_HDR_W-1:0] gx_nfa_hdr_rdata[0:BANKS-1];
  wire [GX_TBUCKET_W-1:0] gx_nfa_bkt_rdata[0:BANKS-1];
  wire [GX_HDR_W-1:0] gx_nfa_hdr;
  wire [GX_TBUCKET_W-1:0] gx_nfa_bucket;
  wire gx_nfa_p_bank = (BANKS == 2) ? (gx_nfa_p_state[LANE_W] ^ gx_nfa_p_other) : 1'b0;
  wire gx_nfa_in_bank = (BANKS == 2) ? gx_nfa_in_state[LANE_W] : 1'b0;

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      wire gx_nfa_lt_here = gx_nfa_lt_req && (BANKS == 1 || gx_nfa_lt_bank == gb[0]);
      gx_ram_1rw #(
          .DEPTH(GX_STATES / GX_NBANKS),
          .WIDTH(GX_HDR_W),
          .AW   (HA_W)
      ) u_hdr (
          .clk(clk),
          .req((gx_nfa_lt_here && !gx_nfa_lt_trans) || (gx_nfa_p_hdr && gx_nfa_in_bank == gb[0])),
          .we(gx_nfa_lt_req && gx_nfa_lt_we),
          .addr(gx_nfa_p_hdr ? gx_nfa_in_state[GX_STATE_W-1:GX_NBANK_W] : gx_nfa_lt_row[HA_W-1:0]),
          .wdata(gx_nfa_lt_wdata[GX_HDR_W-1:0]),
          .rdata(gx_nfa_hdr_rdata[gb])
      );
      gx_ram_1rw #(
          .DEPTH(GX_TBKT),
          .WIDTH(GX_TBUCKET_W),
          .AW   (GX_TBKT_W)
      ) u_trans (
          .clk(clk),
          .req((gx_nfa_lt_here && gx_nfa_lt_trans) || (gx_nfa_p_v && gx_nfa_p_bank == gb[0])),
          .we(gx_nfa_lt_req && gx_nfa_lt_we),
          .addr(gx_nfa_p_v ? gx_nfa_p_bkt : gx_nfa_lt_row[GX_TBKT_W-1:0]),
          .wdata(gx_nfa_lt_wdata),
          .rdata(gx_nfa_bkt_rdata[gb])
      );
    end
  endgenerate

  // Table read data select
  reg gx_nfa_lt_trans_s1, gx_nfa_lt_trans_s2;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_lt_trans_s1 <= 1'b0;
      gx_nfa_lt_trans_s2 <= 1'b0;
    end else begin
      if (gx_nfa_lt_req) gx_nfa_lt_trans_s1 <= gx_nfa_lt_trans;
      gx_nfa_lt_trans_s2 <= gx_nfa_lt_trans_s1;
    end
  end

  // Select the bank of a table read
  wire [GX_HDR_W-1:0] gx_nfa_lt_hdr;
  wire [GX_TBUCKET_W-1:0] gx_nfa_lt_bkt;
  generate
    if (BANKS == 2) begin : g_lt2
      reg gx_nfa_lt_bank_s1, gx_nfa_lt_bank_s2;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gx_nfa_lt_bank_s1 <= 1'b0;
          gx_nfa_lt_bank_s2 <= 1'b0;
        end else begin
          if (gx_nfa_lt_req) gx_nfa_lt_bank_s1 <= gx_nfa_lt_bank;
          gx_nfa_lt_bank_s2 <= gx_nfa_lt_bank_s1;
        end
      end
      assign gx_nfa_lt_hdr = gx_nfa_lt_bank_s2 ? gx_nfa_hdr_rdata[1] : gx_nfa_hdr_rdata[0];
      assign gx_nfa_lt_bkt = gx_nfa_lt_bank_s2 ? gx_nfa_bkt_rdata[1] : gx_nfa_bkt_rdata[0];
    end else begin : g_lt1
      assign gx_nfa_lt_hdr = gx_nfa_hdr_rdata[0];
      assign gx_nfa_lt_bkt = gx_nfa_bkt_rdata[0];
    end
  endgenerate
  assign gx_nfa_lt_rdata = gx_nfa_lt_trans_s2 ? gx_nfa_lt_bkt :
      {{(GX_TBUCKET_W - GX_HDR_W) {1'b0}}, gx_nfa_lt_hdr};

  // Hash the wildcard key of a state while its header is read
  `include "gx_nfa_hash.vh"

  // Probe pipeline registers
  reg gx_nfa_r1_wild, gx_nfa_r2_wild;
  reg gx_nfa_r1_other, gx_nfa_r2_other;
  reg gx_nfa_r1_spread, gx_nfa_r2_spread;
  reg gx_nfa_r1_dead, gx_nfa_r2_dead;
  reg gx_nfa_r1_pend;
  reg [TAG_W-1:0] gx_nfa_r1_tag;
  reg [SLOT_IW-1:0] gx_nfa_r1_pos;
  reg [GX_STATE_W-1:0] gx_nfa_r1_state, gx_nfa_r2_state;
  reg [GX_TBKT_W-1:0] gx_nfa_r1_bkt, gx_nfa_r2_bkt;
  reg [GX_TBKT_W-1:0] gx_nfa_r2_bkt_w;
  reg [HOP_W-1:0] gx_nfa_r1_hop, gx_nfa_r2_hop;
  wire [15:0] gx_nfa_r1_s16 = {{(16 - GX_STATE_W) {1'b0}}, gx_nfa_r1_state};

  // A marked state whose verdict comes while it is in the first read stage is cancelled there
  wire gx_nfa_in_cancel = gx_nfa_cancel_of(
      gx_nfa_in_pend, gx_nfa_in_tag, gx_nfa_in_pos, gx_nfa_dv_here, gx_nfa_dv_tag, gx_nfa_dv_dup
  );
  wire gx_nfa_in_clear = gx_nfa_in_pend && gx_nfa_dv_here && gx_nfa_dv_tag == gx_nfa_in_tag;
  wire gx_nfa_r1_cancel = gx_nfa_cancel_of(
      gx_nfa_r1_pend, gx_nfa_r1_tag, gx_nfa_r1_pos, gx_nfa_dv_here, gx_nfa_dv_tag, gx_nfa_dv_dup
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_r1_v <= 1'b0;
      gx_nfa_r2_v <= 1'b0;
      gx_nfa_r1_hdr <= 1'b0;
      gx_nfa_r2_hdr <= 1'b0;
      gx_nfa_r1_dead <= 1'b0;
      gx_nfa_r2_dead <= 1'b0;
      gx_nfa_r1_pend <= 1'b0;
      gx_nfa_r1_tag <= {TAG_W{1'b0}};
      gx_nfa_r1_pos <= {SLOT_IW{1'b0}};
      gx_nfa_r1_step <= {STEP_W{1'b0}};
      gx_nfa_r2_step <= {STEP_W{1'b0}};
      gx_nfa_r1_wild <= 1'b0;
      gx_nfa_r2_wild <= 1'b0;
      gx_nfa_r1_other <= 1'b0;
      gx_nfa_r2_other <= 1'b0;
      gx_nfa_r1_spread <= 1'b0;
      gx_nfa_r2_spread <= 1'b0;
      gx_nfa_r1_state <= {GX_STATE_W{1'b0}};
      gx_nfa_r2_state <= {GX_STATE_W{1'b0}};
      gx_nfa_r1_bkt <= {GX_TBKT_W{1'b0}};
      gx_nfa_r2_bkt <= {GX_TBKT_W{1'b0}};
      gx_nfa_r2_bkt_w <= {GX_TBKT_W{1'b0}};
      gx_nfa_r1_hop <= {HOP_W{1'b0}};
      gx_nfa_r2_hop <= {HOP_W{1'b0}};
    end else begin
      gx_nfa_r1_v <= gx_nfa_p_v;
      gx_nfa_r2_v <= gx_nfa_r1_v;
      gx_nfa_r1_hdr <= gx_nfa_p_hdr;
      gx_nfa_r2_hdr <= gx_nfa_r1_hdr;
      gx_nfa_r1_dead <= gx_nfa_in_fire && (gx_nfa_in_dead || gx_nfa_in_cancel);
      gx_nfa_r2_dead <= gx_nfa_r1_dead || gx_nfa_r1_cancel;
      gx_nfa_r1_pend <= gx_nfa_in_fire && gx_nfa_in_pend && !gx_nfa_in_clear;
      gx_nfa_r1_tag <= gx_nfa_in_tag;
      gx_nfa_r1_pos <= gx_nfa_in_pos;
      gx_nfa_r1_step <= gx_nfa_p_step;
      gx_nfa_r2_step <= gx_nfa_r1_step;
      gx_nfa_r1_wild <= gx_nfa_p_wild;
      gx_nfa_r2_wild <= gx_nfa_r1_wild;
      gx_nfa_r1_other <= gx_nfa_p_other;
      gx_nfa_r2_other <= gx_nfa_r1_other;
      gx_nfa_r1_spread <= gx_nfa_in_spread;
      gx_nfa_r2_spread <= gx_nfa_r1_spread;
      gx_nfa_r1_state <= gx_nfa_p_state;
      gx_nfa_r2_state <= gx_nfa_r1_state;
      gx_nfa_r1_bkt <= gx_nfa_p_bkt;
      gx_nfa_r2_bkt <= gx_nfa_r1_bkt;
      gx_nfa_r2_bkt_w <= gx_nfa_bucket_of(gx_nfa_r1_s16, GX_SYM_WILD);
      gx_nfa_r1_hop <= gx_nfa_p_hop;
      gx_nfa_r2_hop <= gx_nfa_r1_hop;
    end
  end

  // Select the bank of each datapath read
  generate
    if (BANKS == 2) begin : g_sel2
      assign gx_nfa_hdr = gx_nfa_r2_state[LANE_W] ? gx_nfa_hdr_rdata[1] : gx_nfa_hdr_rdata[0];
      assign gx_nfa_bucket = (gx_nfa_r2_state[LANE_W] ^ gx_nfa_r2_other) ? gx_nfa_bkt_rdata[1] :
          gx_nfa_bkt_rdata[0];
    end else begin : g_sel1
      assign gx_nfa_hdr = gx_nfa_hdr_rdata[0];
      assign gx_nfa_bucket = gx_nfa_bkt_rdata[0];
    end
  endgenerate

  // Decode the header of a state read with its bucket
  wire gx_nfa_r2_live = gx_nfa_r2_v && !gx_nfa_r2_dead;
  wire [GX_SYM_W-1:0] gx_nfa_r2_sym = gx_nfa_ctx_sym[gx_nfa_r2_step*GX_SYM_W+:GX_SYM_W];
  wire gx_nfa_r2_pany = |gx_nfa_ctx_pvalid[gx_nfa_r2_step*NPRED+:NPRED];
  wire gx_nfa_r2_named = gx_nfa_hdr[GX_HDR_NAMED] && gx_nfa_r2_sym < GX_SYM_UNKNOWN;
  wire gx_nfa_r2_hdr_live = gx_nfa_r2_live && gx_nfa_r2_hdr;
  wire [4*GX_TGT_W-1:0] gx_nfa_r2_direct = gx_nfa_r2_hdr_live ? {
    gx_nfa_hdr[GX_HDR_DESC+:GX_TGT_W],
    gx_nfa_hdr[GX_HDR_WILD_B+:GX_TGT_W],
    gx_nfa_hdr[GX_HDR_WILD_A+:GX_TGT_W],
    gx_nfa_r2_state,
    1'b1,
    gx_nfa_hdr[GX_HDR_SELF]
  } : {4 * GX_TGT_W{1'b0}};
  wire gx_nfa_r2_two = BANKS == 2 && gx_nfa_r2_spread;

  // Queue the further probes of a state: its wildcard key, and the keys of a spread state in
  // the other bank of a lane that has two
  reg [2:0] gx_nfa_pq_in_flags;
  always @* begin
    gx_nfa_pq_in_flags = 3'b000;
    if (gx_nfa_r2_hdr_live) begin
      gx_nfa_pq_in_flags[0] = gx_nfa_hdr[GX_HDR_PWILD] && gx_nfa_r2_pany;
      gx_nfa_pq_in_flags[1] = gx_nfa_r2_two && gx_nfa_r2_named;
      gx_nfa_pq_in_flags[2] = gx_nfa_r2_two && gx_nfa_hdr[GX_HDR_PWILD] && gx_nfa_r2_pany;
    end
  end
  wire gx_nfa_pq_push = gx_nfa_pq_in_flags != 3'b000;
  wire gx_nfa_r2_probe = gx_nfa_r2_live && (!gx_nfa_r2_hdr || gx_nfa_r2_named);

  // Publish the verdict of an owned spread state to the other lanes, also for a cancelled one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_sv_out_valid <= 1'b0;
      gx_nfa_sv_out_allow <= 2'b00;
    end else begin
      gx_nfa_sv_out_valid <= GX_LANES > 1 && gx_nfa_r2_v && gx_nfa_r2_hdr && gx_nfa_r2_spread;
      gx_nfa_sv_out_allow[0] <= gx_nfa_r2_hdr_live && gx_nfa_r2_named;
      gx_nfa_sv_out_allow[1] <= gx_nfa_r2_hdr_live && gx_nfa_hdr[GX_HDR_PWILD] && gx_nfa_r2_pany;
    end
  end

  // Take a spread state of another lane from the issue queue into the probe queue as a token,
  // with no read, once any dedup verdict on it has come. It holds the buckets of both keys.
  // Entries reach the probe queue in issue-queue order, which is step order, except that a
  // header's probes are written at R2: a token taken while a header is in R1 would stand
  // ahead of that header's probes. A token therefore waits while R1 holds a header of the
  // other step, so that no probe of the older step waits behind the newer step's token for
  // an output credit that only the older step's close returns. A header of the token's own
  // step may follow it, because both wait for the same credits.
  wire gx_nfa_in_settled = !gx_nfa_in_pend || gx_nfa_in_clear;
  wire gx_nfa_tk_behind = gx_nfa_r1_v && gx_nfa_r1_hdr && gx_nfa_r1_step != gx_nfa_in_step;
  assign gx_nfa_tk_take = gx_nfa_in_other && gx_nfa_iq_count_q != {(IQ_IW + 1) {1'b0}} &&
      gx_nfa_in_settled && gx_nfa_in_room && !gx_nfa_tk_behind;
  wire [15:0] gx_nfa_in_s16 = {{(16 - GX_STATE_W) {1'b0}}, gx_nfa_in_state};
  wire [GX_TBKT_W-1:0] gx_nfa_tk_bkt_w = gx_nfa_bucket_of(gx_nfa_in_s16, GX_SYM_WILD);
  wire gx_nfa_tk_dead = gx_nfa_in_dead || gx_nfa_in_cancel;
  wire [2:0] gx_nfa_tk_slot = gx_nfa_pq_wr_q + gx_nfa_pq_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < PQ_DEPTH; k = k + 1) gx_nfa_pq_q[k] <= {PQ_W{1'b0}};
    end else begin
      if (gx_nfa_pq_push)
        gx_nfa_pq_q[gx_nfa_pq_wr_q] <= {
          2'b00,
          gx_nfa_r2_hdr,
          gx_nfa_pq_in_flags,
          gx_nfa_r2_bkt_w,
          gx_nfa_r2_bkt,
          gx_nfa_r2_state,
          gx_nfa_r2_step
        };
      if (gx_nfa_tk_take)
        gx_nfa_pq_q[gx_nfa_tk_slot] <= {
          gx_nfa_tk_dead,
          1'b1,
          1'b0,
          3'b000,
          gx_nfa_tk_bkt_w,
          gx_nfa_in_bkt,
          gx_nfa_in_state,
          gx_nfa_in_step
        };
      if (gx_nfa_tk_resolve) begin
        gx_nfa_pq_q[gx_nfa_rs_at][STEP_W+GX_STATE_W+2*GX_TBKT_W+:3] <= gx_nfa_rs_flags;
        gx_nfa_pq_q[gx_nfa_rs_at][STEP_W+GX_STATE_W+2*GX_TBKT_W+4]  <= 1'b0;
      end
    end
  end

  // Probes of (state, symbol) keys, which the bound checker counts
  /* verilator lint_off UNUSEDSIGNAL */
  wire gx_nfa_probe = gx_nfa_head_go && gx_nfa_pq_pick[0] && gx_nfa_pq_home;
  wire [STEP_W-1:0] gx_nfa_probe_step = gx_nfa_pq_step;
  wire gx_nfa_probe_hdr = gx_nfa_r2_hdr_live && gx_nfa_r2_named;
  wire [STEP_W-1:0] gx_nfa_probe_hdr_step = gx_nfa_r2_step;
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare the bucket's entries with the probe
  wire [GX_SYM_W-1:0] gx_nfa_r2_y = gx_nfa_r2_wild ? GX_SYM_WILD[GX_SYM_W-1:0] : gx_nfa_r2_sym;
  wire [NPRED*GX_PRED_W-1:0] gx_nfa_r2_preds =
      gx_nfa_ctx_preds[gx_nfa_r2_step*NPRED*GX_PRED_W+:NPRED*GX_PRED_W];
  wire [NPRED-1:0] gx_nfa_r2_pvalid = gx_nfa_ctx_pvalid[gx_nfa_r2_step*NPRED+:NPRED];
  wire gx_nfa_r2_more = gx_nfa_r2_probe && gx_nfa_bucket[GX_TBUCKET_W-1];
  wire gx_nfa_r2_last_hop = &gx_nfa_r2_hop;
  wire gx_nfa_spawn = gx_nfa_r2_more && !gx_nfa_r2_last_hop;

  reg [GX_TENT_W-1:0] gx_nfa_ent;
  reg [GX_PKEY_W-1:0] gx_nfa_pkey;
  reg gx_nfa_pkey_ok;
  reg [3:0] gx_nfa_match;
  always @* begin
    gx_nfa_ent = {GX_TENT_W{1'b0}};
    gx_nfa_pkey = {GX_PKEY_W{1'b0}};
    gx_nfa_pkey_ok = 1'b0;
    for (k = 0; k < 4; k = k + 1) begin
      gx_nfa_ent = gx_nfa_bucket[k*GX_TENT_W+:GX_TENT_W];
      gx_nfa_pkey = gx_nfa_ent[GX_TE_PKEY+:GX_PKEY_W];
      gx_nfa_pkey_ok = gx_nfa_pkey == GX_PKEY_NONE;
      for (i = 0; i < NPRED; i = i + 1) begin
        if (gx_nfa_r2_pvalid[i] && gx_nfa_pkey == {1'b0, gx_nfa_r2_preds[i*GX_PRED_W+:GX_PRED_W]})
          gx_nfa_pkey_ok = 1'b1;
      end
      gx_nfa_match[k] = gx_nfa_r2_probe && gx_nfa_ent[GX_TE_VALID] &&
          gx_nfa_ent[GX_TE_STATE+:GX_STATE_W] == gx_nfa_r2_state &&
          gx_nfa_ent[GX_TE_SYM+:GX_SYM_W] == gx_nfa_r2_y && gx_nfa_pkey_ok;
    end
  end

  // Assemble the output group
  reg [GROUP_W-1:0] gx_nfa_group;
  always @* begin
    gx_nfa_group = {GROUP_W{1'b0}};
    gx_nfa_group[4*GX_TGT_W-1:0] = gx_nfa_r2_direct;
    for (k = 0; k < 4; k = k + 1) begin
      gx_nfa_group[(4+2*k)*GX_TGT_W+:GX_TGT_W] = gx_nfa_bucket[k*GX_TENT_W+GX_TE_TGT_A+:GX_TGT_W];
      gx_nfa_group[(5+2*k)*GX_TGT_W+:GX_TGT_W] = gx_nfa_bucket[k*GX_TENT_W+GX_TE_TGT_B+:GX_TGT_W];
      if (!gx_nfa_match[k]) begin
        gx_nfa_group[(4+2*k)*GX_TGT_W+:GX_TGT_W] = {GX_TGT_W{1'b0}};
        gx_nfa_group[(5+2*k)*GX_TGT_W+:GX_TGT_W] = {GX_TGT_W{1'b0}};
      end
    end
  end

  // Flag the accepting targets, so the collector need not compare them
  reg [SLOTS-1:0] gx_nfa_group_valid;
  reg [SLOTS-1:0] gx_nfa_group_acc;
  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      gx_nfa_group_valid[k] = gx_nfa_group[k*GX_TGT_W];
      gx_nfa_group_acc[k]   = {1'b0, gx_nfa_group[k*GX_TGT_W+2+:GX_STATE_W]} < gx_nfa_accept_count;
    end
  end
  wire gx_nfa_r2_fault = gx_nfa_r2_more && gx_nfa_r2_last_hop;

  // Free chain slot for a spawn
  reg [1:0] gx_nfa_cs_free;
  always @* begin
    gx_nfa_cs_free = 2'd0;
    for (i = CHAINS - 1; i >= 0; i = i - 1) if (!gx_nfa_cs_v_q[i]) gx_nfa_cs_free = i[1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_cs_v_q <= {CHAINS{1'b0}};
      gx_nfa_cs_wild_q <= {CHAINS{1'b0}};
      gx_nfa_cs_other_q <= {CHAINS{1'b0}};
      for (i = 0; i < CHAINS; i = i + 1) begin
        gx_nfa_cs_step_q[i]  <= {STEP_W{1'b0}};
        gx_nfa_cs_state_q[i] <= {GX_STATE_W{1'b0}};
        gx_nfa_cs_bkt_q[i]   <= {GX_TBKT_W{1'b0}};
        gx_nfa_cs_hop_q[i]   <= {HOP_W{1'b0}};
      end
      gx_nfa_pq_count_q <= 4'd0;
      gx_nfa_pq_rd_q <= 3'd0;
      gx_nfa_pq_wr_q <= 3'd0;
      gx_nfa_pq_issued_q <= 3'b000;
    end else begin
      if (gx_nfa_pq_pop) gx_nfa_pq_issued_q <= 3'b000;
      else if (gx_nfa_head_go) gx_nfa_pq_issued_q <= gx_nfa_pq_issued_q | gx_nfa_pq_pick;
      if (gx_nfa_cs_pick_v) gx_nfa_cs_v_q[gx_nfa_cs_pick] <= 1'b0;
      if (gx_nfa_spawn) begin
        gx_nfa_cs_v_q[gx_nfa_cs_free] <= 1'b1;
        gx_nfa_cs_step_q[gx_nfa_cs_free] <= gx_nfa_r2_step;
        gx_nfa_cs_wild_q[gx_nfa_cs_free] <= gx_nfa_r2_wild;
        gx_nfa_cs_other_q[gx_nfa_cs_free] <= gx_nfa_r2_other;
        gx_nfa_cs_state_q[gx_nfa_cs_free] <= gx_nfa_r2_state;
        gx_nfa_cs_bkt_q[gx_nfa_cs_free] <= gx_nfa_r2_bkt + 1'b1;
        gx_nfa_cs_hop_q[gx_nfa_cs_free] <= gx_nfa_r2_hop + 1'b1;
      end
      gx_nfa_pq_count_q <= gx_nfa_pq_count_q + gx_nfa_pq_push + gx_nfa_tk_take - gx_nfa_pq_pop -
          gx_nfa_pq_void;
      gx_nfa_pq_wr_q <= gx_nfa_pq_wr_q + gx_nfa_pq_push + gx_nfa_tk_take;
      if (gx_nfa_pq_pop || gx_nfa_pq_void) gx_nfa_pq_rd_q <= gx_nfa_pq_rd_q + 1'b1;
    end
  end

  // States of each step pushed into the issue queue this cycle
  reg [IQ_IW:0] gx_nfa_iq_add[0:NSTEP-1];
  always @* begin
    for (k = 0; k < NSTEP; k = k + 1)
    gx_nfa_iq_add[k] = (gx_nfa_iq_push && gx_nfa_iq_step == k[STEP_W-1:0]) ? gx_nfa_iq_all :
        {(IQ_IW + 1) {1'b0}};
  end

  // Work counts and table faults per step
  reg [PEND_W-1:0] gx_nfa_pend_q[0:NSTEP-1];
  reg [NSTEP-1:0] gx_nfa_fault_q;
  wire gx_nfa_r2_push = gx_nfa_r2_v && (|gx_nfa_group_valid);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NSTEP; k = k + 1) gx_nfa_pend_q[k] <= {PEND_W{1'b0}};
      gx_nfa_fault_q <= {NSTEP{1'b0}};
    end else begin
      for (k = 0; k < NSTEP; k = k + 1) begin
        gx_nfa_pend_q[k] <= gx_nfa_pend_q[k]
            + {{(PEND_W - IQ_IW - 1) {1'b0}}, gx_nfa_iq_add[k]}
            + (gx_nfa_pq_push && gx_nfa_r2_step == k[STEP_W-1:0])
            + (gx_nfa_head_go && !gx_nfa_pq_final && gx_nfa_pq_step == k[STEP_W-1:0])
            + (gx_nfa_spawn && gx_nfa_r2_step == k[STEP_W-1:0])
            - (gx_nfa_r2_v && gx_nfa_r2_step == k[STEP_W-1:0])
            - (gx_nfa_pq_void && gx_nfa_pq_step == k[STEP_W-1:0]);
        if (gx_nfa_fault_clear && gx_nfa_take_step == k[STEP_W-1:0]) gx_nfa_fault_q[k] <= 1'b0;
        else if (gx_nfa_r2_fault && gx_nfa_r2_step == k[STEP_W-1:0]) gx_nfa_fault_q[k] <= 1'b1;
      end
    end
  end

  // Output FIFOs and offers, one per step in flight
  gx_nfa_offer u_offer (
      .clk               (clk),
      .rst_n             (rst_n),
      .gx_nfa_r2_push    (gx_nfa_r2_push),
      .gx_nfa_r2_step    (gx_nfa_r2_step),
      .gx_nfa_group      (gx_nfa_group),
      .gx_nfa_group_acc  (gx_nfa_group_acc),
      .gx_nfa_take_step  (gx_nfa_take_step),
      .gx_nfa_take       (gx_nfa_take),
      .gx_nfa_offer_valid(gx_nfa_offer_valid),
      .gx_nfa_offer_tgt  (gx_nfa_offer_tgt),
      .gx_nfa_offer_acc  (gx_nfa_offer_acc),
      .gx_nfa_of_counts  (gx_nfa_of_counts),
      .gx_nfa_offers_held(gx_nfa_offers_held)
  );

  assign gx_nfa_drained = gx_nfa_pend_q[gx_nfa_take_step] == {PEND_W{1'b0}} &&
      gx_nfa_of_count_q[gx_nfa_take_step] == {(OF_IW + 1) {1'b0}};
  assign gx_nfa_fault = gx_nfa_fault_q[gx_nfa_take_step];

  // Any work left in the lane
  always @* begin
    gx_nfa_busy = gx_nfa_iq_count_q != {(IQ_IW + 1) {1'b0}};
    for (k = 0; k < NSTEP; k = k + 1)
    if (gx_nfa_pend_q[k] != {PEND_W{1'b0}} || gx_nfa_of_count_q[k] != {(OF_IW + 1) {1'b0}} ||
        gx_nfa_offer_v[k] != 2'b00)
      gx_nfa_busy = 1'b1;
  end

endmodule
