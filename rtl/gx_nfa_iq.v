// NFA lane issue queue
module gx_nfa_iq (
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
    gx_nfa_iq_count_q,
    gx_nfa_iq_all,
    gx_nfa_in_go,
    gx_nfa_in_fire,
    gx_nfa_in_state,
    gx_nfa_in_bkt,
    gx_nfa_in_step,
    gx_nfa_in_pend,
    gx_nfa_in_dead,
    gx_nfa_in_tag,
    gx_nfa_in_pos,
    gx_nfa_in_home,
    gx_nfa_in_spread,
    gx_nfa_in_other,
    gx_nfa_tk_take,
    gx_nfa_sv_valid,
    gx_nfa_sv_allow,
    gx_nfa_sv_ready,
    gx_nfa_sv_head,
    gx_nfa_sv_take
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPW = GX_SPW;
  localparam STEP_W = 1;
  localparam IQ_DEPTH = 8;
  localparam IQ_IW = 3;
  localparam TAG_W = 3;
  localparam SLOT_IW = (SPW >= 8) ? 3 : (SPW >= 4) ? 2 : 1;
  localparam SV_DEPTH = 16;
  localparam SV_IW = 4;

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
  output reg [IQ_IW:0] gx_nfa_iq_count_q;
  output reg [IQ_IW:0] gx_nfa_iq_all;
  input wire gx_nfa_in_go;
  output wire gx_nfa_in_fire;
  output wire [GX_STATE_W-1:0] gx_nfa_in_state;
  output wire [GX_TBKT_W-1:0] gx_nfa_in_bkt;
  output wire [STEP_W-1:0] gx_nfa_in_step;
  output wire gx_nfa_in_pend;
  output wire gx_nfa_in_dead;
  output wire [TAG_W-1:0] gx_nfa_in_tag;
  output wire [SLOT_IW-1:0] gx_nfa_in_pos;
  output wire gx_nfa_in_home;
  output wire gx_nfa_in_spread;
  output wire gx_nfa_in_other;
  input wire gx_nfa_tk_take;
  input wire [GX_LANES-1:0] gx_nfa_sv_valid;
  input wire [2*GX_LANES-1:0] gx_nfa_sv_allow;
  output wire [GX_LANES-1:0] gx_nfa_sv_ready;
  output wire [2*GX_LANES-1:0] gx_nfa_sv_head;
  input wire [GX_LANES-1:0] gx_nfa_sv_take;

  integer i;
  integer k;
  genvar gh;

  // Issue queue: every state of a parent word that belongs to this lane in one cycle, with
  // the bucket of its element symbol
  reg [GX_STATE_W-1:0] gx_nfa_iq_state_q[0:IQ_DEPTH-1];
  reg [GX_TBKT_W-1:0] gx_nfa_iq_bkt_q[0:IQ_DEPTH-1];
  reg [STEP_W-1:0] gx_nfa_iq_step_q[0:IQ_DEPTH-1];
  reg [IQ_DEPTH-1:0] gx_nfa_iq_pend_q;
  reg [IQ_DEPTH-1:0] gx_nfa_iq_dead_q;
  reg [TAG_W-1:0] gx_nfa_iq_tag_q[0:IQ_DEPTH-1];
  reg [SLOT_IW-1:0] gx_nfa_iq_pos_q[0:IQ_DEPTH-1];
  reg [IQ_DEPTH-1:0] gx_nfa_iq_home_q;
  reg [IQ_DEPTH-1:0] gx_nfa_iq_spread_q;
  reg [IQ_IW-1:0] gx_nfa_iq_rd_q, gx_nfa_iq_wr_q;
  reg [IQ_IW:0] gx_nfa_iq_n;
  reg [IQ_IW-1:0] gx_nfa_iq_slot[0:SPW-1];
  reg [SPW-1:0] gx_nfa_iq_write;
  reg [SPW-1:0] gx_nfa_iq_first;
  reg [GX_STATE_W-1:0] gx_nfa_byp_state;
  reg [GX_TBKT_W-1:0] gx_nfa_byp_bkt;
  reg [SLOT_IW-1:0] gx_nfa_byp_pos;
  wire gx_nfa_iq_empty = gx_nfa_iq_count_q == {(IQ_IW + 1) {1'b0}};
  wire gx_nfa_byp;

  // Verdict of the stack's dedup for a marked state that is still on its way
  `include "gx_nfa_cancel.vh"
  wire gx_nfa_dv_here = gx_nfa_dv_valid;

  // Let a state skip the empty queue and go straight to the header read
  always @* begin
    gx_nfa_iq_first  = {SPW{1'b0}};
    gx_nfa_byp_state = {GX_STATE_W{1'b0}};
    gx_nfa_byp_bkt   = {GX_TBKT_W{1'b0}};
    gx_nfa_byp_pos   = {SLOT_IW{1'b0}};
    for (i = SPW - 1; i >= 0; i = i - 1) begin
      if (gx_nfa_iq_want[i]) begin
        gx_nfa_iq_first = {SPW{1'b0}};
        gx_nfa_iq_first[i] = 1'b1;
        gx_nfa_byp_state = gx_nfa_iq_states[i*GX_STATE_W+:GX_STATE_W];
        gx_nfa_byp_bkt = gx_nfa_iq_bkts[i*GX_TBKT_W+:GX_TBKT_W];
        gx_nfa_byp_pos = i[SLOT_IW-1:0];
      end
    end
    gx_nfa_iq_write = gx_nfa_iq_want & ~(gx_nfa_byp ? gx_nfa_iq_first : {SPW{1'b0}});
    gx_nfa_iq_all = {(IQ_IW + 1) {1'b0}};
    gx_nfa_iq_n = {(IQ_IW + 1) {1'b0}};
    for (i = 0; i < SPW; i = i + 1) begin
      gx_nfa_iq_slot[i] = gx_nfa_iq_wr_q + gx_nfa_iq_n[IQ_IW-1:0];
      gx_nfa_iq_n = gx_nfa_iq_n + gx_nfa_iq_write[i];
      gx_nfa_iq_all = gx_nfa_iq_all + gx_nfa_iq_want[i];
    end
  end
  assign gx_nfa_iq_ready = {1'b0, gx_nfa_iq_count_q} + {1'b0, gx_nfa_iq_all} <= IQ_DEPTH;

  // Head of the lane input
  wire gx_nfa_iq_pop;
  assign gx_nfa_in_state = gx_nfa_iq_empty ? gx_nfa_byp_state :
      gx_nfa_iq_state_q[gx_nfa_iq_rd_q];
  assign gx_nfa_in_bkt = gx_nfa_iq_empty ? gx_nfa_byp_bkt :
      gx_nfa_iq_bkt_q[gx_nfa_iq_rd_q];
  assign gx_nfa_in_step = gx_nfa_iq_empty ? gx_nfa_iq_step :
      gx_nfa_iq_step_q[gx_nfa_iq_rd_q];
  assign gx_nfa_in_pend = gx_nfa_iq_empty ? (gx_nfa_iq_pend && gx_nfa_iq_marks[gx_nfa_byp_pos]) :
      gx_nfa_iq_pend_q[gx_nfa_iq_rd_q];
  assign gx_nfa_in_dead = gx_nfa_iq_empty ? 1'b0 : gx_nfa_iq_dead_q[gx_nfa_iq_rd_q];
  assign gx_nfa_in_tag = gx_nfa_iq_empty ? gx_nfa_iq_tag : gx_nfa_iq_tag_q[gx_nfa_iq_rd_q];
  assign gx_nfa_in_pos = gx_nfa_iq_empty ? gx_nfa_byp_pos :
      gx_nfa_iq_pos_q[gx_nfa_iq_rd_q];
  assign gx_nfa_in_home = gx_nfa_iq_empty ? gx_nfa_iq_home[gx_nfa_byp_pos] :
      gx_nfa_iq_home_q[gx_nfa_iq_rd_q];
  assign gx_nfa_in_spread = gx_nfa_iq_empty ? gx_nfa_iq_spread[gx_nfa_byp_pos] :
      gx_nfa_iq_spread_q[gx_nfa_iq_rd_q];

  // Write the queue, and apply a verdict to every entry still waiting for one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_iq_pend_q <= {IQ_DEPTH{1'b0}};
      gx_nfa_iq_dead_q <= {IQ_DEPTH{1'b0}};
    end else begin
      for (k = 0; k < IQ_DEPTH; k = k + 1) begin
        if (gx_nfa_cancel_of(
                gx_nfa_iq_pend_q[k],
                gx_nfa_iq_tag_q[k],
                gx_nfa_iq_pos_q[k],
                gx_nfa_dv_here,
                gx_nfa_dv_tag,
                gx_nfa_dv_dup
            ))
          gx_nfa_iq_dead_q[k] <= 1'b1;
        if (gx_nfa_dv_here && gx_nfa_dv_tag == gx_nfa_iq_tag_q[k]) gx_nfa_iq_pend_q[k] <= 1'b0;
      end
      for (i = 0; i < SPW; i = i + 1) begin
        if (gx_nfa_iq_push && gx_nfa_iq_write[i]) begin
          gx_nfa_iq_pend_q[gx_nfa_iq_slot[i]] <= gx_nfa_iq_pend && gx_nfa_iq_marks[i] &&
              !(gx_nfa_dv_here && gx_nfa_dv_tag == gx_nfa_iq_tag);
          gx_nfa_iq_dead_q[gx_nfa_iq_slot[i]] <= gx_nfa_cancel_of(
              gx_nfa_iq_pend && gx_nfa_iq_marks[i],
              gx_nfa_iq_tag,
              i[SLOT_IW-1:0],
              gx_nfa_dv_here,
              gx_nfa_dv_tag,
              gx_nfa_dv_dup
          );
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_iq_home_q <= {IQ_DEPTH{1'b0}};
      gx_nfa_iq_spread_q <= {IQ_DEPTH{1'b0}};
      for (k = 0; k < IQ_DEPTH; k = k + 1) begin
        gx_nfa_iq_state_q[k] <= {GX_STATE_W{1'b0}};
        gx_nfa_iq_bkt_q[k] <= {GX_TBKT_W{1'b0}};
        gx_nfa_iq_step_q[k] <= {STEP_W{1'b0}};
        gx_nfa_iq_tag_q[k] <= {TAG_W{1'b0}};
        gx_nfa_iq_pos_q[k] <= {SLOT_IW{1'b0}};
      end
    end else begin
      for (i = 0; i < SPW; i = i + 1) begin
        if (gx_nfa_iq_push && gx_nfa_iq_write[i]) begin
          gx_nfa_iq_state_q[gx_nfa_iq_slot[i]] <= gx_nfa_iq_states[i*GX_STATE_W+:GX_STATE_W];
          gx_nfa_iq_bkt_q[gx_nfa_iq_slot[i]] <= gx_nfa_iq_bkts[i*GX_TBKT_W+:GX_TBKT_W];
          gx_nfa_iq_step_q[gx_nfa_iq_slot[i]] <= gx_nfa_iq_step;
          gx_nfa_iq_tag_q[gx_nfa_iq_slot[i]] <= gx_nfa_iq_tag;
          gx_nfa_iq_pos_q[gx_nfa_iq_slot[i]] <= i[SLOT_IW-1:0];
          gx_nfa_iq_home_q[gx_nfa_iq_slot[i]] <= gx_nfa_iq_home[i];
          gx_nfa_iq_spread_q[gx_nfa_iq_slot[i]] <= gx_nfa_iq_spread[i];
        end
      end
    end
  end

  // Verdicts of the spread states that other lanes own, one FIFO per owner. Every lane takes
  // the spread states in the same order, so each FIFO delivers its owner's verdicts in the
  // order in which this lane meets the states. An empty FIFO passes the owner's register on.
  // A verdict waits for a state in this queue or in the lane's probe queue, so the FIFO
  // holds at most the two queues' depths.
  generate
    for (gh = 0; gh < GX_LANES; gh = gh + 1) begin : g_sv
      reg [1:0] gx_nfa_sv_q[0:SV_DEPTH-1];
      reg [SV_IW-1:0] gx_nfa_sv_rd_q, gx_nfa_sv_wr_q;
      reg [SV_IW:0] gx_nfa_sv_count_q;
      wire gx_nfa_sv_empty = gx_nfa_sv_count_q == {(SV_IW + 1) {1'b0}};
      assign gx_nfa_sv_ready[gh] = !gx_nfa_sv_empty || gx_nfa_sv_valid[gh];
      assign gx_nfa_sv_head[gh*2+:2] = gx_nfa_sv_empty ? gx_nfa_sv_allow[gh*2+:2] :
          gx_nfa_sv_q[gx_nfa_sv_rd_q];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gx_nfa_sv_count_q <= {(SV_IW + 1) {1'b0}};
          gx_nfa_sv_rd_q <= {SV_IW{1'b0}};
          gx_nfa_sv_wr_q <= {SV_IW{1'b0}};
          for (k = 0; k < SV_DEPTH; k = k + 1) gx_nfa_sv_q[k] <= 2'b00;
        end else begin
          gx_nfa_sv_count_q <= gx_nfa_sv_count_q + gx_nfa_sv_valid[gh] - gx_nfa_sv_take[gh];
          if (gx_nfa_sv_valid[gh]) begin
            gx_nfa_sv_q[gx_nfa_sv_wr_q] <= gx_nfa_sv_allow[gh*2+:2];
            gx_nfa_sv_wr_q <= gx_nfa_sv_wr_q + 1'b1;
          end
          if (gx_nfa_sv_take[gh]) gx_nfa_sv_rd_q <= gx_nfa_sv_rd_q + 1'b1;
        end
      end
    end
  endgenerate

  // A spread state of another lane leaves as a token for the probe queue instead of firing
  assign gx_nfa_in_other = GX_LANES > 1 && gx_nfa_in_spread && !gx_nfa_in_home;

  // Take the next state, or let it pass the empty queue
  assign gx_nfa_byp = gx_nfa_iq_empty && gx_nfa_iq_push && gx_nfa_iq_want != {SPW{1'b0}} &&
      gx_nfa_in_go && !gx_nfa_in_other;
  assign gx_nfa_in_fire = (!gx_nfa_iq_empty && gx_nfa_in_go && !gx_nfa_in_other) || gx_nfa_byp;
  assign gx_nfa_iq_pop = (!gx_nfa_iq_empty && gx_nfa_in_go && !gx_nfa_in_other) || gx_nfa_tk_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_iq_count_q <= {(IQ_IW + 1) {1'b0}};
      gx_nfa_iq_rd_q <= {IQ_IW{1'b0}};
      gx_nfa_iq_wr_q <= {IQ_IW{1'b0}};
    end else begin
      gx_nfa_iq_count_q <= gx_nfa_iq_count_q + (gx_nfa_iq_push ? gx_nfa_iq_n : {(IQ_IW + 1) {1'b0}}) -
          {{IQ_IW{1'b0}}, gx_nfa_iq_pop};
      if (gx_nfa_iq_push) gx_nfa_iq_wr_q <= gx_nfa_iq_wr_q + gx_nfa_iq_n[IQ_IW-1:0];
      if (gx_nfa_iq_pop) gx_nfa_iq_rd_q <= gx_nfa_iq_rd_q + 1'b1;
    end
  end

endmodule
