// Active-state stack
module gx_stk #(
    // Size overrides, where zero takes the build's value
    parameter GEN_W = 0,
    parameter STATE_BITS = 0,
    parameter DEPTH_MAX = 0,
    parameter ACTIVE_MAX = 0,
    parameter WORD_SLOTS = 0,
    parameter DEDUP_BANKS = 0,
    parameter FWD_WORDS = 0
) (
    clk,
    rst_n,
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
    gx_stk_pw_last,
    gx_stk_idle,
    gx_stk_ready,
    gx_stk_depth
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  function integer clog2;
    input integer value;
    integer v;
    begin
      clog2 = 0;
      for (v = value - 1; v > 0; v = v >> 1) clog2 = clog2 + 1;
    end
  endfunction

  // Pack as many dedup entries into a word as fit the 64-bit register-file tile, in a power
  // of two, but keep two words a bank so that the sweep pointer has a bit to count with
  function integer dd_pack;
    input integer entries;
    input integer entry_width;
    integer n;
    begin
      dd_pack = 1;
      for (n = 2; n * entry_width <= 64 && n <= entries / 2; n = n * 2) dd_pack = n;
    end
  endfunction

  // Sizes of this instance
  localparam STATE_W = (STATE_BITS != 0) ? STATE_BITS : GX_STATE_W;
  localparam STATES = 1 << STATE_W;
  localparam DEPTH = (DEPTH_MAX != 0) ? DEPTH_MAX : GX_DEPTH;
  localparam DEPTH_W = clog2(DEPTH + 1);
  localparam ACTIVE = (ACTIVE_MAX != 0) ? ACTIVE_MAX : GX_ACTIVE;
  localparam USED_W = clog2(ACTIVE) + 1;
  localparam SPW = (WORD_SLOTS != 0) ? WORD_SLOTS : GX_SPW;
  localparam DBANKS = (DEDUP_BANKS != 0) ? DEDUP_BANKS : GX_DBANKS;
  localparam FWD_DEFAULT = ACTIVE / 32 / SPW;
  localparam FWD = (FWD_WORDS != 0) ? FWD_WORDS : (FWD_DEFAULT < 2 ? 2 : FWD_DEFAULT);

  // State list words
  localparam SLOT_W = STATE_W + 1;
  localparam WORD_W = SPW * SLOT_W;
  localparam SL_WORDS = ACTIVE / SPW + DEPTH + 1;
  localparam SL_AW = clog2(SL_WORDS + 1);
  localparam CNT_W = clog2(2 * SPW);
  localparam SEQ_W = 2;

  // Dedup banks, bank = state mod DBANKS, with the entries of a bank packed into its words
  localparam GEN_BITS = (GEN_W != 0) ? GEN_W : GX_GEN_W;
  localparam DB_W = clog2(DBANKS);
  localparam DD_ENTRIES = STATES / DBANKS;
  localparam DD_ENTRY_W = GEN_BITS + 1;
  localparam DD_PACK = dd_pack(DD_ENTRIES, DD_ENTRY_W);
  localparam DD_PACK_W = clog2(DD_PACK);
  localparam DD_SEL_W = (DD_PACK_W > 0) ? DD_PACK_W : 1;
  localparam [DD_SEL_W-1:0] DD_SEL_MASK = DD_PACK[DD_SEL_W-1:0] - 1'b1;
  localparam DD_WORDS = DD_ENTRIES / DD_PACK;
  localparam DD_AW = clog2(DD_WORDS);
  localparam DD_W = DD_PACK * DD_ENTRY_W;
  localparam [GEN_BITS-1:0] GEN_QUARTER = 1 << (GEN_BITS - 2);
  localparam [GEN_BITS-1:0] GEN_STALE = (1 << (GEN_BITS - 1)) - 3;

  localparam [CNT_W-1:0] SPW_C = SPW[CNT_W-1:0];
  localparam [CNT_W:0] SPW_F = SPW[CNT_W:0];

  input wire clk;
  input wire rst_n;
  input wire gx_nfa_op_valid;
  output wire gx_stk_op_ready;
  input wire gx_nfa_op_begin;
  input wire gx_nfa_op_commit;
  input wire gx_nfa_op_pop;
  input wire gx_nfa_op_reset;
  input wire [SPW-1:0] gx_nfa_op_mask;
  input wire [SPW-1:0] gx_nfa_op_marks;
  input wire [SPW*STATE_W-1:0] gx_nfa_op_states;
  output reg gx_stk_cm_valid;
  output reg gx_stk_cm_ovf;
  output reg [USED_W-1:0] gx_stk_cm_count;
  output reg gx_stk_dv_valid;
  output reg [SPW-1:0] gx_stk_dv_dup;
  input wire gx_nfa_rd_req;
  input wire [DEPTH_W-1:0] gx_nfa_rd_depth;
  input wire gx_nfa_rd_live;
  input wire [SEQ_W-1:0] gx_nfa_rd_seq;
  output wire gx_stk_pw_valid;
  input wire gx_nfa_pw_ready;
  output wire [SPW-1:0] gx_stk_pw_mask;
  output wire [SPW*STATE_W-1:0] gx_stk_pw_states;
  output wire gx_stk_pw_last;
  output wire gx_stk_idle;
  output wire gx_stk_ready;
  output wire [DEPTH_W-1:0] gx_stk_depth;

  integer i;
  integer j;
  integer b;
  integer e;
  genvar gb;

  // Sweep and generation state
  reg gx_stk_ready_q;
  reg [GEN_BITS-1:0] gx_stk_gen_q;
  reg [GEN_BITS-1:0] gx_stk_lap_gen_q[0:DBANKS-1];
  reg [DD_AW-1:0] gx_stk_sw_ptr_q[0:DBANKS-1];

  // Hold a begin while any bank's sweep lags a quarter of the range
  reg gx_stk_gen_hold;
  always @* begin
    gx_stk_gen_hold = 1'b0;
    for (b = 0; b < DBANKS; b = b + 1) begin
      if (gx_stk_gen_q - gx_stk_lap_gen_q[b] >= GEN_QUARTER) gx_stk_gen_hold = 1'b1;
    end
  end

  assign gx_stk_ready = gx_stk_ready_q;
  assign gx_stk_op_ready = gx_stk_ready_q && !(gx_nfa_op_begin && gx_stk_gen_hold);
  wire gx_stk_op_fire = gx_nfa_op_valid && gx_stk_op_ready;
  wire [GEN_BITS-1:0] gx_stk_op_gen = gx_stk_gen_q + {{(GEN_BITS - 1) {1'b0}}, gx_nfa_op_begin};

  // Pick the marked slot of each dedup bank
  reg [DBANKS-1:0] gx_stk_lk_en;
  reg [STATE_W-1:0] gx_stk_lk_state[0:DBANKS-1];
  reg [SPW-1:0] gx_stk_lk_slot[0:DBANKS-1];
  always @* begin
    for (b = 0; b < DBANKS; b = b + 1) begin
      gx_stk_lk_state[b] = {STATE_W{1'b0}};
      gx_stk_lk_slot[b]  = {SPW{1'b0}};
      for (i = 0; i < SPW; i = i + 1) begin
        if (gx_nfa_op_mask[i] && gx_nfa_op_marks[i] &&
            gx_nfa_op_states[i*STATE_W+:DB_W] == b[DB_W-1:0]) begin
          gx_stk_lk_slot[b][i] = 1'b1;
          gx_stk_lk_state[b]   = gx_stk_lk_state[b] | gx_nfa_op_states[i*STATE_W+:STATE_W];
        end
      end
      gx_stk_lk_en[b] = gx_stk_op_fire && gx_stk_lk_slot[b] != {SPW{1'b0}};
    end
  end

  // Each bank sweeps in its own cycles without a lookup
  wire [DBANKS-1:0] gx_stk_sw_rd = {DBANKS{gx_stk_ready_q}} & ~gx_stk_lk_en;

  // Word of the bank that holds each lookup's entry
  reg [DD_AW-1:0] gx_stk_dd_raddr[0:DBANKS-1];
  always @* begin
    for (b = 0; b < DBANKS; b = b + 1) begin
      gx_stk_dd_raddr[b] = gx_stk_lk_en[b] ?
          gx_stk_lk_state[b][STATE_W-1:DB_W+DD_PACK_W] : gx_stk_sw_ptr_q[b];
    end
  end

  // Dedup banks
  reg  [DBANKS-1:0] gx_stk_dd_we;
  reg  [ DD_AW-1:0] gx_stk_dd_waddr[0:DBANKS-1];
  reg  [  DD_W-1:0] gx_stk_dd_wdata[0:DBANKS-1];
  wire [  DD_W-1:0] gx_stk_dd_rdata[0:DBANKS-1];
  generate
    for (gb = 0; gb < DBANKS; gb = gb + 1) begin : g_dd
      gx_ram_1r1w #(
          .DEPTH(DD_WORDS),
          .WIDTH(DD_W),
          .AW   (DD_AW)
      ) u_dd (
          .clk  (clk),
          .re   (gx_stk_lk_en[gb] || gx_stk_sw_rd[gb]),
          .raddr(gx_stk_dd_raddr[gb]),
          .rdata(gx_stk_dd_rdata[gb]),
          .we   (gx_stk_dd_we[gb]),
          .waddr(gx_stk_dd_waddr[gb]),
          .wdata(gx_stk_dd_wdata[gb])
      );
    end
  endgenerate

  // Stage registers
  reg gx_stk_v_s1, gx_stk_v_s2, gx_stk_v_s3;
  reg gx_stk_begin_s1, gx_stk_begin_s2, gx_stk_begin_s3;
  reg gx_stk_commit_s1, gx_stk_commit_s2, gx_stk_commit_s3;
  reg gx_stk_pop_s1, gx_stk_pop_s2, gx_stk_pop_s3;
  reg gx_stk_reset_s1, gx_stk_reset_s2, gx_stk_reset_s3;
  reg [SPW-1:0] gx_stk_mask_s1, gx_stk_mask_s2, gx_stk_mask_s3;
  reg [SPW*STATE_W-1:0] gx_stk_states_s1, gx_stk_states_s2, gx_stk_states_s3;
  reg [GEN_BITS-1:0] gx_stk_gen_s1, gx_stk_gen_s2;
  reg [DBANKS-1:0] gx_stk_lk_s1, gx_stk_lk_s2;
  reg [DD_SEL_W-1:0] gx_stk_lke_s1[0:DBANKS-1];
  reg [DD_SEL_W-1:0] gx_stk_lke_s2[0:DBANKS-1];
  reg [SPW-1:0] gx_stk_lkslot_s1[0:DBANKS-1];
  reg [SPW-1:0] gx_stk_lkslot_s2[0:DBANKS-1];
  reg [DBANKS-1:0] gx_stk_sw_s1, gx_stk_sw_s2;
  reg [DD_AW-1:0] gx_stk_dda_s1[0:DBANKS-1];
  reg [DD_AW-1:0] gx_stk_dda_s2[0:DBANKS-1];
  reg [CNT_W-1:0] gx_stk_rank_s3[0:SPW-1];
  reg [CNT_W-1:0] gx_stk_keep_s3;

  // Writes of the last two cycles, per bank, and whether each is to the word in S2
  reg [DBANKS-1:0] gx_stk_wr1_v_q;
  reg [DD_AW-1:0] gx_stk_wr1_addr_q[0:DBANKS-1];
  reg [DD_W-1:0] gx_stk_wr1_data_q[0:DBANKS-1];
  reg [DD_W-1:0] gx_stk_wr2_data_q[0:DBANKS-1];
  reg [DBANKS-1:0] gx_stk_fwd1_s2, gx_stk_fwd2_s2;
  reg [DBANKS-1:0] gx_stk_fwd1_s1, gx_stk_fwd2_s1;

  // Match the S1 word against the write now issued and the one issued a cycle ago, which
  // are the newest and the second newest writes once the word reaches S2
  always @* begin
    for (b = 0; b < DBANKS; b = b + 1) begin
      gx_stk_fwd1_s1[b] = gx_stk_dd_we[b] && gx_stk_dd_waddr[b] == gx_stk_dda_s1[b];
      gx_stk_fwd2_s1[b] = gx_stk_wr1_v_q[b] && gx_stk_wr1_addr_q[b] == gx_stk_dda_s1[b];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_stk_v_s1 <= 1'b0;
      gx_stk_v_s2 <= 1'b0;
      gx_stk_v_s3 <= 1'b0;
      gx_stk_lk_s1 <= {DBANKS{1'b0}};
      gx_stk_lk_s2 <= {DBANKS{1'b0}};
      gx_stk_sw_s1 <= {DBANKS{1'b0}};
      gx_stk_sw_s2 <= {DBANKS{1'b0}};
      gx_stk_wr1_v_q <= {DBANKS{1'b0}};
      gx_stk_fwd1_s2 <= {DBANKS{1'b0}};
      gx_stk_fwd2_s2 <= {DBANKS{1'b0}};
    end else begin
      gx_stk_v_s1 <= gx_stk_op_fire;
      gx_stk_v_s2 <= gx_stk_v_s1;
      gx_stk_v_s3 <= gx_stk_v_s2;
      gx_stk_lk_s1 <= gx_stk_lk_en;
      gx_stk_lk_s2 <= gx_stk_lk_s1;
      gx_stk_sw_s1 <= gx_stk_sw_rd;
      gx_stk_sw_s2 <= gx_stk_sw_s1;
      gx_stk_wr1_v_q <= gx_stk_dd_we;
      gx_stk_fwd1_s2 <= gx_stk_fwd1_s1;
      gx_stk_fwd2_s2 <= gx_stk_fwd2_s1;
    end
  end

  // Drop duplicates and rank the kept slots
  wire [SPW-1:0] gx_stk_keep_mask_s2;
  reg [CNT_W-1:0] gx_stk_rank_s2[0:SPW-1];
  reg [CNT_W-1:0] gx_stk_keep_s2;
  always @* begin
    gx_stk_keep_s2 = {CNT_W{1'b0}};
    for (i = 0; i < SPW; i = i + 1) begin
      gx_stk_rank_s2[i] = gx_stk_keep_s2;
      if (gx_stk_keep_mask_s2[i]) gx_stk_keep_s2 = gx_stk_keep_s2 + 1'b1;
    end
  end

  always @(posedge clk) begin
    gx_stk_begin_s1 <= gx_nfa_op_begin;
    gx_stk_commit_s1 <= gx_nfa_op_commit;
    gx_stk_pop_s1 <= gx_nfa_op_pop;
    gx_stk_reset_s1 <= gx_nfa_op_reset;
    gx_stk_mask_s1 <= gx_nfa_op_mask;
    gx_stk_states_s1 <= gx_nfa_op_states;
    gx_stk_gen_s1 <= gx_stk_op_gen;
    gx_stk_begin_s2 <= gx_stk_begin_s1;
    gx_stk_commit_s2 <= gx_stk_commit_s1;
    gx_stk_pop_s2 <= gx_stk_pop_s1;
    gx_stk_reset_s2 <= gx_stk_reset_s1;
    gx_stk_mask_s2 <= gx_stk_mask_s1;
    gx_stk_states_s2 <= gx_stk_states_s1;
    gx_stk_gen_s2 <= gx_stk_gen_s1;
    gx_stk_begin_s3 <= gx_stk_begin_s2;
    gx_stk_commit_s3 <= gx_stk_commit_s2;
    gx_stk_pop_s3 <= gx_stk_pop_s2;
    gx_stk_reset_s3 <= gx_stk_reset_s2;
    gx_stk_mask_s3 <= gx_stk_keep_mask_s2;
    gx_stk_states_s3 <= gx_stk_states_s2;
    gx_stk_keep_s3 <= gx_stk_keep_s2;
    for (i = 0; i < SPW; i = i + 1) gx_stk_rank_s3[i] <= gx_stk_rank_s2[i];
    for (b = 0; b < DBANKS; b = b + 1) begin
      gx_stk_lke_s1[b] <= gx_stk_lk_state[b][DB_W+:DD_SEL_W] & DD_SEL_MASK;
      gx_stk_lkslot_s1[b] <= gx_stk_lk_slot[b];
      gx_stk_dda_s1[b] <= gx_stk_dd_raddr[b];
      gx_stk_lke_s2[b] <= gx_stk_lke_s1[b];
      gx_stk_lkslot_s2[b] <= gx_stk_lkslot_s1[b];
      gx_stk_dda_s2[b] <= gx_stk_dda_s1[b];
      gx_stk_wr2_data_q[b] <= gx_stk_wr1_data_q[b];
      gx_stk_wr1_addr_q[b] <= gx_stk_dd_waddr[b];
      gx_stk_wr1_data_q[b] <= gx_stk_dd_wdata[b];
    end
  end

  // Take each bank's word as the writes of the last two cycles left it, because the read
  // that S2 sees was issued before them. An insert or a sweep clear rewrites the whole
  // word, so the other entries of the word must come from this view too.
  reg [DD_W-1:0] gx_stk_dd_view[0:DBANKS-1];
  reg [DD_ENTRY_W-1:0] gx_stk_dd_look[0:DBANKS-1];
  reg [DD_W-1:0] gx_stk_dd_insert[0:DBANKS-1];
  reg [DD_W-1:0] gx_stk_dd_swept[0:DBANKS-1];
  reg [DBANKS-1:0] gx_stk_dd_stale;
  always @* begin
    for (b = 0; b < DBANKS; b = b + 1) begin
      gx_stk_dd_view[b] = gx_stk_fwd1_s2[b] ? gx_stk_wr1_data_q[b] :
          (gx_stk_fwd2_s2[b] ? gx_stk_wr2_data_q[b] : gx_stk_dd_rdata[b]);

      // Select the looked-up entry and build the word with it inserted
      gx_stk_dd_look[b] = {DD_ENTRY_W{1'b0}};
      gx_stk_dd_insert[b] = gx_stk_dd_view[b];
      for (e = 0; e < DD_PACK; e = e + 1) begin
        if (gx_stk_lke_s2[b] == e[DD_SEL_W-1:0]) begin
          gx_stk_dd_look[b] = gx_stk_dd_view[b][e*DD_ENTRY_W+:DD_ENTRY_W];
          gx_stk_dd_insert[b][e*DD_ENTRY_W+:DD_ENTRY_W] = {gx_stk_gen_s2, 1'b1};
        end
      end

      // Clear every stale entry of a swept word
      gx_stk_dd_stale[b] = 1'b0;
      gx_stk_dd_swept[b] = gx_stk_dd_view[b];
      for (e = 0; e < DD_PACK; e = e + 1) begin
        if (gx_stk_dd_view[b][e*DD_ENTRY_W] &&
            gx_stk_gen_q - gx_stk_dd_view[b][e*DD_ENTRY_W+1+:GEN_BITS] >= GEN_STALE) begin
          gx_stk_dd_stale[b] = 1'b1;
          gx_stk_dd_swept[b][e*DD_ENTRY_W+:DD_ENTRY_W] = {DD_ENTRY_W{1'b0}};
        end
      end
    end
  end

  // Decide duplicates and write inserts, sweep clears and the reset sweep
  reg [SPW-1:0] gx_stk_dup_s2;
  reg [DBANKS-1:0] gx_stk_hit;
  always @* begin
    gx_stk_dup_s2 = {SPW{1'b0}};
    for (b = 0; b < DBANKS; b = b + 1) begin
      gx_stk_hit[b] = gx_stk_lk_s2[b] && gx_stk_dd_look[b][0] &&
          gx_stk_dd_look[b][DD_ENTRY_W-1:1] == gx_stk_gen_s2;
      if (gx_stk_hit[b]) gx_stk_dup_s2 = gx_stk_dup_s2 | gx_stk_lkslot_s2[b];

      gx_stk_dd_we[b] = 1'b0;
      gx_stk_dd_waddr[b] = gx_stk_sw_ptr_q[b];
      gx_stk_dd_wdata[b] = {DD_W{1'b0}};
      if (!gx_stk_ready_q) begin
        gx_stk_dd_we[b] = 1'b1;
      end else if (gx_stk_lk_s2[b]) begin
        gx_stk_dd_we[b] = !gx_stk_hit[b];
        gx_stk_dd_waddr[b] = gx_stk_dda_s2[b];
        gx_stk_dd_wdata[b] = gx_stk_dd_insert[b];
      end else if (gx_stk_sw_s2[b]) begin
        gx_stk_dd_we[b] = gx_stk_dd_stale[b];
        gx_stk_dd_waddr[b] = gx_stk_dda_s2[b];
        gx_stk_dd_wdata[b] = gx_stk_dd_swept[b];
      end
    end
  end

  assign gx_stk_keep_mask_s2 = gx_stk_mask_s2 & ~gx_stk_dup_s2;

  // Send the dedup verdict of every operation with appends, in order, DV_LATENCY cycles after
  // the operation was accepted
  /* verilator lint_off UNUSEDPARAM */
  localparam DV_LATENCY = 3;
  /* verilator lint_on UNUSEDPARAM */
  wire gx_stk_dv_now = gx_stk_v_s2 && gx_stk_mask_s2 != {SPW{1'b0}};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_stk_dv_valid <= 1'b0;
      gx_stk_dv_dup   <= {SPW{1'b0}};
    end else begin
      gx_stk_dv_valid <= gx_stk_dv_now;
      gx_stk_dv_dup   <= gx_stk_dv_now ? gx_stk_dup_s2 : {SPW{1'b0}};
    end
  end

  // Sweep pointers and laps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_stk_ready_q <= 1'b0;
      gx_stk_gen_q   <= {GEN_BITS{1'b0}};
      for (b = 0; b < DBANKS; b = b + 1) begin
        gx_stk_sw_ptr_q[b]  <= {DD_AW{1'b0}};
        gx_stk_lap_gen_q[b] <= {GEN_BITS{1'b0}};
      end
    end else begin
      if (!gx_stk_ready_q) begin
        for (b = 0; b < DBANKS; b = b + 1) gx_stk_sw_ptr_q[b] <= gx_stk_sw_ptr_q[b] + 1'b1;
        if (&gx_stk_sw_ptr_q[0]) gx_stk_ready_q <= 1'b1;
      end else begin
        for (b = 0; b < DBANKS; b = b + 1) begin
          if (gx_stk_sw_rd[b]) begin
            gx_stk_sw_ptr_q[b] <= gx_stk_sw_ptr_q[b] + 1'b1;
            if (&gx_stk_sw_ptr_q[b])
              gx_stk_lap_gen_q[b] <= gx_stk_op_fire ? gx_stk_op_gen : gx_stk_gen_q;
          end
        end
      end
      if (gx_stk_op_fire) gx_stk_gen_q <= gx_stk_op_gen;
    end
  end

  // Stack state
  reg [DEPTH_W-1:0] gx_stk_top_q;
  reg [SL_AW-1:0] gx_stk_wptr_q;
  reg [USED_W-1:0] gx_stk_used_q;
  reg [USED_W-1:0] gx_stk_count_q;
  reg gx_stk_open_q;
  reg gx_stk_ovf_q;
  reg [SEQ_W-1:0] gx_stk_seq_q;
  reg [SPW*STATE_W-1:0] gx_stk_asm_q;
  reg [CNT_W-1:0] gx_stk_fill_q;
  reg [SL_AW-1:0] gx_stk_seg_start_q[0:DEPTH];
  reg [USED_W-1:0] gx_stk_seg_used_q[0:DEPTH];
  reg gx_stk_cmev_q;
  reg [DEPTH_W-1:0] gx_stk_cmdepth_q;

  // Clamp a depth to the table, so no read falls past it
  function automatic [DEPTH_W-1:0] gx_stk_row;
    input [DEPTH_W-1:0] depth;
    begin
      gx_stk_row = (depth > DEPTH) ? DEPTH[DEPTH_W-1:0] : depth;
    end
  endfunction

  // Segment reads. Each selects its row by a loop over the rows, so that synthesis sees no
  // read past the table and gives every read a defined value.
  wire [DEPTH_W-1:0] gx_stk_rd_row;
  wire [DEPTH_W-1:0] gx_stk_rd_depth_q;
  wire [DEPTH_W-1:0] gx_stk_rd_next = gx_stk_rd_depth_q + 1'b1;
  reg [SL_AW-1:0] gx_stk_top_start;
  reg [USED_W-1:0] gx_stk_top_used;
  reg [SL_AW-1:0] gx_stk_rd_start;
  reg [SL_AW-1:0] gx_stk_next_start;
  integer row;
  always @* begin
    gx_stk_top_start  = {SL_AW{1'b0}};
    gx_stk_top_used   = {USED_W{1'b0}};
    gx_stk_rd_start   = {SL_AW{1'b0}};
    gx_stk_next_start = {SL_AW{1'b0}};
    for (row = 0; row <= DEPTH; row = row + 1) begin
      if (gx_stk_row(gx_stk_top_q) == row[DEPTH_W-1:0]) begin
        gx_stk_top_start = gx_stk_seg_start_q[row];
        gx_stk_top_used  = gx_stk_seg_used_q[row];
      end
      if (gx_stk_row(gx_stk_rd_row) == row[DEPTH_W-1:0]) gx_stk_rd_start = gx_stk_seg_start_q[row];
      if (gx_stk_row(gx_stk_rd_next) == row[DEPTH_W-1:0])
        gx_stk_next_start = gx_stk_seg_start_q[row];
    end
  end

  // Place the kept states behind the partial word
  reg [CNT_W-1:0] gx_stk_pos[0:SPW-1];
  reg [2*SPW*STATE_W-1:0] gx_stk_line;
  always @* begin
    for (i = 0; i < SPW; i = i + 1) gx_stk_pos[i] = gx_stk_fill_q + gx_stk_rank_s3[i];
    gx_stk_line = {2 * SPW * STATE_W{1'b0}};
    for (j = 0; j < 2 * SPW; j = j + 1) begin
      if (j < SPW && j < gx_stk_fill_q) begin
        gx_stk_line[j*STATE_W+:STATE_W] = gx_stk_asm_q[j*STATE_W+:STATE_W];
      end else begin
        for (i = 0; i < SPW; i = i + 1) begin
          if (gx_stk_mask_s3[i] && gx_stk_pos[i] == j[CNT_W-1:0])
            gx_stk_line[j*STATE_W+:STATE_W] = gx_stk_line[j*STATE_W+:STATE_W] |
                gx_stk_states_s3[i*STATE_W+:STATE_W];
        end
      end
    end
  end

  wire [CNT_W-1:0] gx_stk_total = gx_stk_fill_q + gx_stk_keep_s3;
  wire [USED_W:0] gx_stk_used_next = {1'b0, gx_stk_used_q} + {{(USED_W + 1 - CNT_W) {1'b0}}, gx_stk_keep_s3};

  // A begin takes effect ahead of the appends that share its operation
  wire gx_stk_open_eff = gx_stk_open_q || gx_stk_begin_s3;
  wire gx_stk_ovf_eff = gx_stk_ovf_q && !gx_stk_begin_s3;
  wire [USED_W-1:0] gx_stk_count_eff = gx_stk_begin_s3 ? {USED_W{1'b0}} : gx_stk_count_q;
  wire gx_stk_append = gx_stk_v_s3 && gx_stk_open_eff && !gx_stk_ovf_eff &&
      gx_stk_keep_s3 != {CNT_W{1'b0}};
  wire gx_stk_too_many = gx_stk_used_next > ACTIVE;
  wire gx_stk_full_word = gx_stk_total >= SPW_C;

  // Format a list word from packed states and a fill count
  function [WORD_W-1:0] gx_stk_word;
    input [SPW*STATE_W-1:0] states;
    input [CNT_W:0] fill;
    integer k;
    begin
      for (k = 0; k < SPW; k = k + 1) begin
        gx_stk_word[k*SLOT_W+:SLOT_W] = {states[k*STATE_W+:STATE_W], k < fill};
      end
    end
  endfunction

  // State after this operation's appends
  wire gx_stk_take = gx_stk_append && !gx_stk_too_many;
  wire gx_stk_ovf_after = gx_stk_ovf_eff || (gx_stk_append && gx_stk_too_many);
  wire [USED_W-1:0] gx_stk_count_after = gx_stk_take ?
      gx_stk_count_eff + {{(USED_W - CNT_W) {1'b0}}, gx_stk_keep_s3} : gx_stk_count_eff;
  wire gx_stk_word_out = gx_stk_take && gx_stk_full_word;
  wire [SL_AW-1:0] gx_stk_wptr_after = gx_stk_wptr_q + {{(SL_AW - 1) {1'b0}}, gx_stk_word_out};
  wire [CNT_W-1:0] gx_stk_fill_after = !gx_stk_take ? gx_stk_fill_q :
      (gx_stk_full_word ? gx_stk_total - SPW_C : gx_stk_total);
  wire [SPW*STATE_W-1:0] gx_stk_asm_after = !gx_stk_take ? gx_stk_asm_q :
      (gx_stk_full_word ? gx_stk_line[2*SPW*STATE_W-1:SPW*STATE_W] :
       gx_stk_line[SPW*STATE_W-1:0]);
  wire gx_stk_flush = gx_stk_v_s3 && gx_stk_commit_s3 && gx_stk_fill_after != {CNT_W{1'b0}};
  wire [SL_AW-1:0] gx_stk_wptr_end = gx_stk_wptr_after + {{(SL_AW - 1) {1'b0}}, gx_stk_flush};

  // A full word and the flushed partial word go to consecutive words
  wire [WORD_W-1:0] gx_stk_full_data =
      gx_stk_word(gx_stk_line[SPW*STATE_W-1:0], SPW_F);
  wire [WORD_W-1:0] gx_stk_flush_data = gx_stk_word(gx_stk_asm_after, {1'b0, gx_stk_fill_after});

  always @(posedge clk) begin
    if (gx_stk_v_s3) gx_stk_asm_q <= gx_stk_asm_after;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_stk_top_q <= {DEPTH_W{1'b0}};
      gx_stk_wptr_q <= {SL_AW{1'b0}};
      gx_stk_used_q <= {{(USED_W - 1) {1'b0}}, 1'b1};
      gx_stk_count_q <= {USED_W{1'b0}};
      gx_stk_open_q <= 1'b0;
      gx_stk_ovf_q <= 1'b0;
      gx_stk_seq_q <= {SEQ_W{1'b0}};
      gx_stk_fill_q <= {CNT_W{1'b0}};
      gx_stk_cm_valid <= 1'b0;
      gx_stk_cm_ovf <= 1'b0;
      gx_stk_cm_count <= {USED_W{1'b0}};
      gx_stk_cmev_q <= 1'b0;
      gx_stk_cmdepth_q <= {DEPTH_W{1'b0}};
      for (i = 0; i <= DEPTH; i = i + 1) begin
        gx_stk_seg_start_q[i] <= {SL_AW{1'b0}};
        gx_stk_seg_used_q[i]  <= {USED_W{1'b0}};
      end
    end else begin
      gx_stk_cm_valid <= 1'b0;
      gx_stk_cmev_q   <= 1'b0;
      if (gx_stk_v_s3) begin
        // Open a segment above the top, then append
        if (gx_stk_begin_s3) begin
          gx_stk_seq_q <= gx_stk_seq_q + 1'b1;
          gx_stk_seg_used_q[gx_stk_row(gx_stk_top_q+1'b1)] <= gx_stk_used_q;
        end
        gx_stk_open_q  <= gx_stk_open_eff;
        gx_stk_ovf_q   <= gx_stk_ovf_after;
        gx_stk_count_q <= gx_stk_count_after;
        gx_stk_fill_q  <= gx_stk_fill_after;
        gx_stk_wptr_q  <= gx_stk_wptr_after;
        if (gx_stk_take) gx_stk_used_q <= gx_stk_used_next[USED_W-1:0];

        // Flush the partial word and make the segment the top
        if (gx_stk_commit_s3) begin
          gx_stk_open_q <= 1'b0;
          gx_stk_fill_q <= {CNT_W{1'b0}};
          gx_stk_wptr_q <= gx_stk_wptr_end;
          gx_stk_top_q  <= gx_stk_top_q + 1'b1;
          if (gx_stk_top_q + 2 <= DEPTH)
            gx_stk_seg_start_q[gx_stk_row(
                gx_stk_top_q+{{(DEPTH_W-2) {1'b0}}, 2'd2}
            )] <= gx_stk_wptr_end;
          gx_stk_cm_valid <= 1'b1;
          gx_stk_cm_ovf <= gx_stk_ovf_after;
          gx_stk_cm_count <= gx_stk_count_after;
          gx_stk_cmev_q <= 1'b1;
          gx_stk_cmdepth_q <= gx_stk_top_q + 1'b1;
        end

        if (gx_stk_pop_s3) begin
          gx_stk_top_q  <= gx_stk_top_q - 1'b1;
          gx_stk_wptr_q <= gx_stk_top_start;
          gx_stk_used_q <= gx_stk_top_used;
        end

        if (gx_stk_reset_s3) begin
          gx_stk_top_q <= {DEPTH_W{1'b0}};
          gx_stk_wptr_q <= {SL_AW{1'b0}};
          gx_stk_used_q <= {{(USED_W - 1) {1'b0}}, 1'b1};
          gx_stk_open_q <= 1'b0;
          gx_stk_fill_q <= {CNT_W{1'b0}};
          gx_stk_seg_start_q[1] <= {SL_AW{1'b0}};
        end
      end
    end
  end

  assign gx_stk_depth = gx_stk_top_q;

  // Segment bounds for the reader
  wire [SL_AW-1:0] gx_stk_rd_end =
      (gx_stk_rd_depth_q == DEPTH[DEPTH_W-1:0]) ? gx_stk_wptr_q : gx_stk_next_start;
  wire gx_stk_rd_idle;

  gx_stk_list #(
      .STATE_W(STATE_W),
      .SPW    (SPW),
      .DEPTH_W(DEPTH_W),
      .SL_AW  (SL_AW),
      .SEQ_W  (SEQ_W),
      .FWD    (FWD),
      .SL_WORDS(SL_WORDS)
  ) u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .gx_nfa_rd_req   (gx_nfa_rd_req),
      .gx_nfa_rd_depth (gx_nfa_rd_depth),
      .gx_nfa_rd_live  (gx_nfa_rd_live),
      .gx_nfa_rd_seq   (gx_nfa_rd_seq),
      .gx_stk_pw_valid (gx_stk_pw_valid),
      .gx_nfa_pw_ready (gx_nfa_pw_ready),
      .gx_stk_pw_mask  (gx_stk_pw_mask),
      .gx_stk_pw_states(gx_stk_pw_states),
      .gx_stk_pw_last  (gx_stk_pw_last),
      .gx_stk_full_we  (gx_stk_word_out),
      .gx_stk_full_addr(gx_stk_wptr_q),
      .gx_stk_full_data(gx_stk_full_data),
      .gx_stk_tail_we  (gx_stk_flush),
      .gx_stk_tail_addr(gx_stk_wptr_after),
      .gx_stk_tail_data(gx_stk_flush_data),
      .gx_stk_seq_q    (gx_stk_seq_q),
      .gx_stk_open_q   (gx_stk_open_q),
      .gx_stk_top_q    (gx_stk_top_q),
      .gx_stk_wptr_q   (gx_stk_wptr_q),
      .gx_stk_cmev_q   (gx_stk_cmev_q),
      .gx_stk_cmdepth_q(gx_stk_cmdepth_q),
      .gx_stk_rd_row   (gx_stk_rd_row),
      .gx_stk_rd_depth_q(gx_stk_rd_depth_q),
      .gx_stk_rd_start (gx_stk_rd_start),
      .gx_stk_rd_end   (gx_stk_rd_end),
      .gx_stk_rd_idle  (gx_stk_rd_idle)
  );

  assign gx_stk_idle = !gx_nfa_op_valid && !gx_nfa_rd_req && !gx_stk_v_s1 && !gx_stk_v_s2 &&
      !gx_stk_v_s3 && !gx_stk_cm_valid && gx_stk_rd_idle;

endmodule
