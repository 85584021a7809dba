// Stream ingress
module gx_ing (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tvalid,
    s_axis_tready,
    gx_csr_accepting,
    gx_csr_doc_limit,
    gx_lex_grp_ready,
    gx_ing_grp_valid,
    gx_ing_grp_data,
    gx_ing_grp_count,
    gx_ing_grp_off,
    gx_ing_grp_end,
    gx_ing_grp_mark,
    gx_ing_grp_mark_idx,
    gx_ing_grp_mark_status,
    gx_ing_grp_mark_code,
    gx_ing_bytes,
    gx_ing_idle
);

  // The shared file holds the sizes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [31:0] s_axis_tdata;
  input wire [3:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire gx_csr_accepting;
  input wire [24:0] gx_csr_doc_limit;
  input wire gx_lex_grp_ready;
  output reg gx_ing_grp_valid;
  output reg [8*GX_W-1:0] gx_ing_grp_data;
  output reg [2:0] gx_ing_grp_count;
  output reg [24:0] gx_ing_grp_off;
  output reg gx_ing_grp_end;
  output reg gx_ing_grp_mark;
  output reg [1:0] gx_ing_grp_mark_idx;
  output reg [1:0] gx_ing_grp_mark_status;
  output reg [3:0] gx_ing_grp_mark_code;
  output reg [2:0] gx_ing_bytes;
  output reg gx_ing_idle;

  localparam BEAT_BYTES = 4;
  localparam QUEUE_BYTES = 16;
  localparam QUEUE_SLOT_W = 4;
  localparam QUEUE_PTR_W = 5;
  localparam [GX_OFF_W-1:0] GROUP_STEP = GX_W;

  // Document ends held at once, each with its queue position and length
  localparam ENDS = 4;
  localparam ENDS_SLOT_W = 2;
  localparam ENDS_CNT_W = 3;
  localparam [ENDS_CNT_W-1:0] ENDS_READY_MAX = ENDS - 1;

  // Verdict stored with each queued byte
  localparam [1:0] VERDICT_OK = 2'd0;
  localparam [1:0] VERDICT_UTF8 = 2'd1;
  localparam [1:0] VERDICT_CHAR = 2'd2;
  localparam [1:0] VERDICT_DOCLEN = 2'd3;
  localparam [GX_OFF_W-1:0] GX_LEN_SAT = {GX_OFF_W{1'b1}};

  // Size the fill limit to the ready loop plus the source pause to absorb, in lexer cycles.
  // A byte queued past that only delays the document end, which the small build's lexer
  // pays at one cycle a byte. The limit plus one beat must fit the queue.
  localparam READY_LOOP = 2;
  localparam PAUSE_CYCLES = (GX_W > 1) ? 1 : 2;
  localparam [QUEUE_PTR_W-1:0] QUEUE_READY_MAX = GX_W * (READY_LOOP + PAUSE_CYCLES);

  // Register the beat
  reg                       gx_ing_beat_valid_s1;
  reg  [  8*BEAT_BYTES-1:0] gx_ing_beat_data_s1;
  reg  [               2:0] gx_ing_beat_count_s1;
  reg                       gx_ing_beat_last_s1;

  // Hold the byte queue, its pointers and the push-side document state
  reg  [ 8*QUEUE_BYTES-1:0] gx_ing_queue_q;
  reg  [ 2*QUEUE_BYTES-1:0] gx_ing_verdict_q;
  reg  [   QUEUE_PTR_W-1:0] gx_ing_wr_ptr_q;
  reg  [   QUEUE_PTR_W-1:0] gx_ing_rd_ptr_q;
  reg  [               2:0] gx_ing_take_q;
  reg  [   QUEUE_PTR_W-1:0] gx_ing_cnt_q;
  reg  [   QUEUE_PTR_W-1:0] gx_ing_avail_q;
  reg                       gx_ing_drop_q;
  reg  [      GX_OFF_W-1:0] gx_ing_drop_len_q;
  reg  [      GX_OFF_W-1:0] gx_ing_off_q;
  reg  [      GX_OFF_W-1:0] gx_ing_len_q;
  reg                       gx_ing_first_q;
  reg  [      GX_OFF_W-1:0] gx_ing_room_q;
  reg  [              23:0] gx_ing_hist_q;
  reg                       gx_ing_tready_q;
  reg                       gx_ing_open_q;

  // Hold the document ends and the length of a dropped document
  reg  [ENDS*QUEUE_PTR_W-1:0] gx_ing_ends_pos_q;
  reg  [     ENDS_SLOT_W-1:0] gx_ing_ends_wr_q;
  reg  [     ENDS_SLOT_W-1:0] gx_ing_ends_rd_q;
  reg  [      ENDS_CNT_W-1:0] gx_ing_ends_cnt_q;

  wire                     gx_ing_accept;
  wire [              2:0] gx_ing_keep_count;

  // Accept beats
  assign s_axis_tready = gx_ing_tready_q & (gx_ing_open_q | gx_csr_accepting);
  assign gx_ing_accept = s_axis_tvalid & s_axis_tready;
  assign gx_ing_keep_count = {2'd0, s_axis_tkeep[0]} + {2'd0, s_axis_tkeep[1]} +
                             {2'd0, s_axis_tkeep[2]} + {2'd0, s_axis_tkeep[3]};

  // Pack the kept bytes to the bottom of the beat
  reg     [8*BEAT_BYTES-1:0] gx_ing_packed;
  reg     [             2:0] gx_ing_rank;
  integer                    pack_index;
  always @(*) begin
    gx_ing_packed = {8 * BEAT_BYTES{1'b0}};
    gx_ing_rank   = 3'd0;
    for (pack_index = 0; pack_index < BEAT_BYTES; pack_index = pack_index + 1) begin
      if (s_axis_tkeep[pack_index]) begin
        gx_ing_packed[8*gx_ing_rank[1:0]+:8] = s_axis_tdata[8*pack_index+:8];
        gx_ing_rank = gx_ing_rank + 3'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_ing_beat_valid_s1 <= 1'b0;
      gx_ing_beat_count_s1 <= 3'd0;
      gx_ing_beat_last_s1  <= 1'b0;
      gx_ing_bytes         <= 3'd0;
    end else begin
      gx_ing_beat_valid_s1 <= gx_ing_accept;
      gx_ing_beat_count_s1 <= gx_ing_accept ? gx_ing_keep_count : 3'd0;
      gx_ing_beat_last_s1  <= gx_ing_accept & s_axis_tlast;
      gx_ing_bytes         <= gx_ing_accept ? gx_ing_keep_count : 3'd0;
    end
  end

  always @(posedge clk) begin
    if (gx_ing_accept) gx_ing_beat_data_s1 <= gx_ing_packed;
  end

  // Read the head document end
  wire gx_ing_head_known = gx_ing_ends_cnt_q != {ENDS_CNT_W{1'b0}};
  wire [QUEUE_PTR_W-1:0] gx_ing_head_pos =
      gx_ing_ends_pos_q[QUEUE_PTR_W*gx_ing_ends_rd_q+:QUEUE_PTR_W];

  // Read the queue head
  reg     [      8*GX_W-1:0] gx_ing_head;
  reg     [      2*GX_W-1:0] gx_ing_head_verdict;
  reg     [QUEUE_SLOT_W-1:0] gx_ing_read_slot;
  integer                    head_index;
  always @(*) begin
    for (head_index = 0; head_index < GX_W; head_index = head_index + 1) begin
      gx_ing_read_slot = gx_ing_rd_ptr_q[QUEUE_SLOT_W-1:0] + head_index[QUEUE_SLOT_W-1:0];
      gx_ing_head[8*head_index+:8] = gx_ing_queue_q[8*gx_ing_read_slot+:8];
      gx_ing_head_verdict[2*head_index+:2] = gx_ing_verdict_q[2*gx_ing_read_slot+:2];
    end
  end

  // Size the next group from the head document's bytes
  reg        gx_ing_full_group;
  reg        gx_ing_last_group;
  wire [2:0] gx_ing_take;

  assign gx_ing_take = gx_ing_take_q;

  // Collect the verdicts of the group's bytes
  reg [GX_W-1:0] gx_ing_bad;
  integer check_index;
  always @(*) begin
    for (check_index = 0; check_index < GX_W; check_index = check_index + 1) begin
      gx_ing_bad[check_index] = (check_index < gx_ing_take) &&
                                (gx_ing_head_verdict[2*check_index+:2] != VERDICT_OK);
    end
  end

  // Pick the first bad byte
  reg [1:0] gx_ing_bad_idx;
  integer pick_index;
  always @(*) begin
    gx_ing_bad_idx = 2'd0;
    for (pick_index = GX_W - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (gx_ing_bad[pick_index]) gx_ing_bad_idx = pick_index[1:0];
    end
  end

  // Select the verdict of the first bad byte
  reg [1:0] gx_ing_bad_verdict;
  integer mark_index;
  always @(*) begin
    gx_ing_bad_verdict = gx_ing_head_verdict[1:0];
    for (mark_index = 1; mark_index < GX_W; mark_index = mark_index + 1) begin
      if (gx_ing_bad_idx == mark_index[1:0]) begin
        gx_ing_bad_verdict = gx_ing_head_verdict[2*mark_index+:2];
      end
    end
  end

  // Form the group
  wire       gx_ing_load;
  wire       gx_ing_pop;
  wire       gx_ing_send_end;
  wire       gx_ing_mark;
  wire [2:0] gx_ing_count;
  wire       gx_ing_ready_bytes;

  assign gx_ing_load = !gx_ing_grp_valid | gx_lex_grp_ready;
  assign gx_ing_ready_bytes = !gx_ing_drop_q & (gx_ing_full_group | gx_ing_last_group);
  assign gx_ing_send_end = gx_ing_drop_q & gx_ing_head_known;
  assign gx_ing_pop = gx_ing_load & (gx_ing_ready_bytes | gx_ing_send_end);
  assign gx_ing_mark = gx_ing_ready_bytes & (|gx_ing_bad);
  assign gx_ing_count = gx_ing_send_end ? 3'd0 :
                        gx_ing_mark ? {1'b0, gx_ing_bad_idx} + 3'd1 : gx_ing_take;

  wire gx_ing_doc_done = gx_ing_pop & (gx_ing_send_end | (gx_ing_last_group & !gx_ing_mark));
  wire gx_ing_grp_valid_next = gx_ing_load ? gx_ing_pop : gx_ing_grp_valid;
  wire gx_ing_open_next = gx_ing_accept ? !s_axis_tlast : gx_ing_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_ing_grp_valid <= 1'b0;
      gx_ing_grp_count <= 3'd0;
      gx_ing_grp_end   <= 1'b0;
      gx_ing_grp_mark  <= 1'b0;
    end else if (gx_ing_load) begin
      gx_ing_grp_valid <= gx_ing_pop;
      gx_ing_grp_count <= gx_ing_count;
      gx_ing_grp_end   <= gx_ing_doc_done;
      gx_ing_grp_mark  <= gx_ing_pop & gx_ing_mark;
    end
  end

  always @(posedge clk) begin
    if (gx_ing_pop) begin
      gx_ing_grp_data <= gx_ing_head;
      gx_ing_grp_off <= gx_ing_send_end ? gx_ing_drop_len_q : gx_ing_off_q;
      gx_ing_grp_mark_idx <= gx_ing_bad_idx;
      case (gx_ing_bad_verdict)
        VERDICT_DOCLEN: begin
          gx_ing_grp_mark_status <= GX_ST_OVERFLOW;
          gx_ing_grp_mark_code   <= GX_OVF_DOCLEN;
        end
        VERDICT_UTF8: begin
          gx_ing_grp_mark_status <= GX_ST_MALFORMED;
          gx_ing_grp_mark_code   <= GX_MAL_UTF8;
        end
        default: begin
          gx_ing_grp_mark_status <= GX_ST_MALFORMED;
          gx_ing_grp_mark_code   <= GX_MAL_CHAR;
        end
      endcase
    end
  end

  // Check each byte as its beat enters the queue, against the three bytes pushed before it
  // in the document and the room left under DOC_LIMIT. The verdict holds only while every
  // earlier byte is valid, which is all that the first violation needs.
  wire [GX_OFF_W-1:0] gx_ing_room = gx_ing_first_q ? gx_csr_doc_limit : gx_ing_room_q;
  wire [8*BEAT_BYTES+23:0] gx_ing_window = {gx_ing_beat_data_s1, gx_ing_hist_q};
  reg [2*BEAT_BYTES-1:0] gx_ing_verdict;
  reg [7:0] gx_ing_prev1;
  reg [7:0] gx_ing_prev2;
  reg [7:0] gx_ing_prev3;
  reg [7:0] gx_ing_byte;
  reg gx_ing_need;
  reg gx_ing_bad_second;
  reg gx_ing_bad_start;
  integer verdict_index;
  always @(*) begin
    for (verdict_index = 0; verdict_index < BEAT_BYTES; verdict_index = verdict_index + 1) begin
      gx_ing_byte = gx_ing_window[8*(verdict_index+3)+:8];
      gx_ing_prev1 = gx_ing_window[8*(verdict_index+2)+:8];
      gx_ing_prev2 = gx_ing_window[8*(verdict_index+1)+:8];
      gx_ing_prev3 = gx_ing_window[8*verdict_index+:8];
      gx_ing_need = utf8_lead(gx_ing_prev1) |
          (utf8_cont(gx_ing_prev1[7:6]) & (gx_ing_prev2 >= 8'hE0) & (gx_ing_prev2 <= 8'hF4)) |
          (utf8_cont(gx_ing_prev1[7:6]) & utf8_cont(gx_ing_prev2[7:6]) & (gx_ing_prev3 >= 8'hF0) &
           (gx_ing_prev3 <= 8'hF4));
      gx_ing_bad_second = ((gx_ing_prev1 == 8'hE0) & (gx_ing_byte < 8'hA0)) |
                          ((gx_ing_prev1 == 8'hED) & (gx_ing_byte >= 8'hA0)) |
                          ((gx_ing_prev1 == 8'hF0) & (gx_ing_byte < 8'h90)) |
                          ((gx_ing_prev1 == 8'hF4) & (gx_ing_byte >= 8'h90));
      gx_ing_bad_start = utf8_cont(gx_ing_byte[7:6]) | (gx_ing_byte == 8'hC0) |
          (gx_ing_byte == 8'hC1) | (gx_ing_byte >= 8'hF5);
      if (gx_ing_room <= verdict_index[GX_OFF_W-1:0]) begin
        gx_ing_verdict[2*verdict_index+:2] = VERDICT_DOCLEN;
      end else if (gx_ing_need ? (!utf8_cont(
              gx_ing_byte[7:6]
          ) | gx_ing_bad_second) : gx_ing_bad_start) begin
        gx_ing_verdict[2*verdict_index+:2] = VERDICT_UTF8;
      end else if (bad_char(gx_ing_byte, gx_ing_prev1, gx_ing_prev2, gx_ing_need)) begin
        gx_ing_verdict[2*verdict_index+:2] = VERDICT_CHAR;
      end else begin
        gx_ing_verdict[2*verdict_index+:2] = VERDICT_OK;
      end
    end
  end

  // Keep the last three bytes of the window up to the beat's count
  reg [23:0] gx_ing_hist_next;
  integer hist_index;
  always @(*) begin
    gx_ing_hist_next = gx_ing_window[23:0];
    for (hist_index = 1; hist_index <= BEAT_BYTES; hist_index = hist_index + 1) begin
      if (gx_ing_beat_count_s1 == hist_index[2:0])
        gx_ing_hist_next = gx_ing_window[8*hist_index+:24];
    end
  end

  // Count every byte of the document, discarded ones included, for the end offset
  wire [GX_OFF_W-1:0] gx_ing_len_next = (gx_ing_len_q < GX_LEN_SAT - BEAT_BYTES) ?
      gx_ing_len_q + {{GX_OFF_W - 3{1'b0}}, gx_ing_beat_count_s1} : GX_LEN_SAT;

  // Advance the push-side history, room and length with every beat, restarting after the
  // last one, so that nothing of one document reaches the checks of the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_ing_first_q <= 1'b1;
      gx_ing_room_q  <= {GX_OFF_W{1'b0}};
      gx_ing_hist_q  <= 24'd0;
      gx_ing_len_q   <= {GX_OFF_W{1'b0}};
    end else if (gx_ing_beat_valid_s1) begin
      gx_ing_first_q <= gx_ing_beat_last_s1;
      gx_ing_room_q  <= gx_ing_room - {{GX_OFF_W - 3{1'b0}}, gx_ing_beat_count_s1};
      gx_ing_hist_q  <= gx_ing_beat_last_s1 ? 24'd0 : gx_ing_hist_next;
      gx_ing_len_q   <= gx_ing_beat_last_s1 ? {GX_OFF_W{1'b0}} : gx_ing_len_next;
    end
  end

  // Drop the rest of a marked document. While its end is not yet known, every queued byte
  // and every arriving beat belong to it, so the queue is flushed and pushes are skipped.
  // Once its end is known, the read pointer jumps there and the next document stays.
  wire gx_ing_mark_now = gx_ing_pop & gx_ing_mark;
  wire gx_ing_skip = gx_ing_drop_q & !gx_ing_head_known;
  wire gx_ing_pop_bytes = gx_ing_pop & !gx_ing_drop_q;
  wire [2:0] gx_ing_push_count = gx_ing_skip ? 3'd0 : gx_ing_beat_count_s1;
  wire [2:0] gx_ing_pop_count = gx_ing_pop_bytes ? gx_ing_take : 3'd0;
  wire [QUEUE_PTR_W-1:0] gx_ing_wr_ptr_next = gx_ing_wr_ptr_q + {2'b00, gx_ing_push_count};
  reg [QUEUE_PTR_W-1:0] gx_ing_rd_ptr_next;
  always @(*) begin
    if (gx_ing_drop_q) begin
      gx_ing_rd_ptr_next = gx_ing_head_known ? gx_ing_head_pos : gx_ing_wr_ptr_q;
    end else begin
      gx_ing_rd_ptr_next = gx_ing_rd_ptr_q + {2'b00, gx_ing_pop_count};
    end
  end

  // Note each document end with its queue position. A tlast beat is always a valid one.
  wire gx_ing_end_push = gx_ing_beat_last_s1;
  wire gx_ing_end_pop = gx_ing_doc_done;
  wire [ENDS_CNT_W-1:0] gx_ing_ends_cnt_next = gx_ing_ends_cnt_q +
      {{ENDS_CNT_W - 1{1'b0}}, gx_ing_end_push} - {{ENDS_CNT_W - 1{1'b0}}, gx_ing_end_pop};
  wire [ENDS_SLOT_W-1:0] gx_ing_ends_rd_next = gx_ing_ends_rd_q +
      {{ENDS_SLOT_W - 1{1'b0}}, gx_ing_end_pop};

  // Count the queued bytes and those of the head document from the registered counts, so
  // the read pointer, which fans out to the read mux, stays out of these paths. After an
  // end group the next document's bytes run from the old end to the next end, or to the
  // write pointer while its own end is not yet known.
  //
  // The head counts take the last group as the document's end even when it is marked,
  // which keeps the verdict mux out of their paths. A marked group starts the drop, which
  // ignores them, and they are computed afresh in every cycle of it.
  wire gx_ing_last_pop = gx_ing_pop & (gx_ing_send_end | gx_ing_last_group);
  wire [ENDS_SLOT_W-1:0] gx_ing_ends_next_slot = gx_ing_ends_rd_q +
      {{ENDS_SLOT_W - 1{1'b0}}, gx_ing_last_pop};
  wire [ENDS_CNT_W-1:0] gx_ing_ends_left = gx_ing_ends_cnt_q +
      {{ENDS_CNT_W - 1{1'b0}}, gx_ing_end_push} - {{ENDS_CNT_W - 1{1'b0}}, gx_ing_last_pop};
  wire gx_ing_head_known_next = gx_ing_ends_left != {ENDS_CNT_W{1'b0}};
  wire gx_ing_older_end = gx_ing_ends_cnt_q > {{ENDS_CNT_W - 1{1'b0}}, gx_ing_last_pop};
  wire [QUEUE_PTR_W-1:0] gx_ing_next_pos = gx_ing_older_end ?
      gx_ing_ends_pos_q[QUEUE_PTR_W*gx_ing_ends_next_slot+:QUEUE_PTR_W] : gx_ing_wr_ptr_next;
  wire [QUEUE_PTR_W-1:0] gx_ing_left = gx_ing_cnt_q - {2'b00, gx_ing_pop_count};
  wire [QUEUE_PTR_W-1:0] gx_ing_head_left = gx_ing_avail_q - {2'b00, gx_ing_pop_count};
  reg [QUEUE_PTR_W-1:0] gx_ing_cnt_next;
  reg [QUEUE_PTR_W-1:0] gx_ing_avail_next;
  always @(*) begin
    if (gx_ing_drop_q) begin
      gx_ing_cnt_next = gx_ing_head_known ? gx_ing_wr_ptr_next - gx_ing_head_pos :
                        {QUEUE_PTR_W{1'b0}};
    end else begin
      gx_ing_cnt_next = gx_ing_left + {2'b00, gx_ing_push_count};
    end
    if (gx_ing_last_pop) begin
      gx_ing_avail_next = gx_ing_next_pos - gx_ing_head_pos;
    end else if (gx_ing_drop_q) begin
      gx_ing_avail_next = {QUEUE_PTR_W{1'b0}};
    end else if (gx_ing_head_known) begin
      gx_ing_avail_next = gx_ing_head_left;
    end else begin
      gx_ing_avail_next = gx_ing_head_left + {2'b00, gx_ing_push_count};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_ing_ends_pos_q <= {ENDS * QUEUE_PTR_W{1'b0}};
    end else if (gx_ing_end_push) begin
      gx_ing_ends_pos_q[QUEUE_PTR_W*gx_ing_ends_wr_q+:QUEUE_PTR_W] <= gx_ing_wr_ptr_next;
    end
  end

  // Keep the length of the head document for the end group of a drop. Up to a mark the
  // whole of a head document with a known end is queued, so its length is the offset of
  // the next group plus its queued bytes. A head document without a known end is the one
  // at the input, whose length is taken with its tlast beat.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_ing_drop_len_q <= {GX_OFF_W{1'b0}};
    end else if (gx_ing_end_push && !gx_ing_head_known) begin
      gx_ing_drop_len_q <= gx_ing_len_next;
    end else if (!gx_ing_drop_q) begin
      gx_ing_drop_len_q <= gx_ing_off_q + {{GX_OFF_W - QUEUE_PTR_W{1'b0}}, gx_ing_avail_q};
    end
  end

  // Admit beats while the queue and the end list have room for one more beat in flight
  wire [QUEUE_PTR_W-1:0] gx_ing_inflight = gx_ing_accept ? {2'b00, gx_ing_keep_count} :
                                           {QUEUE_PTR_W{1'b0}};
  wire [ENDS_CNT_W-1:0] gx_ing_ends_inflight = {
    {ENDS_CNT_W - 1{1'b0}}, gx_ing_accept & s_axis_tlast
  };
  wire gx_ing_tready_next = (gx_ing_cnt_next + gx_ing_inflight <= QUEUE_READY_MAX) &&
                            (gx_ing_ends_cnt_next + gx_ing_ends_inflight <= ENDS_READY_MAX);
  wire gx_ing_drop_next = !gx_ing_doc_done & (gx_ing_drop_q | gx_ing_mark_now);

  // Report idle only when no byte, mark, beat, end or group is held and no document is open
  wire gx_ing_idle_next = !gx_ing_accept && gx_ing_cnt_next == {QUEUE_PTR_W{1'b0}} &&
                          gx_ing_ends_cnt_next == {ENDS_CNT_W{1'b0}} && !gx_ing_drop_next &&
                          !gx_ing_grp_valid_next && !gx_ing_open_next;

  reg [8*QUEUE_BYTES-1:0] gx_ing_queue_next;
  reg [2*QUEUE_BYTES-1:0] gx_ing_verdict_next;
  reg [QUEUE_SLOT_W-1:0] gx_ing_write_slot;
  integer write_index;
  always @(*) begin
    gx_ing_queue_next   = gx_ing_queue_q;
    gx_ing_verdict_next = gx_ing_verdict_q;
    for (write_index = 0; write_index < BEAT_BYTES; write_index = write_index + 1) begin
      gx_ing_write_slot = gx_ing_wr_ptr_q[QUEUE_SLOT_W-1:0] + write_index[QUEUE_SLOT_W-1:0];
      if (write_index < gx_ing_push_count) begin
        gx_ing_queue_next[8*gx_ing_write_slot+:8]   = gx_ing_beat_data_s1[8*write_index+:8];
        gx_ing_verdict_next[2*gx_ing_write_slot+:2] = gx_ing_verdict[2*write_index+:2];
      end
    end
  end

  always @(posedge clk) begin
    gx_ing_queue_q   <= gx_ing_queue_next;
    gx_ing_verdict_q <= gx_ing_verdict_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_ing_wr_ptr_q   <= {QUEUE_PTR_W{1'b0}};
      gx_ing_rd_ptr_q   <= {QUEUE_PTR_W{1'b0}};
      gx_ing_take_q     <= 3'd0;
      gx_ing_cnt_q      <= {QUEUE_PTR_W{1'b0}};
      gx_ing_avail_q    <= {QUEUE_PTR_W{1'b0}};
      gx_ing_full_group <= 1'b0;
      gx_ing_last_group <= 1'b0;
      gx_ing_ends_wr_q  <= {ENDS_SLOT_W{1'b0}};
      gx_ing_ends_rd_q  <= {ENDS_SLOT_W{1'b0}};
      gx_ing_ends_cnt_q <= {ENDS_CNT_W{1'b0}};
      gx_ing_drop_q     <= 1'b0;
      gx_ing_off_q      <= {GX_OFF_W{1'b0}};
      gx_ing_tready_q   <= 1'b0;
      gx_ing_open_q     <= 1'b0;
      gx_ing_idle       <= 1'b1;
    end else begin
      // Move the pointers and register the head document's state for the next pop
      gx_ing_wr_ptr_q   <= gx_ing_wr_ptr_next;
      gx_ing_rd_ptr_q   <= gx_ing_rd_ptr_next;
      gx_ing_cnt_q      <= gx_ing_cnt_next;
      gx_ing_avail_q    <= gx_ing_avail_next;
      gx_ing_full_group <= gx_ing_avail_next >= GX_W;
      gx_ing_take_q     <= (gx_ing_avail_next >= GX_W) ? GX_W[2:0] : gx_ing_avail_next[2:0];
      gx_ing_last_group <= gx_ing_head_known_next & (gx_ing_avail_next <= GX_W);

      // Move the end list
      if (gx_ing_end_push) gx_ing_ends_wr_q <= gx_ing_ends_wr_q + 1'b1;
      gx_ing_ends_rd_q  <= gx_ing_ends_rd_next;
      gx_ing_ends_cnt_q <= gx_ing_ends_cnt_next;
      gx_ing_drop_q     <= gx_ing_drop_next;

      // Number the groups. Only a document's last group is short, and it restarts the count.
      if (gx_ing_last_pop) begin
        gx_ing_off_q <= {GX_OFF_W{1'b0}};
      end else if (gx_ing_pop) begin
        gx_ing_off_q <= gx_ing_off_q + GROUP_STEP;
      end

      gx_ing_tready_q <= gx_ing_tready_next;
      gx_ing_open_q   <= gx_ing_open_next;
      gx_ing_idle     <= gx_ing_idle_next;
    end
  end

  // Tell a lead byte of a multi-byte sequence
  function utf8_lead;
    input [7:0] value;
    begin
      utf8_lead = (value >= 8'hC2) & (value <= 8'hF4);
    end
  endfunction

  // Tell a continuation byte from its top two bits
  function utf8_cont;
    input [1:0] top;
    begin
      utf8_cont = top == 2'b10;
    end
  endfunction

  // Find a byte outside the Char production, or the last byte of U+FFFE or U+FFFF
  function bad_char;
    input [7:0] value;
    input [7:0] prev1;
    input [7:0] prev2;
    input need;
    begin
      bad_char = (!need & (value < 8'h20) & (value != 8'h09) & (value != 8'h0A) &
                  (value != 8'h0D)) |
                 ((prev2 == 8'hEF) & (prev1 == 8'hBF) & ((value == 8'hBE) | (value == 8'hBF)));
    end
  endfunction

endmodule
