// Checker of the active-state stack
module gx_stk_chk #(
    parameter STATE_W = 14,
    parameter SPW = 8,
    parameter DBANKS = 8,
    parameter DEPTH_W = 9,
    parameter DEPTH = 256,
    parameter ACTIVE = 8192,
    parameter USED_W = 14,
    parameter SL_AW = 11,
    parameter SL_WORDS = 1281,
    parameter DD_WORDS = 512,
    parameter DD_AW = 9,
    parameter DD_W = 64,
    parameter DD_PACK = 4,
    parameter DD_SEL_W = 2,
    parameter GEN_W = 15
) (
    input wire clk,
    input wire rst_n,
    input wire gx_nfa_op_valid,
    input wire gx_stk_op_ready,
    input wire gx_nfa_op_begin,
    input wire gx_nfa_op_commit,
    input wire gx_nfa_op_pop,
    input wire gx_nfa_op_reset,
    input wire [SPW-1:0] gx_nfa_op_mask,
    input wire [SPW-1:0] gx_nfa_op_marks,
    input wire [SPW*STATE_W-1:0] gx_nfa_op_states,
    input wire gx_stk_cm_valid,
    input wire [USED_W-1:0] gx_stk_cm_count,
    input wire gx_nfa_rd_req,
    input wire gx_stk_pw_valid,
    input wire gx_stk_ready,
    input wire gx_stk_idle,
    input wire [DEPTH_W-1:0] gx_stk_depth,
    input wire gx_stk_v_s1,
    input wire gx_stk_v_s2,
    input wire gx_stk_v_s3,
    input wire gx_stk_pop_s3,
    input wire gx_stk_commit_s3,
    input wire gx_stk_open_q,
    input wire [USED_W-1:0] gx_stk_used_q,
    input wire [SL_AW-1:0] gx_stk_wptr_q,
    input wire gx_stk_gen_hold,
    input wire [DBANKS-1:0] gx_stk_lk_s2,
    input wire [DBANKS-1:0] gx_stk_sw_s2,
    input wire [SPW-1:0] gx_stk_mask_s2,
    input wire [SPW-1:0] gx_stk_dup_s2,
    input wire gx_stk_word_out,
    input wire gx_stk_flush,
    input wire [SL_AW-1:0] gx_stk_wptr_after,
    input wire [DEPTH_W-1:0] gx_stk_top_q,
    input wire [DEPTH_W-1:0] gx_stk_rd_depth_q,
    input wire gx_stk_rd_idle,
    input wire gx_stk_cmev_q,
    input wire [DEPTH_W-1:0] gx_stk_cmdepth_q,
    input wire [GEN_W-1:0] gx_stk_gen_q,
    input wire [GEN_W-1:0] gx_stk_gen_s2,
    input wire [DBANKS-1:0] gx_stk_dd_we,
    input wire [DD_AW-1:0] gx_stk_dd_waddr[DBANKS],
    input wire [DD_W-1:0] gx_stk_dd_wdata[DBANKS],
    input wire [DD_W-1:0] gx_stk_dd_view[DBANKS],
    input wire [DD_AW-1:0] gx_stk_dda_s2[DBANKS],
    input wire [DD_SEL_W-1:0] gx_stk_lke_s2[DBANKS]
);

  localparam DB_W = $clog2(DBANKS);

  wire op_fire = gx_nfa_op_valid && gx_stk_op_ready;

  // Marked slots per dedup bank
  logic [DBANKS-1:0] marked_once;
  logic [DBANKS-1:0] marked_twice;
  always_comb begin
    marked_once  = '0;
    marked_twice = '0;
    for (int i = 0; i < SPW; i++) begin
      if (gx_nfa_op_mask[i] && gx_nfa_op_marks[i]) begin
        automatic int bank = int'(gx_nfa_op_states[i*STATE_W+:DB_W]);
        if (marked_once[bank]) marked_twice[bank] = 1'b1;
        marked_once[bank] = 1'b1;
      end
    end
  end

  // Operations
  op_bank_limit :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire |-> marked_twice == '0);
  op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_op_valid && !gx_stk_op_ready |=> gx_nfa_op_valid && $stable(
      {gx_nfa_op_begin, gx_nfa_op_commit, gx_nfa_op_pop, gx_nfa_op_reset, gx_nfa_op_mask}
  ));
  op_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire |-> gx_stk_ready);
  begin_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_fire && gx_nfa_op_begin |-> !gx_stk_gen_hold);
  pop_reset_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_fire && (gx_nfa_op_pop || gx_nfa_op_reset) |-> gx_nfa_op_mask == '0 &&
      !gx_nfa_op_begin && !gx_nfa_op_commit);
  ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) gx_stk_ready |=> gx_stk_ready);

  // Post-reset sweep, one word per bank and cycle
  int unsigned sweep_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_cycles <= 0;
    else if (!gx_stk_ready) sweep_cycles <= sweep_cycles + 1;
  end
  sweep_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_cycles <= DD_WORDS);

  // Stack invariants
  pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_v_s3 && gx_stk_pop_s3 |-> gx_stk_depth != '0 && !gx_stk_open_q);
  commit_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_v_s3 && gx_stk_commit_s3 |-> gx_stk_depth < DEPTH);
  depth_limit :
  assert property (@(posedge clk) disable iff (!rst_n) gx_stk_depth <= DEPTH);
  capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_used_q >= 1 && gx_stk_used_q <= ACTIVE);
  list_limit :
  assert property (@(posedge clk) disable iff (!rst_n) gx_stk_wptr_q <= SL_WORDS);
  commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gx_stk_cm_valid |=> !gx_stk_cm_valid);
  commit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_cm_valid |-> gx_stk_cm_count < ACTIVE);

  // A full word and the tail word of one cycle land in different list banks
  list_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_word_out && gx_stk_flush |-> gx_stk_wptr_after[0] != gx_stk_wptr_q[0]);

  // Dedup drops only marked slots, and lookups and sweep clears never meet in one bank
  dup_marked_only :
  assert property (@(posedge clk) disable iff (!rst_n) (gx_stk_dup_s2 & ~gx_stk_mask_s2) == '0);
  sweep_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (gx_stk_lk_s2 & gx_stk_sw_s2) == '0);

  // Mirror each dedup bank, written in the cycle the bank is
  localparam ENTRY_W = GEN_W + 1;
  localparam [GEN_W-1:0] STALE = (1 << (GEN_W - 1)) - 3;
  logic [DD_W-1:0] dd_mirror[DBANKS][DD_WORDS];
  always_ff @(posedge clk) begin
    for (int b = 0; b < DBANKS; b++)
    if (gx_stk_dd_we[b]) dd_mirror[b][gx_stk_dd_waddr[b]] <= gx_stk_dd_wdata[b];
  end

  // Build the word an insert must write
  function automatic logic [DD_W-1:0] inserted(input logic [DD_W-1:0] view,
                                               input logic [DD_SEL_W-1:0] entry,
                                               input logic [GEN_W-1:0] gen);
    inserted = view;
    inserted[int'(entry)*ENTRY_W+:ENTRY_W] = {gen, 1'b1};
  endfunction

  // Check that a sweep write leaves each entry as it was or clears a stale one
  function automatic bit swept_ok(input logic [DD_W-1:0] view, input logic [DD_W-1:0] written,
                                  input logic [GEN_W-1:0] gen);
    swept_ok = 1'b1;
    for (int k = 0; k < DD_PACK; k++) begin
      automatic logic [ENTRY_W-1:0] old_entry = view[k*ENTRY_W+:ENTRY_W];
      automatic logic [ENTRY_W-1:0] new_entry = written[k*ENTRY_W+:ENTRY_W];
      automatic logic [GEN_W-1:0] age = gen - old_entry[ENTRY_W-1:1];
      if (new_entry != old_entry && !(new_entry == '0 && old_entry[0] && age >= STALE))
        swept_ok = 1'b0;
    end
  endfunction

  // S2 sees every write to its word issued before it, and a write changes only its own entries
  for (genvar gb = 0; gb < DBANKS; gb++) begin : g_bank
    dd_view_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      gx_stk_lk_s2[gb] || gx_stk_sw_s2[gb] |->
        gx_stk_dd_view[gb] == dd_mirror[gb][gx_stk_dda_s2[gb]]);
    dd_insert_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      gx_stk_lk_s2[gb] && gx_stk_dd_we[gb] |-> gx_stk_dd_waddr[gb] == gx_stk_dda_s2[gb] &&
        gx_stk_dd_wdata[gb] == inserted(gx_stk_dd_view[gb], gx_stk_lke_s2[gb], gx_stk_gen_s2));
    dd_sweep_stale_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      gx_stk_sw_s2[gb] && gx_stk_dd_we[gb] |-> gx_stk_dd_waddr[gb] == gx_stk_dda_s2[gb] &&
        swept_ok(gx_stk_dd_view[gb], gx_stk_dd_wdata[gb], gx_stk_gen_q));
    dd_entry_in_word :
    assert property (@(posedge clk) disable iff (!rst_n)
      gx_stk_lk_s2[gb] |-> int'(gx_stk_lke_s2[gb]) < DD_PACK);
  end

  // A read names an open depth of the table
  read_depth_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    !gx_stk_rd_idle |-> gx_stk_rd_depth_q != '0 && gx_stk_rd_depth_q <= DEPTH);

  // Idle holds nothing and is offered nothing
  idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_idle |-> !gx_nfa_op_valid && !gx_nfa_rd_req && !gx_stk_v_s1 && !gx_stk_v_s2 &&
      !gx_stk_v_s3 && !gx_stk_cm_valid && !gx_stk_pw_valid && gx_stk_rd_idle);
  idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !gx_nfa_op_valid && !gx_nfa_rd_req && !gx_stk_v_s1 && !gx_stk_v_s2 && !gx_stk_v_s3 &&
      !gx_stk_cm_valid && gx_stk_rd_idle |-> gx_stk_idle);

