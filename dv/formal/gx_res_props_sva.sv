// Result unit packet order and content properties
module gx_res_props_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        gx_nfa_ae_valid,
    input logic [ 1:0] gx_nfa_ae_kind,
    input logic [24:0] gx_nfa_ae_off,
    input logic [ 1:0] gx_nfa_ae_status,
    input logic [ 3:0] gx_nfa_ae_code,
    input logic        gx_res_ae_ready,
    input logic [31:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        gx_res_idle,
    input logic [ 1:0] gx_res_doc_ready_q,
    input logic        gx_res_walk_buf,
    input logic [ 1:0] gx_res_out_state_q,
    input logic        gx_res_u0_item,
    input logic        gx_res_q2_buf_q,
    input logic        gx_res_u2_write,
    input logic        gx_res_u2_buf_q,
    input logic        gx_res_u4_valid_q,
    input logic        gx_res_u4_buf_q,
    input logic        gx_res_iss_open_q,
    input logic        gx_res_iss_buf_q,
    input logic [ 1:0] gx_res_sum_any,
    input logic [ 1:0] gx_res_count_any,
    input logic [ 5:0] gx_res_items,
    input logic [ 5:0] gx_res_item_bufs,
    input logic [ 2:0] gx_res_of_used_q,
    input logic [ 1:0] gx_res_of_rd_q,
    input logic [ 1:0] gx_res_of_wr_q,
    input logic [ 3:0] gx_res_of_head,
    input logic [ 3:0] gx_res_of_last,
    input logic        gx_res_y_valid_q,
    input logic        gx_res_y_head_q,
    input logic        gx_res_y_last_q,
    input logic [15:0] gx_res_y_seq,
    input logic [63:0] gx_res_of_seq,
    input logic [15:0] gx_res_seq_q,
    input logic        gx_res_p1_end,
    input logic        gx_res_p2_end,
    input logic [ 3:0] gx_res_ef_end,
    input logic [ 1:0] gx_res_ef_rd_q,
    input logic [ 1:0] gx_res_ef_wr_q,
    input logic [ 2:0] gx_res_ef_used_q,
    input logic [ 1:0] gx_res_closed_q,
    input logic        gx_res_p1_bad,
    input logic        gx_res_p2_bad,
    input logic [ 3:0] gx_res_ef_bad,
    input logic [ 1:0] gx_res_fail_bad,
    input logic [ 3:0] gx_res_of_bad,
    input logic        gx_res_y_bad,
    input logic        gx_res_p1_valid_q,
    input logic        gx_res_p2_valid_q,
    input logic [ 1:0] gx_res_busy_q,
    input logic        gx_res_iss_state_q,
    input logic        gx_res_head_accept,
    input logic [ 6:0] gx_res_iss_left_q
);

  localparam logic [1:0] AE_ACCEPT = 2'd1;
  localparam logic [1:0] AE_DOC_END = 2'd2;
  localparam logic [1:0] AE_EXC = 2'd3;
  localparam logic [1:0] ST_OK = 2'd0;
  localparam logic [15:0] ID_PAD = 16'hFFFF;

  typedef struct packed {
    logic        accept;
    logic        fail;
    logic [1:0]  status;
    logic [3:0]  code;
    logic [24:0] off;
  } doc_t;

  // Record every document's events as they are taken, the simulator's stand-in for the
  // proof's witness document
  doc_t        open_doc;
  doc_t        docs                                                         [$];
  doc_t        packet_doc;
  logic [15:0] docs_in;
  wire         event_take = gx_nfa_ae_valid && gx_res_ae_ready;

  // Follow the packets on the output
  logic        in_packet;
  logic [15:0] headers;
  logic        packet_ok;
  logic [12:0] packet_count;
  logic [12:0] ids_sent;
  logic [15:0] last_id;
  wire         word_take = m_axis_tvalid && m_axis_tready;
  wire         header_take = word_take && !in_packet;
  wire         body_take = word_take && in_packet;
  wire         ok_word = body_take && packet_ok;
  wire         fail_word = body_take && !packet_ok;
  wire  [15:0] low_id = m_axis_tdata[15:0];
  wire  [15:0] high_id = m_axis_tdata[31:16];
  wire  [ 1:0] header_status = m_axis_tdata[17:16];
  wire  [12:0] header_field = m_axis_tdata[30:18];
  wire  [12:0] ids_after = ids_sent + ((high_id == ID_PAD) ? 13'd1 : 13'd2);
  doc_t        head_doc;
  logic [ 3:0] open_docs;

  // Read the document queue in a process, as a queue is not allowed in a net
  always_comb begin
    open_docs = 4'(docs.size());
    head_doc  = (docs.size() != 0) ? docs[0] : '0;
  end

  // Push each document at its end and pop it at its header, in one process
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_doc <= '0;
      docs_in  <= '0;
      docs.delete();
      in_packet    <= 1'b0;
      headers      <= '0;
      packet_ok    <= 1'b0;
      packet_count <= '0;
      ids_sent     <= '0;
      last_id      <= '0;
      packet_doc   <= '0;
    end else begin
      if (header_take) begin
        headers      <= headers + 16'd1;
        in_packet    <= !m_axis_tlast;
        packet_ok    <= header_status == ST_OK;
        packet_count <= header_field;
        ids_sent     <= '0;
        packet_doc   <= head_doc;
        if (docs.size() != 0) void'(docs.pop_front());
      end else if (body_take) begin
        in_packet <= !m_axis_tlast;
        ids_sent  <= ids_after;
        last_id   <= (high_id == ID_PAD) ? low_id : high_id;
      end
      if (event_take) begin
        if (gx_nfa_ae_kind == AE_ACCEPT) open_doc.accept <= 1'b1;
        if (gx_nfa_ae_kind == AE_EXC && !open_doc.fail) begin
          open_doc.fail   <= 1'b1;
          open_doc.status <= gx_nfa_ae_status;
          open_doc.code   <= gx_nfa_ae_code;
          open_doc.off    <= gx_nfa_ae_off;
        end
        if (gx_nfa_ae_kind == AE_DOC_END) begin
          docs.push_back(open_doc);
          open_doc <= '0;
          docs_in  <= docs_in + 16'd1;
        end
      end
    end
  end

  // Each queued word is a header exactly when the word before it was the last of its
  // packet, and the words not yet formed start with a header only outside a packet
  logic framing_ok;
  always_comb begin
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
  assert property (@(posedge clk) disable iff (!rst_n) framing_ok)
  else $error("gx_res_props: queued words out of step with the packet framing");

  // Count the documents inside the unit: ends on their way to the issuer, closed buffers
  // waiting for their last items, buffers waiting for the walk and headers queued for output. Give the
  // sequence number of every queued header, and show that a violation status is never
  // 3 wherever it is held. The proof needs these as lemmas.
  logic docs_ok;
  logic seq_ok;
  logic status_ok;
  always_comb begin
    logic [ 3:0] held_docs;
    logic [15:0] next_seq;
    logic [ 1:0] slot;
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

  packet_documents_counted :
  assert property (@(posedge clk) disable iff (!rst_n) docs_ok)
  else $error("gx_res_props: documents inside the unit differ from those owed a packet");

  packet_sequence_queued :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ok)
  else $error("gx_res_props: queued header out of sequence");

  header_status_held :
  assert property (@(posedge clk) disable iff (!rst_n) status_ok)
  else $error("gx_res_props: reserved violation status held");

  // One packet per document, in document order
  packet_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) header_take |-> low_id == headers)
  else $error("gx_res_props: header out of sequence");

  packet_has_document :
  assert property (@(posedge clk) disable iff (!rst_n) header_take |-> docs_in != headers)
  else $error("gx_res_props: packet with no document");

  packet_documents_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) open_docs <= 12)
  else $error("gx_res_props: more than 12 documents owed a packet");

  idle_all_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_idle |-> docs_in == headers && !in_packet)
  else $error("gx_res_props: idle with a document unanswered");

  header_known_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_take |-> header_status != 2'd3 && !m_axis_tdata[31])
  else $error("gx_res_props: header with a reserved status or bit");

  header_fail_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_take && header_status != ST_OK |-> !m_axis_tlast && header_field[12:4] == 9'd0)
  else $error("gx_res_props: failed header shape");

  ids_header_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_take && header_status == ST_OK |-> m_axis_tlast == (header_field == 13'd0))
  else $error("gx_res_props: OK header with the wrong tlast");

  offset_word_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_word |-> m_axis_tlast && m_axis_tdata[31:25] == 7'd0)
  else $error("gx_res_props: offset word shape");

  document_status_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_take |-> (head_doc.fail ?
      header_status == head_doc.status && header_field[3:0] == head_doc.code :
      header_status == ST_OK))
  else $error("gx_res_props: header status differs from the document's first violation");

  document_offset_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_word |-> m_axis_tdata[24:0] == packet_doc.off)
  else $error("gx_res_props: offset differs from the document's first violation");

  // Ascending IDs and a count equal to the IDs sent
  ids_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ok_word && ids_sent != 13'd0 |-> low_id > last_id)
  else $error("gx_res_props: IDs not ascending across words");

  pair_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ok_word |-> (high_id == ID_PAD ? m_axis_tlast : high_id > low_id))
  else $error("gx_res_props: IDs not ascending within a word");

  low_id_real :
  assert property (@(posedge clk) disable iff (!rst_n) ok_word |-> low_id != ID_PAD)
  else $error("gx_res_props: padding in the low half");

  count_matches_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      ok_word |-> (m_axis_tlast ? ids_after == packet_count : ids_after < packet_count))
  else $error("gx_res_props: header count differs from the IDs sent");

  // The two buffers never mix documents
  wire [1:0] handed = {
    gx_res_doc_ready_q[1] || (gx_res_walk_buf && gx_res_out_state_q != 2'd0),
    gx_res_doc_ready_q[0] || (!gx_res_walk_buf && gx_res_out_state_q != 2'd0)
  };

  document_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_take && !head_doc.fail && !head_doc.accept |-> header_field == 13'd0 && m_axis_tlast)
  else $error("gx_res_props: IDs in a document with no accept");

  fill_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n) gx_res_u0_item |-> !handed[gx_res_q2_buf_q])
  else $error("gx_res_props: fill read of a handed-over buffer");

  fill_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) gx_res_u2_write |-> !handed[gx_res_u2_buf_q])
  else $error("gx_res_props: fill write of a handed-over buffer");

  count_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_u4_valid_q |-> !handed[gx_res_u4_buf_q])
  else $error("gx_res_props: count of a handed-over buffer");

  // A buffer starts each document clean: no summary bit, no count and no item on its way
  logic start_clean;
  always_comb begin
    start_clean = !gx_res_sum_any[gx_res_iss_buf_q] && !gx_res_count_any[gx_res_iss_buf_q];
    for (int k = 0; k < 6; k++) begin
      if (gx_res_items[k] && gx_res_item_bufs[k] == gx_res_iss_buf_q) start_clean = 1'b0;
    end
  end

  fill_starts_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gx_res_iss_open_q && !gx_res_busy_q[gx_res_iss_buf_q] |-> start_clean)
  else $error("gx_res_props: document starts on a buffer that is not clean");

endmodule

bind gx_res gx_res_props_sva u_gx_res_props_sva (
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
