// Checker of the name resolver
module gx_sym_chk (
    clk,
    rst_n,
    gx_lex_tok_valid,
    gx_sym_tok_ready,
    gx_lex_tok_data,
    gx_lex_tok_nbytes,
    gx_lex_tok_isval,
    gx_lex_tok_event,
    gx_lex_tok_off,
    gx_lex_tok_status,
    gx_lex_tok_code,
    gx_sym_tok_valid,
    gx_prd_tok_ready,
    gx_sym_tok_data,
    gx_sym_tok_nbytes,
    gx_sym_tok_isval,
    gx_sym_tok_refmask,
    gx_sym_tok_event,
    gx_sym_tok_off,
    gx_sym_tok_status,
    gx_sym_tok_code,
    gx_sym_tok_sym,
    gx_csr_tbl_req,
    gx_csr_tbl_sel,
    gx_sym_tbl_ack,
    gx_sym_tbl_rdata,
    gx_sym_tbl_go,
    gx_sym_credit_ret,
    gx_sym_idle,
    gx_sym_in_name_q,
    gx_sym_len_q,
    gx_sym_ring_we,
    gx_sym_ring_count_q,
    gx_sym_dq_push,
    gx_sym_dq_pop,
    gx_sym_dq_count,
    gx_sym_probe_fire,
    gx_sym_walk_fire,
    gx_sym_cq_push,
    gx_sym_cq_pop,
    gx_sym_cq_count,
    gx_sym_rq_push,
    gx_sym_rq_pop,
    gx_sym_rq_count,
    gx_sym_oq_push,
    gx_sym_oq_pop,
    gx_sym_oq_count,
    gx_sym_check_fire,
    gx_sym_check_start,
    gx_sym_check_skip,
    gx_sym_check_close,
    gx_sym_top_valid_q,
    gx_sym_depth_q,
    gx_sym_attr_count_q,
    gx_sym_bypass,
    gx_sym_pipe_empty,
    gx_sym_front_chk,
    gx_sym_front_level,
    gx_sym_front_grant,
    gx_sym_front_arrive,
    gx_sym_front_count,
    gx_sym_res_chk
);

  `include "gx_params.vh"

  input wire clk;
  // Assertions disable on the reset level, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire gx_lex_tok_valid;
  input wire gx_sym_tok_ready;
  input wire [8*GX_W-1:0] gx_lex_tok_data;
  input wire [2:0] gx_lex_tok_nbytes;
  input wire gx_lex_tok_isval;
  input wire [3:0] gx_lex_tok_event;
  input wire [GX_OFF_W-1:0] gx_lex_tok_off;
  input wire [1:0] gx_lex_tok_status;
  input wire [3:0] gx_lex_tok_code;
  input wire gx_sym_tok_valid;
  input wire gx_prd_tok_ready;
  input wire [8*GX_W-1:0] gx_sym_tok_data;
  input wire [2:0] gx_sym_tok_nbytes;
  input wire gx_sym_tok_isval;
  input wire [GX_W-1:0] gx_sym_tok_refmask;
  input wire [3:0] gx_sym_tok_event;
  input wire [GX_OFF_W-1:0] gx_sym_tok_off;
  input wire [1:0] gx_sym_tok_status;
  input wire [3:0] gx_sym_tok_code;
  input wire [GX_SYM_W-1:0] gx_sym_tok_sym;
  input wire gx_csr_tbl_req;
  input wire [3:0] gx_csr_tbl_sel;
  input wire gx_sym_tbl_ack;
  input wire [GX_TBL_DATA_W-1:0] gx_sym_tbl_rdata;
  input wire gx_sym_tbl_go;
  input wire gx_sym_credit_ret;
  input wire gx_sym_idle;
  input wire gx_sym_in_name_q;
  input wire [7:0] gx_sym_len_q;
  input wire gx_sym_ring_we;
  input wire [6:0] gx_sym_ring_count_q;
  input wire gx_sym_dq_push;
  input wire gx_sym_dq_pop;
  input wire [1:0] gx_sym_dq_count;
  input wire gx_sym_probe_fire;
  input wire gx_sym_walk_fire;
  input wire gx_sym_cq_push;
  input wire gx_sym_cq_pop;
  input wire [2:0] gx_sym_cq_count;
  input wire gx_sym_rq_push;
  input wire gx_sym_rq_pop;
  input wire [2:0] gx_sym_rq_count;
  input wire gx_sym_oq_push;
  input wire gx_sym_oq_pop;
  input wire [1:0] gx_sym_oq_count;
  input wire gx_sym_check_fire;
  input wire gx_sym_check_start;
  input wire gx_sym_check_skip;
  input wire gx_sym_check_close;
  input wire [3:0] gx_sym_top_valid_q;
  input wire [GX_DEPTH_W-1:0] gx_sym_depth_q;
  input wire [5:0] gx_sym_attr_count_q;
  input wire gx_sym_bypass;
  input wire gx_sym_pipe_empty;
  input wire gx_sym_front_chk;
  input wire [GX_DEPTH_W-1:0] gx_sym_front_level;
  input wire gx_sym_front_grant;
  input wire gx_sym_front_arrive;
  input wire [2:0] gx_sym_front_count;
  input wire gx_sym_res_chk;

  wire in_fire = gx_lex_tok_valid && gx_sym_tok_ready;
  wire out_fire = gx_sym_tok_valid && gx_prd_tok_ready;
  wire out_name_ev = gx_sym_tok_event == GX_EV_STAG_NAME || gx_sym_tok_event == GX_EV_STAG ||
      gx_sym_tok_event == GX_EV_ATTR_NAME || gx_sym_tok_event == GX_EV_ETAG;

  // Remember an EXC sent in the current document
  reg exc_sent;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) exc_sent <= 1'b0;
    else if (out_fire && gx_sym_tok_event == GX_EV_EXC) exc_sent <= 1'b1;
    else if (out_fire && gx_sym_tok_event == GX_EV_DOC_END) exc_sent <= 1'b0;
  end

  // Input handshake, as the lexer must drive it
  sym_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_lex_tok_valid && !gx_sym_tok_ready |=> gx_lex_tok_valid && $stable(
      gx_lex_tok_data
  ) && $stable(
      gx_lex_tok_nbytes
  ) && $stable(
      gx_lex_tok_isval
  ) && $stable(
      gx_lex_tok_event
  ) && $stable(
      gx_lex_tok_off
  ) && $stable(
      gx_lex_tok_status
  ) && $stable(
      gx_lex_tok_code
  ))
  else $error("gx_sym_chk: input token changed before it was taken");

  sym_in_name_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && gx_sym_in_name_q && !gx_lex_tok_isval |->
          {1'b0, gx_sym_len_q} + {6'd0, gx_lex_tok_nbytes} <= 9'd255)
  else $error("gx_sym_chk: name longer than 255 bytes");

  // Output handshake
  sym_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_sym_tok_valid && !gx_prd_tok_ready |=> gx_sym_tok_valid && $stable(
      gx_sym_tok_data
  ) && $stable(
      gx_sym_tok_nbytes
  ) && $stable(
      gx_sym_tok_isval
  ) && $stable(
      gx_sym_tok_refmask
  ) && $stable(
      gx_sym_tok_event
  ) && $stable(
      gx_sym_tok_off
  ) && $stable(
      gx_sym_tok_status
  ) && $stable(
      gx_sym_tok_code
  ) && $stable(
      gx_sym_tok_sym
  ))
  else $error("gx_sym_chk: output token changed before it was taken");

  sym_out_name_bare :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_sym_tok_valid && out_name_ev |-> gx_sym_tok_nbytes == 3'd0 && !gx_sym_tok_isval &&
          gx_sym_tok_sym <= GX_SYM_UNKNOWN)
  else $error("gx_sym_chk: name event with bytes or a bad symbol");

  sym_out_one_exc :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_sym_tok_valid && exc_sent |-> gx_sym_tok_event == GX_EV_DOC_END)
  else $error("gx_sym_chk: token other than DOC_END after an EXC");

  sym_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_idle |-> !gx_sym_tok_valid)
  else $error("gx_sym_chk: idle with a token waiting");

  // Queues and the name ring
  sym_dq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_dq_push |-> gx_sym_dq_count != 2'd2)
  else $error("gx_sym_chk: item queue overflow");

  sym_dq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_dq_pop |-> gx_sym_dq_count != 2'd0)
  else $error("gx_sym_chk: item queue underflow");

  sym_cq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_cq_push |-> gx_sym_cq_count != 3'd4)
  else $error("gx_sym_chk: compare queue overflow");

  sym_cq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_cq_pop |-> gx_sym_cq_count != 3'd0)
  else $error("gx_sym_chk: compare queue underflow");

  sym_rq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_rq_push |-> gx_sym_rq_count != 3'd4)
  else $error("gx_sym_chk: resolved queue overflow");

  sym_rq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_rq_pop |-> gx_sym_rq_count != 3'd0)
  else $error("gx_sym_chk: resolved queue underflow");

  sym_oq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_oq_push |-> gx_sym_oq_count != 2'd2)
  else $error("gx_sym_chk: output queue overflow");

  sym_oq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_oq_pop |-> gx_sym_oq_count != 2'd0)
  else $error("gx_sym_chk: output queue underflow");

  sym_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_ring_count_q <= 7'd64)
  else $error("gx_sym_chk: name ring holds more than 64 words");

  sym_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_sym_ring_we |-> gx_sym_ring_count_q != 7'd64)
  else $error("gx_sym_chk: name ring written while full");

  // Tag stack and attribute set
  sym_depth_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_depth_q <= GX_DEPTH)
  else $error("gx_sym_chk: depth past the limit");

  sym_close_hits_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_sym_check_fire && !gx_sym_check_skip && gx_sym_check_close &&
          gx_sym_depth_q != {GX_DEPTH_W{1'b0}} |-> gx_sym_top_valid_q[gx_sym_depth_q[1:0]])
  else $error("gx_sym_chk: end tag found the top entry missing from the flops");

  sym_idle_ring_empty :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_idle |-> gx_sym_ring_count_q == 7'd0)
  else $error("gx_sym_chk: name ring words left over while idle");

  sym_attr_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_attr_count_q <= 6'd32)
  else $error("gx_sym_chk: more than 32 attribute identities");

  sym_credit_on_start :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_credit_ret |-> $past(
      gx_sym_check_fire && gx_sym_check_start
  ))
  else $error("gx_sym_chk: credit returned without a start tag");

  // Skip past the lookup only when nothing is ahead in it
  sym_bypass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_bypass |-> gx_sym_pipe_empty)
  else $error("gx_sym_chk: item skipped the lookup stages past an earlier item");

  // Read-ahead buffer of the end-tag compare
  sym_front_buf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_front_count <= 3'd4)
  else $error("gx_sym_chk: end-tag read-ahead buffer holds more than four words");

  sym_front_buf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_sym_front_arrive |-> gx_sym_front_count != 3'd4)
  else $error("gx_sym_chk: store word arrived at a full read-ahead buffer");

  // Check that a decided end tag meets the level the collector compared it against
  int unsigned front_levels[$];
  int unsigned front_level_popped;
  always @(posedge clk) begin
    if (!rst_n) begin
      front_levels.delete();
    end else begin
      if (gx_sym_check_fire && gx_sym_check_close && gx_sym_res_chk) begin
        if (front_levels.size() == 0) begin
          $error("gx_sym_chk: decided end tag at the check stage without a decision");
        end else begin
          front_level_popped = front_levels.pop_front();
          if (!gx_sym_check_skip && front_level_popped != gx_sym_depth_q)
            $error("gx_sym_chk: end tag decided against level %0d reached depth %0d",
                   front_level_popped, gx_sym_depth_q);
        end
      end
      if (gx_sym_dq_push && gx_sym_front_chk) front_levels.push_back(gx_sym_front_level);
    end
  end

  // Table bus
  sym_tbl_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gx_sym_tbl_ack |=> !gx_sym_tbl_ack)
  else $error("gx_sym_chk: table ack longer than one cycle");

  sym_tbl_ack_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_sym_tbl_ack |-> gx_csr_tbl_req && gx_csr_tbl_sel <= 4'd2)
  else $error("gx_sym_chk: table ack for a select of another unit");

  sym_tbl_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gx_sym_tbl_ack |-> gx_sym_tbl_rdata == {GX_TBL_DATA_W{1'b0}})
  else $error("gx_sym_chk: table read data without an ack");

  sym_tbl_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      gx_sym_tbl_go |-> gx_sym_idle && !gx_sym_probe_fire && !gx_sym_walk_fire && !in_fire &&
          !gx_sym_front_grant)
  else $error("gx_sym_chk: table access while the datapath is busy");

endmodule

bind gx_sym gx_sym_chk u_gx_sym_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .gx_lex_tok_valid   (gx_lex_tok_valid),
    .gx_sym_tok_ready   (gx_sym_tok_ready),
    .gx_lex_tok_data    (gx_lex_tok_data),
    .gx_lex_tok_nbytes  (gx_lex_tok_nbytes),
    .gx_lex_tok_isval   (gx_lex_tok_isval),
    .gx_lex_tok_event   (gx_lex_tok_event),
    .gx_lex_tok_off     (gx_lex_tok_off),
    .gx_lex_tok_status  (gx_lex_tok_status),
    .gx_lex_tok_code    (gx_lex_tok_code),
    .gx_sym_tok_valid   (gx_sym_tok_valid),
    .gx_prd_tok_ready   (gx_prd_tok_ready),
    .gx_sym_tok_data    (gx_sym_tok_data),
    .gx_sym_tok_nbytes  (gx_sym_tok_nbytes),
    .gx_sym_tok_isval   (gx_sym_tok_isval),
    .gx_sym_tok_refmask (gx_sym_tok_refmask),
    .gx_sym_tok_event   (gx_sym_tok_event),
    .gx_sym_tok_off     (gx_sym_tok_off),
    .gx_sym_tok_status  (gx_sym_tok_status),
    .gx_sym_tok_code    (gx_sym_tok_code),
    .gx_sym_tok_sym     (gx_sym_tok_sym),
    .gx_csr_tbl_req     (gx_csr_tbl_req),
    .gx_csr_tbl_sel     (gx_csr_tbl_sel),
    .gx_sym_tbl_ack     (gx_sym_tbl_ack),
    .gx_sym_tbl_rdata   (gx_sym_tbl_rdata),
    .gx_sym_tbl_go      (gx_sym_tbl_go),
    .gx_sym_credit_ret  (gx_sym_credit_ret),
    .gx_sym_idle        (gx_sym_idle),
    .gx_sym_in_name_q   (gx_sym_in_name_q),
    .gx_sym_len_q       (gx_sym_len_q),
    .gx_sym_ring_we     (gx_sym_ring_we),
    .gx_sym_ring_count_q(gx_sym_ring_count_q),
    .gx_sym_dq_push     (gx_sym_dq_push),
    .gx_sym_dq_pop      (gx_sym_dq_pop),
    .gx_sym_dq_count    (gx_sym_dq_count),
    .gx_sym_probe_fire  (u_gx_sym_lookup.gx_sym_probe_fire),
    .gx_sym_walk_fire   (u_gx_sym_lookup.gx_sym_walk_fire),
    .gx_sym_cq_push     (u_gx_sym_lookup.gx_sym_cq_push),
    .gx_sym_cq_pop      (u_gx_sym_lookup.gx_sym_cq_pop),
    .gx_sym_cq_count    (u_gx_sym_lookup.gx_sym_cq_count),
    .gx_sym_rq_push     (u_gx_sym_lookup.gx_sym_rq_push),
    .gx_sym_rq_pop      (u_gx_sym_lookup.gx_sym_res_pop),
    .gx_sym_rq_count    (u_gx_sym_lookup.gx_sym_rq_count),
    .gx_sym_oq_push     (u_gx_sym_check.gx_sym_oq_push),
    .gx_sym_oq_pop      (u_gx_sym_check.gx_sym_oq_pop),
    .gx_sym_oq_count    (u_gx_sym_check.gx_sym_oq_count),
    .gx_sym_check_fire  (u_gx_sym_check.gx_sym_fire),
    .gx_sym_check_start (u_gx_sym_check.gx_sym_ev_start),
    .gx_sym_check_skip  (u_gx_sym_check.gx_sym_skip),
    .gx_sym_check_close (u_gx_sym_check.gx_sym_ev_etag || u_gx_sym_check.gx_sym_ev_empty),
    .gx_sym_top_valid_q (u_gx_sym_check.gx_sym_top_valid_q),
    .gx_sym_depth_q     (u_gx_sym_check.gx_sym_depth_q),
    .gx_sym_attr_count_q(u_gx_sym_check.gx_sym_attr_count_q),
    .gx_sym_bypass      (u_gx_sym_lookup.gx_sym_bypass),
    .gx_sym_pipe_empty  (u_gx_sym_lookup.gx_sym_pipe_empty),
    .gx_sym_front_chk   (gx_sym_front_chk),
    .gx_sym_front_level (u_gx_sym_front.gx_sym_fdepth_q),
    .gx_sym_front_grant (gx_sym_front_grant),
    .gx_sym_front_arrive(u_gx_sym_front.gx_sym_arrive),
    .gx_sym_front_count (u_gx_sym_front.gx_sym_buf_count_q),
    .gx_sym_res_chk     (u_gx_sym_check.gx_sym_res_chk)
);
