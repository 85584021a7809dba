// Checker of the result unit
module gx_res_chk #(
    parameter CNT_W = 13,
    parameter WORD_BITS = 64
) (
    input wire clk,
    input wire rst_n,
    input wire gx_res_ae_ready,
    input wire [31:0] m_axis_tdata,
    input wire m_axis_tlast,
    input wire m_axis_tvalid,
    input wire m_axis_tready,
    input wire gx_res_tbl_ack,
    input wire [511:0] gx_res_tbl_rdata,
    input wire gx_res_ready,
    input wire gx_res_done,
    input wire [1:0] gx_res_done_status,
    input wire [3:0] gx_res_done_code,
    input wire [CNT_W-1:0] gx_res_done_count,
    input wire [2:0] gx_res_ef_used_q,
    input wire gx_res_ef_push,
    input wire gx_res_ef_pop,
    input wire gx_res_iss_state_q,
    input wire gx_res_iss_item,
    input wire gx_res_iss_buf_q,
    input wire [1:0] gx_res_busy_q,
    input wire [6:0] gx_res_iss_left_q,
    input wire gx_res_u0_item,
    input wire gx_res_q2_buf_q,
    input wire gx_res_u2_write,
    input wire gx_res_u2_buf_q,
    input wire [WORD_BITS-1:0] gx_res_u2_mask_q,
    input wire gx_res_walk_buf,
    input wire gx_res_walk_re,
    input wire gx_res_walk_we,
    input wire gx_res_sweep_q,
    input wire [2:0] gx_res_wf_used_q,
    input wire gx_res_wf_push,
    input wire gx_res_wf_pop,
    input wire [2:0] gx_res_of_used_q,
    input wire gx_res_of_push,
    input wire [1:0] gx_res_out_state_q,
    input wire [1:0] gx_res_closed_q,
    input wire [1:0] gx_res_items_of,
    input wire [1:0] gx_res_doc_ready_q
);

  localparam ISS_REST = 1'b1;
  localparam [1:0] OUT_IDLE = 2'd0;

  // Output stream handshake
  res_axis_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("gx_res_chk: tvalid dropped before tready");

  res_axis_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("gx_res_chk: tdata changed while waiting");

  res_done_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_done |-> (gx_res_done_status == 2'd0) ? gx_res_done_code == 4'd0 :
      gx_res_done_count == '0)
  else $error("gx_res_chk: done pulse mixes a count and a code");

  res_header_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) gx_res_done |-> gx_res_done_status != 2'd3)
  else $error("gx_res_chk: header with a reserved status");

  // Nothing taken or sent before the sweep is done
  res_no_input_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !gx_res_ready |-> !gx_res_ae_ready)
  else $error("gx_res_chk: input ready during the sweep");

  res_no_output_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !gx_res_ready |-> !m_axis_tvalid)
  else $error("gx_res_chk: output valid during the sweep");

  // Table bus
  res_tbl_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gx_res_tbl_ack |=> !gx_res_tbl_ack)
  else $error("gx_res_chk: table ack longer than one cycle");

  res_tbl_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !gx_res_tbl_ack |-> gx_res_tbl_rdata == 512'd0)
  else $error("gx_res_chk: table read data without ack");

  // FIFOs
  res_ef_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_ef_push && !gx_res_ef_pop |-> gx_res_ef_used_q < 3'd4)
  else $error("gx_res_chk: event FIFO overflow");

  res_ef_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_res_ef_pop |-> gx_res_ef_used_q != 3'd0)
  else $error("gx_res_chk: event FIFO underflow");

  res_wf_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_wf_push && !gx_res_wf_pop |-> gx_res_wf_used_q < 3'd4)
  else $error("gx_res_chk: word FIFO overflow");

  res_wf_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_res_wf_pop |-> gx_res_wf_used_q != 3'd0)
  else $error("gx_res_chk: word FIFO underflow");

  res_of_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_res_of_push && !(m_axis_tvalid && m_axis_tready) |-> gx_res_of_used_q < 3'd4)
  else $error("gx_res_chk: output FIFO overflow");

  // Buffers: the fill and the walk never share one, and a busy buffer takes no item
  res_fill_read_not_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_u0_item && (gx_res_walk_re || gx_res_walk_we) |-> gx_res_q2_buf_q != gx_res_walk_buf)
  else $error("gx_res_chk: fill read on the buffer being walked");

  res_fill_write_not_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_u2_write && (gx_res_walk_re || gx_res_walk_we) |-> gx_res_u2_buf_q != gx_res_walk_buf)
  else $error("gx_res_chk: fill write on the buffer being walked");

  res_issue_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_iss_item |-> !gx_res_busy_q[gx_res_iss_buf_q])
  else $error("gx_res_chk: item issued to a busy buffer");

  res_write_sets_bits :
  assert property (@(posedge clk) disable iff (!rst_n) gx_res_u2_write |-> gx_res_u2_mask_q != '0)
  else $error("gx_res_chk: summary bit set by an empty mask");

  res_no_access_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_sweep_q |-> !gx_res_u0_item && !gx_res_u2_write && !gx_res_walk_re && !gx_res_walk_we)
  else $error("gx_res_chk: bitmap access during the sweep");

  // The issuer never waits while it holds an event for a free buffer
  res_issue_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_ef_used_q != 3'd0 && !gx_res_busy_q[gx_res_iss_buf_q] |->
      gx_res_iss_item || gx_res_ef_pop)
  else $error("gx_res_chk: issue bubble with an event waiting");

  res_list_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_iss_state_q == ISS_REST |-> gx_res_iss_left_q != 7'd0)
  else $error("gx_res_chk: list issued past its last item");

  // A closed buffer is busy and takes no item, and is handed over only once its items are
  // counted
  res_closed_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (gx_res_closed_q & ~gx_res_busy_q) == 2'b00)
  else $error("gx_res_chk: closed buffer not busy");

  res_closed_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_iss_item |-> !gx_res_closed_q[gx_res_iss_buf_q])
  else $error("gx_res_chk: item issued to a closed buffer");

  res_hand_after_items :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gx_res_doc_ready_q & ~$past(gx_res_doc_ready_q) & $past(gx_res_items_of)) == 2'b00)
  else $error("gx_res_chk: buffer handed over with an item still on its way");

  // The walk touches its buffer only while a packet is under way
  res_walk_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_res_walk_we |-> gx_res_out_state_q != OUT_IDLE)
  else $error("gx_res_chk: walk outside a packet");