endmodule

// Checker of the state list and parent reader
module gx_stk_list_chk #(
    parameter SL_AW = 11,
    parameter DEPTH_W = 9,
    parameter WORD_W = 120,
    parameter SPW = 8,
    parameter STATE_W = 14
) (
    input wire clk,
    input wire rst_n,
    input wire gx_nfa_rd_req,
    input wire gx_stk_pw_valid,
    input wire gx_nfa_pw_ready,
    input wire gx_stk_pw_last,
    input wire [SPW-1:0] gx_stk_pw_mask,
    input wire [SPW*STATE_W-1:0] gx_stk_pw_states,
    input wire gx_stk_full_we,
    input wire [SL_AW-1:0] gx_stk_full_addr,
    input wire gx_stk_tail_we,
    input wire [SL_AW-1:0] gx_stk_tail_addr,
    input wire [SL_AW-1:0] gx_stk_wptr_q,
    input wire [1:0] gx_stk_rd_state_q,
    input wire gx_stk_rd_live_q,
    input wire gx_stk_rd_committed_q,
    input wire gx_stk_rd_live_hit,
    input wire [SL_AW-1:0] gx_stk_rp_q,
    input wire [SL_AW-1:0] gx_stk_rd_end,
    input wire gx_stk_fw_re,
    input wire gx_stk_sl_re,
    input wire gx_stk_fw_hit,
    input wire gx_stk_ram_busy,
    input wire [2:0] gx_stk_oq_count_q,
    input wire gx_stk_oq_push,
    input wire gx_stk_p1_v_q,
    input wire gx_stk_p2_v_q
);

  localparam [1:0] RD_IDLE = 2'd0;
  localparam [1:0] RD_SYNC = 2'd1;
  localparam [1:0] RD_LIVE = 2'd2;
  localparam [1:0] RD_DONE = 2'd3;

  wire rd_any = gx_stk_fw_re || gx_stk_sl_re;

  // Requests come one at a time
  request_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_rd_req |-> gx_stk_rd_state_q == RD_IDLE);

  // Writes go to the write pointer and the word after it
  full_at_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_full_we |-> gx_stk_full_addr == gx_stk_wptr_q);
  tail_after_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_tail_we |-> gx_stk_tail_addr == gx_stk_wptr_q + SL_AW'(gx_stk_full_we));

  // Reads stay behind the writes of a live segment and inside a committed one
  live_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_any && !gx_stk_rd_committed_q && !gx_stk_rd_live_hit |-> gx_stk_rp_q < gx_stk_wptr_q);
  committed_read_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_any && (gx_stk_rd_committed_q || gx_stk_rd_live_hit) |->
      gx_stk_rp_q < gx_stk_rd_end && gx_stk_rd_end <= gx_stk_wptr_q);
  read_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(gx_stk_fw_re && gx_stk_sl_re));
  buffer_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) gx_stk_fw_re |-> gx_stk_fw_hit &&
      !gx_stk_ram_busy);

  // A commit of the segment being read lands only on a live read that waits for it
  read_end_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_rd_state_q == RD_LIVE && gx_stk_rd_committed_q |-> !gx_stk_rd_live_hit);
  sibling_end_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_rd_state_q == RD_SYNC && !gx_stk_rd_live_q |-> !gx_stk_rd_live_hit);

  // Parent word queue
  oq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_oq_count_q + 3'(gx_stk_p1_v_q) + 3'(gx_stk_p2_v_q) <= 3'd4);
  oq_one_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_p2_v_q |-> !gx_stk_fw_re);
  pw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_pw_valid && !gx_nfa_pw_ready |=> gx_stk_pw_valid);
  pw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_pw_valid && !gx_nfa_pw_ready |=> $stable(
      {gx_stk_pw_mask, gx_stk_pw_states, gx_stk_pw_last}
  ));
  pw_only_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_pw_valid |-> gx_stk_rd_state_q == RD_LIVE || gx_stk_rd_state_q == RD_DONE);
  last_ends_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_pw_valid && gx_nfa_pw_ready && gx_stk_pw_last |-> gx_stk_rd_state_q == RD_DONE);

