// Resolver end-tag compare in the collector
module gx_sym_front (
    clk,
    rst_n,
    gx_sym_tok_fire,
    gx_sym_in_event,
    gx_sym_in_isname_ev,
    gx_sym_in_namebytes,
    gx_sym_spill,
    gx_sym_spill_word,
    gx_sym_tail_word,
    gx_sym_name_words,
    gx_sym_len_sum,
    gx_sym_start_taken,
    gx_sym_peek_level,
    gx_sym_peek_valid,
    gx_sym_peek_entry,
    gx_sym_front_req,
    gx_sym_front_addr,
    gx_sym_front_grant,
    gx_sym_store_rdata,
    gx_sym_front_chk,
    gx_sym_front_known,
    gx_sym_front_bytes_ok,
    gx_sym_front_len_eq,
    gx_sym_front_crc
);

  `include "gx_params.vh"
  `include "gx_sym_entry.vh"

  localparam GX_SYM_RING_AW = 6;
  localparam GX_SYM_NW_W = 6;
  localparam GX_SYM_BUF = 4;
  localparam GX_SYM_BUF_AW = 2;
  localparam GX_SYM_PEND_W = 5;

  input wire clk;
  input wire rst_n;
  input wire gx_sym_tok_fire;
  input wire [3:0] gx_sym_in_event;
  input wire gx_sym_in_isname_ev;
  input wire gx_sym_in_namebytes;
  input wire gx_sym_spill;
  input wire [63:0] gx_sym_spill_word;
  input wire [63:0] gx_sym_tail_word;
  input wire [GX_SYM_RING_AW:0] gx_sym_name_words;
  input wire [GX_SYM_LEN_W-1:0] gx_sym_len_sum;
  input wire gx_sym_start_taken;
  output wire [GX_DEPTH_W-1:0] gx_sym_peek_level;
  input wire gx_sym_peek_valid;
  // Symbol and CRC of the peeked entry are only needed on the stack itself
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GX_SYM_ENTRY_W-1:0] gx_sym_peek_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire gx_sym_front_req;
  output wire [GX_NSTORE_W-1:0] gx_sym_front_addr;
  input wire gx_sym_front_grant;
  input wire [63:0] gx_sym_store_rdata;
  output wire gx_sym_front_chk;
  output wire gx_sym_front_known;
  output wire gx_sym_front_bytes_ok;
  output wire gx_sym_front_len_eq;
  output wire [31:0] gx_sym_front_crc;

  // Stack as the check stage will see it once the queued items pass
  reg [GX_DEPTH_W-1:0] gx_sym_fdepth_q;
  reg [GX_SYM_PEND_W-1:0] gx_sym_pending_q;
  reg [GX_DEPTH_W-1:0] gx_sym_fresh_q;

  // Open element under compare
  reg gx_sym_armed_q;
  reg gx_sym_open_known_q;
  reg gx_sym_open_amb_q;
  reg [GX_SYM_LEN_W-1:0] gx_sym_open_len_q;
  reg [31:0] gx_sym_open_crc_q;
  reg [63:0] gx_sym_open_head_q;
  reg [GX_NSTORE_W-1:0] gx_sym_open_ptr_q;
  reg [GX_SYM_NW_W-1:0] gx_sym_open_nw_q;

  // Store words read ahead, from word 1 on
  reg [GX_SYM_NW_W-1:0] gx_sym_rd_word_q;
  reg gx_sym_rd_s1;
  reg gx_sym_rd_s2;
  reg [GX_SYM_BUF*64-1:0] gx_sym_buf_q;
  reg [GX_SYM_BUF_AW-1:0] gx_sym_buf_wptr_q;
  reg [GX_SYM_BUF_AW-1:0] gx_sym_buf_rptr_q;
  reg [GX_SYM_BUF_AW:0] gx_sym_buf_count_q;

  // Progress of the name being collected
  reg gx_sym_live_q;
  reg gx_sym_eq_q;

  wire gx_sym_ev_fire;
  wire gx_sym_ev_start;
  wire gx_sym_ev_pop;
  wire gx_sym_ev_restart;
  wire gx_sym_retarget;
  wire [GX_DEPTH_W-1:0] gx_sym_fdepth_next;
  wire [GX_SYM_PEND_W-1:0] gx_sym_pending_next;
  wire [GX_DEPTH_W-1:0] gx_sym_push_level;
  wire [GX_DEPTH_W-1:0] gx_sym_fresh_next;
  wire gx_sym_arm;
  wire gx_sym_flush;
  wire [GX_SYM_LEN_W-1:0] gx_sym_peek_len;
  wire [2:0] gx_sym_inflight;
  wire gx_sym_arrive;

  wire [GX_SYM_BUF_AW-1:0] gx_sym_buf_next;
  wire gx_sym_avail0;
  wire gx_sym_avail1;
  wire [63:0] gx_sym_ref0;
  wire [63:0] gx_sym_ref1;

  wire gx_sym_spill_now;
  wire [GX_SYM_RING_AW:0] gx_sym_spill_index;
  wire gx_sym_spill_need;
  wire gx_sym_spill_avail;
  wire [63:0] gx_sym_spill_ref;
  wire gx_sym_spill_eq;
  wire gx_sym_spill_pop;

  wire gx_sym_end_now;
  wire [GX_SYM_RING_AW:0] gx_sym_tail_index;
  wire gx_sym_tail_need;
  wire gx_sym_tail_avail;
  wire [63:0] gx_sym_tail_ref;
  wire [63:0] gx_sym_tail_mask;
  wire gx_sym_tail_eq;
  wire gx_sym_live_end;
  wire gx_sym_len_eq;

  // Decode the event taken this cycle
  assign gx_sym_ev_fire = gx_sym_tok_fire && (gx_sym_in_event != GX_EV_NONE);
  assign gx_sym_ev_start = gx_sym_ev_fire &&
      (gx_sym_in_event == GX_EV_STAG_NAME || gx_sym_in_event == GX_EV_STAG);
  assign gx_sym_ev_pop = gx_sym_ev_fire &&
      (gx_sym_in_event == GX_EV_ETAG || gx_sym_in_event == GX_EV_STAG_EMPTY);
  assign gx_sym_ev_restart = gx_sym_ev_fire &&
      (gx_sym_in_event == GX_EV_DOC_END || gx_sym_in_event == GX_EV_EXC);
  assign gx_sym_retarget = gx_sym_ev_fire && (gx_sym_in_isname_ev || gx_sym_ev_pop ||
      gx_sym_ev_restart);

  // Follow the depth, taking every end tag as a match. A mismatch drops everything after it
  // up to the document end, so a wrong guess is never used.
  assign gx_sym_fdepth_next = gx_sym_ev_restart ? {GX_DEPTH_W{1'b0}} :
      ((gx_sym_ev_start && gx_sym_fdepth_q != GX_DEPTH[GX_DEPTH_W-1:0]) ?
      gx_sym_fdepth_q + 1'b1 :
      ((gx_sym_ev_pop && gx_sym_fdepth_q != {GX_DEPTH_W{1'b0}}) ? gx_sym_fdepth_q - 1'b1 :
      gx_sym_fdepth_q));

  // Count the start tags between here and the check stage, and keep the lowest level that
  // one of them will push. It only falls until they have all passed.
  assign gx_sym_pending_next = gx_sym_pending_q +
      {{(GX_SYM_PEND_W - 1) {1'b0}}, gx_sym_ev_start} -
      {{(GX_SYM_PEND_W - 1) {1'b0}}, gx_sym_start_taken};
  assign gx_sym_push_level = gx_sym_fdepth_q + 1'b1;
  assign gx_sym_fresh_next = (gx_sym_pending_next == {GX_SYM_PEND_W{1'b0}}) ?
      {GX_DEPTH_W{1'b1}} : ((gx_sym_ev_start && gx_sym_push_level < gx_sym_fresh_q) ?
      gx_sym_push_level : gx_sym_fresh_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_fdepth_q  <= {GX_DEPTH_W{1'b0}};
      gx_sym_pending_q <= {GX_SYM_PEND_W{1'b0}};
      gx_sym_fresh_q   <= {GX_DEPTH_W{1'b1}};
    end else begin
      gx_sym_fdepth_q  <= gx_sym_fdepth_next;
      gx_sym_pending_q <= gx_sym_pending_next;
      gx_sym_fresh_q   <= gx_sym_fresh_next;
    end
  end

  // Take the open element from the check stage's flops when no start tag in flight will
  // push its level or one below it
  assign gx_sym_peek_level = gx_sym_fdepth_next;
  assign gx_sym_arm = (!gx_sym_armed_q || gx_sym_retarget) && !gx_sym_ev_start &&
      (gx_sym_fdepth_next < gx_sym_fresh_next) && gx_sym_peek_valid;
  assign gx_sym_flush = gx_sym_retarget || gx_sym_arm;
  assign gx_sym_peek_len = gx_sym_peek_entry[GX_SYM_EN_LEN+:GX_SYM_LEN_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_armed_q <= 1'b0;
    end else if (gx_sym_flush) begin
      gx_sym_armed_q <= gx_sym_arm;
    end
  end

  // Copy only a valid entry, so that no unwritten flop of the stack reaches the queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_open_known_q <= 1'b0;
      gx_sym_open_amb_q   <= 1'b0;
      gx_sym_open_len_q   <= {GX_SYM_LEN_W{1'b0}};
      gx_sym_open_crc_q   <= 32'd0;
      gx_sym_open_head_q  <= 64'd0;
      gx_sym_open_ptr_q   <= {GX_NSTORE_W{1'b0}};
      gx_sym_open_nw_q    <= {GX_SYM_NW_W{1'b0}};
    end else if (gx_sym_arm) begin
      gx_sym_open_known_q <= gx_sym_peek_entry[GX_SYM_EN_SYM+:GX_SYM_W] !=
          GX_SYM_UNKNOWN[GX_SYM_W-1:0];
      gx_sym_open_amb_q   <= gx_sym_peek_entry[GX_SYM_EN_AMB];
      gx_sym_open_len_q   <= gx_sym_peek_len;
      gx_sym_open_crc_q   <= gx_sym_peek_entry[GX_SYM_EN_CRC+:32];
      gx_sym_open_head_q  <= gx_sym_peek_entry[GX_SYM_EN_HEAD+:64];
      gx_sym_open_ptr_q   <= gx_sym_peek_entry[GX_SYM_EN_PTR+:GX_NSTORE_W];
      gx_sym_open_nw_q    <= {1'b0, gx_sym_peek_len[GX_SYM_LEN_W-1:3]} +
          {{(GX_SYM_NW_W - 1) {1'b0}}, (gx_sym_peek_len[2:0] != 3'd0)};
    end
  end

  // Read the store words of a known name ahead, while the read stages and buffer have room
  assign gx_sym_inflight = {2'b00, gx_sym_rd_s1} + {2'b00, gx_sym_rd_s2};
  assign gx_sym_front_req = gx_sym_armed_q && gx_sym_open_known_q &&
      (gx_sym_rd_word_q < gx_sym_open_nw_q) &&
      ({1'b0, gx_sym_buf_count_q} + {1'b0, gx_sym_inflight} < GX_SYM_BUF[3:0]);
  assign gx_sym_front_addr = gx_sym_open_ptr_q +
      {{(GX_NSTORE_W - GX_SYM_NW_W) {1'b0}}, gx_sym_rd_word_q};
  assign gx_sym_arrive = gx_sym_rd_s2 && !gx_sym_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_rd_word_q <= {{(GX_SYM_NW_W - 1) {1'b0}}, 1'b1};
      gx_sym_rd_s1     <= 1'b0;
      gx_sym_rd_s2     <= 1'b0;
    end else begin
      gx_sym_rd_word_q <= gx_sym_flush ? {{(GX_SYM_NW_W - 1) {1'b0}}, 1'b1} :
          gx_sym_rd_word_q + {{(GX_SYM_NW_W - 1) {1'b0}}, gx_sym_front_grant};
      gx_sym_rd_s1 <= gx_sym_front_grant && !gx_sym_flush;
      gx_sym_rd_s2 <= gx_sym_rd_s1 && !gx_sym_flush;
    end
  end

  // Look at the next two words, the second possibly still on the read data
  assign gx_sym_buf_next = gx_sym_buf_rptr_q + 1'b1;
  assign gx_sym_avail0 = (gx_sym_buf_count_q != 0) || gx_sym_rd_s2;
  assign gx_sym_avail1 = (gx_sym_buf_count_q > 1) ||
      ((gx_sym_buf_count_q == 1) && gx_sym_rd_s2);
  assign gx_sym_ref0 = (gx_sym_buf_count_q == 0 && gx_sym_rd_s2) ? gx_sym_store_rdata :
      gx_sym_buf_q[gx_sym_buf_rptr_q*64+:64];
  assign gx_sym_ref1 = (gx_sym_buf_count_q == 1 && gx_sym_rd_s2) ? gx_sym_store_rdata :
      gx_sym_buf_q[gx_sym_buf_next*64+:64];

  // Compare a word that the collector completes against its store word
  assign gx_sym_spill_now = gx_sym_tok_fire && gx_sym_in_namebytes && gx_sym_spill;
  assign gx_sym_spill_index = gx_sym_name_words;
  assign gx_sym_spill_need = gx_sym_spill_now &&
      (gx_sym_spill_index < {1'b0, gx_sym_open_nw_q});
  assign gx_sym_spill_avail = gx_sym_armed_q &&
      (gx_sym_spill_index == 0 || gx_sym_avail0);
  assign gx_sym_spill_ref = (gx_sym_spill_index == 0) ? gx_sym_open_head_q : gx_sym_ref0;
  assign gx_sym_spill_eq = (gx_sym_spill_word == gx_sym_spill_ref);
  assign gx_sym_spill_pop = gx_sym_spill_need && gx_sym_armed_q && gx_sym_open_known_q &&
      (gx_sym_spill_index != 0) && gx_sym_avail0;

  // Compare the tail at the event that ends the name
  assign gx_sym_end_now = gx_sym_tok_fire && gx_sym_in_isname_ev;
  assign gx_sym_tail_index = gx_sym_name_words + {{GX_SYM_RING_AW{1'b0}}, gx_sym_spill_now};
  assign gx_sym_tail_need = gx_sym_tail_index < {1'b0, gx_sym_open_nw_q};
  assign gx_sym_tail_avail = gx_sym_armed_q && (gx_sym_tail_index == 0 ||
      ((gx_sym_spill_now && gx_sym_spill_index != 0) ? gx_sym_avail1 : gx_sym_avail0));
  assign gx_sym_tail_ref = (gx_sym_tail_index == 0) ? gx_sym_open_head_q :
      ((gx_sym_spill_now && gx_sym_spill_index != 0) ? gx_sym_ref1 : gx_sym_ref0);
  assign gx_sym_tail_mask = (gx_sym_len_sum[2:0] == 3'd0) ? {64{1'b1}} :
      ~({64{1'b1}} << {gx_sym_len_sum[2:0], 3'b000});
  assign gx_sym_tail_eq = (((gx_sym_tail_word ^ gx_sym_tail_ref) & gx_sym_tail_mask) == 64'd0);

  // Give up on the name when a word it needs was not read in time
  assign gx_sym_live_end = gx_sym_live_q && (!gx_sym_spill_need || gx_sym_spill_avail) &&
      (!gx_sym_tail_need || gx_sym_tail_avail);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_live_q <= 1'b1;
      gx_sym_eq_q   <= 1'b1;
    end else if (gx_sym_ev_fire) begin
      gx_sym_live_q <= 1'b1;
      gx_sym_eq_q   <= 1'b1;
    end else if (gx_sym_spill_need) begin
      gx_sym_live_q <= gx_sym_live_q && gx_sym_spill_avail;
      gx_sym_eq_q   <= gx_sym_eq_q && gx_sym_spill_eq;
    end
  end

  // Keep the words that arrive before the collector needs them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_buf_q       <= {(GX_SYM_BUF * 64) {1'b0}};
      gx_sym_buf_wptr_q  <= {GX_SYM_BUF_AW{1'b0}};
      gx_sym_buf_rptr_q  <= {GX_SYM_BUF_AW{1'b0}};
      gx_sym_buf_count_q <= {(GX_SYM_BUF_AW + 1) {1'b0}};
    end else if (gx_sym_flush) begin
      gx_sym_buf_wptr_q  <= {GX_SYM_BUF_AW{1'b0}};
      gx_sym_buf_rptr_q  <= {GX_SYM_BUF_AW{1'b0}};
      gx_sym_buf_count_q <= {(GX_SYM_BUF_AW + 1) {1'b0}};
    end else begin
      if (gx_sym_arrive) begin
        gx_sym_buf_q[gx_sym_buf_wptr_q*64+:64] <= gx_sym_store_rdata;
        gx_sym_buf_wptr_q <= gx_sym_buf_wptr_q + 1'b1;
      end
      if (gx_sym_spill_pop) gx_sym_buf_rptr_q <= gx_sym_buf_rptr_q + 1'b1;
      gx_sym_buf_count_q <= gx_sym_buf_count_q +
          {{GX_SYM_BUF_AW{1'b0}}, gx_sym_arrive} - {{GX_SYM_BUF_AW{1'b0}}, gx_sym_spill_pop};
    end
  end

  // Decide the end tag here when the answer needs no lookup. An unknown open element that
  // shares tag and length with a table entry could be closed by that known name, so its end
  // tag goes to the hash probe.
  assign gx_sym_len_eq = (gx_sym_len_sum == gx_sym_open_len_q);
  assign gx_sym_front_chk = gx_sym_end_now && (gx_sym_in_event == GX_EV_ETAG) &&
      gx_sym_armed_q && (!gx_sym_len_eq ||
      (gx_sym_open_known_q ? gx_sym_live_end : !gx_sym_open_amb_q));
  assign gx_sym_front_len_eq = gx_sym_front_chk && gx_sym_len_eq;
  assign gx_sym_front_known = gx_sym_front_chk && gx_sym_open_known_q;
  assign gx_sym_front_bytes_ok = gx_sym_front_len_eq && gx_sym_eq_q &&
      (!gx_sym_spill_need || gx_sym_spill_eq) && (!gx_sym_tail_need || gx_sym_tail_eq);
  assign gx_sym_front_crc = gx_sym_front_chk ? gx_sym_open_crc_q : 32'd0;

endmodule
