// Resolver tag stack and attribute checks
module gx_sym_check (
    clk,
    rst_n,
    gx_sym_res_valid,
    gx_sym_res_pop,
    gx_sym_res_event,
    gx_sym_res_off,
    gx_sym_res_status,
    gx_sym_res_code,
    gx_sym_res_isval,
    gx_sym_res_refmask,
    gx_sym_res_nbytes,
    gx_sym_res_data,
    gx_sym_res_sym,
    gx_sym_res_len,
    gx_sym_res_crc,
    gx_sym_res_head,
    gx_sym_res_ptr,
    gx_sym_res_amb,
    gx_sym_res_chk,
    gx_sym_res_match,
    gx_sym_peek_level,
    gx_sym_peek_valid,
    gx_sym_peek_entry,
    gx_sym_start_taken,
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
    gx_sym_credit_ret,
    gx_sym_check_idle
);

  `include "gx_params.vh"
  `include "gx_sym_entry.vh"

  localparam GX_SYM_ID_W = GX_SYM_EN_PTR;
  localparam GX_SYM_STK_AW = GX_DEPTH_W - 1;
  localparam GX_SYM_TOP = 4;
  localparam GX_SYM_TOP_AW = 2;
  localparam GX_SYM_REFILL_BACK = GX_SYM_TOP + 1;
  localparam GX_SYM_ATTR_AW = 6;

  // Output queue entry
  localparam GX_SYM_OQ_SYM = 0;
  localparam GX_SYM_OQ_DATA = GX_SYM_OQ_SYM + GX_SYM_W;
  localparam GX_SYM_OQ_NBYTES = GX_SYM_OQ_DATA + 8 * GX_W;
  localparam GX_SYM_OQ_REFMASK = GX_SYM_OQ_NBYTES + 3;
  localparam GX_SYM_OQ_ISVAL = GX_SYM_OQ_REFMASK + GX_W;
  localparam GX_SYM_OQ_CODE = GX_SYM_OQ_ISVAL + 1;
  localparam GX_SYM_OQ_STATUS = GX_SYM_OQ_CODE + 4;
  localparam GX_SYM_OQ_OFF = GX_SYM_OQ_STATUS + 2;
  localparam GX_SYM_OQ_EVENT = GX_SYM_OQ_OFF + GX_OFF_W;
  localparam GX_SYM_OQ_W = GX_SYM_OQ_EVENT + 4;

  input wire clk;
  input wire rst_n;
  input wire gx_sym_res_valid;
  output wire gx_sym_res_pop;
  input wire [3:0] gx_sym_res_event;
  input wire [GX_OFF_W-1:0] gx_sym_res_off;
  input wire [1:0] gx_sym_res_status;
  input wire [3:0] gx_sym_res_code;
  input wire gx_sym_res_isval;
  input wire [GX_W-1:0] gx_sym_res_refmask;
  input wire [2:0] gx_sym_res_nbytes;
  input wire [8*GX_W-1:0] gx_sym_res_data;
  input wire [GX_SYM_W-1:0] gx_sym_res_sym;
  input wire [GX_SYM_LEN_W-1:0] gx_sym_res_len;
  input wire [31:0] gx_sym_res_crc;
  input wire [63:0] gx_sym_res_head;
  input wire [GX_NSTORE_W-1:0] gx_sym_res_ptr;
  input wire gx_sym_res_amb;
  input wire gx_sym_res_chk;
  input wire gx_sym_res_match;
  input wire [GX_DEPTH_W-1:0] gx_sym_peek_level;
  output wire gx_sym_peek_valid;
  output reg [GX_SYM_ENTRY_W-1:0] gx_sym_peek_entry;
  output wire gx_sym_start_taken;
  output wire gx_sym_tok_valid;
  input wire gx_prd_tok_ready;
  output wire [8*GX_W-1:0] gx_sym_tok_data;
  output wire [2:0] gx_sym_tok_nbytes;
  output wire gx_sym_tok_isval;
  output wire [GX_W-1:0] gx_sym_tok_refmask;
  output wire [3:0] gx_sym_tok_event;
  output wire [GX_OFF_W-1:0] gx_sym_tok_off;
  output wire [1:0] gx_sym_tok_status;
  output wire [3:0] gx_sym_tok_code;
  output wire [GX_SYM_W-1:0] gx_sym_tok_sym;
  output reg gx_sym_credit_ret;
  output wire gx_sym_check_idle;

  // Document state
  reg gx_sym_drop_q;
  reg [GX_DEPTH_W-1:0] gx_sym_depth_q;

  // Top of the tag stack, slot by level modulo four
  reg [GX_SYM_TOP-1:0] gx_sym_top_valid_q;
  reg [GX_SYM_TOP*GX_SYM_ENTRY_W-1:0] gx_sym_top_id_q;
  reg gx_sym_refill_valid_s1;
  reg gx_sym_refill_valid_s2;
  reg [GX_SYM_TOP_AW-1:0] gx_sym_refill_slot_s1;
  reg [GX_SYM_TOP_AW-1:0] gx_sym_refill_slot_s2;

  // Attribute identities of the open start tag
  reg [GX_ATTR_MAX-1:0] gx_sym_attr_valid_q;
  reg [GX_ATTR_MAX*GX_SYM_ID_W-1:0] gx_sym_attr_id_q;
  reg [GX_SYM_ATTR_AW-1:0] gx_sym_attr_count_q;

  wire gx_sym_oq_push;
  wire gx_sym_oq_pop;
  reg [GX_SYM_OQ_W-1:0] gx_sym_oq_wdata;
  wire [GX_SYM_OQ_W-1:0] gx_sym_oq_head;
  wire [1:0] gx_sym_oq_count;
  wire gx_sym_oq_empty;
  wire gx_sym_oq_full;

  wire gx_sym_ev_start;
  wire gx_sym_ev_attr;
  wire gx_sym_ev_etag;
  wire gx_sym_ev_empty;
  wire gx_sym_ev_docend;
  wire gx_sym_ev_exc;
  wire gx_sym_skip;
  wire gx_sym_fire;
  wire [GX_SYM_ID_W-1:0] gx_sym_id;
  wire [GX_SYM_ENTRY_W-1:0] gx_sym_entry;
  wire [GX_SYM_TOP_AW-1:0] gx_sym_top_slot;
  reg [GX_SYM_ID_W-1:0] gx_sym_top_id;
  wire [GX_SYM_W-1:0] gx_sym_out_sym;
  wire [GX_DEPTH_W-1:0] gx_sym_peek_below;
  wire [GX_SYM_TOP_AW-1:0] gx_sym_push_slot;
  wire gx_sym_depth_full;
  wire gx_sym_etag_eq;
  wire [GX_ATTR_MAX-1:0] gx_sym_attr_hits;
  wire gx_sym_attr_dup;
  wire gx_sym_viol_depth;
  wire gx_sym_viol_mismatch;
  wire gx_sym_viol_dup;
  wire gx_sym_viol;
  wire gx_sym_restart;
  wire gx_sym_do_push;
  wire gx_sym_do_pop;
  wire gx_sym_refill_issue;
  wire gx_sym_refill_take;
  wire gx_sym_stk_req;
  wire [GX_SYM_STK_AW-1:0] gx_sym_stk_addr;
  wire [GX_SYM_ENTRY_W-1:0] gx_sym_stk_rdata;

  integer slot_index;
  genvar attr_index;

  // Decode the event
  assign gx_sym_ev_start = (gx_sym_res_event == GX_EV_STAG_NAME) ||
      (gx_sym_res_event == GX_EV_STAG);
  assign gx_sym_ev_attr = (gx_sym_res_event == GX_EV_ATTR_NAME);
  assign gx_sym_ev_etag = (gx_sym_res_event == GX_EV_ETAG);
  assign gx_sym_ev_empty = (gx_sym_res_event == GX_EV_STAG_EMPTY);
  assign gx_sym_ev_docend = (gx_sym_res_event == GX_EV_DOC_END);
  assign gx_sym_ev_exc = (gx_sym_res_event == GX_EV_EXC);

  // Dropped tokens need no room downstream
  assign gx_sym_skip = gx_sym_drop_q && !gx_sym_ev_docend;
  assign gx_sym_fire = gx_sym_res_valid && (gx_sym_skip || !gx_sym_oq_full);
  assign gx_sym_res_pop = gx_sym_fire;

  // Compare the identity against the open element, or take the verdict of the collector
  assign gx_sym_id = {gx_sym_res_sym, gx_sym_res_len, gx_sym_res_crc};
  assign gx_sym_entry = {
    gx_sym_res_head, gx_sym_res_amb, gx_sym_res_ptr, gx_sym_id
  };
  assign gx_sym_top_slot = gx_sym_depth_q[GX_SYM_TOP_AW-1:0];
  assign gx_sym_push_slot = gx_sym_top_slot + 1'b1;
  assign gx_sym_depth_full = (gx_sym_depth_q == GX_DEPTH[GX_DEPTH_W-1:0]);
  assign gx_sym_etag_eq = (gx_sym_depth_q != {GX_DEPTH_W{1'b0}}) &&
      (gx_sym_res_chk ? gx_sym_res_match : (gx_sym_top_id == gx_sym_id));

  // A checked end tag leaves with the symbol of the element it closes
  assign gx_sym_out_sym = (gx_sym_ev_etag && gx_sym_res_chk) ?
      gx_sym_top_id[GX_SYM_EN_SYM+:GX_SYM_W] : gx_sym_res_sym;

  // Show the collector an entry that is still in the flops
  assign gx_sym_peek_below = gx_sym_depth_q - gx_sym_peek_level;
  assign gx_sym_peek_valid = (gx_sym_peek_level != {GX_DEPTH_W{1'b0}}) &&
      (gx_sym_peek_level <= gx_sym_depth_q) &&
      (gx_sym_peek_below < GX_SYM_TOP[GX_DEPTH_W-1:0]) &&
      gx_sym_top_valid_q[gx_sym_peek_level[GX_SYM_TOP_AW-1:0]];
  assign gx_sym_start_taken = gx_sym_fire && gx_sym_ev_start;

  // Read the top and the peeked slot through a loop over the slots, so that no select
  // reaches past them
  always @* begin
    gx_sym_top_id = {GX_SYM_ID_W{1'b0}};
    gx_sym_peek_entry = {GX_SYM_ENTRY_W{1'b0}};
    for (slot_index = 0; slot_index < GX_SYM_TOP; slot_index = slot_index + 1) begin
      if ({30'd0, gx_sym_top_slot} == slot_index) begin
        gx_sym_top_id = gx_sym_top_id_q[slot_index*GX_SYM_ENTRY_W+:GX_SYM_ID_W];
      end
      if ({30'd0, gx_sym_peek_level[GX_SYM_TOP_AW-1:0]} == slot_index) begin
        gx_sym_peek_entry = gx_sym_top_id_q[slot_index*GX_SYM_ENTRY_W+:GX_SYM_ENTRY_W];
      end
    end
  end

  // Compare the attribute against every earlier one of the tag
  generate
    for (attr_index = 0; attr_index < GX_ATTR_MAX; attr_index = attr_index + 1) begin : g_attr
      assign gx_sym_attr_hits[attr_index] = gx_sym_attr_valid_q[attr_index] &&
          (gx_sym_attr_id_q[attr_index*GX_SYM_ID_W+:GX_SYM_ID_W] == gx_sym_id);
    end
  endgenerate
  assign gx_sym_attr_dup = (gx_sym_attr_hits != {GX_ATTR_MAX{1'b0}});

  // Raise the own violations
  assign gx_sym_viol_depth = !gx_sym_skip && gx_sym_ev_start && gx_sym_depth_full;
  assign gx_sym_viol_mismatch = !gx_sym_skip && gx_sym_ev_etag && !gx_sym_etag_eq;
  assign gx_sym_viol_dup = !gx_sym_skip && gx_sym_ev_attr && gx_sym_attr_dup;
  assign gx_sym_viol = gx_sym_viol_depth || gx_sym_viol_mismatch || gx_sym_viol_dup;
  assign gx_sym_restart = gx_sym_fire && !gx_sym_skip &&
      (gx_sym_ev_docend || gx_sym_ev_exc || gx_sym_viol);

  // Move the tag stack
  assign gx_sym_do_push = gx_sym_fire && !gx_sym_skip && gx_sym_ev_start && !gx_sym_depth_full;
  assign gx_sym_do_pop = gx_sym_fire && !gx_sym_skip && (gx_sym_depth_q != {GX_DEPTH_W{1'b0}}) &&
      ((gx_sym_ev_etag && gx_sym_etag_eq) || gx_sym_ev_empty);
  assign gx_sym_refill_issue = gx_sym_do_pop && (gx_sym_depth_q > GX_SYM_TOP[GX_DEPTH_W-1:0]);
  // Refill a slot only while it is still empty. A push into it during the read wins, and a
  // later pop asks for the same level again.
  assign gx_sym_refill_take = gx_sym_refill_valid_s2 && !gx_sym_top_valid_q[gx_sym_refill_slot_s2];
  assign gx_sym_stk_req = gx_sym_do_push || gx_sym_refill_issue;
  assign gx_sym_stk_addr = gx_sym_do_push ? gx_sym_depth_q[GX_SYM_STK_AW-1:0] :
      gx_sym_depth_q[GX_SYM_STK_AW-1:0] - GX_SYM_REFILL_BACK[GX_SYM_STK_AW-1:0];

  gx_ram_1rw #(
      .DEPTH(GX_DEPTH),
      .WIDTH(GX_SYM_ENTRY_W),
      .AW   (GX_SYM_STK_AW)
  ) u_gx_sym_stack (
      .clk  (clk),
      .req  (gx_sym_stk_req),
      .we   (gx_sym_do_push),
      .addr (gx_sym_stk_addr),
      .wdata(gx_sym_entry),
      .rdata(gx_sym_stk_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_depth_q         <= {GX_DEPTH_W{1'b0}};
      gx_sym_drop_q          <= 1'b0;
      gx_sym_top_valid_q     <= {GX_SYM_TOP{1'b0}};
      gx_sym_refill_valid_s1 <= 1'b0;
      gx_sym_refill_valid_s2 <= 1'b0;
    end else if (gx_sym_restart) begin
      gx_sym_depth_q         <= {GX_DEPTH_W{1'b0}};
      gx_sym_drop_q          <= !gx_sym_ev_docend;
      gx_sym_top_valid_q     <= {GX_SYM_TOP{1'b0}};
      gx_sym_refill_valid_s1 <= 1'b0;
      gx_sym_refill_valid_s2 <= 1'b0;
    end else begin
      gx_sym_refill_valid_s1 <= gx_sym_refill_issue;
      gx_sym_refill_valid_s2 <= gx_sym_refill_valid_s1;
      if (gx_sym_refill_take) gx_sym_top_valid_q[gx_sym_refill_slot_s2] <= 1'b1;
      if (gx_sym_do_pop) begin
        gx_sym_depth_q <= gx_sym_depth_q - 1'b1;
        gx_sym_top_valid_q[gx_sym_top_slot] <= 1'b0;
      end
      if (gx_sym_do_push) begin
        gx_sym_depth_q <= gx_sym_depth_q + 1'b1;
        gx_sym_top_valid_q[gx_sym_push_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    gx_sym_refill_slot_s1 <= gx_sym_top_slot;
    gx_sym_refill_slot_s2 <= gx_sym_refill_slot_s1;
    if (gx_sym_refill_take) begin
      gx_sym_top_id_q[gx_sym_refill_slot_s2*GX_SYM_ENTRY_W+:GX_SYM_ENTRY_W] <= gx_sym_stk_rdata;
    end
    if (gx_sym_do_push) begin
      gx_sym_top_id_q[gx_sym_push_slot*GX_SYM_ENTRY_W+:GX_SYM_ENTRY_W] <= gx_sym_entry;
    end
  end

  // Collect the attribute identities of one start tag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_attr_valid_q <= {GX_ATTR_MAX{1'b0}};
      gx_sym_attr_count_q <= {GX_SYM_ATTR_AW{1'b0}};
    end else if (gx_sym_restart || (gx_sym_fire && gx_sym_ev_start)) begin
      gx_sym_attr_valid_q <= {GX_ATTR_MAX{1'b0}};
      gx_sym_attr_count_q <= {GX_SYM_ATTR_AW{1'b0}};
    end else if (gx_sym_fire && !gx_sym_skip && gx_sym_ev_attr &&
                 (gx_sym_attr_count_q != GX_ATTR_MAX[GX_SYM_ATTR_AW-1:0])) begin
      gx_sym_attr_valid_q[gx_sym_attr_count_q[GX_SYM_ATTR_AW-2:0]] <= 1'b1;
      gx_sym_attr_count_q <= gx_sym_attr_count_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gx_sym_fire && gx_sym_ev_attr && !gx_sym_attr_count_q[GX_SYM_ATTR_AW-1]) begin
      gx_sym_attr_id_q[gx_sym_attr_count_q[GX_SYM_ATTR_AW-2:0]*GX_SYM_ID_W+:GX_SYM_ID_W] <=
          gx_sym_id;
    end
  end

  // Return the credit of a start tag that goes no further
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_sym_credit_ret <= 1'b0;
    else gx_sym_credit_ret <= gx_sym_fire && gx_sym_ev_start && (gx_sym_skip || gx_sym_viol_depth);
  end

  // Build the outgoing token
  always @* begin
    gx_sym_oq_wdata = {GX_SYM_OQ_W{1'b0}};
    gx_sym_oq_wdata[GX_SYM_OQ_EVENT+:4] = gx_sym_res_event;
    gx_sym_oq_wdata[GX_SYM_OQ_OFF+:GX_OFF_W] = gx_sym_res_off;
    if (gx_sym_viol) begin
      gx_sym_oq_wdata[GX_SYM_OQ_EVENT+:4] = GX_EV_EXC;
      gx_sym_oq_wdata[GX_SYM_OQ_STATUS+:2] = gx_sym_viol_depth ? GX_ST_OVERFLOW : GX_ST_MALFORMED;
      gx_sym_oq_wdata[GX_SYM_OQ_CODE+:4] = gx_sym_viol_depth ? GX_OVF_DEPTH :
          (gx_sym_viol_mismatch ? GX_MAL_MISMATCH : GX_MAL_DUPATTR);
    end else begin
      gx_sym_oq_wdata[GX_SYM_OQ_STATUS+:2] = gx_sym_res_status;
      gx_sym_oq_wdata[GX_SYM_OQ_CODE+:4] = gx_sym_res_code;
      gx_sym_oq_wdata[GX_SYM_OQ_ISVAL] = gx_sym_res_isval;
      gx_sym_oq_wdata[GX_SYM_OQ_REFMASK+:GX_W] = gx_sym_res_refmask;
      gx_sym_oq_wdata[GX_SYM_OQ_NBYTES+:3] = gx_sym_res_nbytes;
      gx_sym_oq_wdata[GX_SYM_OQ_DATA+:8*GX_W] = gx_sym_res_data;
      gx_sym_oq_wdata[GX_SYM_OQ_SYM+:GX_SYM_W] = gx_sym_out_sym;
    end
  end

  assign gx_sym_oq_push = gx_sym_fire && !gx_sym_skip;
  assign gx_sym_oq_full = (gx_sym_oq_count == 2'd2);
  assign gx_sym_oq_pop  = gx_sym_tok_valid && gx_prd_tok_ready;

  gx_sym_fifo #(
      .WIDTH(GX_SYM_OQ_W),
      .DEPTH(2),
      .AW   (1)
  ) u_gx_sym_oq (
      .clk(clk),
      .rst_n(rst_n),
      .gx_sym_fifo_push(gx_sym_oq_push),
      .gx_sym_fifo_wdata(gx_sym_oq_wdata),
      .gx_sym_fifo_pop(gx_sym_oq_pop),
      .gx_sym_fifo_rdata(gx_sym_oq_head),
      .gx_sym_fifo_count(gx_sym_oq_count),
      .gx_sym_fifo_empty(gx_sym_oq_empty)
  );

  assign gx_sym_tok_valid = !gx_sym_oq_empty;
  assign gx_sym_tok_event = gx_sym_oq_head[GX_SYM_OQ_EVENT+:4];
  assign gx_sym_tok_off = gx_sym_oq_head[GX_SYM_OQ_OFF+:GX_OFF_W];
  assign gx_sym_tok_status = gx_sym_oq_head[GX_SYM_OQ_STATUS+:2];
  assign gx_sym_tok_code = gx_sym_oq_head[GX_SYM_OQ_CODE+:4];
  assign gx_sym_tok_isval = gx_sym_oq_head[GX_SYM_OQ_ISVAL];
  assign gx_sym_tok_refmask = gx_sym_oq_head[GX_SYM_OQ_REFMASK+:GX_W];
  assign gx_sym_tok_nbytes = gx_sym_oq_head[GX_SYM_OQ_NBYTES+:3];
  assign gx_sym_tok_data = gx_sym_oq_head[GX_SYM_OQ_DATA+:8*GX_W];
  assign gx_sym_tok_sym = gx_sym_oq_head[GX_SYM_OQ_SYM+:GX_SYM_W];

  assign gx_sym_check_idle = gx_sym_oq_empty && !gx_sym_refill_valid_s1 && !gx_sym_refill_valid_s2;

endmodule
