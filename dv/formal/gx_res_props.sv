// Result unit packet order and content proof
module gx_res_props #(
    parameter int SEQ_BITS = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                gx_nfa_ae_valid,
    input logic [         1:0] gx_nfa_ae_kind,
    input logic [        24:0] gx_nfa_ae_off,
    input logic [         1:0] gx_nfa_ae_status,
    input logic [         3:0] gx_nfa_ae_code,
    input logic                gx_res_ae_ready,
    input logic [        31:0] m_axis_tdata,
    input logic                m_axis_tlast,
    input logic                m_axis_tvalid,
    input logic                m_axis_tready,
    input logic                gx_csr_tbl_req,
    input logic                gx_res_idle,
    input logic [         1:0] gx_res_doc_ready_q,
    input logic                gx_res_walk_buf,
    input logic [         1:0] gx_res_out_state_q,
    input logic                gx_res_u0_item,
    input logic                gx_res_q2_buf_q,
    input logic                gx_res_u2_write,
    input logic                gx_res_u2_buf_q,
    input logic                gx_res_u4_valid_q,
    input logic                gx_res_u4_buf_q,
    input logic                gx_res_iss_open_q,
    input logic                gx_res_iss_buf_q,
    input logic [         1:0] gx_res_sum_any,
    input logic [         1:0] gx_res_count_any,
    input logic [         5:0] gx_res_items,
    input logic [         5:0] gx_res_item_bufs,
    input logic [         2:0] gx_res_of_used_q,
    input logic [         1:0] gx_res_of_rd_q,
    input logic [         1:0] gx_res_of_wr_q,
    input logic [         3:0] gx_res_of_head,
    input logic [         3:0] gx_res_of_last,
    input logic                gx_res_y_valid_q,
    input logic                gx_res_y_head_q,
    input logic                gx_res_y_last_q,
    input logic [        15:0] gx_res_y_seq,
    input logic [        63:0] gx_res_of_seq,
    input logic [SEQ_BITS-1:0] gx_res_seq_q,
    input logic                gx_res_p1_end,
    input logic                gx_res_p2_end,
    input logic [         3:0] gx_res_ef_end,
    input logic [         1:0] gx_res_ef_rd_q,
    input logic [         1:0] gx_res_ef_wr_q,
    input logic [         2:0] gx_res_ef_used_q,
    input logic [         1:0] gx_res_closed_q,
    input logic                gx_res_p1_bad,
    input logic                gx_res_p2_bad,
    input logic [         3:0] gx_res_ef_bad,
    input logic [         1:0] gx_res_fail_bad,
    input logic [         3:0] gx_res_of_bad,
    input logic                gx_res_y_bad,
    input logic                gx_res_p1_valid_q,
    input logic                gx_res_p2_valid_q,
    input logic [         1:0] gx_res_busy_q,
    input logic                gx_res_iss_state_q,
    input logic                gx_res_head_accept,
    input logic [         6:0] gx_res_iss_left_q
);

  localparam logic [1:0] AE_ACCEPT = 2'd1;
  localparam logic [1:0] AE_DOC_END = 2'd2;
  localparam logic [1:0] AE_EXC = 2'd3;
  localparam logic [1:0] ST_OK = 2'd0;
  localparam logic [15:0] ID_PAD = 16'hFFFF;

  // Reset once at the start of the trace
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  restart_once :
  assume property (@(posedge clk) started == rst_n);

  // Keep the table bus quiet, so the tables hold the free contents they start with
  no_table_access :
  assume property (@(posedge clk) !gx_csr_tbl_req);

  // Assume that a violation is MALFORMED or OVERFLOW, as in a legal accept stream
  exception_status_known :
  assume property (@(posedge clk)
      !(gx_nfa_ae_valid && gx_nfa_ae_kind == AE_EXC) || gx_nfa_ae_status == 2'd1 ||
      gx_nfa_ae_status == 2'd2);

  // Count the documents whose end was taken and whose header has not left
  logic       event_take;
  logic       word_take;
  logic       header_take;
  logic       body_take;
  logic       doc_end_take;
  logic [3:0] open_docs = '0;
  assign event_take = rst_n && gx_nfa_ae_valid && gx_res_ae_ready;
  assign doc_end_take = event_take && gx_nfa_ae_kind == AE_DOC_END;
  assign word_take = rst_n && m_axis_tvalid && m_axis_tready;

  always @(posedge clk) open_docs <= open_docs + 4'(doc_end_take) - 4'(header_take);

  // Choose a witness document on its first event when the free input pick is high. The
  // headers still owed at that point come first, so the witness header is the one that
  // leaves when none is owed any more.
  logic        pick;
  logic        doc_started = 1'b0;
  logic        witness_chosen = 1'b0;
  logic        witness_ended = 1'b0;
  logic        witness_out = 1'b0;
  logic [ 3:0] witness_ahead = '0;
  logic        witness_accept = 1'b0;
  logic        witness_fail = 1'b0;
  logic [ 1:0] witness_status = '0;
  logic [ 3:0] witness_code = '0;
  logic [24:0] witness_off = '0;
  logic        witness_start;
  logic        witness_event;
  logic        witness_header;
  logic        witness_done;
  assign witness_start  = event_take && !doc_started && !witness_chosen && pick;
  assign witness_event  = event_take && (witness_start || (witness_chosen && !witness_ended));
  assign witness_header = header_take && witness_chosen && !witness_out && witness_ahead == 4'd0;

  always @(posedge clk) begin
    if (event_take) doc_started <= gx_nfa_ae_kind != AE_DOC_END;
    if (witness_done) begin
      witness_chosen <= 1'b0;
      witness_ended  <= 1'b0;
      witness_out    <= 1'b0;
      witness_accept <= 1'b0;
      witness_fail   <= 1'b0;
    end else begin
      if (witness_start) begin
        witness_chosen <= 1'b1;
        witness_ahead  <= open_docs - 4'(header_take);
      end else if (header_take && witness_ahead != 4'd0) begin
        witness_ahead <= witness_ahead - 4'd1;
      end
      if (witness_event) begin
        if (gx_nfa_ae_kind == AE_ACCEPT) witness_accept <= 1'b1;
        if (gx_nfa_ae_kind == AE_DOC_END) witness_ended <= 1'b1;
        if (gx_nfa_ae_kind == AE_EXC && !witness_fail) begin
          witness_fail   <= 1'b1;
          witness_status <= gx_nfa_ae_status;
          witness_code   <= gx_nfa_ae_code;
          witness_off    <= gx_nfa_ae_off;
        end
      end
      if (witness_header) witness_out <= 1'b1;
    end
  end

  // Follow the packets on the output
  logic                in_packet = 1'b0;
  logic [SEQ_BITS-1:0] headers = '0;
  logic                packet_ok = 1'b0;
  logic [        12:0] packet_count = '0;
  logic [        12:0] ids_sent = '0;
  logic [        12:0] ids_after;
  logic [        15:0] last_id = '0;
  logic                ok_word;
  logic                fail_word;
  logic [        15:0] low_id;
  logic [        15:0] high_id;
  logic [         1:0] header_status;
  logic [        12:0] header_field;
  assign header_take = word_take && !in_packet;
  assign body_take = word_take && in_packet;
  assign ok_word = body_take && packet_ok;
  assign fail_word = body_take && !packet_ok;
  assign low_id = m_axis_tdata[15:0];
  assign high_id = m_axis_tdata[31:16];
  assign header_status = m_axis_tdata[17:16];
  assign header_field = m_axis_tdata[30:18];
  assign ids_after = ids_sent + ((high_id == ID_PAD) ? 13'd1 : 13'd2);
  assign witness_done = word_take && m_axis_tlast && (witness_header || (in_packet && witness_out));

  always @(posedge clk) begin
    if (header_take) begin
      headers      <= headers + 1'b1;
      in_packet    <= !m_axis_tlast;
      packet_ok    <= header_status == ST_OK;
      packet_count <= header_field;
      ids_sent     <= '0;
    end else if (body_take) begin
      in_packet <= !m_axis_tlast;
      ids_sent  <= ids_after;
      last_id   <= (high_id == ID_PAD) ? low_id : high_id;
    end
  end

  // Relate the packet the monitor follows to the words queued inside the unit. Each
  // queued word is a header exactly when the word before it was the last of its packet,
  // and the words not yet formed start with a header only outside a packet. The order
  // checks below are conjoined with this, so the solver has it as a lemma.
  logic framing_ok;
  always @(*) begin
    logic [1:0] slot;
    logic       next_head;
    logic       form_head;
    form_head = gx_res_out_state_q == 2'd0 || gx_res_out_state_q == 2'd3;
    framing_ok = gx_res_of_used_q <= 3'd4 &&
        gx_res_of_wr_q - gx_res_of_rd_q == gx_res_of_used_q[1:0];
    if (gx_res_y_valid_q) framing_ok = framing_ok && gx_res_y_last_q == form_head;
    for (int i = 0; i < 4; i++) begin
      slot = gx_res_of_rd_q + 2'(i);
      if (i + 1 < 4 && 3'(i + 1) < gx_res_of_used_q) begin
        next_head = gx_res_of_head[slot+2'd1];
      end else begin
        next_head = gx_res_y_valid_q ? gx_res_y_head_q : form_head;
      end
      if (3'(i) < gx_res_of_used_q) framing_ok = framing_ok && gx_res_of_last[slot] == next_head;
    end
    next_head = (gx_res_of_used_q != 3'd0) ? gx_res_of_head[gx_res_of_rd_q] :
        (gx_res_y_valid_q ? gx_res_y_head_q : form_head);
    framing_ok = framing_ok && in_packet == !next_head;
  end

  packet_framing :
  assert property (@(posedge clk) !rst_n || framing_ok);

  // Count the documents inside the unit: ends on their way to the issuer, closed buffers
  // waiting for their last items, buffers waiting for the walk and headers queued for output. Give the
  // sequence number of every queued header, and show that a violation status is never
  // 3 wherever it is held. These are lemmas for the checks below.
  logic docs_ok;
  logic seq_ok;
  logic status_ok;
  always @(*) begin
    logic [         3:0] held_docs;
    logic [SEQ_BITS-1:0] next_seq;
    logic [         1:0] slot;
    held_docs = 4'(gx_res_p1_end) + 4'(gx_res_p2_end) + 4'(gx_res_closed_q[0]) +
        4'(gx_res_closed_q[1]) +
        4'(gx_res_doc_ready_q[0]) + 4'(gx_res_doc_ready_q[1]);
    for (int i = 0; i < 4; i++) begin
      slot = gx_res_ef_rd_q + 2'(i);
      if (3'(i) < gx_res_ef_used_q) held_docs = held_docs + 4'(gx_res_ef_end[slot]);
    end
    next_seq = headers;
    seq_ok   = 1'b1;
    for (int i = 0; i < 4; i++) begin
      slot = gx_res_of_rd_q + 2'(i);
      if (3'(i) < gx_res_of_used_q && gx_res_of_head[slot]) begin
        seq_ok = seq_ok && gx_res_of_seq[16*slot+:16] == 16'(next_seq);
        next_seq = next_seq + 1'b1;
        held_docs = held_docs + 4'd1;
      end
    end
    if (gx_res_y_valid_q && gx_res_y_head_q) begin
      seq_ok = seq_ok && gx_res_y_seq == 16'(next_seq);
      next_seq = next_seq + 1'b1;
      held_docs = held_docs + 4'd1;
    end
    seq_ok = seq_ok && gx_res_seq_q == next_seq;
    status_ok = !gx_res_p1_bad && !gx_res_p2_bad && gx_res_fail_bad == 2'b00 && !gx_res_y_bad;
    for (int i = 0; i < 4; i++) begin
      slot = gx_res_ef_rd_q + 2'(i);
      if (3'(i) < gx_res_ef_used_q) status_ok = status_ok && !gx_res_ef_bad[slot];
      slot = gx_res_of_rd_q + 2'(i);
      if (3'(i) < gx_res_of_used_q) status_ok = status_ok && !gx_res_of_bad[slot];
    end
    docs_ok = gx_res_ef_used_q <= 3'd4 &&
        gx_res_ef_wr_q - gx_res_ef_rd_q == gx_res_ef_used_q[1:0] && held_docs == open_docs &&
        3'(gx_res_ef_used_q) + 3'(gx_res_p1_valid_q) + 3'(gx_res_p2_valid_q) <= 3'd4;

    // A list part way is the head event, an accept, and its buffer is free
    if (gx_res_iss_state_q) begin
      docs_ok = docs_ok && gx_res_ef_used_q != 3'd0 && gx_res_head_accept &&
          !gx_res_busy_q[gx_res_iss_buf_q] && gx_res_iss_left_q != 7'd0;
    end

    // Each busy buffer holds one document: closed, handed over or walked
    for (int b = 0; b < 2; b++) begin
      logic [2:0] stages;
      stages = 3'(gx_res_doc_ready_q[b]) +
          3'(gx_res_walk_buf == 1'(b) && gx_res_out_state_q != 2'd0);
      stages = stages + 3'(gx_res_closed_q[b]);
      docs_ok = docs_ok && stages == 3'(gx_res_busy_q[b]);
    end
  end

  // Check one packet per document, in document order
  logic framing_lemma;
  logic seq_lemma;
  logic docs_lemma;
  logic status_lemma;
  assign framing_lemma = !rst_n || framing_ok;
  assign seq_lemma = !rst_n || (framing_ok && seq_ok);
  assign docs_lemma = !rst_n || (framing_ok && docs_ok);
  assign status_lemma = !rst_n || (framing_ok && status_ok);

  packet_in_order :
  assert property (@(posedge clk)
      seq_lemma && (!header_take || m_axis_tdata[15:0] == 16'(headers)));

  packet_has_document :
  assert property (@(posedge clk) docs_lemma && (!header_take || open_docs != 4'd0));

  packet_documents_bounded :
  assert property (@(posedge clk) docs_lemma && open_docs <= 4'd12);

  idle_all_answered :
  assert property (@(posedge clk)
      docs_lemma && (!rst_n || !gx_res_idle || (open_docs == 4'd0 && !in_packet)));

  header_known_status :
  assert property (@(posedge clk)
      status_lemma && (!header_take || (header_status != 2'd3 && !m_axis_tdata[31])));

  header_fail_shape :
  assert property (@(posedge clk) framing_lemma && (!header_take || header_status == ST_OK ||
      (!m_axis_tlast && header_field[12:4] == 9'd0)));

  ids_header_last :
  assert property (@(posedge clk) framing_lemma && (!header_take || header_status != ST_OK ||
      (m_axis_tlast == (header_field == 13'd0))));

  offset_word_shape :
  assert property (@(posedge clk)
      framing_lemma && (!fail_word || (m_axis_tlast && m_axis_tdata[31:25] == 7'd0)));

  witness_header_after_end :
  assert property (@(posedge clk) !witness_header || witness_ended);

  witness_status_kept :
  assert property (@(posedge clk)
      !witness_header ||
      (witness_fail ? (header_status == witness_status && header_field[3:0] == witness_code) :
       header_status == ST_OK));

  witness_offset_kept :
  assert property (@(posedge clk) !(fail_word && witness_out) || m_axis_tdata[24:0] == witness_off);

  // Check ascending IDs and a count equal to the IDs sent
  ids_ascending :
  assert property (@(posedge clk) !ok_word || ids_sent == 13'd0 || low_id > last_id);

  pair_ascending :
  assert property (@(posedge clk)
      !ok_word || (high_id == ID_PAD ? m_axis_tlast : high_id > low_id));

  low_id_real :
  assert property (@(posedge clk) !ok_word || low_id != ID_PAD);

  count_matches_ids :
  assert property (@(posedge clk)
      !ok_word || (m_axis_tlast ? ids_after == packet_count : ids_after < packet_count));

  // Check that the two buffers never mix documents: an empty document gets no ID, and no
  // fill access reaches a buffer once it is handed to the walk
  logic [1:0] handed;
  assign handed[0] = gx_res_doc_ready_q[0] || (!gx_res_walk_buf && gx_res_out_state_q != 2'd0);
  assign handed[1] = gx_res_doc_ready_q[1] || (gx_res_walk_buf && gx_res_out_state_q != 2'd0);

  witness_empty_document :
  assert property (@(posedge clk)
      !(witness_header && !witness_fail && !witness_accept) ||
      (header_field == 13'd0 && m_axis_tlast));

  fill_read_apart :
  assert property (@(posedge clk) !rst_n || !gx_res_u0_item || !handed[gx_res_q2_buf_q]);

  fill_write_apart :
  assert property (@(posedge clk) !rst_n || !gx_res_u2_write || !handed[gx_res_u2_buf_q]);

  count_apart :
  assert property (@(posedge clk) !rst_n || !gx_res_u4_valid_q || !handed[gx_res_u4_buf_q]);

  // A buffer starts each document clean: no summary bit, no count and no item on its way
  logic start_clean;
  always @(*) begin
    start_clean = !gx_res_sum_any[gx_res_iss_buf_q] && !gx_res_count_any[gx_res_iss_buf_q];
    for (int k = 0; k < 6; k++) begin
      if (gx_res_items[k] && gx_res_item_bufs[k] == gx_res_iss_buf_q) start_clean = 1'b0;
    end
  end

  fill_starts_clean :
  assert property (@(posedge clk)
      !rst_n || gx_res_iss_open_q || gx_res_busy_q[gx_res_iss_buf_q] || start_clean);

  // Reach a packet with two ID words, a failed packet, and an empty document whose buffer
  // held IDs of an earlier document
  logic ids_seen = 1'b0;
  always @(posedge clk) if (ok_word) ids_seen <= 1'b1;

  empty_after_ids :
  cover property (@(posedge clk)
      witness_header && !witness_fail && !witness_accept && ids_seen && headers == SEQ_BITS'(2));

  packet_two_words :
  cover property (@(posedge clk) ok_word && ids_sent == 13'd2 && m_axis_tlast);

  packet_failed :
  cover property (@(posedge clk) fail_word && witness_out && headers == SEQ_BITS'(2));

endmodule

bind gx_res gx_res_props #(
    .SEQ_BITS(SEQ_BITS)
) u_gx_res_props (
    .clk(clk),
    .rst_n(rst_n),
    .gx_nfa_ae_valid(gx_nfa_ae_valid),
    .gx_nfa_ae_kind(gx_nfa_ae_kind),
    .gx_nfa_ae_off(gx_nfa_ae_off),
    .gx_nfa_ae_status(gx_nfa_ae_status),
    .gx_nfa_ae_code(gx_nfa_ae_code),
    .gx_res_ae_ready(gx_res_ae_ready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .gx_csr_tbl_req(gx_csr_tbl_req),
    .gx_res_idle(gx_res_idle),
    .gx_res_doc_ready_q(gx_res_doc_ready_q),
    .gx_res_walk_buf(gx_res_walk_buf),
    .gx_res_out_state_q(u_out.gx_res_out_state_q),
    .gx_res_u0_item(gx_res_u0_item),
    .gx_res_q2_buf_q(gx_res_q2_buf_q),
    .gx_res_u2_write(gx_res_u2_write),
    .gx_res_u2_buf_q(gx_res_u2_buf_q),
    .gx_res_u4_valid_q(gx_res_u4_valid_q),
    .gx_res_u4_buf_q(gx_res_u4_buf_q),
    .gx_res_iss_open_q(gx_res_iss_open_q),
    .gx_res_iss_buf_q(gx_res_iss_buf_q),
    .gx_res_sum_any({gx_res_sum_q[1] != '0, gx_res_sum_q[0] != '0}),
    .gx_res_count_any({gx_res_count_q[1] != '0, gx_res_count_q[0] != '0}),
    .gx_res_items({
      gx_res_u4_valid_q,
      gx_res_u3_valid_q,
      gx_res_u2_valid_q,
      gx_res_u1_valid_q,
      gx_res_q2_valid_q,
      gx_res_q1_valid_q
    }),
    .gx_res_item_bufs({
      gx_res_u4_buf_q,
      gx_res_u3_buf_q,
      gx_res_u2_buf_q,
      gx_res_u1_buf_q,
      gx_res_q2_buf_q,
      gx_res_q1_buf_q
    }),
    .gx_res_of_used_q(u_out.gx_res_of_used_q),
    .gx_res_of_rd_q(u_out.gx_res_of_rd_q),
    .gx_res_of_wr_q(u_out.gx_res_of_wr_q),
    .gx_res_of_head({
      u_out.gx_res_of_head_q[3],
      u_out.gx_res_of_head_q[2],
      u_out.gx_res_of_head_q[1],
      u_out.gx_res_of_head_q[0]
    }),
    .gx_res_of_last({
      u_out.gx_res_of_last_q[3],
      u_out.gx_res_of_last_q[2],
      u_out.gx_res_of_last_q[1],
      u_out.gx_res_of_last_q[0]
    }),
    .gx_res_y_valid_q(u_out.gx_res_y_valid_q),
    .gx_res_y_head_q(u_out.gx_res_y_head_q),
    .gx_res_y_last_q(u_out.gx_res_y_last_q),
    .gx_res_y_seq(u_out.gx_res_y_data_q[15:0]),
    .gx_res_of_seq({
      u_out.gx_res_of_data_q[3][15:0],
      u_out.gx_res_of_data_q[2][15:0],
      u_out.gx_res_of_data_q[1][15:0],
      u_out.gx_res_of_data_q[0][15:0]
    }),
    .gx_res_seq_q(u_out.gx_res_seq_q),
    .gx_res_p1_end(gx_res_p1_valid_q && gx_res_p1_kind_q == GX_AE_DOC_END),
    .gx_res_p2_end(gx_res_p2_valid_q && gx_res_p2_kind_q == GX_AE_DOC_END),
    .gx_res_ef_end({
      gx_res_ef_kind_q[3] == GX_AE_DOC_END,
      gx_res_ef_kind_q[2] == GX_AE_DOC_END,
      gx_res_ef_kind_q[1] == GX_AE_DOC_END,
      gx_res_ef_kind_q[0] == GX_AE_DOC_END
    }),
    .gx_res_ef_rd_q(gx_res_ef_rd_q),
    .gx_res_ef_wr_q(gx_res_ef_wr_q),
    .gx_res_ef_used_q(gx_res_ef_used_q),
    .gx_res_closed_q(gx_res_closed_q),
    .gx_res_p1_valid_q(gx_res_p1_valid_q),
    .gx_res_p2_valid_q(gx_res_p2_valid_q),
    .gx_res_busy_q(gx_res_busy_q),
    .gx_res_iss_state_q(gx_res_iss_state_q),
    .gx_res_head_accept(gx_res_head_kind == GX_AE_ACCEPT),
    .gx_res_iss_left_q(gx_res_iss_left_q),
    .gx_res_p1_bad     (gx_res_p1_valid_q && gx_res_p1_kind_q == GX_AE_EXC &&
        (gx_res_p1_status_q == 2'd0 || gx_res_p1_status_q == 2'd3)),
    .gx_res_p2_bad     (gx_res_p2_valid_q && gx_res_p2_kind_q == GX_AE_EXC &&
        (gx_res_p2_status_q == 2'd0 || gx_res_p2_status_q == 2'd3)),
    .gx_res_ef_bad({
      gx_res_ef_kind_q[3] == GX_AE_EXC &&
          (gx_res_ef_status_q[3] == 2'd0 || gx_res_ef_status_q[3] == 2'd3),
      gx_res_ef_kind_q[2] == GX_AE_EXC &&
          (gx_res_ef_status_q[2] == 2'd0 || gx_res_ef_status_q[2] == 2'd3),
      gx_res_ef_kind_q[1] == GX_AE_EXC &&
          (gx_res_ef_status_q[1] == 2'd0 || gx_res_ef_status_q[1] == 2'd3),
      gx_res_ef_kind_q[0] == GX_AE_EXC &&
          (gx_res_ef_status_q[0] == 2'd0 || gx_res_ef_status_q[0] == 2'd3)
    }),
    .gx_res_fail_bad({
      gx_res_fail_q[1] && (gx_res_fail_status_q[1] == 2'd0 || gx_res_fail_status_q[1] == 2'd3),
      gx_res_fail_q[0] && (gx_res_fail_status_q[0] == 2'd0 || gx_res_fail_status_q[0] == 2'd3)
    }),
    .gx_res_of_bad({
      u_out.gx_res_of_head_q[3] &&
          (u_out.gx_res_of_data_q[3][31] || u_out.gx_res_of_data_q[3][17:16] == 2'd3),
      u_out.gx_res_of_head_q[2] &&
          (u_out.gx_res_of_data_q[2][31] || u_out.gx_res_of_data_q[2][17:16] == 2'd3),
      u_out.gx_res_of_head_q[1] &&
          (u_out.gx_res_of_data_q[1][31] || u_out.gx_res_of_data_q[1][17:16] == 2'd3),
      u_out.gx_res_of_head_q[0] &&
          (u_out.gx_res_of_data_q[0][31] || u_out.gx_res_of_data_q[0][17:16] == 2'd3)
    }),
    .gx_res_y_bad      (u_out.gx_res_y_valid_q && u_out.gx_res_y_head_q &&
        (u_out.gx_res_y_data_q[31] || u_out.gx_res_y_data_q[17:16] == 2'd3))
);