endmodule

bind gx_stk gx_stk_chk #(
    .STATE_W(STATE_W),
    .SPW(SPW),
    .DBANKS(DBANKS),
    .DEPTH_W(DEPTH_W),
    .DEPTH(DEPTH),
    .ACTIVE(ACTIVE),
    .USED_W(USED_W),
    .SL_AW(SL_AW),
    .SL_WORDS(SL_WORDS),
    .DD_WORDS(DD_WORDS),
    .DD_AW(DD_AW),
    .DD_W(DD_W),
    .DD_PACK(DD_PACK),
    .DD_SEL_W(DD_SEL_W),
    .GEN_W(GEN_BITS)
) u_gx_stk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gx_nfa_op_valid(gx_nfa_op_valid),
    .gx_stk_op_ready(gx_stk_op_ready),
    .gx_nfa_op_begin(gx_nfa_op_begin),
    .gx_nfa_op_commit(gx_nfa_op_commit),
    .gx_nfa_op_pop(gx_nfa_op_pop),
    .gx_nfa_op_reset(gx_nfa_op_reset),
    .gx_nfa_op_mask(gx_nfa_op_mask),
    .gx_nfa_op_marks(gx_nfa_op_marks),
    .gx_nfa_op_states(gx_nfa_op_states),
    .gx_stk_cm_valid(gx_stk_cm_valid),
    .gx_stk_cm_count(gx_stk_cm_count),
    .gx_nfa_rd_req(gx_nfa_rd_req),
    .gx_stk_pw_valid(gx_stk_pw_valid),
    .gx_stk_ready(gx_stk_ready),
    .gx_stk_idle(gx_stk_idle),
    .gx_stk_depth(gx_stk_depth),
    .gx_stk_v_s1(gx_stk_v_s1),
    .gx_stk_v_s2(gx_stk_v_s2),
    .gx_stk_v_s3(gx_stk_v_s3),
    .gx_stk_pop_s3(gx_stk_pop_s3),
    .gx_stk_commit_s3(gx_stk_commit_s3),
    .gx_stk_open_q(gx_stk_open_q),
    .gx_stk_used_q(gx_stk_used_q),
    .gx_stk_wptr_q(gx_stk_wptr_q),
    .gx_stk_gen_hold(gx_stk_gen_hold),
    .gx_stk_lk_s2(gx_stk_lk_s2),
    .gx_stk_sw_s2(gx_stk_sw_s2),
    .gx_stk_mask_s2(gx_stk_mask_s2),
    .gx_stk_dup_s2(gx_stk_dup_s2),
    .gx_stk_word_out(gx_stk_word_out),
    .gx_stk_flush(gx_stk_flush),
    .gx_stk_wptr_after(gx_stk_wptr_after),
    .gx_stk_top_q(gx_stk_top_q),
    .gx_stk_rd_depth_q(gx_stk_rd_depth_q),
    .gx_stk_rd_idle(gx_stk_rd_idle),
    .gx_stk_cmev_q(gx_stk_cmev_q),
    .gx_stk_cmdepth_q(gx_stk_cmdepth_q),
    .gx_stk_gen_q(gx_stk_gen_q),
    .gx_stk_gen_s2(gx_stk_gen_s2),
    .gx_stk_dd_we(gx_stk_dd_we),
    .gx_stk_dd_waddr(gx_stk_dd_waddr),
    .gx_stk_dd_wdata(gx_stk_dd_wdata),
    .gx_stk_dd_view(gx_stk_dd_view),
    .gx_stk_dda_s2(gx_stk_dda_s2),
    .gx_stk_lke_s2(gx_stk_lke_s2)
);

