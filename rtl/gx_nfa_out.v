// NFA accept event queue and output
module gx_nfa_out (
    clk,
    rst_n,
    gx_nfa_acc_push,
    gx_nfa_acc_states,
    gx_nfa_ev_push,
    gx_nfa_ev_kind,
    gx_nfa_ev_off,
    gx_nfa_ev_status,
    gx_nfa_ev_code,
    gx_nfa_fail_set,
    gx_nfa_fail_off,
    gx_nfa_fail_code,
    gx_nfa_aq_count,
    gx_nfa_fail_pending,
    gx_nfa_ae_valid,
    gx_res_ae_ready,
    gx_nfa_ae_kind,
    gx_nfa_ae_state,
    gx_nfa_ae_off,
    gx_nfa_ae_status,
    gx_nfa_ae_code
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPW = GX_SPW;
  localparam NP_W = 4;
  localparam AQ_IW = (SPW >= 8) ? 6 : 5;
  localparam AQ_DEPTH = 1 << AQ_IW;
  localparam AQ_W = 2 + GX_QID_W + GX_OFF_W + 2 + 4;
  localparam SEEN_N = 1 << GX_QID_W;

  input wire clk;
  input wire rst_n;
  input wire [SPW-1:0] gx_nfa_acc_push;
  // Accepting states are numbered below the query count
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SPW*GX_STATE_W-1:0] gx_nfa_acc_states;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire gx_nfa_ev_push;
  input wire [1:0] gx_nfa_ev_kind;
  input wire [GX_OFF_W-1:0] gx_nfa_ev_off;
  input wire [1:0] gx_nfa_ev_status;
  input wire [3:0] gx_nfa_ev_code;
  input wire gx_nfa_fail_set;
  input wire [GX_OFF_W-1:0] gx_nfa_fail_off;
  input wire [3:0] gx_nfa_fail_code;
  output wire [AQ_IW:0] gx_nfa_aq_count;
  output reg gx_nfa_fail_pending;
  output reg gx_nfa_ae_valid;
  input wire gx_res_ae_ready;
  output reg [1:0] gx_nfa_ae_kind;
  output reg [GX_QID_W-1:0] gx_nfa_ae_state;
  output reg [GX_OFF_W-1:0] gx_nfa_ae_off;
  output reg [1:0] gx_nfa_ae_status;
  output reg [3:0] gx_nfa_ae_code;

  integer i;
  integer j;

  reg [AQ_W-1:0] gx_nfa_aq_q[0:AQ_DEPTH-1];
  reg [AQ_IW-1:0] gx_nfa_aq_rd_q, gx_nfa_aq_wr_q;
  reg [AQ_IW:0] gx_nfa_ends_q;
  reg [AQ_IW:0] gx_nfa_fail_ahead_q;
  reg [GX_OFF_W-1:0] gx_nfa_fail_off_q;
  reg [3:0] gx_nfa_fail_code_q;
  reg gx_nfa_drop_q;

  // Stage the pushes for a cycle, so the collector's picks end in a register
  reg [SPW-1:0] gx_nfa_acc_push_s1;
  reg [SPW*GX_QID_W-1:0] gx_nfa_acc_states_s1;
  reg gx_nfa_ev_push_s1;
  reg [AQ_W-1:0] gx_nfa_ev_entry_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_acc_push_s1 <= {SPW{1'b0}};
      gx_nfa_ev_push_s1  <= 1'b0;
    end else begin
      gx_nfa_acc_push_s1 <= gx_nfa_acc_push;
      gx_nfa_ev_push_s1  <= gx_nfa_ev_push;
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_acc_states_s1 <= {SPW * GX_QID_W{1'b0}};
      gx_nfa_ev_entry_s1 <= {AQ_W{1'b0}};
    end else begin
      for (i = 0; i < SPW; i = i + 1)
      gx_nfa_acc_states_s1[i*GX_QID_W+:GX_QID_W] <= gx_nfa_acc_states[i*GX_STATE_W+:GX_QID_W];
      gx_nfa_ev_entry_s1 <= {
        gx_nfa_ev_code, gx_nfa_ev_status, gx_nfa_ev_off, {GX_QID_W{1'b0}}, gx_nfa_ev_kind
      };
    end
  end

  // Entries in the queue; the count given out adds the staged ones
  reg [AQ_IW:0] gx_nfa_aq_fill_q;

  // Drop an accepting state already queued in this document
  // An accepting state stays active below its element, so most accepts repeat
  // within a document. The result packet names each query once, so the repeats
  // only cost cycles at the output.
  reg [SEEN_N-1:0] gx_nfa_seen_q;
  reg [SPW-1:0] gx_nfa_acc_new;
  always @* begin
    for (i = 0; i < SPW; i = i + 1) begin
      gx_nfa_acc_new[i] = gx_nfa_acc_push_s1[i] &&
          !gx_nfa_seen_q[gx_nfa_acc_states_s1[i*GX_QID_W+:GX_QID_W]];
      for (j = 0; j < i; j = j + 1) begin
        if (gx_nfa_acc_push_s1[j] && gx_nfa_acc_states_s1[j*GX_QID_W+:GX_QID_W] ==
            gx_nfa_acc_states_s1[i*GX_QID_W+:GX_QID_W])
          gx_nfa_acc_new[i] = 1'b0;
      end
    end
  end

  // Forget the sent states at each document end
  wire gx_nfa_seen_clear = gx_nfa_ev_push_s1 && gx_nfa_ev_entry_s1[1:0] == GX_AE_DOC_END;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_seen_q <= {SEEN_N{1'b0}};
    end else if (gx_nfa_seen_clear) begin
      gx_nfa_seen_q <= {SEEN_N{1'b0}};
    end else begin
      for (i = 0; i < SPW; i = i + 1)
      if (gx_nfa_acc_new[i]) gx_nfa_seen_q[gx_nfa_acc_states_s1[i*GX_QID_W+:GX_QID_W]] <= 1'b1;
    end
  end

  // Count and place the staged entries
  // Place with a running index rather than by reading the array back, which the proof's
  // SMT writer takes for a combinational loop
  reg [ NP_W-1:0] gx_nfa_npush;
  reg [AQ_IW-1:0] gx_nfa_aq_idx[0:SPW-1];
  reg [AQ_IW-1:0] gx_nfa_aq_next;
  always @* begin
    gx_nfa_npush = {{(NP_W - 1) {1'b0}}, gx_nfa_ev_push_s1};
    for (i = 0; i < SPW; i = i + 1) gx_nfa_npush = gx_nfa_npush + gx_nfa_acc_new[i];
    gx_nfa_aq_next = gx_nfa_aq_wr_q;
    for (i = 0; i < SPW; i = i + 1) begin
      gx_nfa_aq_idx[i] = gx_nfa_aq_next;
      gx_nfa_aq_next   = gx_nfa_aq_next + gx_nfa_acc_new[i];
    end
  end
  assign gx_nfa_aq_count = gx_nfa_aq_fill_q + {{(AQ_IW + 1 - NP_W) {1'b0}}, gx_nfa_npush};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < AQ_DEPTH; i = i + 1) gx_nfa_aq_q[i] <= {AQ_W{1'b0}};
    end else begin
      for (i = 0; i < SPW; i = i + 1) begin
        if (gx_nfa_acc_new[i])
          gx_nfa_aq_q[gx_nfa_aq_idx[i]] <= {
            {(GX_OFF_W + 6) {1'b0}}, gx_nfa_acc_states_s1[i*GX_QID_W+:GX_QID_W], GX_AE_ACCEPT
          };
      end
      if (gx_nfa_ev_push_s1) gx_nfa_aq_q[gx_nfa_aq_wr_q] <= gx_nfa_ev_entry_s1;
    end
  end


  // Pick the next output: the failure first, then the queue head.
  // A failure belongs to the document after the document ends still queued when it was
  // raised, because a document end enters the queue only after its steps have resolved.
  wire gx_nfa_aq_nonempty = gx_nfa_aq_fill_q != {(AQ_IW + 1) {1'b0}};
  wire [AQ_W-1:0] gx_nfa_aq_head = gx_nfa_aq_q[gx_nfa_aq_rd_q];
  wire [1:0] gx_nfa_aq_kind = gx_nfa_aq_head[1:0];
  wire gx_nfa_ae_free = !gx_nfa_ae_valid || gx_res_ae_ready;
  wire gx_nfa_send_fail = gx_nfa_ae_free && gx_nfa_fail_pending &&
      gx_nfa_fail_ahead_q == {(AQ_IW + 1) {1'b0}};
  wire gx_nfa_aq_drop = gx_nfa_aq_nonempty && gx_nfa_drop_q && gx_nfa_aq_kind != GX_AE_DOC_END &&
      !gx_nfa_send_fail;
  wire gx_nfa_aq_send = gx_nfa_ae_free && gx_nfa_aq_nonempty && !gx_nfa_send_fail &&
      !gx_nfa_aq_drop;
  wire gx_nfa_aq_pop = gx_nfa_aq_drop || gx_nfa_aq_send;
  wire gx_nfa_end_in = gx_nfa_ev_push && gx_nfa_ev_kind == GX_AE_DOC_END;
  wire gx_nfa_end_out = gx_nfa_aq_send && gx_nfa_aq_kind == GX_AE_DOC_END;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_aq_fill_q <= {(AQ_IW + 1) {1'b0}};
      gx_nfa_aq_rd_q <= {AQ_IW{1'b0}};
      gx_nfa_aq_wr_q <= {AQ_IW{1'b0}};
      gx_nfa_fail_pending <= 1'b0;
      gx_nfa_ends_q <= {(AQ_IW + 1) {1'b0}};
      gx_nfa_fail_ahead_q <= {(AQ_IW + 1) {1'b0}};
      gx_nfa_fail_off_q <= {GX_OFF_W{1'b0}};
      gx_nfa_fail_code_q <= 4'd0;
      gx_nfa_ae_valid <= 1'b0;
      gx_nfa_ae_kind <= 2'd0;
      gx_nfa_ae_state <= {GX_QID_W{1'b0}};
      gx_nfa_ae_off <= {GX_OFF_W{1'b0}};
      gx_nfa_ae_status <= 2'd0;
      gx_nfa_ae_code <= 4'd0;
      gx_nfa_drop_q <= 1'b0;
    end else begin
      gx_nfa_aq_fill_q <= gx_nfa_aq_fill_q + {{(AQ_IW + 1 - NP_W) {1'b0}}, gx_nfa_npush} -
          {{AQ_IW{1'b0}}, gx_nfa_aq_pop};
      gx_nfa_aq_wr_q <= gx_nfa_aq_wr_q + {{(AQ_IW - NP_W) {1'b0}}, gx_nfa_npush};
      gx_nfa_ends_q <= gx_nfa_ends_q + gx_nfa_end_in - gx_nfa_end_out;
      if (gx_nfa_aq_pop) gx_nfa_aq_rd_q <= gx_nfa_aq_rd_q + 1'b1;

      if (gx_nfa_fail_set) begin
        gx_nfa_fail_pending <= 1'b1;
        gx_nfa_fail_ahead_q <= gx_nfa_ends_q - gx_nfa_end_out;
        gx_nfa_fail_off_q   <= gx_nfa_fail_off;
        gx_nfa_fail_code_q  <= gx_nfa_fail_code;
      end else if (gx_nfa_send_fail) begin
        gx_nfa_fail_pending <= 1'b0;
      end else if (gx_nfa_end_out) begin
        gx_nfa_fail_ahead_q <= gx_nfa_fail_ahead_q - 1'b1;
      end

      if (gx_nfa_ae_free) gx_nfa_ae_valid <= gx_nfa_send_fail || gx_nfa_aq_send;
      if (gx_nfa_send_fail) begin
        gx_nfa_ae_kind <= GX_AE_EXC;
        gx_nfa_ae_state <= {GX_QID_W{1'b0}};
        gx_nfa_ae_off <= gx_nfa_fail_off_q;
        gx_nfa_ae_status <= GX_ST_OVERFLOW;
        gx_nfa_ae_code <= gx_nfa_fail_code_q;
        gx_nfa_drop_q <= 1'b1;
      end else if (gx_nfa_aq_send) begin
        gx_nfa_ae_kind <= gx_nfa_aq_kind;
        gx_nfa_ae_state <= gx_nfa_aq_head[2+:GX_QID_W];
        gx_nfa_ae_off <= gx_nfa_aq_head[2+GX_QID_W+:GX_OFF_W];
        gx_nfa_ae_status <= gx_nfa_aq_head[2+GX_QID_W+GX_OFF_W+:2];
        gx_nfa_ae_code <= gx_nfa_aq_head[4+GX_QID_W+GX_OFF_W+:4];
        if (gx_nfa_aq_kind == GX_AE_DOC_END) gx_nfa_drop_q <= 1'b0;
      end
    end
  end

endmodule
