// State list and parent reader
module gx_stk_list #(
    parameter STATE_W  = 14,
    parameter SPW      = 8,
    parameter DEPTH_W  = 9,
    parameter SL_AW    = 11,
    parameter SEQ_W    = 2,
    parameter FWD      = 32,
    parameter SL_WORDS = 1281
) (
    clk,
    rst_n,
    gx_nfa_rd_req,
    gx_nfa_rd_depth,
    gx_nfa_rd_live,
    gx_nfa_rd_seq,
    gx_stk_pw_valid,
    gx_nfa_pw_ready,
    gx_stk_pw_mask,
    gx_stk_pw_states,
    gx_stk_pw_last,
    gx_stk_full_we,
    gx_stk_full_addr,
    gx_stk_full_data,
    gx_stk_tail_we,
    gx_stk_tail_addr,
    gx_stk_tail_data,
    gx_stk_seq_q,
    gx_stk_open_q,
    gx_stk_top_q,
    gx_stk_wptr_q,
    gx_stk_cmev_q,
    gx_stk_cmdepth_q,
    gx_stk_rd_row,
    gx_stk_rd_depth_q,
    gx_stk_rd_start,
    gx_stk_rd_end,
    gx_stk_rd_idle
);

  function integer clog2;
    input integer value;
    integer v;
    begin
      clog2 = 0;
      for (v = value - 1; v > 0; v = v >> 1) clog2 = clog2 + 1;
    end
  endfunction

  localparam SLOT_W = STATE_W + 1;
  localparam WORD_W = SPW * SLOT_W;
  localparam SL_BANK_WORDS = (SL_WORDS + 1) / 2;
  localparam FWD_IW = clog2(FWD);
  localparam OQ_DEPTH = 4;
  localparam OQ_IW = 2;

  localparam [1:0] RD_IDLE = 2'd0;
  localparam [1:0] RD_SYNC = 2'd1;
  localparam [1:0] RD_LIVE = 2'd2;
  localparam [1:0] RD_DONE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire gx_nfa_rd_req;
  input wire [DEPTH_W-1:0] gx_nfa_rd_depth;
  input wire gx_nfa_rd_live;
  input wire [SEQ_W-1:0] gx_nfa_rd_seq;
  output wire gx_stk_pw_valid;
  input wire gx_nfa_pw_ready;
  output wire [SPW-1:0] gx_stk_pw_mask;
  output wire [SPW*STATE_W-1:0] gx_stk_pw_states;
  output wire gx_stk_pw_last;
  input wire gx_stk_full_we;
  input wire [SL_AW-1:0] gx_stk_full_addr;
  input wire [WORD_W-1:0] gx_stk_full_data;
  input wire gx_stk_tail_we;
  input wire [SL_AW-1:0] gx_stk_tail_addr;
  input wire [WORD_W-1:0] gx_stk_tail_data;
  input wire [SEQ_W-1:0] gx_stk_seq_q;
  input wire gx_stk_open_q;
  input wire [DEPTH_W-1:0] gx_stk_top_q;
  input wire [SL_AW-1:0] gx_stk_wptr_q;
  input wire gx_stk_cmev_q;
  input wire [DEPTH_W-1:0] gx_stk_cmdepth_q;
  output wire [DEPTH_W-1:0] gx_stk_rd_row;
  output reg [DEPTH_W-1:0] gx_stk_rd_depth_q;
  input wire [SL_AW-1:0] gx_stk_rd_start;
  input wire [SL_AW-1:0] gx_stk_rd_end;
  output wire gx_stk_rd_idle;

  integer k;
  genvar gb;

  // List banks by the low word address, so a full word and a tail word can land together
  reg [1:0] gx_stk_sl_we;
  reg [SL_AW-2:0] gx_stk_sl_waddr[0:1];
  reg [WORD_W-1:0] gx_stk_sl_wdata[0:1];
  always @* begin
    for (k = 0; k < 2; k = k + 1) begin
      gx_stk_sl_we[k] = 1'b0;
      gx_stk_sl_waddr[k] = gx_stk_full_addr[SL_AW-1:1];
      gx_stk_sl_wdata[k] = gx_stk_full_data;
      if (gx_stk_full_we && gx_stk_full_addr[0] == k[0]) begin
        gx_stk_sl_we[k] = 1'b1;
      end else if (gx_stk_tail_we && gx_stk_tail_addr[0] == k[0]) begin
        gx_stk_sl_we[k] = 1'b1;
        gx_stk_sl_waddr[k] = gx_stk_tail_addr[SL_AW-1:1];
        gx_stk_sl_wdata[k] = gx_stk_tail_data;
      end
    end
  end

  // Forwarding buffer, a write-through copy of the newest list words
  reg gx_stk_fw_v_q[0:FWD-1];
  reg [SL_AW-1:0] gx_stk_fw_tag_q[0:FWD-1];
  reg [WORD_W-1:0] gx_stk_fw_data_q[0:FWD-1];
  wire [FWD_IW-1:0] gx_stk_fw_full_idx = gx_stk_full_addr[FWD_IW-1:0];
  wire [FWD_IW-1:0] gx_stk_fw_tail_idx = gx_stk_tail_addr[FWD_IW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < FWD; k = k + 1) gx_stk_fw_v_q[k] <= 1'b0;
    end else begin
      if (gx_stk_full_we) gx_stk_fw_v_q[gx_stk_fw_full_idx] <= 1'b1;
      if (gx_stk_tail_we) gx_stk_fw_v_q[gx_stk_fw_tail_idx] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gx_stk_full_we) begin
      gx_stk_fw_tag_q[gx_stk_fw_full_idx]  <= gx_stk_full_addr;
      gx_stk_fw_data_q[gx_stk_fw_full_idx] <= gx_stk_full_data;
    end
    if (gx_stk_tail_we) begin
      gx_stk_fw_tag_q[gx_stk_fw_tail_idx]  <= gx_stk_tail_addr;
      gx_stk_fw_data_q[gx_stk_fw_tail_idx] <= gx_stk_tail_data;
    end
  end

  // Reader state
  reg [1:0] gx_stk_rd_state_q;
  reg gx_stk_rd_live_q;
  reg [SEQ_W-1:0] gx_stk_rd_seq_q;
  reg [SL_AW-1:0] gx_stk_rp_q;
  reg gx_stk_rd_committed_q;
  reg gx_stk_p1_v_q, gx_stk_p2_v_q;
  reg gx_stk_p1_last_q, gx_stk_p2_last_q;
  reg [OQ_IW:0] gx_stk_oq_count_q;
  reg [OQ_IW-1:0] gx_stk_oq_rd_q;
  reg [OQ_IW-1:0] gx_stk_oq_wr_q;
  reg [WORD_W:0] gx_stk_oq_q[0:OQ_DEPTH-1];
  wire [WORD_W-1:0] gx_stk_sl_rdata;

  // Look the segment start up by the request while idle
  assign gx_stk_rd_row = (gx_stk_rd_state_q == RD_IDLE) ? gx_nfa_rd_depth : gx_stk_rd_depth_q;

  // Start a request as soon as its segment has been opened
  wire gx_stk_rq_live = (gx_stk_rd_state_q == RD_IDLE) ? gx_nfa_rd_live : gx_stk_rd_live_q;
  wire [SEQ_W-1:0] gx_stk_rq_seq = (gx_stk_rd_state_q == RD_IDLE) ? gx_nfa_rd_seq : gx_stk_rd_seq_q;
  wire gx_stk_rq_synced = !gx_stk_rq_live || gx_stk_seq_q == gx_stk_rq_seq;
  wire gx_stk_rq_open = gx_stk_rq_live && gx_stk_open_q && gx_stk_top_q + 1'b1 == gx_stk_rd_row;
  wire gx_stk_rq_start = ((gx_stk_rd_state_q == RD_IDLE && gx_nfa_rd_req) ||
                          gx_stk_rd_state_q == RD_SYNC) && gx_stk_rq_synced;

  // A live segment turns committed the cycle after its commit
  wire gx_stk_rd_live_hit = gx_stk_cmev_q && gx_stk_cmdepth_q == gx_stk_rd_depth_q;
  wire gx_stk_rd_committed = gx_stk_rd_committed_q || gx_stk_rd_live_hit;
  wire [SL_AW-1:0] gx_stk_rd_limit = gx_stk_rd_committed ? gx_stk_rd_end : gx_stk_wptr_q;
  wire gx_stk_rd_more = gx_stk_rp_q != gx_stk_rd_limit;
  wire gx_stk_rd_is_last = gx_stk_rd_committed && (gx_stk_rp_q + 1'b1 == gx_stk_rd_end);

  // Issue one word a cycle while the queue has room for it and the words in flight
  wire gx_stk_ram_busy = gx_stk_p1_v_q || gx_stk_p2_v_q;
  wire gx_stk_oq_room =
      ({1'b0, gx_stk_oq_count_q} + gx_stk_p1_v_q + gx_stk_p2_v_q) < OQ_DEPTH;
  wire gx_stk_rd_go = gx_stk_rd_state_q == RD_LIVE && gx_stk_oq_room;
  wire [FWD_IW-1:0] gx_stk_fw_idx = gx_stk_rp_q[FWD_IW-1:0];
  wire gx_stk_fw_hit = gx_stk_fw_v_q[gx_stk_fw_idx] && gx_stk_fw_tag_q[gx_stk_fw_idx] == gx_stk_rp_q;

  // A buffer word goes straight to the queue, so it waits for list words in flight
  wire gx_stk_fw_re = gx_stk_rd_go && gx_stk_rd_more && gx_stk_fw_hit && !gx_stk_ram_busy;
  wire gx_stk_sl_re = gx_stk_rd_go && gx_stk_rd_more && !gx_stk_fw_re;
  wire gx_stk_rd_empty_last = gx_stk_rd_go && gx_stk_rd_committed && !gx_stk_rd_more &&
      !gx_stk_ram_busy;
  wire gx_stk_rd_issue_last = ((gx_stk_fw_re || gx_stk_sl_re) && gx_stk_rd_is_last) ||
      gx_stk_rd_empty_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_stk_rd_state_q <= RD_IDLE;
      gx_stk_rd_depth_q <= {DEPTH_W{1'b0}};
      gx_stk_rd_live_q <= 1'b0;
      gx_stk_rd_seq_q <= {SEQ_W{1'b0}};
      gx_stk_rp_q <= {SL_AW{1'b0}};
      gx_stk_rd_committed_q <= 1'b0;
      gx_stk_p1_v_q <= 1'b0;
      gx_stk_p2_v_q <= 1'b0;
      gx_stk_p1_last_q <= 1'b0;
      gx_stk_p2_last_q <= 1'b0;
    end else begin
      gx_stk_p1_v_q <= gx_stk_sl_re;
      gx_stk_p1_last_q <= gx_stk_sl_re && gx_stk_rd_is_last;
      gx_stk_p2_v_q <= gx_stk_p1_v_q;
      gx_stk_p2_last_q <= gx_stk_p1_last_q;
      if (gx_stk_rd_state_q == RD_IDLE && gx_nfa_rd_req) begin
        gx_stk_rd_state_q <= RD_SYNC;
        gx_stk_rd_depth_q <= gx_nfa_rd_depth;
        gx_stk_rd_live_q  <= gx_nfa_rd_live;
        gx_stk_rd_seq_q   <= gx_nfa_rd_seq;
      end
      if (gx_stk_rq_start) begin
        gx_stk_rd_state_q <= RD_LIVE;
        gx_stk_rp_q <= gx_stk_rd_start;
        gx_stk_rd_committed_q <= !gx_stk_rq_open;
      end
      if (gx_stk_rd_state_q == RD_LIVE) begin
        if (gx_stk_rd_live_hit) gx_stk_rd_committed_q <= 1'b1;
        if (gx_stk_fw_re || gx_stk_sl_re) gx_stk_rp_q <= gx_stk_rp_q + 1'b1;
        if (gx_stk_rd_issue_last) gx_stk_rd_state_q <= RD_DONE;
      end
      if (gx_stk_rd_state_q == RD_DONE && gx_stk_pw_valid && gx_nfa_pw_ready && gx_stk_pw_last)
        gx_stk_rd_state_q <= RD_IDLE;
    end
  end

  // List memory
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
  wire gx_stk_oq_push = gx_stk_p2_v_q || gx_stk_fw_re || gx_stk_rd_empty_last;
  wire gx_stk_oq_pop = gx_stk_pw_valid && gx_nfa_pw_ready;
  reg [WORD_W:0] gx_stk_oq_in;
  always @* begin
    if (gx_stk_p2_v_q) gx_stk_oq_in = {gx_stk_p2_last_q, gx_stk_sl_rdata};
    else if (gx_stk_fw_re) gx_stk_oq_in = {gx_stk_rd_is_last, gx_stk_fw_data_q[gx_stk_fw_idx]};
    else gx_stk_oq_in = {1'b1, {WORD_W{1'b0}}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_stk_oq_count_q <= {(OQ_IW + 1) {1'b0}};
      gx_stk_oq_rd_q <= {OQ_IW{1'b0}};
      gx_stk_oq_wr_q <= {OQ_IW{1'b0}};
    end else begin
      gx_stk_oq_count_q <= gx_stk_oq_count_q + gx_stk_oq_push - gx_stk_oq_pop;
      if (gx_stk_oq_push) gx_stk_oq_wr_q <= gx_stk_oq_wr_q + 1'b1;
      if (gx_stk_oq_pop) gx_stk_oq_rd_q <= gx_stk_oq_rd_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gx_stk_oq_push) gx_stk_oq_q[gx_stk_oq_wr_q] <= gx_stk_oq_in;
  end

  wire [WORD_W:0] gx_stk_oq_head = gx_stk_oq_q[gx_stk_oq_rd_q];
  assign gx_stk_pw_valid = gx_stk_oq_count_q != {(OQ_IW + 1) {1'b0}};
  assign gx_stk_pw_last  = gx_stk_oq_head[WORD_W];
  genvar gs;
  generate
    for (gs = 0; gs < SPW; gs = gs + 1) begin : g_pw
      assign gx_stk_pw_mask[gs] = gx_stk_oq_head[gs*SLOT_W];
      assign gx_stk_pw_states[gs*STATE_W+:STATE_W] = gx_stk_oq_head[gs*SLOT_W+1+:STATE_W];
    end
  endgenerate

  assign gx_stk_rd_idle = gx_stk_rd_state_q == RD_IDLE && !gx_stk_pw_valid;

endmodule
