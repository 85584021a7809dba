// Resolver tag stack proof
module gx_sym_props #(
    parameter int DEPTH   = 64,
    parameter int DEPTH_W = 7,
    parameter int ID_W    = 51,
    parameter int ENTRY_W = 127
) (
    input logic               clk,
    input logic               rst_n,
    input logic               gx_sym_res_valid,
    input logic               gx_sym_res_pop,
    input logic [        3:0] gx_sym_res_event,
    input logic [   ID_W-1:0] gx_sym_id,
    input logic               gx_sym_res_chk,
    input logic               gx_sym_res_match,
    input logic [   ID_W-1:0] gx_sym_top_id,
    input logic [ENTRY_W-1:0] gx_sym_entry,
    input logic [DEPTH_W-1:0] gx_sym_peek_level,
    input logic               gx_sym_peek_valid,
    input logic [ENTRY_W-1:0] gx_sym_peek_entry,
    input logic [DEPTH_W-1:0] gx_sym_depth_q,
    input logic               gx_sym_stk_req,
    input logic               gx_sym_stk_we,
    input logic [DEPTH_W-2:0] gx_sym_stk_addr,
    input logic               gx_sym_do_pop,
    input logic               gx_sym_oq_push,
    input logic [        3:0] gx_sym_oq_event,
    input logic               gx_sym_credit_ret
);

  localparam logic [3:0] EV_STAG_NAME = 4'd1;
  localparam logic [3:0] EV_STAG = 4'd2;
  localparam logic [3:0] EV_ATTR_NAME = 4'd3;
  localparam logic [3:0] EV_STAG_EMPTY = 4'd6;
  localparam logic [3:0] EV_ETAG = 4'd7;
  localparam logic [3:0] EV_DOC_END = 4'd8;
  localparam logic [3:0] EV_EXC = 4'd9;
  localparam logic [DEPTH_W-1:0] FULL = DEPTH_W'(DEPTH);

  // Choose one stack level as the witness. The flop has no initial value and holds it, so the
  // solver may pick any level at the start of the trace.
  logic [DEPTH_W-1:0] witness_level;
  always @(posedge clk) witness_level <= witness_level;

  witness_in_range :
  assume property (@(posedge clk) witness_level != '0 && witness_level <= FULL);

  // Reset once at the start of the trace
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  restart_once :
  assume property (@(posedge clk) started == rst_n);

  // Classify the item that the check stage takes
  logic fire;
  logic is_start;
  logic is_etag;
  logic own_exc;
  assign fire = rst_n && gx_sym_res_valid && gx_sym_res_pop;
  assign is_start = gx_sym_res_event inside {EV_STAG_NAME, EV_STAG};
  assign is_etag = gx_sym_res_event == EV_ETAG;

  // Follow the document as the specification describes it. Only the duplicate attribute
  // verdict is taken from the design.
  logic               model_drop = 1'b0;
  logic [DEPTH_W-1:0] model_depth = '0;
  logic [   ID_W-1:0] shadow_id;
  logic [ENTRY_W-1:0] shadow_entry;
  logic               dropped;
  logic               restart;
  logic               credit_due = 1'b0;
  logic               restarted = 1'b0;
  assign dropped = model_drop && gx_sym_res_event != EV_DOC_END;
  assign own_exc = fire && !dropped && gx_sym_oq_push && gx_sym_oq_event == EV_EXC &&
      gx_sym_res_event != EV_EXC;
  assign restart = fire && !dropped &&
      (gx_sym_res_event inside {EV_DOC_END, EV_EXC} || own_exc);

  always @(posedge clk) begin
    if (restart) begin
      model_depth <= '0;
      model_drop  <= gx_sym_res_event != EV_DOC_END;
    end else if (fire && !dropped) begin
      if (is_start) model_depth <= model_depth + 1'b1;
      if (is_etag || (gx_sym_res_event == EV_STAG_EMPTY && model_depth != '0))
        model_depth <= model_depth - 1'b1;
    end
    if (fire && !dropped && is_start && model_depth + 1'b1 == witness_level) begin
      shadow_id <= gx_sym_id;
      shadow_entry <= gx_sym_entry;
    end
    credit_due <= fire && is_start && (dropped || model_depth == FULL);
    restarted  <= restart;
  end

  // Check that every item but a dropped one goes out
  dropped_items_stay :
  assert property (@(posedge clk) !(fire && dropped) || !gx_sym_oq_push);

  kept_items_leave :
  assert property (@(posedge clk) !(fire && !dropped) || gx_sym_oq_push);

  // Check that the stack depth follows the token stream
  depth_follows :
  assert property (@(posedge clk) !rst_n || gx_sym_depth_q == model_depth);

  depth_zero_after_end :
  assert property (@(posedge clk) !(rst_n && (restarted || model_drop)) || gx_sym_depth_q == '0);

  // Check a push for every start tag kept below the limit, at the level it opens
  push_per_start :
  assert property (@(posedge clk)
      !rst_n || (gx_sym_stk_req && gx_sym_stk_we) ==
      (fire && !dropped && is_start && model_depth != FULL));

  push_address :
  assert property (@(posedge clk)
      !(rst_n && gx_sym_stk_req && gx_sym_stk_we) ||
      gx_sym_stk_addr == model_depth[DEPTH_W-2:0]);

  // Check a pop for every end tag that matched and every empty element
  pop_per_end :
  assert property (@(posedge clk)
      !rst_n || gx_sym_do_pop ==
      (fire && !dropped && !own_exc && model_depth != '0 &&
       (is_etag || gx_sym_res_event == EV_STAG_EMPTY)));

  // Check that an end tag is compared with the identity its start tag pushed, or takes the
  // verdict that came with it
  etag_operand :
  assert property (@(posedge clk)
      !(fire && !dropped && is_etag && model_depth == witness_level) ||
      gx_sym_top_id == shadow_id);

  etag_verdict :
  assert property (@(posedge clk)
      !(fire && !dropped && is_etag && model_depth == witness_level) ||
      own_exc == (gx_sym_res_chk ? !gx_sym_res_match : gx_sym_id != shadow_id));

  // Check that the collector is shown the entry its start tag pushed
  peek_operand :
  assert property (@(posedge clk)
      !(rst_n && gx_sym_peek_valid && gx_sym_peek_level == witness_level) ||
      gx_sym_peek_entry == shadow_entry);

  etag_at_root :
  assert property (@(posedge clk) !(fire && !dropped && is_etag && model_depth == '0) || own_exc);

  // Check the depth limit and that only names raise exceptions here
  depth_verdict :
  assert property (@(posedge clk)
      !(fire && !dropped && is_start) || own_exc == (model_depth == FULL));

  exc_on_names_only :
  assert property (@(posedge clk) !own_exc || is_start || is_etag ||
                   gx_sym_res_event == EV_ATTR_NAME);

  // Check a credit for every start tag that is dropped or overflows
  credit_per_lost_start :
  assert property (@(posedge clk) !rst_n || gx_sym_credit_ret == credit_due);

  // Reach a matching end tag at the first level, the witness, after the fifth was opened, so
  // that the first level was read back from the stack memory, and a document end after an
  // exception
  logic reached_five = 1'b0;
  always @(posedge clk) begin
    if (restart) reached_five <= 1'b0;
    else if (model_depth == DEPTH_W'(5)) reached_five <= 1'b1;
  end

  etag_after_refill :
  cover property (@(posedge clk)
      fire && !dropped && is_etag && model_depth == DEPTH_W'(1) && witness_level == DEPTH_W'(1) &&
      !own_exc && reached_five);

  etag_checked :
  cover property (@(posedge clk)
      fire && !dropped && is_etag && gx_sym_res_chk && !own_exc && model_depth == DEPTH_W'(2));

  end_after_exc :
  cover property (@(posedge clk) fire && model_drop && gx_sym_res_event == EV_DOC_END);

endmodule

bind gx_sym_check gx_sym_props #(
    .DEPTH  (GX_DEPTH),
    .DEPTH_W(GX_DEPTH_W),
    .ID_W   (GX_SYM_ID_W),
    .ENTRY_W(GX_SYM_ENTRY_W)
) u_gx_sym_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .gx_sym_res_valid (gx_sym_res_valid),
    .gx_sym_res_pop   (gx_sym_res_pop),
    .gx_sym_res_event (gx_sym_res_event),
    .gx_sym_id        (gx_sym_id),
    .gx_sym_res_chk   (gx_sym_res_chk),
    .gx_sym_res_match (gx_sym_res_match),
    .gx_sym_top_id    (gx_sym_top_id),
    .gx_sym_entry     (gx_sym_entry),
    .gx_sym_peek_level(gx_sym_peek_level),
    .gx_sym_peek_valid(gx_sym_peek_valid),
    .gx_sym_peek_entry(gx_sym_peek_entry),
    .gx_sym_depth_q   (gx_sym_depth_q),
    .gx_sym_stk_req   (gx_sym_stk_req),
    .gx_sym_stk_we    (gx_sym_do_push),
    .gx_sym_stk_addr  (gx_sym_stk_addr),
    .gx_sym_do_pop    (gx_sym_do_pop),
    .gx_sym_oq_push   (gx_sym_oq_push),
    .gx_sym_oq_event  (gx_sym_oq_wdata[GX_SYM_OQ_EVENT+:4]),
    .gx_sym_credit_ret(gx_sym_credit_ret)
);