endmodule

bind gx_res gx_res_chk #(
    .CNT_W    (GX_CNT_W),
    .WORD_BITS(WORD_BITS)
) u_gx_res_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .gx_res_ae_ready   (gx_res_ae_ready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tlast      (m_axis_tlast),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .gx_res_tbl_ack    (gx_res_tbl_ack),
    .gx_res_tbl_rdata  (gx_res_tbl_rdata),
    .gx_res_ready      (gx_res_ready),
    .gx_res_done       (gx_res_done),
    .gx_res_done_status(gx_res_done_status),
    .gx_res_done_code  (gx_res_done_code),
    .gx_res_done_count (gx_res_done_count),
    .gx_res_ef_used_q  (gx_res_ef_used_q),
    .gx_res_ef_push    (gx_res_ef_push),
    .gx_res_ef_pop     (gx_res_ef_pop),
    .gx_res_iss_state_q(gx_res_iss_state_q),
    .gx_res_iss_item   (gx_res_iss_item),
    .gx_res_iss_buf_q  (gx_res_iss_buf_q),
    .gx_res_busy_q     (gx_res_busy_q),
    .gx_res_iss_left_q (gx_res_iss_left_q),
    .gx_res_u0_item    (gx_res_u0_item),
    .gx_res_q2_buf_q   (gx_res_q2_buf_q),
    .gx_res_u2_write   (gx_res_u2_write),
    .gx_res_u2_buf_q   (gx_res_u2_buf_q),
    .gx_res_u2_mask_q  (gx_res_u2_mask_q),
    .gx_res_walk_buf   (gx_res_walk_buf),
    .gx_res_walk_re    (gx_res_walk_re),
    .gx_res_walk_we    (gx_res_walk_we),
    .gx_res_sweep_q    (gx_res_sweep_q),
    .gx_res_wf_used_q  (u_out.gx_res_wf_used_q),
    .gx_res_wf_push    (u_out.gx_res_s2_valid_q),
    .gx_res_wf_pop     (u_out.gx_res_wf_pop),
    .gx_res_of_used_q  (u_out.gx_res_of_used_q),
    .gx_res_of_push    (u_out.gx_res_of_push),
    .gx_res_out_state_q(u_out.gx_res_out_state_q),
    .gx_res_closed_q   (gx_res_closed_q),
    .gx_res_items_of   (gx_res_items_of),
    .gx_res_doc_ready_q(gx_res_doc_ready_q)
);
