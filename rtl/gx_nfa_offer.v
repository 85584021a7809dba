// NFA lane offers
module gx_nfa_offer (
    clk,
    rst_n,
    gx_nfa_r2_push,
    gx_nfa_r2_step,
    gx_nfa_group,
    gx_nfa_group_acc,
    gx_nfa_take_step,
    gx_nfa_take,
    gx_nfa_offer_valid,
    gx_nfa_offer_tgt,
    gx_nfa_offer_acc,
    gx_nfa_of_counts,
    gx_nfa_offers_held
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSTEP = 2;
  localparam STEP_W = 1;
  localparam SLOTS = 12;
  localparam GROUP_W = SLOTS * GX_TGT_W;
  localparam OF_DEPTH = 8;
  localparam OF_IW = 3;
  localparam GI_W = 4;
  localparam DB_W = (GX_DBANKS >= 8) ? 3 : (GX_DBANKS >= 4) ? 2 : 1;
  localparam KEY_W = DB_W + 1;

  input wire clk;
  input wire rst_n;
  input wire gx_nfa_r2_push;
  input wire [STEP_W-1:0] gx_nfa_r2_step;
  input wire [GROUP_W-1:0] gx_nfa_group;
  input wire [SLOTS-1:0] gx_nfa_group_acc;
  input wire [STEP_W-1:0] gx_nfa_take_step;
  input wire [1:0] gx_nfa_take;
  output wire [1:0] gx_nfa_offer_valid;
  output wire [2*GX_TGT_W-1:0] gx_nfa_offer_tgt;
  output wire [1:0] gx_nfa_offer_acc;
  output wire [NSTEP*(OF_IW+1)-1:0] gx_nfa_of_counts;
  output wire [NSTEP*2-1:0] gx_nfa_offers_held;

  integer i;
  integer k;

  // Output FIFOs, one per step in flight
  reg [GROUP_W-1:0] gx_nfa_of_q[0:NSTEP-1][0:OF_DEPTH-1];
  reg [SLOTS-1:0] gx_nfa_of_acc_q[0:NSTEP-1][0:OF_DEPTH-1];
  reg [OF_IW:0] gx_nfa_of_count_q[0:NSTEP-1];
  reg [OF_IW-1:0] gx_nfa_of_rd_q[0:NSTEP-1];
  reg [OF_IW-1:0] gx_nfa_of_wr_q[0:NSTEP-1];
  reg [SLOTS-1:0] gx_nfa_of_taken_q[0:NSTEP-1];

  // Groups each step's offers draw from its FIFO this cycle
  wire [1:0] gx_nfa_rf_pops[0:NSTEP-1];
  wire [SLOTS-1:0] gx_nfa_rf_taken[0:NSTEP-1];

  // Pointers, counts and taken slots of each step's FIFO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NSTEP; k = k + 1) begin
        gx_nfa_of_count_q[k] <= {(OF_IW + 1) {1'b0}};
        gx_nfa_of_rd_q[k] <= {OF_IW{1'b0}};
        gx_nfa_of_wr_q[k] <= {OF_IW{1'b0}};
        gx_nfa_of_taken_q[k] <= {SLOTS{1'b0}};
      end
    end else begin
      for (k = 0; k < NSTEP; k = k + 1) begin
        gx_nfa_of_count_q[k] <= gx_nfa_of_count_q[k]
            + (gx_nfa_r2_push && gx_nfa_r2_step == k[STEP_W-1:0])
            - {{(OF_IW - 1) {1'b0}}, gx_nfa_rf_pops[k]};
        if (gx_nfa_r2_push && gx_nfa_r2_step == k[STEP_W-1:0])
          gx_nfa_of_wr_q[k] <= gx_nfa_of_wr_q[k] + 1'b1;
        gx_nfa_of_rd_q[k] <= gx_nfa_of_rd_q[k] + {{(OF_IW - 2) {1'b0}}, gx_nfa_rf_pops[k]};
        gx_nfa_of_taken_q[k] <= gx_nfa_rf_taken[k];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NSTEP; k = k + 1) begin
        for (i = 0; i < OF_DEPTH; i = i + 1) begin
          gx_nfa_of_q[k][i] <= {GROUP_W{1'b0}};
          gx_nfa_of_acc_q[k][i] <= {SLOTS{1'b0}};
        end
      end
    end else begin
      if (gx_nfa_r2_push) begin
        gx_nfa_of_q[gx_nfa_r2_step][gx_nfa_of_wr_q[gx_nfa_r2_step]] <= gx_nfa_group;
        gx_nfa_of_acc_q[gx_nfa_r2_step][gx_nfa_of_wr_q[gx_nfa_r2_step]] <= gx_nfa_group_acc;
      end
    end
  end

  // Offer registers hold the next two targets of each step. Their refills are chosen from
  // registers alone, so the collector's take only selects between held offers and refills.
  wire [1:0] gx_nfa_offer_v[0:NSTEP-1];
  wire [GX_TGT_W-1:0] gx_nfa_offer0[0:NSTEP-1];
  wire [GX_TGT_W-1:0] gx_nfa_offer1[0:NSTEP-1];
  wire [1:0] gx_nfa_offer_a[0:NSTEP-1];

  // Lowest set bit of a group's slot mask
  function [GI_W-1:0] gx_nfa_first_of;
    input [SLOTS-1:0] bits;
    integer n;
    begin
      gx_nfa_first_of = {GI_W{1'b0}};
      for (n = SLOTS - 1; n >= 0; n = n - 1) if (bits[n]) gx_nfa_first_of = n[GI_W-1:0];
    end
  endfunction

  // Target and accept bit of one slot. A loop over the slots keeps an index past the last
  // slot from reading past the group, so synthesis gives it a defined value.
  function [GX_TGT_W-1:0] gx_nfa_slot_of;
    input [GROUP_W-1:0] group;
    input [GI_W-1:0] idx;
    integer n;
    begin
      gx_nfa_slot_of = {GX_TGT_W{1'b0}};
      for (n = 0; n < SLOTS; n = n + 1)
      if (idx == n[GI_W-1:0]) gx_nfa_slot_of = group[n*GX_TGT_W+:GX_TGT_W];
    end
  endfunction

  function gx_nfa_acc_of;
    input [SLOTS-1:0] acc;
    input [GI_W-1:0] idx;
    integer n;
    begin
      gx_nfa_acc_of = 1'b0;
      for (n = 0; n < SLOTS; n = n + 1) if (idx == n[GI_W-1:0]) gx_nfa_acc_of = acc[n];
    end
  endfunction

  // Slots whose marked target shares the dedup bank of a marked target
  function [SLOTS-1:0] gx_nfa_clash_of;
    input [SLOTS*KEY_W-1:0] keys;
    input [KEY_W-1:0] key;
    integer n;
    begin
      for (n = 0; n < SLOTS; n = n + 1)
      gx_nfa_clash_of[n] = key[0] && keys[n*KEY_W] && keys[n*KEY_W+1+:DB_W] == key[1+:DB_W];
    end
  endfunction

  genvar gs;
  generate
    for (gs = 0; gs < NSTEP; gs = gs + 1) begin : g_offer
      reg [1:0] gx_nfa_rf_v_q;
      reg [GX_TGT_W-1:0] gx_nfa_rf_offer0_q;
      reg [GX_TGT_W-1:0] gx_nfa_rf_offer1_q;
      reg [1:0] gx_nfa_rf_acc_q;
      wire [SLOTS-1:0] gx_nfa_rf_taken_q = gx_nfa_of_taken_q[gs];
      wire [OF_IW-1:0] gx_nfa_rf_rd = gx_nfa_of_rd_q[gs];
      wire [OF_IW-1:0] gx_nfa_rf_rd2 = gx_nfa_rf_rd + 1'b1;
      wire [GROUP_W-1:0] gx_nfa_rf_hd = gx_nfa_of_q[gs][gx_nfa_rf_rd];
      wire [GROUP_W-1:0] gx_nfa_rf_hd2 = gx_nfa_of_q[gs][gx_nfa_rf_rd2];
      wire [SLOTS-1:0] gx_nfa_rf_hd_acc = gx_nfa_of_acc_q[gs][gx_nfa_rf_rd];
      wire [SLOTS-1:0] gx_nfa_rf_hd2_acc = gx_nfa_of_acc_q[gs][gx_nfa_rf_rd2];
      wire gx_nfa_rf_hd_v = gx_nfa_of_count_q[gs] != {(OF_IW + 1) {1'b0}};
      wire gx_nfa_rf_hd2_v = gx_nfa_of_count_q[gs] > {{OF_IW{1'b0}}, 1'b1};
      reg [SLOTS-1:0] gx_nfa_rf_hd_left;
      reg [SLOTS-1:0] gx_nfa_rf_hd2_left;
      reg [SLOTS*KEY_W-1:0] gx_nfa_rf_hd_keys;
      integer n;

      // Mark the slots left in the head and the next group
      always @* begin
        for (n = 0; n < SLOTS; n = n + 1) begin
          gx_nfa_rf_hd_keys[n*KEY_W+:KEY_W] = gx_nfa_rf_hd[n*GX_TGT_W+1+:KEY_W];
          gx_nfa_rf_hd_left[n] = gx_nfa_rf_hd_v && gx_nfa_rf_hd[n*GX_TGT_W] &&
              !gx_nfa_rf_taken_q[n];
          gx_nfa_rf_hd2_left[n] = gx_nfa_rf_hd2_v && gx_nfa_rf_hd2[n*GX_TGT_W];
        end
      end

      // Pick a pair: the head's first target, and a second that avoids its dedup bank where
      // the head allows, else the first of the next group
      wire [GI_W-1:0] gx_nfa_rf_first = gx_nfa_first_of(gx_nfa_rf_hd_left);
      wire [SLOTS-1:0] gx_nfa_rf_first_bit = {{(SLOTS - 1) {1'b0}}, 1'b1} << gx_nfa_rf_first;
      wire [GX_TGT_W-1:0] gx_nfa_rf_fill0 = gx_nfa_slot_of(gx_nfa_rf_hd, gx_nfa_rf_first);
      wire [SLOTS-1:0] gx_nfa_rf_alt = gx_nfa_rf_hd_left & ~gx_nfa_rf_first_bit;
      wire [SLOTS-1:0] gx_nfa_rf_alt_ok = gx_nfa_rf_alt & ~gx_nfa_clash_of(
          gx_nfa_rf_hd_keys, gx_nfa_rf_fill0[1+:KEY_W]
      );
      wire gx_nfa_rf_second_v = gx_nfa_rf_alt != {SLOTS{1'b0}};
      wire [GI_W-1:0] gx_nfa_rf_second = gx_nfa_first_of(
          (gx_nfa_rf_alt_ok != {SLOTS{1'b0}}) ? gx_nfa_rf_alt_ok : gx_nfa_rf_alt
      );
      wire [SLOTS-1:0] gx_nfa_rf_second_bit = {{(SLOTS - 1) {1'b0}}, 1'b1} << gx_nfa_rf_second;
      wire [GI_W-1:0] gx_nfa_rf_third = gx_nfa_first_of(gx_nfa_rf_hd2_left);
      wire [SLOTS-1:0] gx_nfa_rf_third_bit = {{(SLOTS - 1) {1'b0}}, 1'b1} << gx_nfa_rf_third;
      wire gx_nfa_rf_third_v = gx_nfa_rf_hd2_left != {SLOTS{1'b0}};
      wire gx_nfa_rf_fill0_v = gx_nfa_rf_hd_v;
      wire gx_nfa_rf_fill1_v = gx_nfa_rf_second_v || gx_nfa_rf_third_v;
      wire [GX_TGT_W-1:0] gx_nfa_rf_fill1 = gx_nfa_rf_second_v ? gx_nfa_slot_of(
          gx_nfa_rf_hd, gx_nfa_rf_second
      ) : gx_nfa_slot_of(
          gx_nfa_rf_hd2, gx_nfa_rf_third
      );
      wire gx_nfa_rf_fill0_acc = gx_nfa_acc_of(gx_nfa_rf_hd_acc, gx_nfa_rf_first);
      wire gx_nfa_rf_fill1_acc = gx_nfa_rf_second_v ? gx_nfa_acc_of(
          gx_nfa_rf_hd_acc, gx_nfa_rf_second
      ) : gx_nfa_acc_of(
          gx_nfa_rf_hd2_acc, gx_nfa_rf_third
      );

      // Prepare the FIFO state after drawing the pair
      wire gx_nfa_rf_hd_rest2 = (gx_nfa_rf_alt & ~gx_nfa_rf_second_bit) != {SLOTS{1'b0}};
      wire gx_nfa_rf_hd2_rest = (gx_nfa_rf_hd2_left & ~gx_nfa_rf_third_bit) != {SLOTS{1'b0}};
      wire [1:0] gx_nfa_rf_pops2 = gx_nfa_rf_second_v ? (gx_nfa_rf_hd_rest2 ? 2'd0 : 2'd1) :
          (gx_nfa_rf_hd2_rest ? 2'd1 : 2'd2);
      reg [SLOTS-1:0] gx_nfa_rf_taken2;
      always @* begin
        if (gx_nfa_rf_second_v && gx_nfa_rf_hd_rest2)
          gx_nfa_rf_taken2 = gx_nfa_rf_taken_q | gx_nfa_rf_first_bit | gx_nfa_rf_second_bit;
        else if (!gx_nfa_rf_second_v && gx_nfa_rf_hd2_rest) gx_nfa_rf_taken2 = gx_nfa_rf_third_bit;
        else gx_nfa_rf_taken2 = {SLOTS{1'b0}};
      end

      // Pick a single refill beside each held offer, avoiding that offer's dedup bank
      wire [SLOTS-1:0] gx_nfa_rf_ok0 = gx_nfa_rf_hd_left & ~gx_nfa_clash_of(
          gx_nfa_rf_hd_keys, gx_nfa_rf_offer0_q[1+:KEY_W]
      );
      wire [SLOTS-1:0] gx_nfa_rf_ok1 = gx_nfa_rf_hd_left & ~gx_nfa_clash_of(
          gx_nfa_rf_hd_keys, gx_nfa_rf_offer1_q[1+:KEY_W]
      );
      wire [GI_W-1:0] gx_nfa_rf_by0 = (gx_nfa_rf_ok0 != {SLOTS{1'b0}}) ? gx_nfa_first_of(
          gx_nfa_rf_ok0
      ) : gx_nfa_rf_first;
      wire [GI_W-1:0] gx_nfa_rf_by1 = (gx_nfa_rf_ok1 != {SLOTS{1'b0}}) ? gx_nfa_first_of(
          gx_nfa_rf_ok1
      ) : gx_nfa_rf_first;
      wire [SLOTS-1:0] gx_nfa_rf_by0_bit = {{(SLOTS - 1) {1'b0}}, 1'b1} << gx_nfa_rf_by0;
      wire [SLOTS-1:0] gx_nfa_rf_by1_bit = {{(SLOTS - 1) {1'b0}}, 1'b1} << gx_nfa_rf_by1;
      wire [GX_TGT_W-1:0] gx_nfa_rf_by0_tgt = gx_nfa_slot_of(gx_nfa_rf_hd, gx_nfa_rf_by0);
      wire [GX_TGT_W-1:0] gx_nfa_rf_by1_tgt = gx_nfa_slot_of(gx_nfa_rf_hd, gx_nfa_rf_by1);
      wire [SLOTS-1:0] gx_nfa_rf_by0_rest = gx_nfa_rf_hd_left & ~gx_nfa_rf_by0_bit;
      wire [SLOTS-1:0] gx_nfa_rf_by1_rest = gx_nfa_rf_hd_left & ~gx_nfa_rf_by1_bit;

      // Keep the offers the collector left and fill the free places from the refills
      wire [1:0] gx_nfa_rf_take = (gx_nfa_take_step == gs[STEP_W-1:0]) ? gx_nfa_take : 2'b00;
      wire gx_nfa_rf_keep0 = gx_nfa_rf_v_q[0] && !gx_nfa_rf_take[0];
      wire gx_nfa_rf_keep1 = gx_nfa_rf_v_q[1] && !gx_nfa_rf_take[1];
      wire gx_nfa_rf_keep_both = gx_nfa_rf_keep0 && gx_nfa_rf_keep1;
      wire gx_nfa_rf_keep_one = gx_nfa_rf_keep0 ^ gx_nfa_rf_keep1;
      wire [GX_TGT_W-1:0] gx_nfa_rf_by_tgt = gx_nfa_rf_keep0 ? gx_nfa_rf_by0_tgt :
          gx_nfa_rf_by1_tgt;
      wire gx_nfa_rf_by_acc = gx_nfa_rf_keep0 ? gx_nfa_acc_of(
          gx_nfa_rf_hd_acc, gx_nfa_rf_by0
      ) : gx_nfa_acc_of(
          gx_nfa_rf_hd_acc, gx_nfa_rf_by1
      );
      wire [SLOTS-1:0] gx_nfa_rf_by_rest = gx_nfa_rf_keep0 ? gx_nfa_rf_by0_rest :
          gx_nfa_rf_by1_rest;
      wire [SLOTS-1:0] gx_nfa_rf_by_bit = gx_nfa_rf_keep0 ? gx_nfa_rf_by0_bit : gx_nfa_rf_by1_bit;
      wire gx_nfa_rf_by_more = gx_nfa_rf_by_rest != {SLOTS{1'b0}};
      reg [1:0] gx_nfa_rf_pops_n;
      reg [SLOTS-1:0] gx_nfa_rf_taken_n;
      always @* begin
        gx_nfa_rf_pops_n  = 2'd0;
        gx_nfa_rf_taken_n = gx_nfa_rf_taken_q;
        if (gx_nfa_rf_keep_one && gx_nfa_rf_fill0_v) begin
          gx_nfa_rf_pops_n = gx_nfa_rf_by_more ? 2'd0 : 2'd1;
          gx_nfa_rf_taken_n = gx_nfa_rf_by_more ? (gx_nfa_rf_taken_q | gx_nfa_rf_by_bit) :
              {SLOTS{1'b0}};
        end else if (!gx_nfa_rf_keep0 && !gx_nfa_rf_keep1 && gx_nfa_rf_fill1_v) begin
          gx_nfa_rf_pops_n  = gx_nfa_rf_pops2;
          gx_nfa_rf_taken_n = gx_nfa_rf_taken2;
        end else if (!gx_nfa_rf_keep0 && !gx_nfa_rf_keep1 && gx_nfa_rf_fill0_v) begin
          gx_nfa_rf_pops_n  = 2'd1;
          gx_nfa_rf_taken_n = {SLOTS{1'b0}};
        end
      end
      assign gx_nfa_rf_pops[gs]  = gx_nfa_rf_pops_n;
      assign gx_nfa_rf_taken[gs] = gx_nfa_rf_taken_n;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gx_nfa_rf_v_q <= 2'b00;
        end else begin
          gx_nfa_rf_v_q[0] <= gx_nfa_rf_keep0 || gx_nfa_rf_keep1 || gx_nfa_rf_fill0_v;
          gx_nfa_rf_v_q[1] <= gx_nfa_rf_keep_both || (gx_nfa_rf_keep_one && gx_nfa_rf_fill0_v) ||
              gx_nfa_rf_fill1_v;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gx_nfa_rf_offer0_q <= {GX_TGT_W{1'b0}};
          gx_nfa_rf_offer1_q <= {GX_TGT_W{1'b0}};
          gx_nfa_rf_acc_q <= 2'b00;
        end else begin
          if (gx_nfa_rf_keep1 && !gx_nfa_rf_keep0) begin
            gx_nfa_rf_offer0_q <= gx_nfa_rf_offer1_q;
            gx_nfa_rf_acc_q[0] <= gx_nfa_rf_acc_q[1];
          end else if (!gx_nfa_rf_keep0) begin
            gx_nfa_rf_offer0_q <= gx_nfa_rf_fill0;
            gx_nfa_rf_acc_q[0] <= gx_nfa_rf_fill0_acc;
          end
          if (gx_nfa_rf_keep_one) begin
            gx_nfa_rf_offer1_q <= gx_nfa_rf_by_tgt;
            gx_nfa_rf_acc_q[1] <= gx_nfa_rf_by_acc;
          end else if (!gx_nfa_rf_keep_both) begin
            gx_nfa_rf_offer1_q <= gx_nfa_rf_fill1;
            gx_nfa_rf_acc_q[1] <= gx_nfa_rf_fill1_acc;
          end
        end
      end

      assign gx_nfa_offer_v[gs] = gx_nfa_rf_v_q;
      assign gx_nfa_offer0[gs]  = gx_nfa_rf_offer0_q;
      assign gx_nfa_offer1[gs]  = gx_nfa_rf_offer1_q;
      assign gx_nfa_offer_a[gs] = gx_nfa_rf_acc_q;
    end
  endgenerate

  assign gx_nfa_offer_valid = gx_nfa_offer_v[gx_nfa_take_step];
  assign gx_nfa_offer_tgt = {gx_nfa_offer1[gx_nfa_take_step], gx_nfa_offer0[gx_nfa_take_step]};
  assign gx_nfa_offer_acc = gx_nfa_offer_a[gx_nfa_take_step];

  // Counts and held offers of each step, for the lane's credits and work flag
  generate
    for (gs = 0; gs < NSTEP; gs = gs + 1) begin : g_count
      assign gx_nfa_of_counts[gs*(OF_IW+1)+:OF_IW+1] = gx_nfa_of_count_q[gs];
      assign gx_nfa_offers_held[gs*2+:2] = gx_nfa_offer_v[gs];
    end
  endgenerate

endmodule
