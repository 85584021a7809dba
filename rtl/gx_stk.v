// Active-state stack
module gx_stk #(
    parameter GEN_W = 16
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

  localparam SPW = 2 * GX_LANES;
  localparam SLOT_W = GX_STATE_W + 1;
  localparam WORD_W = SPW * SLOT_W;
  localparam SL_WORDS = GX_ACTIVE / SPW + GX_DEPTH + 1;
  localparam SL_AW = clog2(SL_WORDS);
  localparam SL_BANK_WORDS = (SL_WORDS + 1) / 2;
  localparam USED_W = GX_ACT_W + 1;
  localparam DD_AW = GX_STATE_W - 1;
  localparam DD_WORDS = GX_STATES / 2;
  localparam DD_W = GEN_W + 1;
  localparam [GEN_W-1:0] GEN_QUARTER = 1 << (GEN_W - 2);
  localparam OQ_DEPTH = 4;
  localparam SEQ_W = 2;
  localparam [2:0] SPW3 = SPW;

  localparam [1:0] RD_IDLE = 2'd0;
  localparam [1:0] RD_SYNC = 2'd1;
  localparam [1:0] RD_LIVE = 2'd2;
  localparam [1:0] RD_DONE = 2'd3;

  function integer clog2;
    input integer value;
    integer v;
    begin
      clog2 = 0;
      for (v = value - 1; v > 0; v = v >> 1) clog2 = clog2 + 1;
    end
  endfunction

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
  input wire [SPW*GX_STATE_W-1:0] gx_nfa_op_states;
  output reg gx_stk_cm_valid;
  output reg gx_stk_cm_ovf;
  output reg [USED_W-1:0] gx_stk_cm_count;
  input wire gx_nfa_rd_req;
  input wire [GX_DEPTH_W-1:0] gx_nfa_rd_depth;
  input wire gx_nfa_rd_live;
  input wire [SEQ_W-1:0] gx_nfa_rd_seq;
  output wire gx_stk_pw_valid;
  input wire gx_nfa_pw_ready;
  output wire [SPW-1:0] gx_stk_pw_mask;
  output wire [SPW*GX_STATE_W-1:0] gx_stk_pw_states;
  output wire gx_stk_pw_last;
  output wire gx_stk_idle;
  output wire gx_stk_ready;
  output wire [GX_DEPTH_W-1:0] gx_stk_depth;

  integer i;
  integer b;

  // Sweep and generation state
  reg gx_stk_ready_q;
  reg [DD_AW-1:0] gx_stk_sw_ptr_q;
  reg [GEN_W-1:0] gx_stk_gen_q;
  reg [GEN_W-1:0] gx_stk_lap_gen_q;
  wire [GEN_W-1:0] gx_stk_gen_age = gx_stk_gen_q - gx_stk_lap_gen_q;
  wire gx_stk_gen_hold = gx_stk_gen_age >= GEN_QUARTER;

  assign gx_stk_ready = gx_stk_ready_q;
  assign gx_stk_op_ready = gx_stk_ready_q && !(gx_nfa_op_begin && gx_stk_gen_hold);
  wire gx_stk_op_fire = gx_nfa_op_valid && gx_stk_op_ready;
  wire [GEN_W-1:0] gx_stk_op_gen = gx_stk_gen_q + {{(GEN_W - 1) {1'b0}}, gx_nfa_op_begin};

  // Pick the marked slot of each dedup bank
  reg [1:0] gx_stk_lk_en;
  reg [DD_AW-1:0] gx_stk_lk_addr[0:1];
  reg [GX_STATE_W-1:0] gx_stk_lk_state[0:1];
  reg [SPW-1:0] gx_stk_lk_slot[0:1];
  always @* begin
    for (b = 0; b < 2; b = b + 1) begin
      gx_stk_lk_en[b] = 1'b0;
      gx_stk_lk_addr[b] = {DD_AW{1'b0}};
      gx_stk_lk_state[b] = {GX_STATE_W{1'b0}};
      gx_stk_lk_slot[b] = {SPW{1'b0}};
      for (i = SPW - 1; i >= 0; i = i - 1) begin
        if (gx_nfa_op_mask[i] && gx_nfa_op_marks[i] && gx_nfa_op_states[i*GX_STATE_W] == b[0]) begin
          gx_stk_lk_en[b] = gx_stk_op_fire;
          gx_stk_lk_state[b] = gx_nfa_op_states[i*GX_STATE_W+:GX_STATE_W];
          gx_stk_lk_addr[b] = gx_stk_lk_state[b][GX_STATE_W-1:1];
          gx_stk_lk_slot[b] = {SPW{1'b0}};
          gx_stk_lk_slot[b][i] = 1'b1;
        end
      end
    end
  end

  // Sweep reads only when both banks are free
  wire gx_stk_sw_rd = gx_stk_ready_q && !gx_stk_lk_en[0] && !gx_stk_lk_en[1];

  // Dedup banks
  reg [1:0] gx_stk_dd_we;
  reg [DD_AW-1:0] gx_stk_dd_waddr[0:1];
  reg [DD_W-1:0] gx_stk_dd_wdata[0:1];
  wire [DD_W-1:0] gx_stk_dd_rdata[0:1];
  genvar gb;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_dd
      gx_ram_1r1w #(
          .DEPTH(DD_WORDS),
          .WIDTH(DD_W),
          .AW   (DD_AW)
      ) u_dd (
          .clk  (clk),
          .re   (gx_stk_lk_en[gb] || gx_stk_sw_rd),
          .raddr(gx_stk_lk_en[gb] ? gx_stk_lk_addr[gb] : gx_stk_sw_ptr_q),
          .rdata(gx_stk_dd_rdata[gb]),
          .we   (gx_stk_dd_we[gb]),
          .waddr(gx_stk_dd_waddr[gb]),
          .wdata(gx_stk_dd_wdata[gb])
      );
    end
  endgenerate

  // Stage registers
  reg [SPW-1:0] gx_stk_dup_s2;
  reg [1:0] gx_stk_dd_ins;
  reg gx_stk_v_s1, gx_stk_v_s2, gx_stk_v_s3;
  reg gx_stk_begin_s1, gx_stk_begin_s2, gx_stk_begin_s3;
  reg gx_stk_commit_s1, gx_stk_commit_s2, gx_stk_commit_s3;
  reg gx_stk_pop_s1, gx_stk_pop_s2, gx_stk_pop_s3;
  reg gx_stk_reset_s1, gx_stk_reset_s2, gx_stk_reset_s3;
  reg [SPW-1:0] gx_stk_mask_s1, gx_stk_mask_s2, gx_stk_mask_s3;
  reg [SPW*GX_STATE_W-1:0] gx_stk_states_s1, gx_stk_states_s2, gx_stk_states_s3;
  reg [GEN_W-1:0] gx_stk_gen_s1, gx_stk_gen_s2;
  reg [1:0] gx_stk_lk_s1, gx_stk_lk_s2;
  reg [GX_STATE_W-1:0] gx_stk_lks_s1[0:1];
  reg [GX_STATE_W-1:0] gx_stk_lks_s2[0:1];
  reg [SPW-1:0] gx_stk_lkslot_s1[0:1];
  reg [SPW-1:0] gx_stk_lkslot_s2[0:1];
  reg gx_stk_sw_s1, gx_stk_sw_s2;
  reg [DD_AW-1:0] gx_stk_swa_s1, gx_stk_swa_s2;

  // Inserts of the last two cycles, per bank
  reg [1:0] gx_stk_ins1_v_q, gx_stk_ins2_v_q;
  reg [GX_STATE_W-1:0] gx_stk_ins1_st_q[0:1];
  reg [GX_STATE_W-1:0] gx_stk_ins2_st_q[0:1];
  reg [GEN_W-1:0] gx_stk_ins1_gen_q[0:1];
  reg [GEN_W-1:0] gx_stk_ins2_gen_q[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_stk_v_s1 <= 1'b0;
      gx_stk_v_s2 <= 1'b0;
      gx_stk_v_s3 <= 1'b0;
      gx_stk_lk_s1 <= 2'b00;
      gx_stk_lk_s2 <= 2'b00;
      gx_stk_sw_s1 <= 1'b0;
      gx_stk_sw_s2 <= 1'b0;
      gx_stk_ins1_v_q <= 2'b00;
      gx_stk_ins2_v_q <= 2'b00;
    end else begin
      gx_stk_v_s1 <= gx_stk_op_fire;
      gx_stk_v_s2 <= gx_stk_v_s1;
      gx_stk_v_s3 <= gx_stk_v_s2;
      gx_stk_lk_s1 <= gx_stk_lk_en;
      gx_stk_lk_s2 <= gx_stk_lk_s1;
      gx_stk_sw_s1 <= gx_stk_sw_rd;
      gx_stk_sw_s2 <= gx_stk_sw_s1;
      gx_stk_ins2_v_q <= gx_stk_ins1_v_q;
      gx_stk_ins1_v_q <= gx_stk_dd_ins;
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
    gx_stk_swa_s1 <= gx_stk_sw_ptr_q;
    gx_stk_begin_s2 <= gx_stk_begin_s1;
    gx_stk_commit_s2 <= gx_stk_commit_s1;
    gx_stk_pop_s2 <= gx_stk_pop_s1;
    gx_stk_reset_s2 <= gx_stk_reset_s1;
    gx_stk_mask_s2 <= gx_stk_mask_s1;
    gx_stk_states_s2 <= gx_stk_states_s1;
    gx_stk_gen_s2 <= gx_stk_gen_s1;
    gx_stk_swa_s2 <= gx_stk_swa_s1;
    gx_stk_begin_s3 <= gx_stk_begin_s2;
    gx_stk_commit_s3 <= gx_stk_commit_s2;
    gx_stk_pop_s3 <= gx_stk_pop_s2;
    gx_stk_reset_s3 <= gx_stk_reset_s2;
    gx_stk_mask_s3 <= gx_stk_mask_s2 & ~gx_stk_dup_s2;
    gx_stk_states_s3 <= gx_stk_states_s2;
    for (b = 0; b < 2; b = b + 1) begin
      gx_stk_lks_s1[b] <= gx_stk_lk_state[b];
      gx_stk_lkslot_s1[b] <= gx_stk_lk_slot[b];
      gx_stk_lks_s2[b] <= gx_stk_lks_s1[b];
      gx_stk_lkslot_s2[b] <= gx_stk_lkslot_s1[b];
      gx_stk_ins2_st_q[b] <= gx_stk_ins1_st_q[b];
      gx_stk_ins2_gen_q[b] <= gx_stk_ins1_gen_q[b];
      gx_stk_ins1_st_q[b] <= gx_stk_lks_s2[b];
      gx_stk_ins1_gen_q[b] <= gx_stk_gen_s2;
    end
  end

  // Decide duplicates and sweep clears
  reg gx_stk_hit;
  reg gx_stk_recent;
  always @* begin
    gx_stk_dup_s2 = {SPW{1'b0}};
    gx_stk_dd_ins = 2'b00;
    gx_stk_hit = 1'b0;
    gx_stk_recent = 1'b0;
    for (b = 0; b < 2; b = b + 1) begin
      gx_stk_dd_we[b] = 1'b0;
      gx_stk_dd_waddr[b] = gx_stk_sw_ptr_q;
      gx_stk_dd_wdata[b] = {DD_W{1'b0}};
      if (!gx_stk_ready_q) begin
        gx_stk_dd_we[b] = 1'b1;
      end else if (gx_stk_lk_s2[b]) begin
        gx_stk_hit = (gx_stk_dd_rdata[b][0] && gx_stk_dd_rdata[b][DD_W-1:1] == gx_stk_gen_s2) ||
            (gx_stk_ins1_v_q[b] && gx_stk_ins1_st_q[b] == gx_stk_lks_s2[b] &&
             gx_stk_ins1_gen_q[b] == gx_stk_gen_s2) ||
            (gx_stk_ins2_v_q[b] && gx_stk_ins2_st_q[b] == gx_stk_lks_s2[b] &&
             gx_stk_ins2_gen_q[b] == gx_stk_gen_s2);
        if (gx_stk_hit) gx_stk_dup_s2 = gx_stk_dup_s2 | gx_stk_lkslot_s2[b];
        gx_stk_dd_ins[b] = !gx_stk_hit;
        gx_stk_dd_we[b] = !gx_stk_hit;
        gx_stk_dd_waddr[b] = gx_stk_lks_s2[b][GX_STATE_W-1:1];
        gx_stk_dd_wdata[b] = {gx_stk_gen_s2, 1'b1};
      end else if (gx_stk_sw_s2) begin
        // Skip an entry inserted after the sweep read it
        gx_stk_recent = (gx_stk_ins1_v_q[b] && gx_stk_ins1_st_q[b][GX_STATE_W-1:1] == gx_stk_swa_s2) ||
            (gx_stk_ins2_v_q[b] && gx_stk_ins2_st_q[b][GX_STATE_W-1:1] == gx_stk_swa_s2);
        gx_stk_dd_we[b] = gx_stk_dd_rdata[b][0] && !gx_stk_recent &&
            gx_stk_sw_age(gx_stk_gen_q, gx_stk_dd_rdata[b][DD_W-1:1]);
        gx_stk_dd_waddr[b] = gx_stk_swa_s2;
      end
    end
  end

  function gx_stk_sw_age;
    input [GEN_W-1:0] now;
    input [GEN_W-1:0] then_gen;
    reg [GEN_W-1:0] age;
    begin
      age = now - then_gen;
      gx_stk_sw_age = age[GEN_W-1];
    end
  endfunction

  // Sweep pointer and laps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_stk_ready_q <= 1'b0;
      gx_stk_sw_ptr_q <= {DD_AW{1'b0}};
      gx_stk_gen_q <= {GEN_W{1'b0}};
      gx_stk_lap_gen_q <= {GEN_W{1'b0}};
    end else begin
      if (!gx_stk_ready_q) begin
        gx_stk_sw_ptr_q <= gx_stk_sw_ptr_q + 1'b1;
        if (&gx_stk_sw_ptr_q) gx_stk_ready_q <= 1'b1;
      end else if (gx_stk_sw_rd) begin
        gx_stk_sw_ptr_q <= gx_stk_sw_ptr_q + 1'b1;
        if (&gx_stk_sw_ptr_q) gx_stk_lap_gen_q <= gx_stk_op_fire ? gx_stk_op_gen : gx_stk_gen_q;
      end
      if (gx_stk_op_fire) gx_stk_gen_q <= gx_stk_op_gen;
    end
  end

  // Stack state
  reg [GX_DEPTH_W-1:0] gx_stk_top_q;
  reg [SL_AW-1:0] gx_stk_wptr_q;
  reg [USED_W-1:0] gx_stk_used_q;
  reg [USED_W-1:0] gx_stk_count_q;
  reg gx_stk_open_q;
  reg gx_stk_ovf_q;
  reg [SEQ_W-1:0] gx_stk_seq_q;
  reg [SPW*GX_STATE_W-1:0] gx_stk_asm_q;
  reg [2:0] gx_stk_fill_q;
  // Clamp a depth to the table, so no read falls past it
  function [GX_DEPTH_W-1:0] gx_stk_row;
    input [GX_DEPTH_W-1:0] depth;
    begin
      gx_stk_row = (depth > GX_DEPTH) ? GX_DEPTH[GX_DEPTH_W-1:0] : depth;
    end
  endfunction

  reg [SL_AW-1:0] gx_stk_seg_start_q[0:GX_DEPTH];
  reg [USED_W-1:0] gx_stk_seg_used_q[0:GX_DEPTH];
  reg gx_stk_cmev_q;
  reg [GX_DEPTH_W-1:0] gx_stk_cmdepth_q;

  // Compact the kept states behind the partial word
  reg [2:0] gx_stk_keep_n;
  reg [2*SPW*GX_STATE_W-1:0] gx_stk_line;
  reg [3:0] gx_stk_total;
  reg [2:0] gx_stk_pos;
  always @* begin
    gx_stk_line = {2 * SPW * GX_STATE_W{1'b0}};
    gx_stk_line[SPW*GX_STATE_W-1:0] = gx_stk_asm_q;
    gx_stk_pos = gx_stk_fill_q;
    gx_stk_keep_n = 3'd0;
    for (i = 0; i < SPW; i = i + 1) begin
      if (gx_stk_mask_s3[i]) begin
        gx_stk_line[gx_stk_pos*GX_STATE_W+:GX_STATE_W] = gx_stk_states_s3[i*GX_STATE_W+:GX_STATE_W];
        gx_stk_pos = gx_stk_pos + 1'b1;
        gx_stk_keep_n = gx_stk_keep_n + 1'b1;
      end
    end
    gx_stk_total = {1'b0, gx_stk_fill_q} + {1'b0, gx_stk_keep_n};
  end

  wire [USED_W:0] gx_stk_used_next = {1'b0, gx_stk_used_q} + {{(USED_W - 2) {1'b0}}, gx_stk_keep_n};
  // A begin takes effect ahead of the appends that share its operation
  wire gx_stk_open_eff = gx_stk_open_q || gx_stk_begin_s3;
  wire gx_stk_ovf_eff = gx_stk_ovf_q && !gx_stk_begin_s3;
  wire [USED_W-1:0] gx_stk_count_eff = gx_stk_begin_s3 ? {USED_W{1'b0}} : gx_stk_count_q;
  wire gx_stk_append = gx_stk_v_s3 && gx_stk_open_eff && !gx_stk_ovf_eff && gx_stk_keep_n != 3'd0;
  wire gx_stk_too_many = gx_stk_used_next > GX_ACTIVE;
  wire gx_stk_full_word = gx_stk_total >= SPW;

  // Format a memory word from packed states and a fill count
  function [WORD_W-1:0] gx_stk_word;
    input [SPW*GX_STATE_W-1:0] states;
    input [3:0] fill;
    integer k;
    begin
      for (k = 0; k < SPW; k = k + 1) begin
        gx_stk_word[k*SLOT_W+:SLOT_W] = {states[k*GX_STATE_W+:GX_STATE_W], k < fill};
      end
    end
  endfunction

  // State after this operation's appends
  wire gx_stk_take = gx_stk_append && !gx_stk_too_many;
  wire gx_stk_ovf_after = gx_stk_ovf_eff || (gx_stk_append && gx_stk_too_many);
  wire [USED_W-1:0] gx_stk_count_after =
      gx_stk_take ? gx_stk_count_eff + {{(USED_W - 3) {1'b0}}, gx_stk_keep_n} : gx_stk_count_eff;
  wire gx_stk_word_out = gx_stk_take && gx_stk_full_word;
  wire [SL_AW-1:0] gx_stk_wptr_after = gx_stk_wptr_q + gx_stk_word_out;
  wire [2:0] gx_stk_fill_after = !gx_stk_take ? gx_stk_fill_q :
      (gx_stk_full_word ? gx_stk_total[2:0] - SPW3 : gx_stk_total[2:0]);
  wire [SPW*GX_STATE_W-1:0] gx_stk_asm_after = !gx_stk_take ? gx_stk_asm_q :
      (gx_stk_full_word ? gx_stk_line[2*SPW*GX_STATE_W-1:SPW*GX_STATE_W] :
       gx_stk_line[SPW*GX_STATE_W-1:0]);
  wire gx_stk_flush = gx_stk_v_s3 && gx_stk_commit_s3 && gx_stk_fill_after != 3'd0;
  wire [SL_AW-1:0] gx_stk_wptr_end = gx_stk_wptr_after + gx_stk_flush;

  // A full word and the flushed partial word fall in different banks
  reg [1:0] gx_stk_sl_we;
  reg [SL_AW-2:0] gx_stk_sl_waddr[0:1];
  reg [WORD_W-1:0] gx_stk_sl_wdata[0:1];
  always @* begin
    for (b = 0; b < 2; b = b + 1) begin
      gx_stk_sl_we[b] = 1'b0;
      gx_stk_sl_waddr[b] = gx_stk_wptr_q[SL_AW-1:1];
      gx_stk_sl_wdata[b] = gx_stk_word(gx_stk_line[SPW*GX_STATE_W-1:0], SPW);
    end
    if (gx_stk_word_out) gx_stk_sl_we[gx_stk_wptr_q[0]] = 1'b1;
    if (gx_stk_flush) begin
      gx_stk_sl_we[gx_stk_wptr_after[0]] = 1'b1;
      gx_stk_sl_waddr[gx_stk_wptr_after[0]] = gx_stk_wptr_after[SL_AW-1:1];
      gx_stk_sl_wdata[gx_stk_wptr_after[0]] =
          gx_stk_word(gx_stk_asm_after, {1'b0, gx_stk_fill_after});
    end
  end

  always @(posedge clk) begin
    if (gx_stk_v_s3) gx_stk_asm_q <= gx_stk_asm_after;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_stk_top_q <= {GX_DEPTH_W{1'b0}};
      gx_stk_wptr_q <= {SL_AW{1'b0}};
      gx_stk_used_q <= {{(USED_W - 1) {1'b0}}, 1'b1};
      gx_stk_count_q <= {USED_W{1'b0}};
      gx_stk_open_q <= 1'b0;
      gx_stk_ovf_q <= 1'b0;
      gx_stk_seq_q <= {SEQ_W{1'b0}};
      gx_stk_fill_q <= 3'd0;
      gx_stk_cm_valid <= 1'b0;
      gx_stk_cm_ovf <= 1'b0;
      gx_stk_cm_count <= {USED_W{1'b0}};
      gx_stk_cmev_q <= 1'b0;
      gx_stk_cmdepth_q <= {GX_DEPTH_W{1'b0}};
      for (i = 0; i <= GX_DEPTH; i = i + 1) begin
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
          gx_stk_fill_q <= 3'd0;
          gx_stk_wptr_q <= gx_stk_wptr_end;
          gx_stk_top_q  <= gx_stk_top_q + 1'b1;
          if (gx_stk_top_q + 2 <= GX_DEPTH)
            gx_stk_seg_start_q[gx_stk_row(
                gx_stk_top_q+{{(GX_DEPTH_W-2) {1'b0}}, 2'd2}
            )] <= gx_stk_wptr_end;
          gx_stk_cm_valid <= 1'b1;
          gx_stk_cm_ovf <= gx_stk_ovf_after;
          gx_stk_cm_count <= gx_stk_count_after;
          gx_stk_cmev_q <= 1'b1;
          gx_stk_cmdepth_q <= gx_stk_top_q + 1'b1;
        end

        if (gx_stk_pop_s3) begin
          gx_stk_top_q  <= gx_stk_top_q - 1'b1;
          gx_stk_wptr_q <= gx_stk_seg_start_q[gx_stk_row(gx_stk_top_q)];
          gx_stk_used_q <= gx_stk_seg_used_q[gx_stk_row(gx_stk_top_q)];
        end

        if (gx_stk_reset_s3) begin
          gx_stk_top_q <= {GX_DEPTH_W{1'b0}};
          gx_stk_wptr_q <= {SL_AW{1'b0}};
          gx_stk_used_q <= {{(USED_W - 1) {1'b0}}, 1'b1};
          gx_stk_open_q <= 1'b0;
          gx_stk_fill_q <= 3'd0;
          gx_stk_seg_start_q[1] <= {SL_AW{1'b0}};
        end
      end
    end
  end

  assign gx_stk_depth = gx_stk_top_q;

  // Parent segment reader
  reg [1:0] gx_stk_rd_state_q;
  reg [GX_DEPTH_W-1:0] gx_stk_rd_depth_q;
  reg gx_stk_rd_live_q;
  reg [SEQ_W-1:0] gx_stk_rd_seq_q;
  reg [SL_AW-1:0] gx_stk_rp_q;
  reg gx_stk_rd_committed_q;
  reg gx_stk_p1_v_q, gx_stk_p2_v_q;
  reg gx_stk_p1_mem_q, gx_stk_p2_mem_q;
  reg gx_stk_p1_last_q, gx_stk_p2_last_q;
  reg [2:0] gx_stk_oq_count_q;
  reg [1:0] gx_stk_oq_rd_q;
  reg [1:0] gx_stk_oq_wr_q;
  reg [WORD_W:0] gx_stk_oq_q[0:OQ_DEPTH-1];
  wire [WORD_W-1:0] gx_stk_sl_rdata;

  wire [GX_DEPTH_W-1:0] gx_stk_rd_next = gx_stk_rd_depth_q + 1'b1;
  wire [SL_AW-1:0] gx_stk_rd_end =
      (gx_stk_rd_depth_q == GX_DEPTH) ? gx_stk_wptr_q : gx_stk_seg_start_q[gx_stk_row(
      gx_stk_rd_next
  )];
  wire gx_stk_oq_room = ({1'b0, gx_stk_oq_count_q} + gx_stk_p1_v_q + gx_stk_p2_v_q) < OQ_DEPTH;
  wire gx_stk_rd_streaming = gx_stk_rd_state_q == RD_LIVE;
  wire gx_stk_rd_limit_ok = gx_stk_rd_committed_q ? (gx_stk_rp_q != gx_stk_rd_end) :
      (gx_stk_rp_q != gx_stk_wptr_q);
  wire gx_stk_sl_re = gx_stk_rd_streaming && gx_stk_oq_room && gx_stk_rd_limit_ok;
  wire gx_stk_rd_empty_last = gx_stk_rd_streaming && gx_stk_oq_room && gx_stk_rd_committed_q &&
      (gx_stk_rp_q == gx_stk_rd_end);
  wire gx_stk_rd_is_last = gx_stk_rd_committed_q && (gx_stk_rp_q + 1'b1 == gx_stk_rd_end);
  wire gx_stk_rd_live_hit = gx_stk_cmev_q && gx_stk_cmdepth_q == gx_stk_rd_depth_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_stk_rd_state_q <= RD_IDLE;
      gx_stk_rd_depth_q <= {GX_DEPTH_W{1'b0}};
      gx_stk_rd_live_q <= 1'b0;
      gx_stk_rd_seq_q <= {SEQ_W{1'b0}};
      gx_stk_rp_q <= {SL_AW{1'b0}};
      gx_stk_rd_committed_q <= 1'b0;
      gx_stk_p1_v_q <= 1'b0;
      gx_stk_p2_v_q <= 1'b0;
      gx_stk_p1_mem_q <= 1'b0;
      gx_stk_p2_mem_q <= 1'b0;
      gx_stk_p1_last_q <= 1'b0;
      gx_stk_p2_last_q <= 1'b0;
    end else begin
      gx_stk_p1_v_q <= gx_stk_sl_re || gx_stk_rd_empty_last;
      gx_stk_p1_mem_q <= gx_stk_sl_re;
      gx_stk_p1_last_q <= gx_stk_rd_empty_last || (gx_stk_sl_re && gx_stk_rd_is_last);
      gx_stk_p2_v_q <= gx_stk_p1_v_q;
      gx_stk_p2_mem_q <= gx_stk_p1_mem_q;
      gx_stk_p2_last_q <= gx_stk_p1_last_q;
      case (gx_stk_rd_state_q)
        RD_IDLE: begin
          if (gx_nfa_rd_req) begin
            gx_stk_rd_state_q <= RD_SYNC;
            gx_stk_rd_depth_q <= gx_nfa_rd_depth;
            gx_stk_rd_live_q  <= gx_nfa_rd_live;
            gx_stk_rd_seq_q   <= gx_nfa_rd_seq;
          end
        end
        RD_SYNC: begin
          // Wait until the parent's segment has been opened
          if (!gx_stk_rd_live_q || gx_stk_seq_q == gx_stk_rd_seq_q) begin
            gx_stk_rd_state_q <= RD_LIVE;
            gx_stk_rp_q <= gx_stk_seg_start_q[gx_stk_row(gx_stk_rd_depth_q)];
            gx_stk_rd_committed_q <= !(gx_stk_rd_live_q && gx_stk_open_q &&
                                       gx_stk_top_q + 1'b1 == gx_stk_rd_depth_q);
          end
        end
        RD_LIVE: begin
          if (gx_stk_rd_live_hit) gx_stk_rd_committed_q <= 1'b1;
          if (gx_stk_sl_re) gx_stk_rp_q <= gx_stk_rp_q + 1'b1;
          if ((gx_stk_sl_re && gx_stk_rd_is_last) || gx_stk_rd_empty_last)
            gx_stk_rd_state_q <= RD_DONE;
        end
        default: begin
          if (gx_stk_pw_valid && gx_nfa_pw_ready && gx_stk_pw_last) gx_stk_rd_state_q <= RD_IDLE;
        end
      endcase
    end
  end

  wire [WORD_W-1:0] gx_stk_sl_bank_rdata[0:1];
  reg gx_stk_rbank_s1, gx_stk_rbank_s2;
  always @(posedge clk) begin
    gx_stk_rbank_s1 <= gx_stk_rp_q[0];
    gx_stk_rbank_s2 <= gx_stk_rbank_s1;
  end
  assign gx_stk_sl_rdata = gx_stk_sl_bank_rdata[gx_stk_rbank_s2];

  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_list
      gx_ram_1r1w #(
          .DEPTH(SL_BANK_WORDS),
          .WIDTH(WORD_W),
          .AW   (SL_AW - 1)
      ) u_list (
          .clk  (clk),
          .re   (gx_stk_sl_re && gx_stk_rp_q[0] == gb[0]),
          .raddr(gx_stk_rp_q[SL_AW-1:1]),
          .rdata(gx_stk_sl_bank_rdata[gb]),
          .we   (gx_stk_sl_we[gb]),
          .waddr(gx_stk_sl_waddr[gb]),
          .wdata(gx_stk_sl_wdata[gb])
      );
    end
  endgenerate

  // Parent word queue
  wire gx_stk_oq_push = gx_stk_p2_v_q;
  wire gx_stk_oq_pop = gx_stk_pw_valid && gx_nfa_pw_ready;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_stk_oq_count_q <= 3'd0;
      gx_stk_oq_rd_q <= 2'd0;
      gx_stk_oq_wr_q <= 2'd0;
    end else begin
      gx_stk_oq_count_q <= gx_stk_oq_count_q + gx_stk_oq_push - gx_stk_oq_pop;
      if (gx_stk_oq_push) gx_stk_oq_wr_q <= gx_stk_oq_wr_q + 1'b1;
      if (gx_stk_oq_pop) gx_stk_oq_rd_q <= gx_stk_oq_rd_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gx_stk_oq_push)
      gx_stk_oq_q[gx_stk_oq_wr_q] <= {
        gx_stk_p2_last_q, gx_stk_p2_mem_q ? gx_stk_sl_rdata : {WORD_W{1'b0}}
      };
  end

  wire [WORD_W:0] gx_stk_oq_head = gx_stk_oq_q[gx_stk_oq_rd_q];
  assign gx_stk_pw_valid = gx_stk_oq_count_q != 3'd0;
  assign gx_stk_pw_last  = gx_stk_oq_head[WORD_W];
  genvar gs;
  generate
    for (gs = 0; gs < SPW; gs = gs + 1) begin : g_pw
      assign gx_stk_pw_mask[gs] = gx_stk_oq_head[gs*SLOT_W];
      assign gx_stk_pw_states[gs*GX_STATE_W+:GX_STATE_W] = gx_stk_oq_head[gs*SLOT_W+1+:GX_STATE_W];
    end
  endgenerate

  assign gx_stk_idle = !gx_stk_v_s1 && !gx_stk_v_s2 && !gx_stk_v_s3 &&
      gx_stk_rd_state_q == RD_IDLE && gx_stk_oq_count_q == 3'd0;

endmodule
