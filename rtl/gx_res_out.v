// Result walk and packet output
module gx_res_out (
    clk,
    rst_n,
    gx_res_doc_valid,
    gx_res_doc_fail,
    gx_res_doc_status,
    gx_res_doc_code,
    gx_res_doc_off,
    gx_res_doc_count,
    gx_res_walk_sum,
    gx_res_walk_rdata,
    gx_res_walk_buf,
    gx_res_walk_re,
    gx_res_walk_we,
    gx_res_walk_word,
    gx_res_doc_take,
    gx_res_doc_done,
    gx_res_out_idle,
    m_axis_tdata,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    gx_res_done,
    gx_res_done_status,
    gx_res_done_code,
    gx_res_done_count
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Bitmap size, set by the result unit
  parameter WORDS = GX_L2_WORDS;
  parameter WORD_BITS = 64;
  parameter SEQ_BITS = GX_SEQ_W;
  localparam WORD_W = $clog2(WORDS);
  localparam BIT_W = $clog2(WORD_BITS);

  input wire clk;
  input wire rst_n;
  input wire gx_res_doc_valid;
  input wire gx_res_doc_fail;
  input wire [1:0] gx_res_doc_status;
  input wire [3:0] gx_res_doc_code;
  input wire [GX_OFF_W-1:0] gx_res_doc_off;
  input wire [GX_CNT_W-1:0] gx_res_doc_count;
  input wire [WORDS-1:0] gx_res_walk_sum;
  input wire [WORD_BITS-1:0] gx_res_walk_rdata;
  output reg gx_res_walk_buf;
  output wire gx_res_walk_re;
  output wire gx_res_walk_we;
  output wire [WORD_W-1:0] gx_res_walk_word;
  output wire gx_res_doc_take;
  output wire gx_res_doc_done;
  output wire gx_res_out_idle;
  output wire [31:0] m_axis_tdata;
  output wire m_axis_tlast;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output reg gx_res_done;
  output reg [1:0] gx_res_done_status;
  output reg [3:0] gx_res_done_code;
  output reg [GX_CNT_W-1:0] gx_res_done_count;

  localparam WF_DEPTH = 4;
  localparam WF_PTR_W = 2;
  localparam OF_DEPTH = 4;
  localparam OF_PTR_W = 2;
  localparam ID_W = 16;
  localparam [ID_W-1:0] ID_PAD = 16'hFFFF;

  // Packet states
  localparam [1:0] OUT_IDLE = 2'd0;
  localparam [1:0] OUT_BODY = 2'd1;
  localparam [1:0] OUT_TAIL = 2'd2;
  localparam [1:0] OUT_CLEAR = 2'd3;

  reg  [            1:0] gx_res_out_state_q;
  reg  [   SEQ_BITS-1:0] gx_res_seq_q;
  wire [   GX_SEQ_W-1:0] gx_res_seq_field;

  // Summary scan
  wire [      WORDS-1:0] gx_res_scan_below;
  wire [      WORDS-1:0] gx_res_scan_onehot;
  wire                   gx_res_scan_last;
  wire                   gx_res_scan_room;
  wire                   gx_res_scan_go;
  reg                    gx_res_s1_valid_q;
  reg  [     WORD_W-1:0] gx_res_s1_word_q;
  reg                    gx_res_s1_last_q;
  reg                    gx_res_s2_valid_q;
  reg  [     WORD_W-1:0] gx_res_s2_word_q;
  reg                    gx_res_s2_last_q;

  // Word FIFO
  reg  [  WORD_BITS-1:0] gx_res_wf_bits_q      [0:WF_DEPTH-1];
  reg  [     WORD_W-1:0] gx_res_wf_word_q      [0:WF_DEPTH-1];
  reg                    gx_res_wf_last_q      [0:WF_DEPTH-1];
  reg                    gx_res_wf_two_q       [0:WF_DEPTH-1];
  reg                    gx_res_wf_three_q     [0:WF_DEPTH-1];
  reg  [   WF_PTR_W-1:0] gx_res_wf_wr_q;
  reg  [   WF_PTR_W-1:0] gx_res_wf_rd_q;
  reg  [     WF_PTR_W:0] gx_res_wf_used_q;
  wire                   gx_res_wf_pop;

  // Current word and the ID waiting for a partner
  reg                    gx_res_cur_valid_q;
  reg  [  WORD_BITS-1:0] gx_res_cur_bits_q;
  reg  [     WORD_W-1:0] gx_res_cur_word_q;
  reg                    gx_res_cur_last_q;
  reg                    gx_res_pend_valid_q;
  reg  [     WORD_W-1:0] gx_res_pend_word_q;
  reg  [  WORD_BITS-1:0] gx_res_pend_onehot_q;
  reg                    gx_res_flush_q;
  wire [2*WORD_BITS-1:0] gx_res_cur_below;
  wire [  WORD_BITS-1:0] gx_res_cur_first;
  wire [  WORD_BITS-1:0] gx_res_cur_second;
  wire [  WORD_BITS-1:0] gx_res_cur_rest;
  reg                    gx_res_cur_has_second;
  reg                    gx_res_cur_has_rest;
  wire [            2:0] gx_res_cur_count;
  wire [            2:0] gx_res_rd_count;
  wire                   gx_res_step;
  wire                   gx_res_cur_end;
  wire                   gx_res_body_end;
  reg                    gx_res_pair_push;
  reg  [     WORD_W-1:0] gx_res_pair_lo_word;
  reg  [  WORD_BITS-1:0] gx_res_pair_lo_onehot;
  reg                    gx_res_pair_hi_pad;
  reg  [  WORD_BITS-1:0] gx_res_pair_hi_onehot;
  reg                    gx_res_pair_last;
  reg                    gx_res_pend_next;
  reg  [  WORD_BITS-1:0] gx_res_pend_next_bits;

  // Output FIFO
  reg  [           31:0] gx_res_of_data_q      [0:OF_DEPTH-1];
  reg                    gx_res_of_last_q      [0:OF_DEPTH-1];
  reg                    gx_res_of_head_q      [0:OF_DEPTH-1];
  reg  [   OF_PTR_W-1:0] gx_res_of_wr_q;
  reg  [   OF_PTR_W-1:0] gx_res_of_rd_q;
  reg  [     OF_PTR_W:0] gx_res_of_used_q;
  wire                   gx_res_of_room;
  wire                   gx_res_of_push;
  wire [           31:0] gx_res_of_push_data;
  wire                   gx_res_of_push_last;
  wire                   gx_res_of_push_head;

  // Stage between the pairing and the output FIFO
  reg                    gx_res_y_next;
  reg                    gx_res_y_next_raw;
  reg  [           31:0] gx_res_y_next_data;
  reg                    gx_res_y_next_last;
  reg                    gx_res_y_next_head;
  reg                    gx_res_y_valid_q;
  reg                    gx_res_y_raw_q;
  reg  [           31:0] gx_res_y_data_q;
  reg                    gx_res_y_last_q;
  reg                    gx_res_y_head_q;
  reg  [     WORD_W-1:0] gx_res_y_lo_word_q;
  reg  [  WORD_BITS-1:0] gx_res_y_lo_onehot_q;
  reg                    gx_res_y_hi_pad_q;
  reg  [     WORD_W-1:0] gx_res_y_hi_word_q;
  reg  [  WORD_BITS-1:0] gx_res_y_hi_onehot_q;
  wire [       ID_W-1:0] gx_res_y_lo_id;
  wire [       ID_W-1:0] gx_res_y_hi_id;
  wire                   gx_res_of_pop;
  wire [           31:0] gx_res_head_word;
  wire                   gx_res_head_last;
  wire                   gx_res_tail_push;
  wire                   gx_res_head_now;

  // Count set bits at or below each position, saturating at two
  function [2*WORD_BITS-1:0] low_counts;
    input [WORD_BITS-1:0] bits;
    reg [WORD_BITS-1:0] one;
    reg [WORD_BITS-1:0] two;
    reg [WORD_BITS-1:0] one_next;
    reg [WORD_BITS-1:0] two_next;
    integer span;
    integer i;
    begin
      one = bits;
      two = {WORD_BITS{1'b0}};
      for (span = 1; span < WORD_BITS; span = span * 2) begin
        one_next = one;
        two_next = two;
        for (i = span; i < WORD_BITS; i = i + 1) begin
          one_next[i] = one[i] | one[i-span];
          two_next[i] = two[i] | two[i-span] | (one[i] & one[i-span]);
        end
        one = one_next;
        two = two_next;
      end
      low_counts = {two, one};
    end
  endfunction

  // Set each summary bit that has a set bit below it
  function [WORDS-1:0] low_any;
    input [WORDS-1:0] bits;
    reg [WORDS-1:0] one;
    integer span;
    integer i;
    begin
      one = bits;
      for (span = 1; span < WORDS; span = span * 2) begin
        for (i = WORDS - 1; i >= span; i = i - 1) one[i] = one[i] | one[i-span];
      end
      low_any = one << 1;
    end
  endfunction

  function [WORD_W-1:0] encode_word;
    input [WORDS-1:0] onehot;
    integer i;
    begin
      encode_word = {WORD_W{1'b0}};
      for (i = 0; i < WORDS; i = i + 1) begin
        if (onehot[i]) encode_word = encode_word | i[WORD_W-1:0];
      end
    end
  endfunction

  // Count set bits, saturating at five
  function [2:0] count_sat;
    input [WORD_BITS-1:0] bits;
    reg [2:0] level[0:WORD_BITS-1];
    reg [3:0] sum;
    integer span;
    integer i;
    begin
      for (i = 0; i < WORD_BITS; i = i + 1) level[i] = {2'b00, bits[i]};
      for (span = 1; span < WORD_BITS; span = span * 2) begin
        for (i = 0; i < WORD_BITS; i = i + 2 * span) begin
          sum = {1'b0, level[i]} + {1'b0, level[i+span]};
          level[i] = (sum > 4'd5) ? 3'd5 : sum[2:0];
        end
      end
      count_sat = level[0];
    end
  endfunction

  function [BIT_W-1:0] encode;
    input [WORD_BITS-1:0] onehot;
    integer i;
    begin
      encode = {BIT_W{1'b0}};
      for (i = 0; i < WORD_BITS; i = i + 1) begin
        if (onehot[i]) encode = encode | i[BIT_W-1:0];
      end
    end
  endfunction

  // Pick the lowest set summary bit
  assign gx_res_scan_below = low_any(gx_res_walk_sum);
  assign gx_res_scan_onehot = gx_res_walk_sum & ~gx_res_scan_below;
  assign gx_res_scan_last = !(|(gx_res_walk_sum & gx_res_scan_below));

  // Read and clear one word a cycle, reading only while the packet wants it
  assign gx_res_scan_room = {1'b0, gx_res_wf_used_q} + gx_res_s1_valid_q + gx_res_s2_valid_q <
      WF_DEPTH;
  assign gx_res_scan_go = (gx_res_walk_sum != 0) &&
      (((gx_res_out_state_q == OUT_BODY) && gx_res_scan_room) ||
       (gx_res_out_state_q == OUT_TAIL) || (gx_res_out_state_q == OUT_CLEAR));
  assign gx_res_walk_we = gx_res_scan_go;
  assign gx_res_walk_re = gx_res_scan_go && (gx_res_out_state_q == OUT_BODY);
  assign gx_res_walk_word = encode_word(gx_res_scan_onehot);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_s1_valid_q <= 1'b0;
      gx_res_s2_valid_q <= 1'b0;
    end else begin
      gx_res_s1_valid_q <= gx_res_walk_re;
      gx_res_s2_valid_q <= gx_res_s1_valid_q;
    end
  end

  always @(posedge clk) begin
    gx_res_s1_word_q <= gx_res_walk_word;
    gx_res_s1_last_q <= gx_res_scan_last;
    gx_res_s2_word_q <= gx_res_s1_word_q;
    gx_res_s2_last_q <= gx_res_s1_last_q;
  end

  // Queue the words read, with flags that spare the pairing a bit count
  assign gx_res_rd_count = count_sat(gx_res_walk_rdata);

  always @(posedge clk) begin
    if (gx_res_s2_valid_q) begin
      gx_res_wf_bits_q[gx_res_wf_wr_q]  <= gx_res_walk_rdata;
      gx_res_wf_two_q[gx_res_wf_wr_q]   <= gx_res_rd_count >= 3'd2;
      gx_res_wf_three_q[gx_res_wf_wr_q] <= gx_res_rd_count >= 3'd3;
      gx_res_wf_word_q[gx_res_wf_wr_q]  <= gx_res_s2_word_q;
      gx_res_wf_last_q[gx_res_wf_wr_q]  <= gx_res_s2_last_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_wf_wr_q   <= {WF_PTR_W{1'b0}};
      gx_res_wf_rd_q   <= {WF_PTR_W{1'b0}};
      gx_res_wf_used_q <= {(WF_PTR_W + 1) {1'b0}};
    end else begin
      if (gx_res_s2_valid_q) gx_res_wf_wr_q <= gx_res_wf_wr_q + 1'b1;
      if (gx_res_wf_pop) gx_res_wf_rd_q <= gx_res_wf_rd_q + 1'b1;
      gx_res_wf_used_q <= gx_res_wf_used_q + gx_res_s2_valid_q - gx_res_wf_pop;
    end
  end

  // Find the two lowest IDs of the current word
  assign gx_res_cur_below = low_counts({gx_res_cur_bits_q[WORD_BITS-2:0], 1'b0});
  assign gx_res_cur_first = gx_res_cur_bits_q & ~gx_res_cur_below[WORD_BITS-1:0];
  assign gx_res_cur_second = gx_res_cur_bits_q & gx_res_cur_below[WORD_BITS-1:0] & ~gx_res_cur_below[2*WORD_BITS-1:WORD_BITS];
  assign gx_res_cur_rest = gx_res_cur_bits_q & gx_res_cur_below[2*WORD_BITS-1:WORD_BITS];
  assign gx_res_cur_count = count_sat(gx_res_cur_bits_q);

  // Pair the IDs in ascending order, carrying an odd one into the next word
  assign gx_res_step = (gx_res_out_state_q == OUT_BODY) && gx_res_of_room &&
      (gx_res_flush_q || gx_res_cur_valid_q);
  assign gx_res_cur_end = gx_res_step && !gx_res_flush_q && !gx_res_cur_has_rest;
  assign gx_res_body_end = gx_res_step && gx_res_pair_last;

  // Choose the pair as bit masks; the IDs are encoded one stage later
  always @(*) begin
    gx_res_pair_push      = 1'b0;
    gx_res_pair_last      = 1'b0;
    gx_res_pair_lo_word   = gx_res_cur_word_q;
    gx_res_pair_lo_onehot = gx_res_cur_first;
    gx_res_pair_hi_pad    = 1'b1;
    gx_res_pair_hi_onehot = gx_res_cur_second;
    gx_res_pend_next      = 1'b0;
    gx_res_pend_next_bits = gx_res_cur_second;
    if (gx_res_flush_q) begin
      gx_res_pair_push      = 1'b1;
      gx_res_pair_last      = 1'b1;
      gx_res_pair_lo_word   = gx_res_pend_word_q;
      gx_res_pair_lo_onehot = gx_res_pend_onehot_q;
    end else if (gx_res_pend_valid_q) begin
      gx_res_pair_push      = 1'b1;
      gx_res_pair_lo_word   = gx_res_pend_word_q;
      gx_res_pair_lo_onehot = gx_res_pend_onehot_q;
      gx_res_pair_hi_pad    = 1'b0;
      gx_res_pair_hi_onehot = gx_res_cur_first;
      gx_res_pend_next      = gx_res_cur_has_second;
      gx_res_pair_last      = gx_res_cur_last_q && !gx_res_cur_has_second;
    end else if (gx_res_cur_has_second) begin
      gx_res_pair_push   = 1'b1;
      gx_res_pair_hi_pad = 1'b0;
      gx_res_pair_last   = gx_res_cur_last_q && !gx_res_cur_has_rest;
    end else if (gx_res_cur_last_q) begin
      gx_res_pair_push = 1'b1;
      gx_res_pair_last = 1'b1;
    end else begin
      gx_res_pend_next      = 1'b1;
      gx_res_pend_next_bits = gx_res_cur_first;
    end
  end

  assign gx_res_wf_pop = (gx_res_wf_used_q != 0) && (!gx_res_cur_valid_q ||
      (gx_res_cur_end && !gx_res_cur_last_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_cur_valid_q  <= 1'b0;
      gx_res_pend_valid_q <= 1'b0;
      gx_res_flush_q      <= 1'b0;
    end else begin
      if (gx_res_wf_pop) gx_res_cur_valid_q <= 1'b1;
      else if (gx_res_cur_end) gx_res_cur_valid_q <= 1'b0;
      if (gx_res_step) begin
        gx_res_pend_valid_q <= gx_res_pend_next;
        gx_res_flush_q <= gx_res_cur_end && gx_res_cur_last_q && gx_res_pend_next;
      end
    end
  end

  always @(posedge clk) begin
    if (gx_res_wf_pop) begin
      gx_res_cur_bits_q <= gx_res_wf_bits_q[gx_res_wf_rd_q];
      gx_res_cur_word_q <= gx_res_wf_word_q[gx_res_wf_rd_q];
      gx_res_cur_last_q <= gx_res_wf_last_q[gx_res_wf_rd_q];
      gx_res_cur_has_second <= gx_res_wf_two_q[gx_res_wf_rd_q];
      gx_res_cur_has_rest <= gx_res_wf_three_q[gx_res_wf_rd_q];
    end else if (gx_res_step && !gx_res_flush_q) begin
      gx_res_cur_bits_q <= gx_res_cur_rest;
      gx_res_cur_has_second <= gx_res_cur_count >= 3'd4;
      gx_res_cur_has_rest <= gx_res_cur_count >= 3'd5;
    end
    if (gx_res_step && gx_res_pend_next) begin
      gx_res_pend_word_q   <= gx_res_cur_word_q;
      gx_res_pend_onehot_q <= gx_res_pend_next_bits;
    end
  end

  // Send the header as soon as the document is handed over
  assign gx_res_seq_field = {{(GX_SEQ_W - SEQ_BITS) {1'b0}}, gx_res_seq_q};

  assign gx_res_doc_take = (gx_res_out_state_q == OUT_IDLE) && gx_res_doc_valid && gx_res_of_room;
  assign gx_res_tail_push = (gx_res_out_state_q == OUT_TAIL) && gx_res_of_room;
  assign gx_res_doc_done = (gx_res_doc_take && !gx_res_doc_fail && (gx_res_walk_sum == 0)) ||
      gx_res_body_end || ((gx_res_out_state_q == OUT_CLEAR) && (gx_res_walk_sum == 0));

  // Write a header straight into the output FIFO, since it needs no encoding, unless the
  // encode stage still holds the previous packet's last word.
  assign gx_res_head_now = gx_res_doc_take && !gx_res_y_valid_q;

  always @(*) begin
    gx_res_y_next      = 1'b0;
    gx_res_y_next_raw  = 1'b0;
    gx_res_y_next_data = {{(32 - GX_OFF_W) {1'b0}}, gx_res_doc_off};
    gx_res_y_next_last = gx_res_pair_last;
    gx_res_y_next_head = 1'b0;
    if (gx_res_doc_take) begin
      gx_res_y_next      = !gx_res_head_now;
      gx_res_y_next_raw  = 1'b1;
      gx_res_y_next_head = 1'b1;
      gx_res_y_next_last = !gx_res_doc_fail && (gx_res_walk_sum == 0);
      gx_res_y_next_data = {1'b0, gx_res_doc_count, GX_ST_OK, gx_res_seq_field};
      if (gx_res_doc_fail) begin
        gx_res_y_next_data = {
          1'b0, {(GX_CNT_W - 4) {1'b0}}, gx_res_doc_code, gx_res_doc_status, gx_res_seq_field
        };
      end
    end else if (gx_res_tail_push) begin
      gx_res_y_next      = 1'b1;
      gx_res_y_next_raw  = 1'b1;
      gx_res_y_next_last = 1'b1;
    end else if (gx_res_step) begin
      gx_res_y_next = gx_res_pair_push;
    end
  end

  // Encode the pair one stage after choosing it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_res_y_valid_q <= 1'b0;
    else gx_res_y_valid_q <= gx_res_y_next;
  end

  always @(posedge clk) begin
    gx_res_y_raw_q       <= gx_res_y_next_raw;
    gx_res_y_data_q      <= gx_res_y_next_data;
    gx_res_y_last_q      <= gx_res_y_next_last;
    gx_res_y_head_q      <= gx_res_y_next_head;
    gx_res_y_lo_word_q   <= gx_res_pair_lo_word;
    gx_res_y_lo_onehot_q <= gx_res_pair_lo_onehot;
    gx_res_y_hi_pad_q    <= gx_res_pair_hi_pad;
    gx_res_y_hi_onehot_q <= gx_res_pair_hi_onehot;
    gx_res_y_hi_word_q   <= gx_res_cur_word_q;
  end

  assign gx_res_y_lo_id = {
    {(ID_W - WORD_W - BIT_W) {1'b0}}, gx_res_y_lo_word_q, encode(gx_res_y_lo_onehot_q)
  };
  assign gx_res_y_hi_id = gx_res_y_hi_pad_q ? ID_PAD : {
    {(ID_W - WORD_W - BIT_W) {1'b0}}, gx_res_y_hi_word_q, encode(
      gx_res_y_hi_onehot_q
  )};
  assign gx_res_of_push = gx_res_y_valid_q || gx_res_head_now;
  assign gx_res_of_push_data = gx_res_head_now ? gx_res_y_next_data :
      (gx_res_y_raw_q ? gx_res_y_data_q : {gx_res_y_hi_id, gx_res_y_lo_id});
  assign gx_res_of_push_last = gx_res_head_now ? gx_res_y_next_last : gx_res_y_last_q;
  assign gx_res_of_push_head = gx_res_head_now || gx_res_y_head_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_out_state_q <= OUT_IDLE;
      gx_res_walk_buf    <= 1'b0;
      gx_res_seq_q       <= {SEQ_BITS{1'b0}};
    end else begin
      case (gx_res_out_state_q)
        OUT_IDLE: begin
          if (gx_res_doc_take) begin
            gx_res_seq_q <= gx_res_seq_q + 1'b1;
            if (gx_res_doc_fail) gx_res_out_state_q <= OUT_TAIL;
            else if (gx_res_walk_sum != 0) gx_res_out_state_q <= OUT_BODY;
          end
        end
        OUT_BODY: if (gx_res_body_end) gx_res_out_state_q <= OUT_IDLE;
        OUT_TAIL: if (gx_res_tail_push) gx_res_out_state_q <= OUT_CLEAR;
        default:  if (gx_res_walk_sum == 0) gx_res_out_state_q <= OUT_IDLE;
      endcase
      if (gx_res_doc_done) gx_res_walk_buf <= !gx_res_walk_buf;
    end
  end

  // Hold up to four words ahead of the output
  assign gx_res_of_room = {1'b0, gx_res_of_used_q} + gx_res_y_valid_q < OF_DEPTH;
  assign gx_res_of_pop = m_axis_tvalid && m_axis_tready;
  assign gx_res_head_word = gx_res_of_data_q[gx_res_of_rd_q];
  assign gx_res_head_last = gx_res_of_last_q[gx_res_of_rd_q];

  always @(posedge clk) begin
    if (gx_res_of_push) begin
      gx_res_of_data_q[gx_res_of_wr_q] <= gx_res_of_push_data;
      gx_res_of_last_q[gx_res_of_wr_q] <= gx_res_of_push_last;
      gx_res_of_head_q[gx_res_of_wr_q] <= gx_res_of_push_head;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_of_wr_q   <= {OF_PTR_W{1'b0}};
      gx_res_of_rd_q   <= {OF_PTR_W{1'b0}};
      gx_res_of_used_q <= {(OF_PTR_W + 1) {1'b0}};
    end else begin
      if (gx_res_of_push) gx_res_of_wr_q <= gx_res_of_wr_q + 1'b1;
      if (gx_res_of_pop) gx_res_of_rd_q <= gx_res_of_rd_q + 1'b1;
      gx_res_of_used_q <= gx_res_of_used_q + gx_res_of_push - gx_res_of_pop;
    end
  end

  assign m_axis_tvalid = gx_res_of_used_q != 0;
  assign m_axis_tdata  = gx_res_head_word;
  assign m_axis_tlast  = gx_res_head_last;

  // Report each header as it leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_done        <= 1'b0;
      gx_res_done_status <= 2'd0;
      gx_res_done_code   <= 4'd0;
      gx_res_done_count  <= {GX_CNT_W{1'b0}};
    end else begin
      gx_res_done <= gx_res_of_pop && gx_res_of_head_q[gx_res_of_rd_q];
      if (gx_res_of_pop && gx_res_of_head_q[gx_res_of_rd_q]) begin
        gx_res_done_status <= gx_res_head_word[17:16];
        gx_res_done_code <= (gx_res_head_word[17:16] == GX_ST_OK) ? 4'd0 : gx_res_head_word[21:18];
        gx_res_done_count  <= (gx_res_head_word[17:16] == GX_ST_OK) ? gx_res_head_word[30:18] :
            {GX_CNT_W{1'b0}};
      end
    end
  end

  assign gx_res_out_idle = (gx_res_out_state_q == OUT_IDLE) && (gx_res_of_used_q == 0) && !gx_res_y_valid_q;

endmodule
