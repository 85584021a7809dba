// NFA lane probe queue order properties
module gx_nfa_lane_props_sva #(
    parameter int PQ     = 8,
    parameter int CHAINS = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              gx_nfa_iq_push,
    input logic              gx_nfa_iq_step,
    input logic              gx_nfa_iq_any,
    input logic              gx_nfa_take_step,
    input logic              gx_nfa_fault_clear,
    input logic [       3:0] gx_nfa_pq_count_q,
    input logic [       2:0] gx_nfa_pq_rd_q,
    input logic [    PQ-1:0] gx_nfa_pq_steps,
    input logic              gx_nfa_r1_v,
    input logic              gx_nfa_r1_step,
    input logic              gx_nfa_r2_v,
    input logic              gx_nfa_r2_step,
    input logic [CHAINS-1:0] gx_nfa_cs_v_q,
    input logic [CHAINS-1:0] gx_nfa_cs_steps
);

  // Follow the steps that hold work in the lane, from their first state pushed to their
  // close, and which of two came first
  logic [1:0] live;
  logic older;
  wire [1:0] closing = gx_nfa_fault_clear ? (2'b01 << gx_nfa_take_step) : 2'b00;
  wire [1:0] kept = live & ~closing;
  wire entering = gx_nfa_iq_push && gx_nfa_iq_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live  <= 2'b00;
      older <= 1'b0;
    end else begin
      live <= kept | (entering ? (2'b01 << gx_nfa_iq_step) : 2'b00);
      if (entering && !kept[gx_nfa_iq_step])
        older <= kept[!gx_nfa_iq_step] ? !gx_nfa_iq_step : gx_nfa_iq_step;
    end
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
    at = gx_nfa_pq_rd_q;
    for (int n = 0; n < PQ; n++) begin
      at = gx_nfa_pq_rd_q + 3'(n);
      if (4'(n) < gx_nfa_pq_count_q) begin
        if (!live[gx_nfa_pq_steps[at]]) dead_entry = 1'b1;
        if (live == 2'b11 && gx_nfa_pq_steps[at] != older) newer_seen = 1'b1;
        if (live == 2'b11 && gx_nfa_pq_steps[at] == older && newer_seen) older_behind = 1'b1;
      end
    end
  end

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

  // Check that no entry of the older step waits behind one of the newer step
  pq_older_first :
  assert property (@(posedge clk) disable iff (!rst_n) !older_behind);

  // Check that every queued entry belongs to a step that has not closed
  pq_steps_live :
  assert property (@(posedge clk) disable iff (!rst_n) !dead_entry);

  // Check that one step never holds every chain slot
  chains_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(slots_of[0]) < CHAINS && 32'(slots_of[1]) < CHAINS);

endmodule

bind gx_nfa_lane gx_nfa_lane_props_sva #(
    .PQ    (PQ_DEPTH),
    .CHAINS(CHAINS)
) u_gx_nfa_lane_props_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .gx_nfa_iq_push    (gx_nfa_iq_push),
    .gx_nfa_iq_step    (gx_nfa_iq_step),
    .gx_nfa_iq_any     (gx_nfa_iq_want != {GX_SPW{1'b0}}),
    .gx_nfa_take_step  (gx_nfa_take_step),
    .gx_nfa_fault_clear(gx_nfa_fault_clear),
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
    .gx_nfa_r1_v       (gx_nfa_r1_v),
    .gx_nfa_r1_step    (gx_nfa_r1_step),
    .gx_nfa_r2_v       (gx_nfa_r2_v),
    .gx_nfa_r2_step    (gx_nfa_r2_step),
    .gx_nfa_cs_v_q     (gx_nfa_cs_v_q),
    .gx_nfa_cs_steps   ({
      gx_nfa_cs_step_q[3], gx_nfa_cs_step_q[2], gx_nfa_cs_step_q[1], gx_nfa_cs_step_q[0]
    })
);