bind gx_stk_list gx_stk_list_chk #(
    .SL_AW(SL_AW),
    .DEPTH_W(DEPTH_W),
    .WORD_W(WORD_W),
    .SPW(SPW),
    .STATE_W(STATE_W)
) u_gx_stk_list_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gx_nfa_rd_req(gx_nfa_rd_req),
    .gx_stk_pw_valid(gx_stk_pw_valid),
    .gx_nfa_pw_ready(gx_nfa_pw_ready),
    .gx_stk_pw_last(gx_stk_pw_last),
    .gx_stk_pw_mask(gx_stk_pw_mask),
    .gx_stk_pw_states(gx_stk_pw_states),
    .gx_stk_full_we(gx_stk_full_we),
    .gx_stk_full_addr(gx_stk_full_addr),
    .gx_stk_tail_we(gx_stk_tail_we),
    .gx_stk_tail_addr(gx_stk_tail_addr),
    .gx_stk_wptr_q(gx_stk_wptr_q),
    .gx_stk_rd_state_q(gx_stk_rd_state_q),
    .gx_stk_rd_live_q(gx_stk_rd_live_q),
    .gx_stk_rd_committed_q(gx_stk_rd_committed_q),
    .gx_stk_rd_live_hit(gx_stk_rd_live_hit),
    .gx_stk_rp_q(gx_stk_rp_q),
    .gx_stk_rd_end(gx_stk_rd_end),
    .gx_stk_fw_re(gx_stk_fw_re),
    .gx_stk_sl_re(gx_stk_sl_re),
    .gx_stk_fw_hit(gx_stk_fw_hit),
    .gx_stk_ram_busy(gx_stk_ram_busy),
    .gx_stk_oq_count_q(gx_stk_oq_count_q),
    .gx_stk_oq_push(gx_stk_oq_push),
    .gx_stk_p1_v_q(gx_stk_p1_v_q),
    .gx_stk_p2_v_q(gx_stk_p2_v_q)
);
