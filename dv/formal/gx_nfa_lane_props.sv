// NFA lane probe queue order proof
module gx_nfa_lane_props #(
    parameter int STATE_W = 14,
    parameter int SPW     = 8,
    parameter int LANES   = 8,
    parameter int PQ      = 8,
    parameter int CHAINS  = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [          SPW-1:0] gx_nfa_iq_want,
    input logic [  SPW*STATE_W-1:0] gx_nfa_iq_states,
    input logic                     gx_nfa_iq_step,
    input logic [          SPW-1:0] gx_nfa_iq_home,
    input logic [          SPW-1:0] gx_nfa_iq_spread,
    input logic                     gx_nfa_iq_push,
    input logic                     gx_nfa_iq_ready,
    input logic                     gx_nfa_take_step,
    input logic [              1:0] gx_nfa_take,
    input logic [              1:0] gx_nfa_offer_valid,
    input logic                     gx_nfa_drained,
    input logic                     gx_nfa_fault_clear,
    input logic                     gx_nfa_lt_req,
    input logic [        LANES-1:0] gx_nfa_sv_valid,
    input logic [              3:0] gx_nfa_pq_count_q,
    input logic [              2:0] gx_nfa_pq_rd_q,
    input logic [           PQ-1:0] gx_nfa_pq_steps,
    input logic [           PQ-1:0] gx_nfa_pq_tokens,
    input logic [              3:0] gx_nfa_iq_count_q,
    input logic                     gx_nfa_in_other,
    input logic                     gx_nfa_in_step,
    input logic                     gx_nfa_in_pend,
    input logic                     gx_nfa_in_room,
    input logic                     gx_nfa_r1_v,
    input logic                     gx_nfa_r1_hdr,
    input logic                     gx_nfa_r1_step,
    input logic                     gx_nfa_r2_v,
    input logic                     gx_nfa_r2_step,
    input logic [       CHAINS-1:0] gx_nfa_cs_v_q,
    input logic [       CHAINS-1:0] gx_nfa_cs_steps
);

  localparam int LANE_W = $clog2(LANES);

  // Reset once at the start of the trace
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  restart_once :
  assume property (@(posedge clk) started == rst_n);

  // Choose the lane and the first spread state. The flops have no initial value and hold
  // them, so the solver may pick any lane and any spread boundary.
  logic [ LANE_W-1:0] lane_id;
  logic [  STATE_W:0] spread_first;
  always @(posedge clk) begin
    lane_id <= lane_id;
    spread_first <= spread_first;
  end

  // Model the front's steps: a step launches while none is issuing and fewer than two are
  // open, issues until it finishes, and the collector closes the oldest. The two flags below
  // have no driver, so the solver picks every launch and finish.
  logic launch_pick;
  logic finish_pick;
  logic launch;
  logic finish;
  logic close;
  logic [1:0] open_steps = 2'd0;
  logic issuing = 1'b0;
  logic next_step = 1'b0;
  logic oldest;
  logic newest;
  assign launch = rst_n && launch_pick && !issuing && open_steps < 2'd2;
  assign finish = rst_n && finish_pick && issuing;
  assign close = rst_n && gx_nfa_fault_clear;
  assign oldest = (open_steps == 2'd2) ? next_step : !next_step;
  assign newest = !next_step;

  always @(posedge clk) begin
    open_steps <= open_steps + 2'(launch) - 2'(close);
    if (launch) begin
      issuing   <= 1'b1;
      next_step <= !next_step;
    end
    if (finish) issuing <= 1'b0;
  end

  // Keep the table bus idle, because table access is closed while documents stream
  no_table_access :
  assume property (@(posedge clk) !gx_nfa_lt_req);

  // Mark home and spread states as the issue stage does, from the state number
  logic [SPW-1:0] home_of;
  logic [SPW-1:0] spread_of;
  always_comb begin
    for (int n = 0; n < SPW; n++) begin
      home_of[n] = gx_nfa_iq_states[n*STATE_W+:LANE_W] == lane_id;
      spread_of[n] = {1'b0, gx_nfa_iq_states[n*STATE_W+:STATE_W]} >= spread_first;
    end
  end

  home_from_state :
  assume property (@(posedge clk) gx_nfa_iq_home == home_of);

  spread_from_state :
  assume property (@(posedge clk) gx_nfa_iq_spread == spread_of);

  // Send a lane only its own states and the spread states of every lane
  want_home_or_spread :
  assume property (@(posedge clk) (gx_nfa_iq_want & ~(home_of | spread_of)) == '0);

  // Push words only while a step issues, into a lane with room, and for the newest step,
  // because the issue stage takes a word only when every lane is ready and finishes one step
  // before the next launches
  push_while_issuing :
  assume property (@(posedge clk)
      !(rst_n && gx_nfa_iq_push) || (issuing && gx_nfa_iq_ready && gx_nfa_iq_step == newest));

  // Give no lane its own verdicts, because the unit masks each lane's own output
  no_own_verdict :
  assume property (@(posedge clk) !gx_nfa_sv_valid[lane_id]);

  // Take only offers that are held, and only for the oldest open step, which the collector
  // serves in order
  take_held_offers :
  assume property (@(posedge clk) (gx_nfa_take & ~gx_nfa_offer_valid) == 2'b00);

  take_oldest :
  assume property (@(posedge clk)
      !(rst_n && gx_nfa_take != 2'b00) || (open_steps != 2'd0 && gx_nfa_take_step == oldest));

  // Close the oldest step only after it finished issuing, with this lane drained and every
  // offer taken, as the collector's close needs every lane so
  close_oldest :
  assume property (@(posedge clk)
      !close || (open_steps != 2'd0 && gx_nfa_take_step == oldest &&
                 !(issuing && open_steps == 2'd1) && gx_nfa_drained &&
                 (gx_nfa_offer_valid & ~gx_nfa_take) == 2'b00));

  // Follow the steps that hold work in the lane, from their first state pushed to their
  // close, and which of two came first. Only the lane's ports are read, as in simulation.
  logic [1:0] live = 2'b00;
  logic older = 1'b0;
  logic [1:0] closing;
  logic [1:0] kept;
  logic entering;
  assign closing = close ? (2'b01 << gx_nfa_take_step) : 2'b00;
  assign kept = live & ~closing;
  assign entering = rst_n && gx_nfa_iq_push && gx_nfa_iq_want != '0;

  always @(posedge clk) begin
    live <= kept | (entering ? (2'b01 << gx_nfa_iq_step) : 2'b00);
    if (entering && !kept[gx_nfa_iq_step])
      older <= kept[!gx_nfa_iq_step] ? !gx_nfa_iq_step : gx_nfa_iq_step;
  end

  // Walk the probe queue from its head
  logic newer_seen;
  logic older_behind;
  logic dead_entry;
  logic [2:0] at;
  always_comb begin
    newer_seen = 1'b0;
    older_behind = 1'b0;
    dead_entry = 1'b0;
    for (int n = 0; n < PQ; n++) begin
      at = gx_nfa_pq_rd_q + 3'(n);
      if (4'(n) < gx_nfa_pq_count_q) begin
        if (!live[gx_nfa_pq_steps[at]]) dead_entry = 1'b1;
        if (live == 2'b11 && gx_nfa_pq_steps[at] != older) newer_seen = 1'b1;
        if (live == 2'b11 && gx_nfa_pq_steps[at] == older && newer_seen) older_behind = 1'b1;
      end
    end
  end

  // Check that no entry of the older step waits behind one of the newer step
  pq_older_first :
  assert property (@(posedge clk) !rst_n || !older_behind);

  // Check that every queued entry belongs to a step that has not closed
  pq_steps_live :
  assert property (@(posedge clk) !rst_n || !dead_entry);

  // Count the chain slots of each step: waiting continuations and reads in R1 and R2
  logic [2:0] slots_of[2];
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slots_of[s] = 3'(gx_nfa_r1_v && gx_nfa_r1_step == 1'(s)) +
          3'(gx_nfa_r2_v && gx_nfa_r2_step == 1'(s));
      for (int n = 0; n < CHAINS; n++)
      slots_of[s] = slots_of[s] + 3'(gx_nfa_cs_v_q[n] && gx_nfa_cs_steps[n] == 1'(s));
    end
  end

  // Check that one step never holds every chain slot, so the other can always issue
  chains_shared :
  assert property (@(posedge clk)
      !rst_n || (32'(slots_of[0]) < CHAINS && 32'(slots_of[1]) < CHAINS));

  // Reach a token of one step at the issue queue's head, free to leave but for R1, which
  // holds a header of the other step
  token_beside_header :
  cover property (@(posedge clk)
      rst_n && gx_nfa_iq_count_q != 4'd0 && gx_nfa_in_other && !gx_nfa_in_pend &&
      gx_nfa_in_room && gx_nfa_r1_v && gx_nfa_r1_hdr && gx_nfa_r1_step != gx_nfa_in_step);

  // Reach a token of the newer step queued behind a probe of the older step
  token_behind_probe :
  cover property (@(posedge clk)
      rst_n && live == 2'b11 && gx_nfa_pq_count_q > 4'd1 &&
      gx_nfa_pq_steps[gx_nfa_pq_rd_q] == older && !gx_nfa_pq_tokens[gx_nfa_pq_rd_q] &&
      gx_nfa_pq_steps[3'(gx_nfa_pq_rd_q + 3'd1)] != older &&
      gx_nfa_pq_tokens[3'(gx_nfa_pq_rd_q + 3'd1)]);

  // Reach a step that holds three chain slots
  chains_three :
  cover property (@(posedge clk) rst_n && (slots_of[0] == 3'd3 || slots_of[1] == 3'd3));

endmodule

bind gx_nfa_lane gx_nfa_lane_props #(
    .STATE_W(GX_STATE_W),
    .SPW    (GX_SPW),
    .LANES  (GX_LANES),
    .PQ     (PQ_DEPTH),
    .CHAINS (CHAINS)
) u_gx_nfa_lane_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .gx_nfa_iq_want    (gx_nfa_iq_want),
    .gx_nfa_iq_states  (gx_nfa_iq_states),
    .gx_nfa_iq_step    (gx_nfa_iq_step),
    .gx_nfa_iq_home    (gx_nfa_iq_home),
    .gx_nfa_iq_spread  (gx_nfa_iq_spread),
    .gx_nfa_iq_push    (gx_nfa_iq_push),
    .gx_nfa_iq_ready   (gx_nfa_iq_ready),
    .gx_nfa_take_step  (gx_nfa_take_step),
    .gx_nfa_take       (gx_nfa_take),
    .gx_nfa_offer_valid(gx_nfa_offer_valid),
    .gx_nfa_drained    (gx_nfa_drained),
    .gx_nfa_fault_clear(gx_nfa_fault_clear),
    .gx_nfa_lt_req     (gx_nfa_lt_req),
    .gx_nfa_sv_valid   (gx_nfa_sv_valid),
    .gx_nfa_pq_count_q (gx_nfa_pq_count_q),
    .gx_nfa_pq_rd_q    (gx_nfa_pq_rd_q),
    .gx_nfa_pq_steps   ({
      gx_nfa_pq_q[7][0],
      gx_nfa_pq_q[6][0],
      gx_nfa_pq_q[5][0],
      gx_nfa_pq_q[4][0],
      gx_nfa_pq_q[3][0],
      gx_nfa_pq_q[2][0],
      gx_nfa_pq_q[1][0],
      gx_nfa_pq_q[0][0]
    }),
    .gx_nfa_pq_tokens  ({
      gx_nfa_pq_q[7][PQ_W-2],
      gx_nfa_pq_q[6][PQ_W-2],
      gx_nfa_pq_q[5][PQ_W-2],
      gx_nfa_pq_q[4][PQ_W-2],
      gx_nfa_pq_q[3][PQ_W-2],
      gx_nfa_pq_q[2][PQ_W-2],
      gx_nfa_pq_q[1][PQ_W-2],
      gx_nfa_pq_q[0][PQ_W-2]
    }),
    .gx_nfa_iq_count_q (gx_nfa_iq_count_q),
    .gx_nfa_in_other   (gx_nfa_in_other),
    .gx_nfa_in_step    (gx_nfa_in_step),
    .gx_nfa_in_pend    (gx_nfa_in_pend),
    .gx_nfa_in_room    (gx_nfa_in_room),
    .gx_nfa_r1_v       (gx_nfa_r1_v),
    .gx_nfa_r1_hdr     (gx_nfa_r1_hdr),
    .gx_nfa_r1_step    (gx_nfa_r1_step),
    .gx_nfa_r2_v       (gx_nfa_r2_v),
    .gx_nfa_r2_step    (gx_nfa_r2_step),
    .gx_nfa_cs_v_q     (gx_nfa_cs_v_q),
    .gx_nfa_cs_steps   ({
      gx_nfa_cs_step_q[3], gx_nfa_cs_step_q[2], gx_nfa_cs_step_q[1], gx_nfa_cs_step_q[0]
    })
);
