// Result unit
module gx_res (
    clk,
    rst_n,
    gx_nfa_ae_valid,
    gx_nfa_ae_kind,
    gx_nfa_ae_state,
    gx_nfa_ae_off,
    gx_nfa_ae_status,
    gx_nfa_ae_code,
    gx_res_ae_ready,
    m_axis_tdata,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    gx_csr_tbl_req,
    gx_csr_tbl_we,
    gx_csr_tbl_sel,
    gx_csr_tbl_addr,
    gx_csr_tbl_wdata,
    gx_res_tbl_ack,
    gx_res_tbl_rdata,
    gx_res_idle,
    gx_res_ready,
    gx_res_done,
    gx_res_done_status,
    gx_res_done_code,
    gx_res_done_count
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Table and bitmap sizes. Only the proofs set them below the build's own sizes.
  parameter STATES = GX_QUERIES;
  parameter ITEMS = GX_QUERIES;
  parameter WORDS = GX_L2_WORDS;
  parameter WORD_BITS = 64;
  parameter SEQ_BITS = GX_SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire gx_nfa_ae_valid;
  input wire [1:0] gx_nfa_ae_kind;
  input wire [GX_QID_W-1:0] gx_nfa_ae_state;
  input wire [GX_OFF_W-1:0] gx_nfa_ae_off;
  input wire [1:0] gx_nfa_ae_status;
  input wire [3:0] gx_nfa_ae_code;
  output wire gx_res_ae_ready;
  output wire [31:0] m_axis_tdata;
  output wire m_axis_tlast;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  input wire gx_csr_tbl_req;
  input wire gx_csr_tbl_we;
  input wire [3:0] gx_csr_tbl_sel;
  // The address is range-checked upstream, so only the table bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GX_TBL_ADDR_W-1:0] gx_csr_tbl_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  // Entry bits above the table width are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GX_TBL_DATA_W-1:0] gx_csr_tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg gx_res_tbl_ack;
  output reg [GX_TBL_DATA_W-1:0] gx_res_tbl_rdata;
  output wire gx_res_idle;
  output reg gx_res_ready;
  output wire gx_res_done;
  output wire [1:0] gx_res_done_status;
  output wire [3:0] gx_res_done_code;
  output wire [GX_CNT_W-1:0] gx_res_done_count;

  localparam STATE_W = $clog2(STATES);
  localparam ITEM_W = $clog2(ITEMS);
  localparam WORD_W = $clog2(WORDS);
  localparam BIT_W = $clog2(WORD_BITS);
  localparam QUARTER = WORD_BITS / 4;
  localparam QUARTER_W = BIT_W - 1;
  localparam EF_DEPTH = 4;
  localparam EF_PTR_W = 2;
  localparam ITEMS_W = 7;
  localparam WORD_FIELD_W = GX_QI_W - GX_QI_WORD;

  // Issuer states
  localparam ISS_NEXT = 1'b0;
  localparam ISS_REST = 1'b1;

  // Table access states
  localparam [1:0] TBL_IDLE = 2'd0;
  localparam [1:0] TBL_WAIT = 2'd1;
  localparam [1:0] TBL_DATA = 2'd2;
  localparam [1:0] TBL_ACK = 2'd3;

  // Post-reset sweep
  reg                     gx_res_sweep_q;
  reg  [      WORD_W-1:0] gx_res_sweep_addr_q;

  // Table access
  reg  [             1:0] gx_res_tbl_state_q;
  reg                     gx_res_tbl_am_q;
  wire                    gx_res_tbl_mine;
  wire                    gx_res_tbl_go;
  wire                    gx_res_tbl_am_go;
  wire                    gx_res_tbl_ql_go;

  // Accept map port and the input stages
  wire                    gx_res_ae_take;
  wire                    gx_res_am_req;
  wire                    gx_res_am_we;
  wire [     STATE_W-1:0] gx_res_am_addr;
  wire [     GX_AM_W-1:0] gx_res_am_rdata;
  reg                     gx_res_p1_valid_q;
  reg  [             1:0] gx_res_p1_kind_q;
  reg  [    GX_OFF_W-1:0] gx_res_p1_off_q;
  reg  [             1:0] gx_res_p1_status_q;
  reg  [             3:0] gx_res_p1_code_q;
  reg                     gx_res_p2_valid_q;
  reg  [             1:0] gx_res_p2_kind_q;
  reg  [    GX_OFF_W-1:0] gx_res_p2_off_q;
  reg  [             1:0] gx_res_p2_status_q;
  reg  [             3:0] gx_res_p2_code_q;

  // Event FIFO
  reg  [             1:0] gx_res_ef_kind_q      [0:EF_DEPTH-1];
  reg  [      ITEM_W-1:0] gx_res_ef_first_q     [0:EF_DEPTH-1];
  reg  [     ITEMS_W-1:0] gx_res_ef_items_q     [0:EF_DEPTH-1];
  reg  [    GX_OFF_W-1:0] gx_res_ef_off_q       [0:EF_DEPTH-1];
  reg  [             1:0] gx_res_ef_status_q    [0:EF_DEPTH-1];
  reg  [             3:0] gx_res_ef_code_q      [0:EF_DEPTH-1];
  reg  [    EF_PTR_W-1:0] gx_res_ef_wr_q;
  reg  [    EF_PTR_W-1:0] gx_res_ef_rd_q;
  reg  [      EF_PTR_W:0] gx_res_ef_used_q;
  wire                    gx_res_ef_push;
  wire                    gx_res_ef_pop;
  wire [             1:0] gx_res_head_kind;
  wire [      ITEM_W-1:0] gx_res_head_first;
  wire [     ITEMS_W-1:0] gx_res_head_items;

  // Issuer and per-buffer document state
  reg                     gx_res_iss_state_q;
  reg                     gx_res_iss_buf_q;
  reg                     gx_res_iss_open_q;
  reg  [      ITEM_W-1:0] gx_res_iss_addr_q;
  reg  [     ITEMS_W-1:0] gx_res_iss_left_q;
  reg  [             1:0] gx_res_busy_q;
  reg  [             1:0] gx_res_fail_q;
  reg  [             1:0] gx_res_fail_status_q  [         0:1];
  reg  [             3:0] gx_res_fail_code_q    [         0:1];
  reg  [    GX_OFF_W-1:0] gx_res_fail_off_q     [         0:1];
  reg  [    GX_CNT_W-1:0] gx_res_count_q        [         0:1];
  reg  [             1:0] gx_res_doc_ready_q;
  reg  [             1:0] gx_res_closed_q;
  wire                    gx_res_end_now;
  wire                    gx_res_close;
  wire [             1:0] gx_res_items_of;
  wire                    gx_res_iss_start;
  wire                    gx_res_iss_first;
  wire                    gx_res_iss_multi;
  wire                    gx_res_iss_exc;
  wire                    gx_res_iss_mark;
  wire                    gx_res_iss_item;
  wire                    gx_res_iss_last;

  // Query list port
  wire                    gx_res_ql_req;
  wire                    gx_res_ql_we;
  wire [      ITEM_W-1:0] gx_res_ql_addr;
  wire [     GX_QI_W-1:0] gx_res_ql_rdata;

  // Item pipeline: query list read, bitmap read, write, then the count
  reg                     gx_res_q1_valid_q;
  reg                     gx_res_q1_buf_q;
  reg                     gx_res_q2_valid_q;
  reg                     gx_res_q2_buf_q;
  wire [   WORD_BITS-1:0] gx_res_u0_mask;
  wire [WORD_FIELD_W-1:0] gx_res_u0_word_field;
  wire [      WORD_W-1:0] gx_res_u0_word;
  wire                    gx_res_u0_item;
  wire [       WORDS-1:0] gx_res_u0_sum;
  reg                     gx_res_u1_valid_q;
  reg                     gx_res_u1_buf_q;
  reg  [      WORD_W-1:0] gx_res_u1_word_q;
  reg  [   WORD_BITS-1:0] gx_res_u1_mask_q;
  reg                     gx_res_u1_sum_q;
  reg                     gx_res_u2_valid_q;
  reg                     gx_res_u2_buf_q;
  reg  [      WORD_W-1:0] gx_res_u2_word_q;
  reg  [   WORD_BITS-1:0] gx_res_u2_mask_q;
  reg                     gx_res_u2_sum_q;
  wire [   WORD_BITS-1:0] gx_res_u2_stored;
  wire [   WORD_BITS-1:0] gx_res_u2_old;
  wire [   WORD_BITS-1:0] gx_res_u2_new;
  wire                    gx_res_u2_fw1_hit;
  wire                    gx_res_u2_fw2_hit;
  wire                    gx_res_u2_write;
  reg                     gx_res_u3_valid_q;
  reg                     gx_res_u3_buf_q;
  reg  [   WORD_BITS-1:0] gx_res_u3_fresh_q;
  reg                     gx_res_u4_valid_q;
  reg                     gx_res_u4_buf_q;
  reg  [     QUARTER_W:0] gx_res_u4_part_q      [         0:3];
  wire [         BIT_W:0] gx_res_u4_fresh_count;

  // Writes not yet visible to a bitmap read
  reg                     gx_res_fw1_valid_q;
  reg                     gx_res_fw1_buf_q;
  reg  [      WORD_W-1:0] gx_res_fw1_word_q;
  reg  [   WORD_BITS-1:0] gx_res_fw1_data_q;
  reg                     gx_res_fw2_valid_q;
  reg                     gx_res_fw2_buf_q;
  reg  [      WORD_W-1:0] gx_res_fw2_word_q;
  reg  [   WORD_BITS-1:0] gx_res_fw2_data_q;

  // Bitmap: summary flops and the level-two memories
  reg  [       WORDS-1:0] gx_res_sum_q          [         0:1];
  wire [   WORD_BITS-1:0] gx_res_l2_rdata       [         0:1];
  wire                    gx_res_walk_buf;
  wire                    gx_res_walk_re;
  wire                    gx_res_walk_we;
  wire [      WORD_W-1:0] gx_res_walk_word;
  wire                    gx_res_doc_take;
  wire                    gx_res_doc_done;
  wire                    gx_res_out_idle;

  // Count the set bits of a quarter word
  function [QUARTER_W:0] count_quarter;
    input [QUARTER-1:0] bits;
    integer i;
    begin
      count_quarter = {(QUARTER_W + 1) {1'b0}};
      for (i = 0; i < QUARTER; i = i + 1) count_quarter = count_quarter + bits[i];
    end
  endfunction

  // Sweep both level-two buffers after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_sweep_q      <= 1'b1;
      gx_res_sweep_addr_q <= {WORD_W{1'b0}};
      gx_res_ready        <= 1'b0;
    end else if (gx_res_sweep_q) begin
      gx_res_sweep_addr_q <= gx_res_sweep_addr_q + 1'b1;
      if (&gx_res_sweep_addr_q) begin
        gx_res_sweep_q <= 1'b0;
        gx_res_ready   <= 1'b1;
      end
    end
  end

  // Serve table accesses to the accept map and query list
  assign gx_res_tbl_mine = (gx_csr_tbl_sel == GX_TBL_ACCEPT_MAP) ||
      (gx_csr_tbl_sel == GX_TBL_QUERY_LIST);
  assign gx_res_tbl_go = gx_csr_tbl_req && gx_res_tbl_mine && (gx_res_tbl_state_q == TBL_IDLE);
  assign gx_res_tbl_am_go = gx_res_tbl_go && (gx_csr_tbl_sel == GX_TBL_ACCEPT_MAP);
  assign gx_res_tbl_ql_go = gx_res_tbl_go && (gx_csr_tbl_sel == GX_TBL_QUERY_LIST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_tbl_state_q <= TBL_IDLE;
      gx_res_tbl_am_q    <= 1'b0;
      gx_res_tbl_ack     <= 1'b0;
      gx_res_tbl_rdata   <= {GX_TBL_DATA_W{1'b0}};
    end else begin
      gx_res_tbl_ack   <= 1'b0;
      gx_res_tbl_rdata <= {GX_TBL_DATA_W{1'b0}};
      case (gx_res_tbl_state_q)
        TBL_IDLE: begin
          if (gx_res_tbl_go) begin
            gx_res_tbl_state_q <= TBL_WAIT;
            gx_res_tbl_am_q    <= gx_res_tbl_am_go;
          end
        end
        TBL_WAIT: gx_res_tbl_state_q <= TBL_DATA;
        TBL_DATA: begin
          gx_res_tbl_state_q <= TBL_ACK;
          gx_res_tbl_ack     <= 1'b1;
          if (!gx_csr_tbl_we) begin
            if (gx_res_tbl_am_q) gx_res_tbl_rdata[GX_AM_W-1:0] <= gx_res_am_rdata;
            else gx_res_tbl_rdata[GX_QI_W-1:0] <= gx_res_ql_rdata;
          end
        end
        default:  gx_res_tbl_state_q <= TBL_IDLE;
      endcase
    end
  end

  // Take events while the event FIFO has room for those in flight
  assign gx_res_ae_ready = gx_res_ready &&
      ({1'b0, gx_res_ef_used_q} + gx_res_p1_valid_q + gx_res_p2_valid_q < EF_DEPTH);
  assign gx_res_ae_take = gx_nfa_ae_valid && gx_res_ae_ready;

  // Read the accept map entry of an accepting state
  //
  // The datapath read, never the table request, steers the address, so that a reset in the
  // cycle of a table write changes only the enables.
  assign gx_res_am_req = gx_res_tbl_am_go || (gx_res_ae_take && (gx_nfa_ae_kind == GX_AE_ACCEPT));
  assign gx_res_am_we = gx_res_tbl_am_go && gx_csr_tbl_we;
  assign gx_res_am_addr = (gx_res_ae_take && (gx_nfa_ae_kind == GX_AE_ACCEPT)) ?
      gx_nfa_ae_state[STATE_W-1:0] : gx_csr_tbl_addr[STATE_W-1:0];

  gx_ram_1rw #(
      .DEPTH(STATES),
      .WIDTH(GX_AM_W),
      .AW   (STATE_W)
  ) u_accept_map (
      .clk  (clk),
      .req  (gx_res_am_req),
      .we   (gx_res_am_we),
      .addr (gx_res_am_addr),
      .wdata(gx_csr_tbl_wdata[GX_AM_W-1:0]),
      .rdata(gx_res_am_rdata)
  );

  // Close the buffer at once on a document end that meets no event ahead of it and a free
  // buffer. It then takes neither the input stages nor the issuer.
  assign gx_res_end_now = gx_res_ae_take && (gx_nfa_ae_kind == GX_AE_DOC_END) &&
      !gx_res_p1_valid_q && !gx_res_p2_valid_q && (gx_res_ef_used_q == 0) &&
      (gx_res_iss_state_q == ISS_NEXT) && !gx_res_busy_q[gx_res_iss_buf_q];

  // Carry events alongside the accept map read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_p1_valid_q <= 1'b0;
      gx_res_p2_valid_q <= 1'b0;
    end else begin
      gx_res_p1_valid_q <= gx_res_ae_take && !gx_res_end_now;
      gx_res_p2_valid_q <= gx_res_p1_valid_q;
    end
  end

  always @(posedge clk) begin
    gx_res_p1_kind_q   <= gx_nfa_ae_kind;
    gx_res_p1_off_q    <= gx_nfa_ae_off;
    gx_res_p1_status_q <= gx_nfa_ae_status;
    gx_res_p1_code_q   <= gx_nfa_ae_code;
    gx_res_p2_kind_q   <= gx_res_p1_kind_q;
    gx_res_p2_off_q    <= gx_res_p1_off_q;
    gx_res_p2_status_q <= gx_res_p1_status_q;
    gx_res_p2_code_q   <= gx_res_p1_code_q;
  end

  // Queue each event with its list
  assign gx_res_ef_push = gx_res_p2_valid_q;

  always @(posedge clk) begin
    if (gx_res_ef_push) begin
      gx_res_ef_kind_q[gx_res_ef_wr_q]   <= gx_res_p2_kind_q;
      gx_res_ef_first_q[gx_res_ef_wr_q]  <= gx_res_am_rdata[GX_AM_FIRST+:ITEM_W];
      gx_res_ef_items_q[gx_res_ef_wr_q]  <= gx_res_am_rdata[GX_AM_ITEMS+:ITEMS_W];
      gx_res_ef_off_q[gx_res_ef_wr_q]    <= gx_res_p2_off_q;
      gx_res_ef_status_q[gx_res_ef_wr_q] <= gx_res_p2_status_q;
      gx_res_ef_code_q[gx_res_ef_wr_q]   <= gx_res_p2_code_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_ef_wr_q   <= {EF_PTR_W{1'b0}};
      gx_res_ef_rd_q   <= {EF_PTR_W{1'b0}};
      gx_res_ef_used_q <= {(EF_PTR_W + 1) {1'b0}};
    end else begin
      if (gx_res_ef_push) gx_res_ef_wr_q <= gx_res_ef_wr_q + 1'b1;
      if (gx_res_ef_pop) gx_res_ef_rd_q <= gx_res_ef_rd_q + 1'b1;
      gx_res_ef_used_q <= gx_res_ef_used_q + gx_res_ef_push - gx_res_ef_pop;
    end
  end

  assign gx_res_head_kind = gx_res_ef_kind_q[gx_res_ef_rd_q];
  assign gx_res_head_first = gx_res_ef_first_q[gx_res_ef_rd_q];
  assign gx_res_head_items = gx_res_ef_items_q[gx_res_ef_rd_q];

  // Start the head event once its document's buffer is free
  assign gx_res_iss_start = (gx_res_iss_state_q == ISS_NEXT) && (gx_res_ef_used_q != 0) &&
      !gx_res_busy_q[gx_res_iss_buf_q];
  assign gx_res_iss_first = gx_res_iss_start && (gx_res_head_kind == GX_AE_ACCEPT);
  assign gx_res_iss_multi = gx_res_head_items > 1;
  assign gx_res_iss_exc = gx_res_iss_start && (gx_res_head_kind == GX_AE_EXC);
  assign gx_res_iss_mark = gx_res_iss_start && (gx_res_head_kind == GX_AE_DOC_END);
  assign gx_res_iss_item = gx_res_iss_first || (gx_res_iss_state_q == ISS_REST);
  assign gx_res_close = gx_res_iss_mark || gx_res_end_now;
  assign gx_res_iss_last = (gx_res_iss_state_q == ISS_REST) && (gx_res_iss_left_q == 1);

  // Issue every item of a list, one a cycle, and take the next event after the last
  assign gx_res_ef_pop = (gx_res_iss_start && !(gx_res_iss_first && gx_res_iss_multi)) ||
      gx_res_iss_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_iss_state_q <= ISS_NEXT;
      gx_res_iss_buf_q   <= 1'b0;
      gx_res_iss_open_q  <= 1'b0;
      gx_res_busy_q      <= 2'b00;
      gx_res_fail_q      <= 2'b00;
    end else begin
      if (gx_res_iss_first && gx_res_iss_multi || gx_res_iss_last)
        gx_res_iss_state_q <= (gx_res_iss_first && gx_res_iss_multi) ? ISS_REST : ISS_NEXT;
      if (gx_res_iss_first || gx_res_iss_exc || gx_res_close)
        gx_res_iss_open_q <= gx_res_iss_first || gx_res_iss_exc;
      if (gx_res_close) begin
        gx_res_busy_q[gx_res_iss_buf_q] <= 1'b1;
        gx_res_iss_buf_q <= !gx_res_iss_buf_q;
      end
      if (gx_res_iss_exc) gx_res_fail_q[gx_res_iss_buf_q] <= 1'b1;
      if (gx_res_doc_take) gx_res_fail_q[gx_res_walk_buf] <= 1'b0;
      if (gx_res_doc_done) gx_res_busy_q[gx_res_walk_buf] <= 1'b0;
    end
  end

  // Keep the first exception of each document
  always @(posedge clk) begin
    if (gx_res_iss_exc && !gx_res_fail_q[gx_res_iss_buf_q]) begin
      gx_res_fail_status_q[gx_res_iss_buf_q] <= gx_res_ef_status_q[gx_res_ef_rd_q];
      gx_res_fail_code_q[gx_res_iss_buf_q]   <= gx_res_ef_code_q[gx_res_ef_rd_q];
      gx_res_fail_off_q[gx_res_iss_buf_q]    <= gx_res_ef_off_q[gx_res_ef_rd_q];
    end
  end

  // Step through the items of a list
  always @(posedge clk) begin
    if (gx_res_iss_first || gx_res_iss_state_q == ISS_REST) begin
      gx_res_iss_addr_q <= (gx_res_iss_first ? gx_res_head_first : gx_res_iss_addr_q) + 1'b1;
      gx_res_iss_left_q <= (gx_res_iss_first ? gx_res_head_items : gx_res_iss_left_q) - 1'b1;
    end
  end

  // Read the query list item
  assign gx_res_ql_req = gx_res_tbl_ql_go || gx_res_iss_item;
  assign gx_res_ql_we = gx_res_tbl_ql_go && gx_csr_tbl_we;
  assign gx_res_ql_addr = gx_res_iss_item ?
      (gx_res_iss_first ? gx_res_head_first : gx_res_iss_addr_q) : gx_csr_tbl_addr[ITEM_W-1:0];

  gx_ram_1rw #(
      .DEPTH(ITEMS),
      .WIDTH(GX_QI_W),
      .AW   (ITEM_W)
  ) u_query_list (
      .clk  (clk),
      .req  (gx_res_ql_req),
      .we   (gx_res_ql_we),
      .addr (gx_res_ql_addr),
      .wdata(gx_csr_tbl_wdata[GX_QI_W-1:0]),
      .rdata(gx_res_ql_rdata)
  );

  // Carry items alongside the query list read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_q1_valid_q <= 1'b0;
      gx_res_q2_valid_q <= 1'b0;
      gx_res_u1_valid_q <= 1'b0;
      gx_res_u2_valid_q <= 1'b0;
      gx_res_u3_valid_q <= 1'b0;
      gx_res_u4_valid_q <= 1'b0;
    end else begin
      gx_res_q1_valid_q <= gx_res_iss_item;
      gx_res_q2_valid_q <= gx_res_q1_valid_q;
      gx_res_u1_valid_q <= gx_res_q2_valid_q;
      gx_res_u2_valid_q <= gx_res_u1_valid_q;
      gx_res_u3_valid_q <= gx_res_u2_valid_q;
      gx_res_u4_valid_q <= gx_res_u3_valid_q;
    end
  end

  always @(posedge clk) begin
    gx_res_q1_buf_q <= gx_res_iss_buf_q;
    gx_res_q2_buf_q <= gx_res_q1_buf_q;
  end

  // Drop an item whose word index lies past the bitmap
  assign gx_res_u0_word_field = gx_res_ql_rdata[GX_QI_WORD+:WORD_FIELD_W];
  assign gx_res_u0_word = gx_res_u0_word_field[WORD_W-1:0];
  assign gx_res_u0_item = gx_res_q2_valid_q;
  assign gx_res_u0_mask = ((gx_res_u0_word_field >> WORD_W) == 0) ?
      gx_res_ql_rdata[GX_QI_MASK+:WORD_BITS] : {WORD_BITS{1'b0}};
  assign gx_res_u0_sum = gx_res_sum_q[gx_res_q2_buf_q];

  always @(posedge clk) begin
    gx_res_u1_buf_q  <= gx_res_q2_buf_q;
    gx_res_u1_word_q <= gx_res_u0_word;
    gx_res_u1_mask_q <= gx_res_u0_mask;
    gx_res_u1_sum_q  <= gx_res_u0_sum[gx_res_u0_word];
    gx_res_u2_buf_q  <= gx_res_u1_buf_q;
    gx_res_u2_word_q <= gx_res_u1_word_q;
    gx_res_u2_mask_q <= gx_res_u1_mask_q;
    gx_res_u2_sum_q  <= gx_res_u1_sum_q;
  end

  // Merge the item into the stored word, forwarding writes the read missed
  assign gx_res_u2_stored = gx_res_u2_sum_q ? gx_res_l2_rdata[gx_res_u2_buf_q] : {WORD_BITS{1'b0}};
  assign gx_res_u2_fw1_hit = gx_res_fw1_valid_q && (gx_res_fw1_buf_q == gx_res_u2_buf_q) &&
      (gx_res_fw1_word_q == gx_res_u2_word_q);
  assign gx_res_u2_fw2_hit = gx_res_fw2_valid_q && (gx_res_fw2_buf_q == gx_res_u2_buf_q) &&
      (gx_res_fw2_word_q == gx_res_u2_word_q);
  assign gx_res_u2_old = gx_res_u2_fw1_hit ? gx_res_fw1_data_q :
      (gx_res_u2_fw2_hit ? gx_res_fw2_data_q : gx_res_u2_stored);
  assign gx_res_u2_new = gx_res_u2_old | gx_res_u2_mask_q;
  assign gx_res_u2_write = gx_res_u2_valid_q && (gx_res_u2_mask_q != {WORD_BITS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_fw1_valid_q <= 1'b0;
      gx_res_fw2_valid_q <= 1'b0;
    end else begin
      gx_res_fw1_valid_q <= gx_res_u2_write;
      gx_res_fw2_valid_q <= gx_res_fw1_valid_q;
    end
  end

  always @(posedge clk) begin
    gx_res_fw1_buf_q  <= gx_res_u2_buf_q;
    gx_res_fw1_word_q <= gx_res_u2_word_q;
    gx_res_fw1_data_q <= gx_res_u2_new;
    gx_res_fw2_buf_q  <= gx_res_fw1_buf_q;
    gx_res_fw2_word_q <= gx_res_fw1_word_q;
    gx_res_fw2_data_q <= gx_res_fw1_data_q;
  end

  // Keep the bits this item sets first, and count them over two stages
  always @(posedge clk) begin
    gx_res_u3_buf_q   <= gx_res_u2_buf_q;
    gx_res_u3_fresh_q <= gx_res_u2_mask_q & ~gx_res_u2_old;
    gx_res_u4_buf_q   <= gx_res_u3_buf_q;
  end

  genvar quarter;
  generate
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin : g_quarter
      always @(posedge clk) begin
        gx_res_u4_part_q[quarter] <= count_quarter(gx_res_u3_fresh_q[quarter*QUARTER+:QUARTER]);
      end
    end
  endgenerate

  assign gx_res_u4_fresh_count = {1'b0, gx_res_u4_part_q[0]} + {1'b0, gx_res_u4_part_q[1]} +
      {1'b0, gx_res_u4_part_q[2]} + {1'b0, gx_res_u4_part_q[3]};

  // Find the buffers that still have an item between the issuer and the count
  genvar item_buffer;
  generate
    for (item_buffer = 0; item_buffer < 2; item_buffer = item_buffer + 1) begin : g_items_of
      assign gx_res_items_of[item_buffer] =
          (gx_res_q1_valid_q && (gx_res_q1_buf_q == item_buffer)) ||
          (gx_res_q2_valid_q && (gx_res_q2_buf_q == item_buffer)) ||
          (gx_res_u1_valid_q && (gx_res_u1_buf_q == item_buffer)) ||
          (gx_res_u2_valid_q && (gx_res_u2_buf_q == item_buffer)) ||
          (gx_res_u3_valid_q && (gx_res_u3_buf_q == item_buffer)) ||
          (gx_res_u4_valid_q && (gx_res_u4_buf_q == item_buffer));
    end
  endgenerate

  // Grow the count by the new bits. A closed buffer is handed over in the cycle after its
  // last item has been counted, and at once when it has none in flight.
  wire [1:0] gx_res_closing = {gx_res_close && gx_res_iss_buf_q, gx_res_close && !gx_res_iss_buf_q};
  wire [1:0] gx_res_hand = (gx_res_closed_q | gx_res_closing) & ~gx_res_items_of;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_count_q[0]  <= {GX_CNT_W{1'b0}};
      gx_res_count_q[1]  <= {GX_CNT_W{1'b0}};
      gx_res_doc_ready_q <= 2'b00;
      gx_res_closed_q    <= 2'b00;
    end else begin
      if (gx_res_u4_valid_q) begin
        gx_res_count_q[gx_res_u4_buf_q] <= gx_res_count_q[gx_res_u4_buf_q] +
            {{(GX_CNT_W - BIT_W - 1) {1'b0}}, gx_res_u4_fresh_count};
      end
      gx_res_closed_q <= (gx_res_closed_q | gx_res_closing) & gx_res_items_of;
      if (gx_res_doc_take) begin
        gx_res_count_q[gx_res_walk_buf] <= {GX_CNT_W{1'b0}};
      end
      gx_res_doc_ready_q <= (gx_res_doc_ready_q | gx_res_hand) &
          ~({gx_res_walk_buf, !gx_res_walk_buf} & {2{gx_res_doc_take}});
    end
  end

  // Set summary bits on writes and clear them as the walk reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_res_sum_q[0] <= {WORDS{1'b0}};
      gx_res_sum_q[1] <= {WORDS{1'b0}};
    end else begin
      if (gx_res_u2_write) gx_res_sum_q[gx_res_u2_buf_q][gx_res_u2_word_q] <= 1'b1;
      if (gx_res_walk_we) gx_res_sum_q[gx_res_walk_buf][gx_res_walk_word] <= 1'b0;
    end
  end

  // Level-two buffers, shared by the sweep, the fill and the walk
  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_l2
      wire                 gx_res_walk_read;
      wire                 gx_res_walk_clear;
      wire                 gx_res_re;
      wire [   WORD_W-1:0] gx_res_raddr;
      wire                 gx_res_we;
      wire [   WORD_W-1:0] gx_res_waddr;
      wire [WORD_BITS-1:0] gx_res_wdata;
      wire [WORD_BITS-1:0] gx_res_rdata;

      assign gx_res_walk_read = (gx_res_walk_buf == buffer) && gx_res_walk_re;
      assign gx_res_walk_clear = (gx_res_walk_buf == buffer) && gx_res_walk_we;
      assign gx_res_re = gx_res_walk_read || (gx_res_u0_item && (gx_res_q2_buf_q == buffer));
      assign gx_res_raddr = gx_res_walk_read ? gx_res_walk_word : gx_res_u0_word;
      assign gx_res_we = gx_res_sweep_q || gx_res_walk_clear ||
          (gx_res_u2_write && (gx_res_u2_buf_q == buffer));
      assign gx_res_waddr = gx_res_sweep_q ? gx_res_sweep_addr_q :
          (gx_res_walk_clear ? gx_res_walk_word : gx_res_u2_word_q);
      assign gx_res_wdata = (gx_res_sweep_q || gx_res_walk_clear) ? {WORD_BITS{1'b0}} :
          gx_res_u2_new;
      assign gx_res_l2_rdata[buffer] = gx_res_rdata;

      gx_ram_1r1w #(
          .DEPTH(WORDS),
          .WIDTH(WORD_BITS),
          .AW   (WORD_W)
      ) u_level_two (
          .clk  (clk),
          .re   (gx_res_re),
          .raddr(gx_res_raddr),
          .rdata(gx_res_rdata),
          .we   (gx_res_we),
          .waddr(gx_res_waddr),
          .wdata(gx_res_wdata)
      );
    end
  endgenerate

  // Walk and send the results, one document at a time
  gx_res_out #(
      .WORDS    (WORDS),
      .WORD_BITS(WORD_BITS),
      .SEQ_BITS (SEQ_BITS)
  ) u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .gx_res_doc_valid  (gx_res_doc_ready_q[gx_res_walk_buf]),
      .gx_res_doc_fail   (gx_res_fail_q[gx_res_walk_buf]),
      .gx_res_doc_status (gx_res_fail_status_q[gx_res_walk_buf]),
      .gx_res_doc_code   (gx_res_fail_code_q[gx_res_walk_buf]),
      .gx_res_doc_off    (gx_res_fail_off_q[gx_res_walk_buf]),
      .gx_res_doc_count  (gx_res_count_q[gx_res_walk_buf]),
      .gx_res_walk_sum   (gx_res_sum_q[gx_res_walk_buf]),
      .gx_res_walk_rdata (gx_res_l2_rdata[gx_res_walk_buf]),
      .gx_res_walk_buf   (gx_res_walk_buf),
      .gx_res_walk_re    (gx_res_walk_re),
      .gx_res_walk_we    (gx_res_walk_we),
      .gx_res_walk_word  (gx_res_walk_word),
      .gx_res_doc_take   (gx_res_doc_take),
      .gx_res_doc_done   (gx_res_doc_done),
      .gx_res_out_idle   (gx_res_out_idle),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tlast      (m_axis_tlast),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .gx_res_done       (gx_res_done),
      .gx_res_done_status(gx_res_done_status),
      .gx_res_done_code  (gx_res_done_code),
      .gx_res_done_count (gx_res_done_count)
  );

  // Idle once nothing is inside or offered, including a document still open for events
  assign gx_res_idle = !gx_nfa_ae_valid && !gx_res_p1_valid_q && !gx_res_p2_valid_q &&
      (gx_res_ef_used_q == 0) && (gx_res_iss_state_q == ISS_NEXT) && !gx_res_iss_open_q &&
      !gx_res_q1_valid_q && !gx_res_q2_valid_q && !gx_res_u1_valid_q && !gx_res_u2_valid_q &&
      !gx_res_u3_valid_q && !gx_res_u4_valid_q && (gx_res_busy_q == 2'b00) && gx_res_out_idle &&
      (gx_res_tbl_state_q == TBL_IDLE) && !(gx_csr_tbl_req && gx_res_tbl_mine);

endmodule
