// Checker and step timer of the NFA step engine
module gx_nfa_chk #(
    parameter STATE_W = 14,
    parameter QID_W = 12,
    parameter SPW = 8,
    parameter LANES = 8,
    parameter DBANKS = 8,
    parameter NSTEP = 2,
    parameter STEP_W = 1,
    parameter USED_W = 14,
    parameter AQ_IW = (SPW >= 8) ? 6 : 5
) (
    input wire clk,
    input wire rst_n,
    input wire gx_prd_te_valid,
    input wire gx_nfa_te_ready,
    input wire [2:0] gx_prd_te_kind,
    input wire gx_nfa_ae_valid,
    input wire gx_res_ae_ready,
    input wire [1:0] gx_nfa_ae_kind,
    input wire [QID_W-1:0] gx_nfa_ae_state,
    input wire [24:0] gx_nfa_ae_off,
    input wire [1:0] gx_nfa_ae_status,
    input wire [3:0] gx_nfa_ae_code,
    input wire gx_nfa_tbl_ack,
    input wire [511:0] gx_nfa_tbl_rdata,
    input wire gx_nfa_table_fault,
    input wire gx_nfa_credit_ret,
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
    input wire gx_stk_pw_valid,
    input wire gx_nfa_pw_ready,
    input wire gx_nfa_rd_req,
    input wire gx_nfa_fr_newest_q,
    input wire gx_nfa_launch,
    input wire [5:0] gx_nfa_launch_preds,
    input wire gx_nfa_pred_write,
    input wire gx_nfa_launch_stream,
    input wire [STEP_W-1:0] gx_nfa_launch_step,
    input wire gx_nfa_is_active_q,
    input wire gx_nfa_is_stk_q,
    input wire gx_nfa_is_take,
    input wire gx_nfa_is_finish,
    input wire [SPW-1:0] gx_nfa_is_mask_q,
    input wire [STEP_W-1:0] gx_nfa_is_step_q,
    input wire gx_nfa_is_pend_q,
    input wire [2:0] gx_nfa_is_tag_q,
    input wire gx_nfa_is_need,
    input wire gx_nfa_is_stream_q,
    input wire gx_nfa_is_broken_q,
    input wire [1:0] gx_nfa_is_pseq_q,
    input wire gx_nfa_sc_head_ok,
    input wire [1:0] gx_nfa_cap_seq,
    input wire [1:0] gx_nfa_sc_seg,
    input wire gx_nfa_sc_open_q,
    input wire gx_nfa_sc_intact,
    input wire gx_nfa_dv_valid,
    input wire [2:0] gx_nfa_dv_tag,
    input wire [SPW-1:0] gx_nfa_dv_dup,
    input wire [NSTEP-1:0] gx_nfa_pb_busy_q,
    input wire [3:0] gx_nfa_commits_owed_q,
    input wire [3:0] gx_nfa_ends_owed_q,
    input wire [2:0] gx_nfa_ev_kind,
    input wire [1:0] gx_nfa_tq_count_q,
    input wire gx_nfa_tq_push,
    input wire gx_nfa_tq_pop,
    input wire [3:0] gx_nfa_bq_count_q,
    input wire gx_nfa_bq_push,
    input wire gx_nfa_bq_pop,
    input wire [AQ_IW:0] gx_nfa_aq_count,
    input wire [3:0] gx_nfa_oc_count_q,
    input wire [3:0] gx_nfa_rs_count_q,
    input wire gx_nfa_step_close,
    input wire [STEP_W-1:0] gx_nfa_take_step,
    input wire gx_nfa_resolve,
    input wire gx_nfa_commit_sent,
    input wire [USED_W-1:0] gx_stk_cm_count,
    input wire gx_nfa_idle
);

  localparam [1:0] AE_ACCEPT = 2'd1;
  localparam [1:0] AE_DOC_END = 2'd2;
  localparam [1:0] AE_EXC = 2'd3;
  localparam [2:0] TE_START = 3'd2;
  localparam [2:0] TE_DOC_END = 3'd4;
  localparam BQ_DEPTH = 8;
  localparam OC_DEPTH = 8;
  localparam AQ_DEPTH = 1 << AQ_IW;
  localparam IQ_DEPTH = 8;
  localparam OF_DEPTH = 8;
  localparam PQ_DEPTH = 8;
  localparam SV_DEPTH = IQ_DEPTH + PQ_DEPTH;
  localparam BOUND = 16;

  wire op_fire = gx_nfa_op_valid && gx_stk_op_ready;
  integer i;
  integer b;

  // Marked slots of one operation, per dedup bank
  reg [SPW:0] marked_in_bank[0:DBANKS-1];
  reg one_per_bank;
  always @* begin
    one_per_bank = 1'b1;
    for (b = 0; b < DBANKS; b = b + 1) begin
      marked_in_bank[b] = '0;
      for (i = 0; i < SPW; i = i + 1)
      if (gx_nfa_op_mask[i] && gx_nfa_op_marks[i] &&
          (gx_nfa_op_states[i*STATE_W+:STATE_W] % DBANKS) == b)
        marked_in_bank[b] = marked_in_bank[b] + 1'b1;
      if (marked_in_bank[b] > 1) one_per_bank = 1'b0;
    end
  end

  // Accept event handshake
  ae_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_ae_valid && !gx_res_ae_ready |=> gx_nfa_ae_valid);
  ae_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_ae_valid && !gx_res_ae_ready |=> $stable(
      gx_nfa_ae_kind
  ) && $stable(
      gx_nfa_ae_state
  ) && $stable(
      gx_nfa_ae_off
  ) && $stable(
      gx_nfa_ae_status
  ) && $stable(
      gx_nfa_ae_code
  ));
  ae_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_ae_valid |-> gx_nfa_ae_kind != 2'd0);

  // Each accepting state once per document, nothing after the document's exception
  reg [(1<<QID_W)-1:0] sent_q;
  reg exc_sent_q;
  wire ae_fire = gx_nfa_ae_valid && gx_res_ae_ready;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      exc_sent_q <= 1'b0;
    end else if (ae_fire) begin
      if (gx_nfa_ae_kind == AE_DOC_END) begin
        sent_q <= '0;
        exc_sent_q <= 1'b0;
      end else if (gx_nfa_ae_kind == AE_ACCEPT) begin
        sent_q[gx_nfa_ae_state] <= 1'b1;
      end else if (gx_nfa_ae_kind == AE_EXC) begin
        exc_sent_q <= 1'b1;
      end
    end
  end
  ae_accept_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    ae_fire && gx_nfa_ae_kind == AE_ACCEPT |-> !sent_q[gx_nfa_ae_state]);
  ae_exc_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    ae_fire && gx_nfa_ae_kind == AE_EXC |-> !exc_sent_q);
  ae_nothing_after_exc :
  assert property (@(posedge clk) disable iff (!rst_n)
    ae_fire && exc_sent_q |-> gx_nfa_ae_kind == AE_DOC_END);

  // Stack operation handshake
  op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_op_valid && !gx_stk_op_ready |=> gx_nfa_op_valid);
  op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_op_valid && !gx_stk_op_ready |=> $stable(
      gx_nfa_op_begin
  ) && $stable(
      gx_nfa_op_commit
  ) && $stable(
      gx_nfa_op_pop
  ) && $stable(
      gx_nfa_op_reset
  ) && $stable(
      gx_nfa_op_mask
  ) && $stable(
      gx_nfa_op_marks
  ) && $stable(
      gx_nfa_op_states
  ));
  op_one_marked_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_op_valid |-> one_per_bank);
  op_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_op_valid |-> gx_nfa_op_mask != {SPW{1'b0}} || gx_nfa_op_begin || gx_nfa_op_commit ||
      gx_nfa_op_pop || gx_nfa_op_reset);
  op_pop_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_op_valid && (gx_nfa_op_pop || gx_nfa_op_reset) |->
      gx_nfa_op_mask == {SPW{1'b0}} && !gx_nfa_op_begin && !gx_nfa_op_commit);

  // Parent words are taken only while a step reads the stack
  pw_ready_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_pw_ready |-> gx_nfa_is_active_q && gx_nfa_is_stk_q);
  rd_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_rd_req |=> !gx_nfa_rd_req);

  // A first child reads its parent from the stack only after the parent's commit has left,
  // and otherwise streams it
  rd_live_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_launch && gx_nfa_fr_newest_q |-> gx_nfa_commits_owed_q == 4'd0 || gx_nfa_launch_stream);

  // A streaming child whose parent's capture lost a word must fall back to the stack, also
  // when the word was lost in its launch cycle
  stream_loss_noted :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_is_active_q && gx_nfa_is_stream_q && gx_nfa_sc_seg == gx_nfa_is_pseq_q &&
      !gx_nfa_sc_intact |-> gx_nfa_is_broken_q);

  // A streaming child that waits for its parent's next word and has not fallen back waits
  // only while that word can still come: the parent's segment has not begun or is still open
  stream_wait_fed :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_is_need && gx_nfa_is_stream_q && !gx_nfa_sc_head_ok && !gx_nfa_is_broken_q |->
      gx_nfa_cap_seq + 2'd1 == gx_nfa_is_pseq_q ||
      (gx_nfa_sc_seg == gx_nfa_is_pseq_q && gx_nfa_sc_open_q));

  // Steps launch into free predicate banks and issue one at a time
  launch_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_launch |-> !gx_nfa_pb_busy_q[gx_nfa_launch_step]);
  launch_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_launch |-> !gx_nfa_is_active_q);
  close_bank_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_step_close |-> gx_nfa_pb_busy_q[gx_nfa_take_step]);
  owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_commits_owed_q <= NSTEP + 1 && gx_nfa_ends_owed_q <= BQ_DEPTH + 1);

  // Queues
  tq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_tq_count_q <= 2'd2);
  tq_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_tq_pop |-> gx_nfa_tq_count_q != 2'd0);
  tq_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_tq_push |-> gx_nfa_tq_count_q != 2'd2);
  bq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_bq_count_q <= BQ_DEPTH);
  bq_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_bq_push |-> gx_nfa_bq_count_q != BQ_DEPTH);
  bq_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_bq_pop |-> gx_nfa_bq_count_q != 4'd0);
  aq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_aq_count <= AQ_DEPTH);
  oc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_oc_count_q <= OC_DEPTH);
  oc_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_step_close |-> gx_nfa_oc_count_q != OC_DEPTH);
  rs_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_rs_count_q <= OC_DEPTH);
  resolve_filled :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_resolve |-> gx_nfa_oc_count_q != 4'd0);

  // Lane queues, read through the lanes' own registers
  genvar gl;
  genvar gs;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane_chk
      iq_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
        g_lane[gl].u_lane.gx_nfa_iq_count_q <= IQ_DEPTH);
      iq_push_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
        gx_nfa_is_take |-> g_lane[gl].u_lane.gx_nfa_iq_ready);
      pq_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
        g_lane[gl].u_lane.gx_nfa_pq_count_q <= PQ_DEPTH);
      for (gs = 0; gs < NSTEP; gs = gs + 1) begin : g_step_chk
        of_no_overflow :
        assert property (@(posedge clk) disable iff (!rst_n)
          g_lane[gl].u_lane.gx_nfa_of_count_q[gs] <= OF_DEPTH);
        pend_no_wrap :
        assert property (@(posedge clk) disable iff (!rst_n)
          g_lane[gl].u_lane.gx_nfa_pend_q[gs] <= 6'd40);
        offer_packed :
        assert property (@(posedge clk) disable iff (!rst_n)
          g_lane[gl].u_lane.u_offer.g_offer[gs].gx_nfa_rf_v_q[1] |->
            g_lane[gl].u_lane.u_offer.g_offer[gs].gx_nfa_rf_v_q[0]);
      end
    end
  endgenerate

  // Verdict FIFO takes, those from a FIFO that held a verdict and those while another came
  int unsigned sv_takes[0:LANES*LANES-1];
  int unsigned sv_queued[0:LANES*LANES-1];
  int unsigned sv_passing[0:LANES*LANES-1];
  int unsigned sv_fill[0:LANES*LANES-1];

  // Verdicts published to each lane by each owner and not yet taken, kept below
  int unsigned open_q[0:LANES*LANES-1];

  // Verdict FIFOs of spread states: a lane never takes its own verdicts, and a FIFO holds at
  // most the states of its owner that wait in the lane's issue and probe queues
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_sv_chk
      sv_not_own :
      assert property (@(posedge clk) disable iff (!rst_n) !g_lane[gl].u_lane.gx_nfa_sv_valid[gl]);
      for (gs = 0; gs < LANES; gs = gs + 1) begin : g_from_chk
        sv_no_overflow :
        assert property (@(posedge clk) disable iff (!rst_n)
          g_lane[gl].u_lane.u_iq.g_sv[gs].gx_nfa_sv_count_q <= SV_DEPTH);
        sv_push_room :
        assert property (@(posedge clk) disable iff (!rst_n)
          g_lane[gl].u_lane.gx_nfa_sv_valid[gs] &&
            g_lane[gl].u_lane.u_iq.g_sv[gs].gx_nfa_sv_count_q == SV_DEPTH |->
            g_lane[gl].u_lane.gx_nfa_sv_take[gs]);
        sv_take_ready :
        assert property (@(posedge clk) disable iff (!rst_n)
          g_lane[gl].u_lane.gx_nfa_sv_take[gs] |-> g_lane[gl].u_lane.gx_nfa_sv_ready[gs]);

        // Every verdict that an owner publishes, and no other, is on its way to or in the FIFO
        if (gl != gs) begin : g_open_chk
          sv_holds_open :
          assert property (@(posedge clk) disable iff (!rst_n)
            open_q[gl*LANES+gs] == g_lane[gl].u_lane.u_iq.g_sv[gs].gx_nfa_sv_count_q +
              g_lane[gl].u_lane.gx_nfa_sv_valid[gs]);
        end

        // Count the takes for the closing line
        always @(posedge clk)
        if (rst_n) begin
          int unsigned held;
          held = g_lane[gl].u_lane.u_iq.g_sv[gs].gx_nfa_sv_count_q;
          if (held > sv_fill[gl*LANES+gs]) sv_fill[gl*LANES+gs] = held;
          if (g_lane[gl].u_lane.gx_nfa_sv_take[gs]) begin
            sv_takes[gl*LANES+gs]++;
            if (held != 0) sv_queued[gl*LANES+gs]++;
            if (held != 0 && g_lane[gl].u_lane.gx_nfa_sv_valid[gs]) sv_passing[gl*LANES+gs]++;
          end
        end
      end
    end
  endgenerate

  final
  if (LANES > 1) begin
    int unsigned takes = 0, queued = 0, passing = 0, fill = 0;
    for (int i = 0; i < LANES * LANES; i++) begin
      takes += sv_takes[i];
      queued += sv_queued[i];
      passing += sv_passing[i];
      if (sv_fill[i] > fill) fill = sv_fill[i];
    end
    $display("gx_nfa spread verdicts: %0d taken, %0d from a FIFO that held them, %0d of those while another came, fullest FIFO %0d",
             takes, queued, passing, fill);
  end

  // Header verdicts of spread states
  // Verdicts are kept per occurrence, in publication order for each lane, step and state,
  // because one parent set can hold a state twice, live and as a cancelled duplicate.
  localparam PQ_IW = $clog2(PQ_DEPTH);
  wire [LANES-1:0] lane_pub;
  wire [LANES-1:0] lane_pub_live;
  wire [1:0] lane_pub_bits[0:LANES-1];
  wire [STATE_W-1:0] lane_pub_state[0:LANES-1];
  wire [STEP_W-1:0] lane_pub_step[0:LANES-1];
  wire [LANES-1:0] lane_res;
  wire [LANES-1:0] lane_res_dead;
  wire [2:0] lane_res_flags[0:LANES-1];
  wire [STATE_W-1:0] lane_res_state[0:LANES-1];
  wire [STEP_W-1:0] lane_res_step[0:LANES-1];
  wire [PQ_IW-1:0] lane_res_at[0:LANES-1];
  wire [LANES-1:0] lane_tprobe;
  wire [2:0] lane_tprobe_pick[0:LANES-1];
  wire [STATE_W-1:0] lane_tprobe_state[0:LANES-1];
  wire [STEP_W-1:0] lane_tprobe_step[0:LANES-1];
  wire [PQ_IW-1:0] lane_head_at[0:LANES-1];
  wire [LANES-1:0] lane_head_leave;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_verdict
      assign lane_pub[gl] = LANES > 1 && g_lane[gl].u_lane.gx_nfa_r2_v &&
          g_lane[gl].u_lane.gx_nfa_r2_hdr && g_lane[gl].u_lane.gx_nfa_r2_spread;
      assign lane_pub_live[gl] = !g_lane[gl].u_lane.gx_nfa_r2_dead;
      assign lane_pub_bits[gl] = {
        g_lane[gl].u_lane.gx_nfa_hdr[1] && g_lane[gl].u_lane.gx_nfa_r2_pany,
        g_lane[gl].u_lane.gx_nfa_r2_named
      };
      assign lane_pub_state[gl] = g_lane[gl].u_lane.gx_nfa_r2_state;
      assign lane_pub_step[gl] = g_lane[gl].u_lane.gx_nfa_r2_step;
      assign lane_res[gl] = g_lane[gl].u_lane.gx_nfa_tk_resolve;
      assign lane_res_dead[gl] = g_lane[gl].u_lane.gx_nfa_rs_dead;
      assign lane_res_flags[gl] = g_lane[gl].u_lane.gx_nfa_rs_flags;
      assign lane_res_state[gl] = g_lane[gl].u_lane.gx_nfa_rs_state;
      assign lane_res_step[gl] =
          g_lane[gl].u_lane.gx_nfa_pq_q[g_lane[gl].u_lane.gx_nfa_rs_at][STEP_W-1:0];
      assign lane_res_at[gl] = g_lane[gl].u_lane.gx_nfa_rs_at;
      assign lane_tprobe[gl] = g_lane[gl].u_lane.gx_nfa_head_go && !g_lane[gl].u_lane.gx_nfa_pq_home;
      assign lane_tprobe_pick[gl] = g_lane[gl].u_lane.gx_nfa_pq_pick;
      assign lane_tprobe_state[gl] = g_lane[gl].u_lane.gx_nfa_pq_state;
      assign lane_tprobe_step[gl] = g_lane[gl].u_lane.gx_nfa_pq_step;
      assign lane_head_at[gl] = g_lane[gl].u_lane.gx_nfa_pq_rd_q;
      assign lane_head_leave[gl] =
          g_lane[gl].u_lane.gx_nfa_pq_pop || g_lane[gl].u_lane.gx_nfa_pq_void;
    end
  endgenerate

  // Open verdicts and resolved tokens
  typedef bit [2:0] verdict_t;
  typedef struct packed {
    bit held;
    bit [STEP_W-1:0] step;
    bit [STATE_W-1:0] state;
    verdict_t allow;
  } token_rec_t;
  verdict_t verdict_fifo[int][$];
  token_rec_t token_rec[0:LANES-1][0:PQ_DEPTH-1];
  int unsigned unconsumed_q;
  reg [LANES-1:0] res_follows_q;
  reg [LANES-1:0] probe_allowed_q;

  function automatic int verdict_key(int lane, bit [STEP_W-1:0] step, bit [STATE_W-1:0] state);
    return (((lane << STEP_W) | int'(step)) << STATE_W) | int'(state);
  endfunction

  // Bookkeeping and checks of one edge
  // The checks read the bookkeeping as it was before the edge, and their results are latched,
  // so the assertions judge an edge's events at the next edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_fifo.delete();
      for (int l = 0; l < LANES; l++)
      for (int s = 0; s < PQ_DEPTH; s++) token_rec[l][s] = '0;
      unconsumed_q <= 0;
      for (int i = 0; i < LANES * LANES; i++) open_q[i] <= 0;
      res_follows_q <= '1;
      probe_allowed_q <= '1;
    end else begin
      int unsigned unconsumed;
      int unsigned open[0:LANES*LANES-1];
      reg [LANES-1:0] follows;
      reg [LANES-1:0] allowed;
      unconsumed = unconsumed_q;
      for (int i = 0; i < LANES * LANES; i++) open[i] = open_q[i];

      // Match each token probe with its slot's verdict
      for (int l = 0; l < LANES; l++) begin
        token_rec_t rec;
        rec = token_rec[l][lane_head_at[l]];
        allowed[l] = !lane_tprobe[l] || (rec.held && rec.step == lane_tprobe_step[l] &&
            rec.state == lane_tprobe_state[l] && rec.allow[2] && !lane_tprobe_pick[l][2] &&
            (!lane_tprobe_pick[l][0] || rec.allow[1]) && (!lane_tprobe_pick[l][1] || rec.allow[0]));
      end

      // Free the slots that leave the head
      for (int l = 0; l < LANES; l++)
      if (lane_head_leave[l]) token_rec[l][lane_head_at[l]] = '0;

      // Consume the oldest verdict at each resolve
      for (int l = 0; l < LANES; l++) begin
        follows[l] = 1'b1;
        if (lane_res[l]) begin
          int key;
          bit found;
          verdict_t verdict;
          key = verdict_key(l, lane_res_step[l], lane_res_state[l]);
          found = verdict_fifo.exists(key);
          verdict = 3'b000;
          if (found) begin
            verdict = verdict_fifo[key].pop_front();
            if (verdict_fifo[key].size() == 0) verdict_fifo.delete(key);
            unconsumed--;
            open[l * LANES + lane_res_state[l] % LANES]--;
          end
          // Allow a cancelled token no probe, although its owner may have read it live
          if (lane_res_dead[l]) begin
            follows[l] = found && lane_res_flags[l] == 3'b000;
            verdict = 3'b000;
          end else begin
            follows[l] = found && verdict[2] &&
                lane_res_flags[l] == {1'b0, verdict[0], verdict[1]};
          end
          token_rec[l][lane_res_at[l]] = '{1'b1, lane_res_step[l], lane_res_state[l], verdict};
        end
      end

      // Publish each owner's verdict to every other lane
      for (int o = 0; o < LANES; o++)
      if (lane_pub[o]) begin
        for (int l = 0; l < LANES; l++)
        if (l != o) begin
          verdict_fifo[verdict_key(l, lane_pub_step[o], lane_pub_state[o])].push_back(
              {lane_pub_live[o], lane_pub_bits[o]});
          unconsumed++;
          open[l * LANES + o]++;
        end
      end

      unconsumed_q <= unconsumed;
      for (int i = 0; i < LANES * LANES; i++) open_q[i] <= open[i];
      res_follows_q <= follows;
      probe_allowed_q <= allowed;
    end
  end
  spread_token_follows_owner :
  assert property (@(posedge clk) disable iff (!rst_n) lane_res != '0 |=> res_follows_q == '1);
  spread_probe_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_tprobe != '0 |=> probe_allowed_q == '1);
  spread_verdicts_consumed :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_idle |-> unconsumed_q == 0);

  // The collector takes only offered targets, and closes a step with none left on offer
  take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (u_col.gx_nfa_take & ~u_col.gx_nfa_offer_valid) == '0);
  close_offers_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_step_close |-> (u_col.gx_nfa_offer_valid & ~u_col.gx_nfa_take) == '0 &&
      u_col.gx_nfa_drained == '1);

  // Credits: never more returned than start tags taken, and all of them back when idle
  integer credit_owed;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_owed <= 0;
    else
      credit_owed <= credit_owed + (gx_nfa_tq_push && gx_prd_te_kind == TE_START) -
          gx_nfa_credit_ret;
  end
  credit_not_over :
  assert property (@(posedge clk) disable iff (!rst_n) credit_owed >= 0);
  credit_back_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_idle |-> credit_owed == 0);

  // Predicates written since the last start tag or document end left the front. A step must
  // launch with exactly these, so a dropped tag's predicates never reach a later step.
  reg [5:0] tag_preds_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_preds_q <= 6'd0;
    else if (gx_nfa_tq_pop && (gx_nfa_ev_kind == TE_START || gx_nfa_ev_kind == TE_DOC_END))
      tag_preds_q <= 6'd0;
    else if (gx_nfa_pred_write) tag_preds_q <= tag_preds_q + 1'b1;
  end
  launch_own_preds :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_launch |-> gx_nfa_launch_preds == tag_preds_q);

  // Pulses
  table_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_tbl_ack |=> !gx_nfa_tbl_ack);
  table_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !gx_nfa_tbl_ack |-> gx_nfa_tbl_rdata == 512'd0);
  table_fault_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_table_fault |=> !gx_nfa_table_fault);

  // Idle
  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_idle |-> !gx_nfa_ae_valid && !gx_nfa_op_valid && gx_nfa_aq_count == '0 &&
      gx_nfa_pb_busy_q == '0 && !gx_nfa_is_active_q && gx_nfa_bq_count_q == '0);
  idle_after_event :
  assert property (@(posedge clk) disable iff (!rst_n) gx_prd_te_valid |=> !gx_nfa_idle);
  idle_accepts :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_ae_valid && gx_nfa_ae_kind == AE_ACCEPT |-> !gx_nfa_idle);

  // Step order in the lanes
  // The open steps are kept in launch order from the engine's launch and close, because a
  // lane's take-step input follows the collector's command, which need not be a step.
  localparam CHAINS = 4;
  int unsigned steps_open_q;
  reg [STEP_W-1:0] step_order_q[0:NSTEP-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_open_q <= 0;
      for (int s = 0; s < NSTEP; s++) step_order_q[s] <= '0;
    end else begin
      int unsigned open;
      reg [STEP_W-1:0] order[0:NSTEP-1];
      open = steps_open_q;
      for (int s = 0; s < NSTEP; s++) order[s] = step_order_q[s];

      // Drop the closed step, then append the launched one
      if (gx_nfa_step_close && open != 0) begin
        for (int s = 0; s + 1 < NSTEP; s++) order[s] = order[s+1];
        open--;
      end
      if (gx_nfa_launch && open < NSTEP) begin
        order[open] = gx_nfa_launch_step;
        open++;
      end

      steps_open_q <= open;
      for (int s = 0; s < NSTEP; s++) step_order_q[s] <= order[s];
    end
  end
  close_in_launch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_nfa_step_close |-> steps_open_q != 0 && gx_nfa_take_step == step_order_q[0]);
  launch_step_room :
  assert property (@(posedge clk) disable iff (!rst_n) gx_nfa_launch |-> steps_open_q < NSTEP);

  // Order counts of each lane for the closing line
  int unsigned tk_meets_r1[0:LANES-1];
  int unsigned pq_mixed[0:LANES-1];
  int unsigned pq_newer_most[0:LANES-1];
  int unsigned chains_most[0:LANES-1];

  // Each lane's queues hold the open steps oldest first. The probe queue is read with the
  // entries written this cycle at its tail, a header's probes at R2 and then a token, so that
  // a probe of the older step that lands behind the newer step fails in its write cycle. A
  // header in R1 is not counted, because whether it writes probes is read only at R2.
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_order_chk
      reg pq_disorder;
      reg pq_both;
      int unsigned pq_newer;
      reg iq_disorder;
      reg [NSTEP-1:0] chains_full;
      int unsigned chains_held;
      reg tk_behind;

      always_comb begin
        int highest;
        int rank;
        int unsigned count;
        int unsigned held;
        reg [STEP_W-1:0] step;
        reg here;
        reg older_seen;
        step = '0;
        held = 0;

        // Rank the probe queue's entries and its two writes by step age
        pq_disorder = 1'b0;
        pq_newer = 0;
        older_seen = 1'b0;
        highest = -1;
        count = g_lane[gl].u_lane.gx_nfa_pq_count_q;
        for (int n = 0; n < PQ_DEPTH + 2; n++) begin
          here = 1'b1;
          if (n < count)
            step = g_lane[gl].u_lane.gx_nfa_pq_q[(g_lane[gl].u_lane.gx_nfa_pq_rd_q+n)%PQ_DEPTH][STEP_W-1:0];
          else if (n == PQ_DEPTH && g_lane[gl].u_lane.gx_nfa_pq_push)
            step = g_lane[gl].u_lane.gx_nfa_r2_step;
          else if (n == PQ_DEPTH + 1 && g_lane[gl].u_lane.gx_nfa_tk_take)
            step = g_lane[gl].u_lane.gx_nfa_in_step;
          else here = 1'b0;
          rank = -1;
          for (int s = NSTEP - 1; s >= 0; s--)
          if (here && s < steps_open_q && step_order_q[s] == step) rank = s;
          if (rank >= 0) begin
            if (rank < highest) pq_disorder = 1'b1;
            if (rank > highest) highest = rank;
            if (rank == 0) older_seen = 1'b1;
            if (rank > 0 && n < count) pq_newer++;
          end
        end
        pq_both = older_seen && pq_newer != 0;

        // Rank the issue queue's entries and the states written this cycle
        iq_disorder = 1'b0;
        highest = -1;
        count = g_lane[gl].u_lane.gx_nfa_iq_count_q;
        for (int n = 0; n < IQ_DEPTH + 1; n++) begin
          here = 1'b1;
          if (n < count)
            step = g_lane[gl].u_lane.u_iq.gx_nfa_iq_step_q[(g_lane[gl].u_lane.u_iq.gx_nfa_iq_rd_q+n)%IQ_DEPTH];
          else if (n == IQ_DEPTH && g_lane[gl].u_lane.gx_nfa_iq_push &&
                   g_lane[gl].u_lane.u_iq.gx_nfa_iq_n != 0)
            step = g_lane[gl].u_lane.gx_nfa_iq_step;
          else here = 1'b0;
          rank = -1;
          for (int s = NSTEP - 1; s >= 0; s--)
          if (here && s < steps_open_q && step_order_q[s] == step) rank = s;
          if (rank >= 0) begin
            if (rank < highest) iq_disorder = 1'b1;
            if (rank > highest) highest = rank;
          end
        end

        // Count each step's chain slots: waiting continuations and reads in R1 and R2
        chains_full = '0;
        chains_held = 0;
        for (int s = 0; s < NSTEP; s++) begin
          held = 0;
          for (int c = 0; c < CHAINS; c++)
          if (g_lane[gl].u_lane.gx_nfa_cs_v_q[c] && g_lane[gl].u_lane.gx_nfa_cs_step_q[c] == s)
            held++;
          if (g_lane[gl].u_lane.gx_nfa_r1_v && g_lane[gl].u_lane.gx_nfa_r1_step == s) held++;
          if (g_lane[gl].u_lane.gx_nfa_r2_v && g_lane[gl].u_lane.gx_nfa_r2_step == s) held++;
          if (held >= CHAINS) chains_full[s] = 1'b1;
          if (held > chains_held) chains_held = held;
        end

        // Note a token that is ready while R1 holds a header of the other step
        tk_behind = g_lane[gl].u_lane.gx_nfa_in_other &&
            g_lane[gl].u_lane.gx_nfa_iq_count_q != 0 && g_lane[gl].u_lane.gx_nfa_in_settled &&
            g_lane[gl].u_lane.gx_nfa_in_room && g_lane[gl].u_lane.gx_nfa_r1_v &&
            g_lane[gl].u_lane.gx_nfa_r1_hdr &&
            g_lane[gl].u_lane.gx_nfa_r1_step != g_lane[gl].u_lane.gx_nfa_in_step;
      end

      pq_older_first :
      assert property (@(posedge clk) disable iff (!rst_n) !pq_disorder);
      iq_older_first :
      assert property (@(posedge clk) disable iff (!rst_n) !iq_disorder);
      chains_not_one_step :
      assert property (@(posedge clk) disable iff (!rst_n) chains_full == '0);

      always @(posedge clk)
      if (rst_n) begin
        if (tk_behind) tk_meets_r1[gl]++;
        if (pq_both) begin
          pq_mixed[gl]++;
          if (pq_newer > pq_newer_most[gl]) pq_newer_most[gl] = pq_newer;
        end
        if (chains_held > chains_most[gl]) chains_most[gl] = chains_held;
      end
    end
  endgenerate

  final begin
    int unsigned met, mixed, newer, chains;
    met = 0;
    mixed = 0;
    newer = 0;
    chains = 0;
    for (int l = 0; l < LANES; l++) begin
      met += tk_meets_r1[l];
      mixed += pq_mixed[l];
      if (pq_newer_most[l] > newer) newer = pq_newer_most[l];
      if (chains_most[l] > chains) chains = chains_most[l];
    end
    $display("gx_nfa step order: a token met a header of the other step in R1 in %0d cycles, a probe queue held both steps in %0d, most newer-step entries behind the older step %0d, most chain slots held by one step %0d of %0d",
             met, mixed, newer, chains, CHAINS);
  end

  // Step timer. A step starts when its first parent state enters a lane's header read, or
  // when its issue finishes for an empty parent set, and for a first child no earlier than
  // its parent's close. It ends when it resolves, at its close or on the stack's commit
  // response. A state that waits in a lane queue behind an earlier step has not been issued
  // yet. Steps close and resolve in launch order.
  longint cycle;
  reg [NSTEP-1:0] started_q;
  longint start_q[0:NSTEP-1];
  longint finish_q[0:NSTEP-1];
  int unsigned count_q[0:NSTEP-1];
  int unsigned probes_q[0:NSTEP-1];
  int unsigned doc_q[0:NSTEP-1];
  longint start_fifo[$];
  int unsigned count_fifo[$];
  int unsigned doc_fifo[$];
  int unsigned probe_fifo[$];
  int unsigned front_doc;
  longint launch_q[0:NSTEP-1];
  bit child_q[0:NSTEP-1];
  longint last_close_q;
  longint launch_fifo[$];
  longint finish_fifo[$];
  longint close_fifo[$];
  bit commit_fifo[$];
  int unsigned set_fifo[$];

  // Resolved steps wait here for their set size, which the stack's commit response gives
  // after a step that resolved at its close
  typedef struct {
    int unsigned doc;
    int unsigned took;
    int unsigned parents;
    int unsigned probes;
    bit commit;
    longint resolved;
  } report_t;
  report_t report_fifo[$];
  typedef struct {
    int unsigned step;
    bit [2:0] tag;
    bit [SPW-1:0] mask;
  } pend_t;
  pend_t pend_fifo[$];
  bit trace_steps;
  initial trace_steps = $test$plusargs("gx_nfa_trace_steps");

  // Results of the last resolved step, read by testbenches
  reg step_done_q;
  int unsigned step_doc_q;
  int unsigned step_cycles_q;
  int unsigned step_states_q;
  int unsigned step_probes_q;
  int unsigned step_set_q;
  int unsigned step_wait_q;
  int unsigned steps_done_q;
  int unsigned steps_late_q;
  int worst_slack_q;

  wire [LANES-1:0] lane_probe;
  wire [STEP_W-1:0] lane_probe_step[0:LANES-1];
  wire [LANES-1:0] lane_probe_hdr;
  wire [STEP_W-1:0] lane_probe_hdr_step[0:LANES-1];
  wire [LANES-1:0] lane_fire;
  wire [STEP_W-1:0] lane_fire_step[0:LANES-1];
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_probe
      assign lane_probe[gl] = g_lane[gl].u_lane.gx_nfa_probe;
      assign lane_probe_step[gl] = g_lane[gl].u_lane.gx_nfa_probe_step;
      assign lane_probe_hdr[gl] = g_lane[gl].u_lane.gx_nfa_probe_hdr;
      assign lane_probe_hdr_step[gl] = g_lane[gl].u_lane.gx_nfa_probe_hdr_step;
      assign lane_fire[gl] = g_lane[gl].u_lane.gx_nfa_in_fire;
      assign lane_fire_step[gl] = g_lane[gl].u_lane.gx_nfa_in_step;
    end
  endgenerate

  // Streamed duplicates that a verdict cancelled in a lane, counted as they leave
  wire [LANES-1:0] lane_cancel;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_cancel
      assign lane_cancel[gl] = g_lane[gl].u_lane.gx_nfa_r2_v && g_lane[gl].u_lane.gx_nfa_r2_dead;
    end
  endgenerate
  int lane_cancels;
  always_comb lane_cancels = $countones(lane_cancel);

  int unsigned probe_add[0:NSTEP-1];
  reg [NSTEP-1:0] fire_any;
  always @* begin
    fire_any = '0;
    for (int s = 0; s < NSTEP; s++) probe_add[s] = 0;
    for (int l = 0; l < LANES; l++) begin
      if (lane_probe[l]) probe_add[lane_probe_step[l]]++;
      if (lane_probe_hdr[l]) probe_add[lane_probe_hdr_step[l]]++;
      if (lane_fire[l]) fire_any[lane_fire_step[l]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      last_close_q <= 0;
      started_q <= '0;
      front_doc <= 0;
      step_done_q <= 1'b0;
      step_doc_q <= 0;
      step_cycles_q <= 0;
      step_states_q <= 0;
      step_probes_q <= 0;
      step_set_q <= 0;
      step_wait_q <= 0;
      steps_done_q <= 0;
      steps_late_q <= 0;
      worst_slack_q <= 1 << 30;
      for (int s = 0; s < NSTEP; s++) begin
        probes_q[s] <= 0;
        count_q[s] <= 0;
      end
      start_fifo.delete();
      set_fifo.delete();
      report_fifo.delete();
      pend_fifo.delete();
      commit_fifo.delete();
      count_fifo.delete();
      doc_fifo.delete();
      probe_fifo.delete();
    end else begin
      longint started;
      int unsigned parents;
      int unsigned probes;
      int unsigned took;
      int slack;
      int unsigned id;
      int unsigned docn;
      cycle <= cycle + 1;
      step_done_q <= 1'b0;
      for (int s = 0; s < NSTEP; s++) begin
        probes_q[s] <= probes_q[s] + probe_add[s];
        if (fire_any[s] && !started_q[s]) begin
          started_q[s] <= 1'b1;
          start_q[s] <= cycle;
        end
      end
      if (gx_nfa_tq_pop && gx_nfa_ev_kind == TE_DOC_END) front_doc <= front_doc + 1;
      if (gx_nfa_launch) begin
        id = gx_nfa_launch_step;
        started_q[id] <= 1'b0;
        count_q[id] <= 0;
        probes_q[id] <= 0;
        doc_q[id] <= front_doc;
        launch_q[id] <= cycle;
        child_q[id] <= gx_nfa_fr_newest_q;
      end
      // Count the parent states, without the streamed duplicates that a verdict cancels
      begin
        int unsigned add[0:NSTEP-1];
        for (int s = 0; s < NSTEP; s++) add[s] = 0;
        if (gx_nfa_dv_valid) begin
          for (int n = 0; n < pend_fifo.size(); n++)
          if (pend_fifo[n].tag == gx_nfa_dv_tag) begin
            add[pend_fifo[n].step] += $countones(pend_fifo[n].mask & ~gx_nfa_dv_dup);
            pend_fifo.delete(n);
            break;
          end
        end
        if (gx_nfa_is_take) begin
          id = gx_nfa_is_step_q;
          if (!gx_nfa_is_pend_q) add[id] += $countones(gx_nfa_is_mask_q);
          else if (gx_nfa_dv_valid && gx_nfa_dv_tag == gx_nfa_is_tag_q)
            add[id] += $countones(gx_nfa_is_mask_q & ~gx_nfa_dv_dup);
          else pend_fifo.push_back('{id, gx_nfa_is_tag_q, gx_nfa_is_mask_q});
          if (gx_nfa_is_finish) finish_q[id] <= cycle;
        end
        for (int s = 0; s < NSTEP; s++)
        if (!(gx_nfa_launch && gx_nfa_launch_step == s)) count_q[s] <= count_q[s] + add[s];
      end
      if (gx_stk_cm_valid) set_fifo.push_back(gx_stk_cm_count);
      if (report_fifo.size() > 0 && (!report_fifo[0].commit || set_fifo.size() > 0)) begin
        report_t r;
        r = report_fifo.pop_front();
        step_done_q <= 1'b1;
        step_doc_q <= r.doc;
        step_cycles_q <= r.took;
        step_states_q <= r.parents;
        step_probes_q <= r.probes;
        step_set_q <= r.commit ? set_fifo.pop_front() : 0;
        step_wait_q <= int'(cycle - r.resolved);
      end
      if (gx_nfa_step_close) begin
        id = gx_nfa_take_step;
        commit_fifo.push_back(gx_nfa_commit_sent);
        // A first child's window opens no earlier than its parent's close
        begin
          longint opened;
          opened = started_q[id] ? start_q[id] : finish_q[id];
          if (child_q[id] && last_close_q > opened) opened = last_close_q;
          start_fifo.push_back(opened);
        end
        if (gx_nfa_commit_sent) last_close_q <= cycle;
        count_fifo.push_back(count_q[id]);
        doc_fifo.push_back(doc_q[id]);
        probe_fifo.push_back(probes_q[id] + probe_add[id]);
        launch_fifo.push_back(launch_q[id]);
        finish_fifo.push_back(finish_q[id]);
        close_fifo.push_back(cycle);
      end
      if (gx_nfa_resolve) begin
        if (count_fifo.size() == 0) begin
          $error("gx_nfa_chk: a step resolved that never closed");
        end else begin
          started = start_fifo.pop_front();
          parents = count_fifo.pop_front();
          probes = probe_fifo.pop_front();
          took = int'(cycle - started);
          slack = int'(parents) + BOUND - int'(took);
          docn = doc_fifo.pop_front();
          report_fifo.push_back('{docn, took, parents, probes, commit_fifo.pop_front(), cycle});
          steps_done_q <= steps_done_q + 1;
          if (slack < 0) steps_late_q <= steps_late_q + 1;
          if (trace_steps)
            $display("gx_nfa step: doc %0d parents %0d probes %0d launch %0d start %0d finish %0d close %0d resolve %0d took %0d slack %0d",
                     docn, parents, probes, launch_fifo[0], started, finish_fifo[0],
                     close_fifo[0], cycle, took, slack);
          void'(launch_fifo.pop_front());
          void'(finish_fifo.pop_front());
          void'(close_fifo.pop_front());
          if (slack < worst_slack_q) worst_slack_q <= slack;
        end
      end
    end
  end

endmodule

bind gx_nfa gx_nfa_chk #(
    .STATE_W(GX_STATE_W),
    .QID_W(GX_QID_W),
    .SPW(SPW),
    .LANES(GX_LANES),
    .DBANKS(GX_DBANKS),
    .NSTEP(NSTEP),
    .STEP_W(STEP_W),
    .USED_W(USED_W)
) u_gx_nfa_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gx_prd_te_valid(gx_prd_te_valid),
    .gx_nfa_te_ready(gx_nfa_te_ready),
    .gx_prd_te_kind(gx_prd_te_kind),
    .gx_nfa_ae_valid(gx_nfa_ae_valid),
    .gx_res_ae_ready(gx_res_ae_ready),
    .gx_nfa_ae_kind(gx_nfa_ae_kind),
    .gx_nfa_ae_state(gx_nfa_ae_state),
    .gx_nfa_ae_off(gx_nfa_ae_off),
    .gx_nfa_ae_status(gx_nfa_ae_status),
    .gx_nfa_ae_code(gx_nfa_ae_code),
    .gx_nfa_tbl_ack(gx_nfa_tbl_ack),
    .gx_nfa_tbl_rdata(gx_nfa_tbl_rdata),
    .gx_nfa_table_fault(gx_nfa_table_fault),
    .gx_nfa_credit_ret(gx_nfa_credit_ret),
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
    .gx_stk_pw_valid(gx_stk_pw_valid),
    .gx_nfa_pw_ready(gx_nfa_pw_ready),
    .gx_nfa_rd_req(gx_nfa_rd_req),
    .gx_nfa_fr_newest_q(gx_nfa_fr_newest_q),
    .gx_nfa_launch(gx_nfa_launch),
    .gx_nfa_launch_preds(gx_nfa_pb_count_q[gx_nfa_fr_s]),
    .gx_nfa_pred_write(gx_nfa_pred_write),
    .gx_nfa_launch_stream(gx_nfa_launch_stream),
    .gx_nfa_launch_step(gx_nfa_fr_s),
    .gx_nfa_is_active_q(gx_nfa_is_active_q),
    .gx_nfa_is_stk_q(u_issue.gx_nfa_is_stk_q),
    .gx_nfa_is_take(gx_nfa_is_take),
    .gx_nfa_is_finish(u_issue.gx_nfa_is_finish),
    .gx_nfa_is_mask_q(gx_nfa_is_mask_q),
    .gx_nfa_is_step_q(gx_nfa_is_step_q),
    .gx_nfa_is_pend_q(gx_nfa_is_pend_q),
    .gx_nfa_is_tag_q(gx_nfa_is_tag_q),
    .gx_nfa_is_need(u_issue.gx_nfa_is_need),
    .gx_nfa_is_stream_q(gx_nfa_is_stream_q),
    .gx_nfa_is_broken_q(u_issue.gx_nfa_is_broken_q),
    .gx_nfa_is_pseq_q(gx_nfa_is_pseq_q),
    .gx_nfa_sc_head_ok(gx_nfa_sc_head_ok),
    .gx_nfa_cap_seq(gx_nfa_cap_seq),
    .gx_nfa_sc_seg(gx_nfa_sc_seg),
    .gx_nfa_sc_open_q(u_stream.gx_nfa_sc_open_q),
    .gx_nfa_sc_intact(gx_nfa_sc_intact),
    .gx_nfa_dv_valid(gx_nfa_dv_valid),
    .gx_nfa_dv_tag(gx_nfa_dv_tag),
    .gx_nfa_dv_dup(gx_nfa_dv_dup),
    .gx_nfa_pb_busy_q(gx_nfa_pb_busy_q),
    .gx_nfa_commits_owed_q(gx_nfa_commits_owed_q),
    .gx_nfa_ends_owed_q(gx_nfa_ends_owed_q),
    .gx_nfa_ev_kind(gx_nfa_ev_kind),
    .gx_nfa_tq_count_q(gx_nfa_tq_count_q),
    .gx_nfa_tq_push(gx_nfa_tq_push),
    .gx_nfa_tq_pop(gx_nfa_tq_pop),
    .gx_nfa_bq_count_q(u_col.gx_nfa_bq_count_q),
    .gx_nfa_bq_push(gx_nfa_bq_push),
    .gx_nfa_bq_pop(u_col.gx_nfa_bq_pop),
    .gx_nfa_aq_count(u_col.gx_nfa_aq_count),
    .gx_nfa_oc_count_q(u_col.gx_nfa_oc_count_q),
    .gx_nfa_rs_count_q(u_col.gx_nfa_rs_count_q),
    .gx_nfa_step_close(gx_nfa_step_close),
    .gx_nfa_take_step(gx_nfa_take_step),
    .gx_nfa_resolve(u_col.gx_nfa_resolve),
    .gx_nfa_commit_sent(u_col.gx_nfa_commit_sent),
    .gx_stk_cm_count(gx_stk_cm_count),
    .gx_nfa_idle(gx_nfa_idle)
);
