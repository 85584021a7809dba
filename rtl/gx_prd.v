// Predicate unit
module gx_prd (
    clk,
    rst_n,
    gx_sym_tok_valid,
    gx_sym_tok_data,
    gx_sym_tok_nbytes,
    gx_sym_tok_isval,
    gx_sym_tok_refmask,
    gx_sym_tok_event,
    gx_sym_tok_off,
    gx_sym_tok_status,
    gx_sym_tok_code,
    gx_sym_tok_sym,
    gx_prd_tok_ready,
    gx_prd_te_valid,
    gx_prd_te_kind,
    gx_prd_te_sym,
    gx_prd_te_pred,
    gx_prd_te_empty,
    gx_prd_te_off,
    gx_prd_te_status,
    gx_prd_te_code,
    gx_nfa_te_ready,
    gx_csr_tbl_req,
    gx_csr_tbl_we,
    gx_csr_tbl_sel,
    gx_csr_tbl_addr,
    gx_csr_tbl_wdata,
    gx_prd_tbl_ack,
    gx_prd_tbl_rdata,
    gx_prd_credit_ret,
    gx_prd_idle
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GX_PRD_DEC_N = 4;
  localparam GX_PRD_BUF_N = GX_PVAL_MAX;
  localparam GX_PRD_LEN_W = 6;
  localparam [GX_PRD_LEN_W-1:0] GX_PRD_LEN_SAT = GX_PVAL_MAX + 1;
  localparam GX_PRD_TAG_W = 10;
  localparam GX_PRD_CAND_N = 8;

  // Slots between the accumulator and the compare
  localparam GX_PRD_SLOTS = (GX_W == 4) ? 8 : 4;
  localparam GX_PRD_SLOT_W = $clog2(GX_PRD_SLOTS);

  // Tag event queue, deep enough for 32 held PRED items and a START
  localparam GX_PRD_OUT_N = 64;
  localparam GX_PRD_OUT_W = $clog2(GX_PRD_OUT_N);
  localparam GX_PRD_USED_W = GX_PRD_OUT_W + 2;

  // Table access states
  localparam [1:0] GX_PRD_TBL_IDLE = 2'd0;
  localparam [1:0] GX_PRD_TBL_WAIT = 2'd1;
  localparam [1:0] GX_PRD_TBL_READ = 2'd2;
  localparam [1:0] GX_PRD_TBL_ACK = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire gx_sym_tok_valid;
  input wire [8*GX_W-1:0] gx_sym_tok_data;
  input wire [2:0] gx_sym_tok_nbytes;
  input wire gx_sym_tok_isval;
  input wire [GX_W-1:0] gx_sym_tok_refmask;
  input wire [3:0] gx_sym_tok_event;
  input wire [GX_OFF_W-1:0] gx_sym_tok_off;
  input wire [1:0] gx_sym_tok_status;
  input wire [3:0] gx_sym_tok_code;
  input wire [GX_SYM_W-1:0] gx_sym_tok_sym;
  output wire gx_prd_tok_ready;
  output wire gx_prd_te_valid;
  output wire [2:0] gx_prd_te_kind;
  output wire [GX_SYM_W-1:0] gx_prd_te_sym;
  output wire [GX_PRED_W-1:0] gx_prd_te_pred;
  output wire gx_prd_te_empty;
  output wire [GX_OFF_W-1:0] gx_prd_te_off;
  output wire [1:0] gx_prd_te_status;
  output wire [3:0] gx_prd_te_code;
  input wire gx_nfa_te_ready;
  input wire gx_csr_tbl_req;
  input wire gx_csr_tbl_we;
  input wire [3:0] gx_csr_tbl_sel;
  // Addresses are range-checked upstream and entries are narrower than the bus
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GX_TBL_ADDR_W-1:0] gx_csr_tbl_addr;
  input wire [GX_TBL_DATA_W-1:0] gx_csr_tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire gx_prd_tbl_ack;
  output wire [GX_TBL_DATA_W-1:0] gx_prd_tbl_rdata;
  output wire gx_prd_credit_ret;
  output wire gx_prd_idle;

  integer i;
  integer j;

  // Table bus

  reg [1:0] gx_prd_tbl_state_q;
  reg [3:0] gx_prd_tbl_sel_q;
  reg gx_prd_tbl_ack_q;
  reg [GX_PVAL_W-1:0] gx_prd_tbl_rdata_q;

  wire gx_prd_tbl_mine = gx_csr_tbl_req &&
      (gx_csr_tbl_sel == GX_TBL_PRED_HASH0 || gx_csr_tbl_sel == GX_TBL_PRED_HASH1 ||
       gx_csr_tbl_sel == GX_TBL_PRED_VALUE);
  // Serve a request only once the datapath is empty, and hold tokens back meanwhile
  wire gx_prd_dp_empty;
  wire gx_prd_tbl_go = gx_prd_tbl_mine && (gx_prd_tbl_state_q == GX_PRD_TBL_IDLE) && gx_prd_dp_empty;

  wire [GX_PBUCKET_W-1:0] gx_prd_hash0_rdata;
  wire [GX_PBUCKET_W-1:0] gx_prd_hash1_rdata;
  wire [GX_PVAL_W-1:0] gx_prd_value_rdata;

  // Sequence one access and capture the read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_prd_tbl_state_q <= GX_PRD_TBL_IDLE;
      gx_prd_tbl_sel_q   <= 4'd0;
      gx_prd_tbl_ack_q   <= 1'b0;
    end else begin
      gx_prd_tbl_ack_q <= 1'b0;
      case (gx_prd_tbl_state_q)
        GX_PRD_TBL_IDLE: begin
          if (gx_prd_tbl_go) begin
            gx_prd_tbl_state_q <= GX_PRD_TBL_WAIT;
            gx_prd_tbl_sel_q   <= gx_csr_tbl_sel;
          end
        end
        GX_PRD_TBL_WAIT: gx_prd_tbl_state_q <= GX_PRD_TBL_READ;
        GX_PRD_TBL_READ: begin
          gx_prd_tbl_state_q <= GX_PRD_TBL_ACK;
          gx_prd_tbl_ack_q   <= 1'b1;
        end
        default: gx_prd_tbl_state_q <= GX_PRD_TBL_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (gx_prd_tbl_state_q == GX_PRD_TBL_READ) begin
      if (gx_prd_tbl_sel_q == GX_TBL_PRED_HASH0)
        gx_prd_tbl_rdata_q <= {{(GX_PVAL_W - GX_PBUCKET_W) {1'b0}}, gx_prd_hash0_rdata};
      else if (gx_prd_tbl_sel_q == GX_TBL_PRED_HASH1)
        gx_prd_tbl_rdata_q <= {{(GX_PVAL_W - GX_PBUCKET_W) {1'b0}}, gx_prd_hash1_rdata};
      else gx_prd_tbl_rdata_q <= gx_prd_value_rdata;
    end
  end

  assign gx_prd_tbl_ack = gx_prd_tbl_ack_q;
  assign gx_prd_tbl_rdata = gx_prd_tbl_ack_q ?
      {{(GX_TBL_DATA_W - GX_PVAL_W) {1'b0}}, gx_prd_tbl_rdata_q} : {GX_TBL_DATA_W{1'b0}};

  // Decode

  wire gx_prd_dec_valid_q;
  wire [8*GX_PRD_DEC_N-1:0] gx_prd_dec_bytes_q;
  wire [2:0] gx_prd_dec_count_q;
  wire [3:0] gx_prd_dec_event_q;
  wire [GX_SYM_W-1:0] gx_prd_dec_sym_q;
  wire [GX_OFF_W-1:0] gx_prd_dec_off_q;
  wire [1:0] gx_prd_dec_status_q;
  wire [3:0] gx_prd_dec_code_q;
  wire gx_prd_dec_busy;
  wire gx_prd_acc_take;

  gx_prd_dec u_gx_prd_dec (
      .clk(clk),
      .rst_n(rst_n),
      .gx_sym_tok_valid(gx_sym_tok_valid),
      .gx_sym_tok_data(gx_sym_tok_data),
      .gx_sym_tok_nbytes(gx_sym_tok_nbytes),
      .gx_sym_tok_isval(gx_sym_tok_isval),
      .gx_sym_tok_refmask(gx_sym_tok_refmask),
      .gx_sym_tok_event(gx_sym_tok_event),
      .gx_sym_tok_off(gx_sym_tok_off),
      .gx_sym_tok_status(gx_sym_tok_status),
      .gx_sym_tok_code(gx_sym_tok_code),
      .gx_sym_tok_sym(gx_sym_tok_sym),
      .gx_prd_tok_ready(gx_prd_tok_ready),
      .gx_prd_dec_hold(gx_prd_tbl_mine),
      .gx_prd_dec_take(gx_prd_acc_take),
      .gx_prd_dec_valid_q(gx_prd_dec_valid_q),
      .gx_prd_dec_bytes_q(gx_prd_dec_bytes_q),
      .gx_prd_dec_count_q(gx_prd_dec_count_q),
      .gx_prd_dec_event_q(gx_prd_dec_event_q),
      .gx_prd_dec_sym_q(gx_prd_dec_sym_q),
      .gx_prd_dec_off_q(gx_prd_dec_off_q),
      .gx_prd_dec_status_q(gx_prd_dec_status_q),
      .gx_prd_dec_code_q(gx_prd_dec_code_q),
      .gx_prd_dec_busy(gx_prd_dec_busy),
      .gx_prd_credit_ret(gx_prd_credit_ret)
  );

  // Accumulate the value

  reg [GX_SYM_W-1:0] gx_prd_acc_sym_q;
  reg [GX_PRD_LEN_W-1:0] gx_prd_acc_len_q;
  reg [31:0] gx_prd_acc_crc_q;
  reg [8*GX_PRD_BUF_N-1:0] gx_prd_acc_buf_q;
  reg [GX_SYM_W-1:0] gx_prd_acc_tag_sym_q;

  // Slot queue
  reg [2:0] gx_prd_slot_kind_q[0:GX_PRD_SLOTS-1];
  reg [GX_SYM_W-1:0] gx_prd_slot_sym_q[0:GX_PRD_SLOTS-1];
  reg gx_prd_slot_probe_q[0:GX_PRD_SLOTS-1];
  reg [GX_PRD_LEN_W-1:0] gx_prd_slot_len_q[0:GX_PRD_SLOTS-1];
  reg [2*GX_PBKT_W-1:0] gx_prd_slot_bucket_q[0:GX_PRD_SLOTS-1];
  reg [GX_PRD_TAG_W-1:0] gx_prd_slot_tag_q[0:GX_PRD_SLOTS-1];
  reg [8*GX_PRD_BUF_N-1:0] gx_prd_slot_value_q[0:GX_PRD_SLOTS-1];
  reg gx_prd_slot_empty_q[0:GX_PRD_SLOTS-1];
  reg [GX_OFF_W-1:0] gx_prd_slot_off_q[0:GX_PRD_SLOTS-1];
  reg [1:0] gx_prd_slot_status_q[0:GX_PRD_SLOTS-1];
  reg [3:0] gx_prd_slot_code_q[0:GX_PRD_SLOTS-1];
  reg [GX_PRD_CAND_N-1:0] gx_prd_slot_cand_q[0:GX_PRD_SLOTS-1];
  reg [GX_PRD_CAND_N*GX_PRED_W-1:0] gx_prd_slot_cand_pred_q[0:GX_PRD_SLOTS-1];
  reg [GX_PRD_SLOTS-1:0] gx_prd_slot_filt_q;

  reg [GX_PRD_SLOT_W:0] gx_prd_wr_ptr_q;
  reg [GX_PRD_SLOT_W:0] gx_prd_iss_ptr_q;
  reg [GX_PRD_SLOT_W:0] gx_prd_seq_ptr_q;
  reg [GX_PRD_SLOT_W:0] gx_prd_free_ptr_q;

  wire [GX_PRD_SLOT_W-1:0] gx_prd_wr_idx = gx_prd_wr_ptr_q[GX_PRD_SLOT_W-1:0];
  wire [GX_PRD_SLOT_W:0] gx_prd_slot_used = gx_prd_wr_ptr_q - gx_prd_free_ptr_q;
  wire gx_prd_slot_full = gx_prd_slot_used[GX_PRD_SLOT_W];

  // Append the decoded bytes
  wire [31:0] gx_prd_acc_crc_next;
  gx_crc32c #(
      .NB(GX_PRD_DEC_N)
  ) u_gx_prd_crc_value (
      .crc_in (gx_prd_acc_crc_q),
      .data   (gx_prd_dec_bytes_q),
      .count  (gx_prd_dec_count_q),
      .crc_out(gx_prd_acc_crc_next)
  );

  wire [31:0] gx_prd_acc_crc_sym;
  wire [15:0] gx_prd_acc_sym_bytes = {{(16 - GX_SYM_W) {1'b0}}, gx_prd_dec_sym_q};
  gx_crc32c #(
      .NB(2)
  ) u_gx_prd_crc_sym (
      .crc_in (32'hFFFFFFFF),
      .data   (gx_prd_acc_sym_bytes),
      .count  (3'd2),
      .crc_out(gx_prd_acc_crc_sym)
  );

  wire [GX_PRD_LEN_W:0] gx_prd_acc_len_sum = {1'b0, gx_prd_acc_len_q} +
      {{(GX_PRD_LEN_W - 2) {1'b0}}, gx_prd_dec_count_q};
  wire [GX_PRD_LEN_W-1:0] gx_prd_acc_len_next = (gx_prd_acc_len_sum > {1'b0, GX_PRD_LEN_SAT}) ?
      GX_PRD_LEN_SAT : gx_prd_acc_len_sum[GX_PRD_LEN_W-1:0];

  reg [8*GX_PRD_BUF_N-1:0] gx_prd_acc_buf_next;
  always @* begin
    gx_prd_acc_buf_next = gx_prd_acc_buf_q;
    for (i = 0; i < GX_PRD_BUF_N; i = i + 1) begin
      for (j = 0; j < GX_PRD_DEC_N; j = j + 1) begin
        if (i >= j && {29'd0, gx_prd_dec_count_q} > j && {26'd0, gx_prd_acc_len_q} == i - j)
          gx_prd_acc_buf_next[8*i+:8] = gx_prd_dec_bytes_q[8*j+:8];
      end
    end
  end

  // Push values and events into the slot queue
  wire gx_prd_acc_push = gx_prd_dec_event_q == GX_EV_ATTR_VALUE ||
      gx_prd_dec_event_q == GX_EV_STAG || gx_prd_dec_event_q == GX_EV_STAG_CLOSE ||
      gx_prd_dec_event_q == GX_EV_STAG_EMPTY || gx_prd_dec_event_q == GX_EV_ETAG ||
      gx_prd_dec_event_q == GX_EV_DOC_END || gx_prd_dec_event_q == GX_EV_EXC;
  assign gx_prd_acc_take = gx_prd_dec_valid_q && (!gx_prd_acc_push || !gx_prd_slot_full);
  wire gx_prd_slot_load = gx_prd_acc_take && gx_prd_acc_push;
  wire gx_prd_acc_bypass;
  wire gx_prd_slot_write = gx_prd_slot_load && !gx_prd_acc_bypass;

  reg [2:0] gx_prd_acc_kind;
  reg [GX_SYM_W-1:0] gx_prd_acc_slot_sym;
  always @* begin
    gx_prd_acc_slot_sym = gx_prd_dec_sym_q;
    case (gx_prd_dec_event_q)
      GX_EV_ATTR_VALUE: begin
        gx_prd_acc_kind = GX_TE_PRED;
        gx_prd_acc_slot_sym = gx_prd_acc_sym_q;
      end
      GX_EV_STAG: gx_prd_acc_kind = GX_TE_START;
      GX_EV_STAG_CLOSE, GX_EV_STAG_EMPTY: begin
        gx_prd_acc_kind = GX_TE_START;
        gx_prd_acc_slot_sym = gx_prd_acc_tag_sym_q;
      end
      GX_EV_ETAG: gx_prd_acc_kind = GX_TE_END;
      GX_EV_DOC_END: gx_prd_acc_kind = GX_TE_DOC_END;
      default: gx_prd_acc_kind = GX_TE_EXC;
    endcase
  end

  // The CRC bits between the bank 1 bucket and the tag select nothing
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] gx_prd_acc_key = ~gx_prd_acc_crc_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire gx_prd_acc_probe = (gx_prd_dec_event_q == GX_EV_ATTR_VALUE) &&
      (gx_prd_acc_sym_q < GX_SYMS) && (gx_prd_acc_len_next <= GX_PVAL_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_prd_acc_sym_q <= GX_SYM_UNKNOWN;
      gx_prd_acc_len_q <= {GX_PRD_LEN_W{1'b0}};
    end else if (gx_prd_acc_take) begin
      if (gx_prd_dec_event_q == GX_EV_ATTR_NAME) begin
        gx_prd_acc_sym_q <= gx_prd_dec_sym_q;
        gx_prd_acc_len_q <= {GX_PRD_LEN_W{1'b0}};
      end else begin
        gx_prd_acc_len_q <= gx_prd_acc_len_next;
      end
    end
  end

  always @(posedge clk) begin
    if (gx_prd_acc_take) begin
      if (gx_prd_dec_event_q == GX_EV_ATTR_NAME) begin
        gx_prd_acc_crc_q <= gx_prd_acc_crc_sym;
        gx_prd_acc_buf_q <= {8 * GX_PRD_BUF_N{1'b0}};
      end else begin
        gx_prd_acc_crc_q <= gx_prd_acc_crc_next;
        gx_prd_acc_buf_q <= gx_prd_acc_buf_next;
      end
      if (gx_prd_dec_event_q == GX_EV_STAG_NAME) gx_prd_acc_tag_sym_q <= gx_prd_dec_sym_q;
    end
  end

  // Probe the hash banks

  reg [GX_PRD_OUT_W:0] gx_prd_out_wr_q;
  reg [GX_PRD_OUT_W:0] gx_prd_out_commit_q;
  reg [GX_PRD_OUT_W:0] gx_prd_out_rd_q;

  wire [GX_PRD_SLOT_W-1:0] gx_prd_iss_idx = gx_prd_iss_ptr_q[GX_PRD_SLOT_W-1:0];
  wire [GX_PRD_SLOT_W:0] gx_prd_inflight = gx_prd_iss_ptr_q - gx_prd_free_ptr_q;
  wire [GX_PRD_OUT_W:0] gx_prd_out_used = gx_prd_out_wr_q - gx_prd_out_rd_q;

  // Issue only when the event queue has room for every item in flight
  wire [GX_PRD_USED_W-1:0] gx_prd_out_claim = {1'b0, gx_prd_out_used} +
      {{(GX_PRD_USED_W - GX_PRD_SLOT_W - 1) {1'b0}}, gx_prd_inflight};
  wire gx_prd_iss_fire = (gx_prd_iss_ptr_q != gx_prd_wr_ptr_q) && (gx_prd_out_claim < GX_PRD_OUT_N);
  wire gx_prd_iss_probe = gx_prd_iss_fire && gx_prd_slot_probe_q[gx_prd_iss_idx];
  wire [2*GX_PBKT_W-1:0] gx_prd_iss_bucket = gx_prd_slot_bucket_q[gx_prd_iss_idx];

  reg gx_prd_h1_valid_q;
  reg gx_prd_h1_probe_q;
  reg [GX_PRD_SLOT_W-1:0] gx_prd_h1_slot_q;
  reg [GX_PRD_TAG_W-1:0] gx_prd_h1_tag_q;
  reg [GX_PRD_LEN_W-1:0] gx_prd_h1_len_q;
  reg gx_prd_h2_valid_q;
  reg gx_prd_h2_probe_q;
  reg [GX_PRD_SLOT_W-1:0] gx_prd_h2_slot_q;
  reg [GX_PRD_TAG_W-1:0] gx_prd_h2_tag_q;
  reg [GX_PRD_LEN_W-1:0] gx_prd_h2_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_prd_h1_valid_q <= 1'b0;
      gx_prd_h1_probe_q <= 1'b0;
      gx_prd_h2_valid_q <= 1'b0;
      gx_prd_h2_probe_q <= 1'b0;
    end else begin
      gx_prd_h1_valid_q <= gx_prd_iss_fire;
      gx_prd_h1_probe_q <= gx_prd_iss_probe;
      gx_prd_h2_valid_q <= gx_prd_h1_valid_q;
      gx_prd_h2_probe_q <= gx_prd_h1_probe_q;
    end
  end

  always @(posedge clk) begin
    gx_prd_h1_slot_q <= gx_prd_iss_idx;
    gx_prd_h1_tag_q  <= gx_prd_slot_tag_q[gx_prd_iss_idx];
    gx_prd_h1_len_q  <= gx_prd_slot_len_q[gx_prd_iss_idx];
    gx_prd_h2_slot_q <= gx_prd_h1_slot_q;
    gx_prd_h2_tag_q  <= gx_prd_h1_tag_q;
    gx_prd_h2_len_q  <= gx_prd_h1_len_q;
  end

  // Filter the eight entries by valid, tag and length
  reg [GX_PRD_CAND_N-1:0] gx_prd_h2_cand;
  reg [GX_PRD_CAND_N*GX_PRED_W-1:0] gx_prd_h2_cand_pred;
  reg [GX_PENT_W-1:0] gx_prd_h2_entry;
  always @* begin
    gx_prd_h2_entry = {GX_PENT_W{1'b0}};
    for (i = 0; i < GX_PRD_CAND_N; i = i + 1) begin
      if (i < 4) gx_prd_h2_entry = gx_prd_hash0_rdata[GX_PENT_W*i+:GX_PENT_W];
      else gx_prd_h2_entry = gx_prd_hash1_rdata[GX_PENT_W*(i-4)+:GX_PENT_W];
      gx_prd_h2_cand[i] = gx_prd_h2_probe_q && gx_prd_h2_entry[GX_PE_VALID] &&
          (gx_prd_h2_entry[GX_PE_TAG+:GX_PRD_TAG_W] == gx_prd_h2_tag_q) &&
          (gx_prd_h2_entry[GX_PE_LEN+:GX_PRD_LEN_W] == gx_prd_h2_len_q);
      gx_prd_h2_cand_pred[GX_PRED_W*i+:GX_PRED_W] = gx_prd_h2_entry[GX_PE_PRED+:GX_PRED_W];
    end
  end

  // Read the candidate value entries

  wire [GX_PRD_SLOT_W-1:0] gx_prd_seq_idx = gx_prd_seq_ptr_q[GX_PRD_SLOT_W-1:0];
  wire gx_prd_seq_fire = (gx_prd_seq_ptr_q != gx_prd_iss_ptr_q) && gx_prd_slot_filt_q[gx_prd_seq_idx];
  wire [GX_PRD_CAND_N-1:0] gx_prd_seq_cand = gx_prd_slot_cand_q[gx_prd_seq_idx];
  wire [GX_PRD_CAND_N*GX_PRED_W-1:0] gx_prd_seq_cand_pred = gx_prd_slot_cand_pred_q[gx_prd_seq_idx];
  wire [GX_PRD_CAND_N-1:0] gx_prd_seq_first = gx_prd_seq_cand & (~gx_prd_seq_cand + 1'b1);
  wire [GX_PRD_CAND_N-1:0] gx_prd_seq_rest = gx_prd_seq_cand & ~gx_prd_seq_first;
  wire gx_prd_seq_read = gx_prd_seq_fire && (gx_prd_seq_cand != {GX_PRD_CAND_N{1'b0}});
  wire gx_prd_seq_last = (gx_prd_seq_rest == {GX_PRD_CAND_N{1'b0}});

  reg [GX_PRED_W-1:0] gx_prd_seq_pred;
  always @* begin
    gx_prd_seq_pred = {GX_PRED_W{1'b0}};
    for (i = 0; i < GX_PRD_CAND_N; i = i + 1) begin
      if (gx_prd_seq_first[i]) gx_prd_seq_pred = gx_prd_seq_cand_pred[GX_PRED_W*i+:GX_PRED_W];
    end
  end

  reg gx_prd_v1_valid_q;
  reg gx_prd_v1_read_q;
  reg gx_prd_v1_last_q;
  reg [GX_PRD_SLOT_W-1:0] gx_prd_v1_slot_q;
  reg [GX_PRED_W-1:0] gx_prd_v1_pred_q;
  reg gx_prd_v2_valid_q;
  reg gx_prd_v2_read_q;
  reg gx_prd_v2_last_q;
  reg [GX_PRD_SLOT_W-1:0] gx_prd_v2_slot_q;
  reg [GX_PRED_W-1:0] gx_prd_v2_pred_q;
  reg gx_prd_v2_hit_q;
  reg [GX_PRED_W-1:0] gx_prd_v2_hit_pred_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_prd_v1_valid_q <= 1'b0;
      gx_prd_v1_read_q  <= 1'b0;
      gx_prd_v1_last_q  <= 1'b0;
      gx_prd_v2_valid_q <= 1'b0;
      gx_prd_v2_read_q  <= 1'b0;
      gx_prd_v2_last_q  <= 1'b0;
    end else begin
      gx_prd_v1_valid_q <= gx_prd_seq_fire;
      gx_prd_v1_read_q  <= gx_prd_seq_read;
      gx_prd_v1_last_q  <= gx_prd_seq_last;
      gx_prd_v2_valid_q <= gx_prd_v1_valid_q;
      gx_prd_v2_read_q  <= gx_prd_v1_read_q;
      gx_prd_v2_last_q  <= gx_prd_v1_last_q;
    end
  end

  always @(posedge clk) begin
    gx_prd_v1_slot_q <= gx_prd_seq_idx;
    gx_prd_v1_pred_q <= gx_prd_seq_pred;
    gx_prd_v2_slot_q <= gx_prd_v1_slot_q;
    gx_prd_v2_pred_q <= gx_prd_v1_pred_q;
  end

  // Confirm against the value entry
  wire [GX_SYM_W-1:0] gx_prd_v2_sym = gx_prd_slot_sym_q[gx_prd_v2_slot_q];
  wire [GX_PVAL_W-1:0] gx_prd_v2_expect = {
    gx_prd_v2_sym[GX_NSYM_W-1:0],
    gx_prd_slot_len_q[gx_prd_v2_slot_q],
    gx_prd_slot_value_q[gx_prd_v2_slot_q]
  };
  wire gx_prd_v2_match = gx_prd_v2_read_q && (gx_prd_value_rdata == gx_prd_v2_expect);
  wire gx_prd_v2_hit = gx_prd_v2_hit_q || gx_prd_v2_match;
  wire [GX_PRED_W-1:0] gx_prd_v2_hit_pred = gx_prd_v2_hit_q ? gx_prd_v2_hit_pred_q : gx_prd_v2_pred_q;
  wire gx_prd_v2_done = gx_prd_v2_valid_q && gx_prd_v2_last_q;

  // Keep the first match of an item with several candidates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_prd_v2_hit_q <= 1'b0;
    end else if (gx_prd_v2_valid_q) begin
      gx_prd_v2_hit_q <= gx_prd_v2_hit && !gx_prd_v2_last_q;
    end
  end

  always @(posedge clk) begin
    if (gx_prd_v2_valid_q) gx_prd_v2_hit_pred_q <= gx_prd_v2_hit_pred;
  end

  // Move the slot pointers. An item without a probe is marked filtered at issue, so it
  // reaches Q in the next cycle instead of after H2. Its own H2 write comes before the
  // slot can be freed and reused, and writes the same empty mask.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_prd_wr_ptr_q <= {(GX_PRD_SLOT_W + 1) {1'b0}};
      gx_prd_iss_ptr_q <= {(GX_PRD_SLOT_W + 1) {1'b0}};
      gx_prd_seq_ptr_q <= {(GX_PRD_SLOT_W + 1) {1'b0}};
      gx_prd_free_ptr_q <= {(GX_PRD_SLOT_W + 1) {1'b0}};
      gx_prd_slot_filt_q <= {GX_PRD_SLOTS{1'b0}};
    end else begin
      if (gx_prd_slot_write) begin
        gx_prd_wr_ptr_q <= gx_prd_wr_ptr_q + 1'b1;
        gx_prd_slot_filt_q[gx_prd_wr_idx] <= 1'b0;
      end
      if (gx_prd_iss_fire) gx_prd_iss_ptr_q <= gx_prd_iss_ptr_q + 1'b1;
      if (gx_prd_iss_fire && !gx_prd_iss_probe) gx_prd_slot_filt_q[gx_prd_iss_idx] <= 1'b1;
      if (gx_prd_h2_valid_q) gx_prd_slot_filt_q[gx_prd_h2_slot_q] <= 1'b1;
      if (gx_prd_seq_fire && gx_prd_seq_last) gx_prd_seq_ptr_q <= gx_prd_seq_ptr_q + 1'b1;
      if (gx_prd_v2_done) gx_prd_free_ptr_q <= gx_prd_free_ptr_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gx_prd_slot_load) begin
      gx_prd_slot_kind_q[gx_prd_wr_idx] <= gx_prd_acc_kind;
      gx_prd_slot_sym_q[gx_prd_wr_idx] <= gx_prd_acc_slot_sym;
      gx_prd_slot_probe_q[gx_prd_wr_idx] <= gx_prd_acc_probe;
      gx_prd_slot_len_q[gx_prd_wr_idx] <= gx_prd_acc_len_next;
      gx_prd_slot_bucket_q[gx_prd_wr_idx] <= gx_prd_acc_key[2*GX_PBKT_W-1:0];
      gx_prd_slot_tag_q[gx_prd_wr_idx] <= gx_prd_acc_key[31:32-GX_PRD_TAG_W];
      gx_prd_slot_value_q[gx_prd_wr_idx] <= gx_prd_acc_buf_next;
      gx_prd_slot_empty_q[gx_prd_wr_idx] <= (gx_prd_dec_event_q == GX_EV_STAG_EMPTY);
      gx_prd_slot_off_q[gx_prd_wr_idx] <= gx_prd_dec_off_q;
      gx_prd_slot_status_q[gx_prd_wr_idx] <= gx_prd_dec_status_q;
      gx_prd_slot_code_q[gx_prd_wr_idx] <= gx_prd_dec_code_q;
    end
    if (gx_prd_iss_fire && !gx_prd_iss_probe) begin
      gx_prd_slot_cand_q[gx_prd_iss_idx] <= {GX_PRD_CAND_N{1'b0}};
    end
    if (gx_prd_seq_fire) gx_prd_slot_cand_q[gx_prd_seq_idx] <= gx_prd_seq_rest;
    if (gx_prd_h2_valid_q) begin
      gx_prd_slot_cand_q[gx_prd_h2_slot_q] <= gx_prd_h2_cand;
      gx_prd_slot_cand_pred_q[gx_prd_h2_slot_q] <= gx_prd_h2_cand_pred;
    end
  end

  // Tag event queue

  reg [2:0] gx_prd_out_kind_q[0:GX_PRD_OUT_N-1];
  reg [GX_SYM_W-1:0] gx_prd_out_sym_q[0:GX_PRD_OUT_N-1];
  reg gx_prd_out_empty_q[0:GX_PRD_OUT_N-1];
  reg [GX_OFF_W-1:0] gx_prd_out_off_q[0:GX_PRD_OUT_N-1];
  reg [1:0] gx_prd_out_status_q[0:GX_PRD_OUT_N-1];
  reg [3:0] gx_prd_out_code_q[0:GX_PRD_OUT_N-1];

  // Hold PRED items until their START, and drop them on EXC or DOC_END
  wire [2:0] gx_prd_v2_kind = gx_prd_slot_kind_q[gx_prd_v2_slot_q];
  wire gx_prd_v2_rollback = (gx_prd_v2_kind == GX_TE_EXC) || (gx_prd_v2_kind == GX_TE_DOC_END);
  wire gx_prd_out_push = gx_prd_v2_done && ((gx_prd_v2_kind != GX_TE_PRED) || gx_prd_v2_hit);
  wire [GX_PRD_OUT_W:0] gx_prd_out_at = gx_prd_v2_rollback ? gx_prd_out_commit_q : gx_prd_out_wr_q;
  wire [GX_PRD_OUT_W-1:0] gx_prd_out_at_idx = gx_prd_out_at[GX_PRD_OUT_W-1:0];
  wire gx_prd_out_avail = (gx_prd_out_rd_q != gx_prd_out_commit_q);
  wire [GX_PRD_OUT_W-1:0] gx_prd_out_rd_idx = gx_prd_out_rd_q[GX_PRD_OUT_W-1:0];

  reg gx_prd_te_valid_q;
  reg [2:0] gx_prd_te_kind_q;
  reg [GX_SYM_W-1:0] gx_prd_te_sym_q;
  reg gx_prd_te_empty_q;
  reg [GX_OFF_W-1:0] gx_prd_te_off_q;
  reg [1:0] gx_prd_te_status_q;
  reg [3:0] gx_prd_te_code_q;

  wire gx_prd_te_open = !gx_prd_te_valid_q || gx_nfa_te_ready;
  wire gx_prd_te_load = gx_prd_out_avail && gx_prd_te_open;

  // Send a tag event from stage A straight to the output register when no item is between A
  // and the output. The slot is still written, but its pointer does not move. An EXC or
  // DOC_END drops the PRED items of a tag that never closed on the way.
  wire gx_prd_acc_rollback = (gx_prd_dec_event_q == GX_EV_EXC) ||
      (gx_prd_dec_event_q == GX_EV_DOC_END);
  assign gx_prd_acc_bypass = gx_prd_slot_load && (gx_prd_acc_kind != GX_TE_PRED) &&
      (gx_prd_slot_used == {(GX_PRD_SLOT_W + 1) {1'b0}}) && gx_prd_te_open && !gx_prd_out_avail &&
      (gx_prd_acc_rollback || (gx_prd_out_wr_q == gx_prd_out_commit_q));

  // Send a tag event straight to the output register when nothing is queued ahead of it. A
  // START waits while PRED items of its tag sit uncommitted, and PRED items always queue.
  wire gx_prd_out_bypass = gx_prd_v2_done && gx_prd_te_open && !gx_prd_out_avail &&
      (gx_prd_v2_kind != GX_TE_PRED) &&
      (gx_prd_v2_rollback || (gx_prd_out_wr_q == gx_prd_out_commit_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_prd_out_wr_q <= {(GX_PRD_OUT_W + 1) {1'b0}};
      gx_prd_out_commit_q <= {(GX_PRD_OUT_W + 1) {1'b0}};
      gx_prd_out_rd_q <= {(GX_PRD_OUT_W + 1) {1'b0}};
    end else begin
      if (gx_prd_out_push) begin
        gx_prd_out_wr_q <= gx_prd_out_at + 1'b1;
        if (gx_prd_v2_kind != GX_TE_PRED) gx_prd_out_commit_q <= gx_prd_out_at + 1'b1;
      end else if (gx_prd_acc_bypass && gx_prd_acc_rollback) begin
        gx_prd_out_wr_q <= gx_prd_out_commit_q;
      end
      if (gx_prd_out_bypass) gx_prd_out_rd_q <= gx_prd_out_at + 1'b1;
      else if (gx_prd_te_load) gx_prd_out_rd_q <= gx_prd_out_rd_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gx_prd_out_push) begin
      gx_prd_out_kind_q[gx_prd_out_at_idx] <= gx_prd_v2_kind;
      gx_prd_out_sym_q[gx_prd_out_at_idx] <= (gx_prd_v2_kind == GX_TE_PRED) ?
          {{(GX_SYM_W - GX_PRED_W) {1'b0}}, gx_prd_v2_hit_pred} : gx_prd_v2_sym;
      gx_prd_out_empty_q[gx_prd_out_at_idx] <= gx_prd_slot_empty_q[gx_prd_v2_slot_q];
      gx_prd_out_off_q[gx_prd_out_at_idx] <= gx_prd_slot_off_q[gx_prd_v2_slot_q];
      gx_prd_out_status_q[gx_prd_out_at_idx] <= gx_prd_slot_status_q[gx_prd_v2_slot_q];
      gx_prd_out_code_q[gx_prd_out_at_idx] <= gx_prd_slot_code_q[gx_prd_v2_slot_q];
    end
  end

  // Register the tag event outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_prd_te_valid_q <= 1'b0;
      gx_prd_te_kind_q  <= 3'd0;
    end else if (gx_prd_te_open) begin
      gx_prd_te_valid_q <= gx_prd_out_avail || gx_prd_out_bypass || gx_prd_acc_bypass;
      if (gx_prd_acc_bypass) gx_prd_te_kind_q <= gx_prd_acc_kind;
      else if (gx_prd_out_bypass) gx_prd_te_kind_q <= gx_prd_v2_kind;
      else if (gx_prd_out_avail) gx_prd_te_kind_q <= gx_prd_out_kind_q[gx_prd_out_rd_idx];
    end
  end

  always @(posedge clk) begin
    if (gx_prd_acc_bypass) begin
      gx_prd_te_sym_q <= gx_prd_acc_slot_sym;
      gx_prd_te_empty_q <= gx_prd_dec_event_q == GX_EV_STAG_EMPTY;
      gx_prd_te_off_q <= gx_prd_dec_off_q;
      gx_prd_te_status_q <= gx_prd_dec_status_q;
      gx_prd_te_code_q <= gx_prd_dec_code_q;
    end else if (gx_prd_out_bypass) begin
      gx_prd_te_sym_q <= gx_prd_v2_sym;
      gx_prd_te_empty_q <= gx_prd_slot_empty_q[gx_prd_v2_slot_q];
      gx_prd_te_off_q <= gx_prd_slot_off_q[gx_prd_v2_slot_q];
      gx_prd_te_status_q <= gx_prd_slot_status_q[gx_prd_v2_slot_q];
      gx_prd_te_code_q <= gx_prd_slot_code_q[gx_prd_v2_slot_q];
    end else if (gx_prd_te_load) begin
      gx_prd_te_sym_q <= gx_prd_out_sym_q[gx_prd_out_rd_idx];
      gx_prd_te_empty_q <= gx_prd_out_empty_q[gx_prd_out_rd_idx];
      gx_prd_te_off_q <= gx_prd_out_off_q[gx_prd_out_rd_idx];
      gx_prd_te_status_q <= gx_prd_out_status_q[gx_prd_out_rd_idx];
      gx_prd_te_code_q <= gx_prd_out_code_q[gx_prd_out_rd_idx];
    end
  end

  assign gx_prd_te_valid = gx_prd_te_valid_q;
  assign gx_prd_te_kind = gx_prd_te_kind_q;
  assign gx_prd_te_sym = gx_prd_te_sym_q;
  assign gx_prd_te_pred = gx_prd_te_sym_q[GX_PRED_W-1:0];
  assign gx_prd_te_empty = gx_prd_te_empty_q;
  assign gx_prd_te_off = gx_prd_te_off_q;
  assign gx_prd_te_status = gx_prd_te_status_q;
  assign gx_prd_te_code = gx_prd_te_code_q;

  // Memories
  //
  // The datapath reads, never the table request, steer the addresses, so that a reset in the
  // cycle of a table write changes only the enables.

  wire gx_prd_tbl_write = gx_prd_tbl_go && gx_csr_tbl_we;

  gx_ram_1rw #(
      .DEPTH(GX_PBKT),
      .WIDTH(GX_PBUCKET_W),
      .AW   (GX_PBKT_W)
  ) u_gx_prd_hash0 (
      .clk  (clk),
      .req  ((gx_prd_tbl_go && gx_csr_tbl_sel == GX_TBL_PRED_HASH0) || gx_prd_iss_probe),
      .we   (gx_prd_tbl_write),
      .addr (gx_prd_iss_probe ? gx_prd_iss_bucket[GX_PBKT_W-1:0] : gx_csr_tbl_addr[GX_PBKT_W-1:0]),
      .wdata(gx_csr_tbl_wdata[GX_PBUCKET_W-1:0]),
      .rdata(gx_prd_hash0_rdata)
  );

  gx_ram_1rw #(
      .DEPTH(GX_PBKT),
      .WIDTH(GX_PBUCKET_W),
      .AW   (GX_PBKT_W)
  ) u_gx_prd_hash1 (
      .clk(clk),
      .req((gx_prd_tbl_go && gx_csr_tbl_sel == GX_TBL_PRED_HASH1) || gx_prd_iss_probe),
      .we(gx_prd_tbl_write),
      .addr (gx_prd_iss_probe ? gx_prd_iss_bucket[2*GX_PBKT_W-1:GX_PBKT_W] :
             gx_csr_tbl_addr[GX_PBKT_W-1:0]),
      .wdata(gx_csr_tbl_wdata[GX_PBUCKET_W-1:0]),
      .rdata(gx_prd_hash1_rdata)
  );

  gx_ram_1rw #(
      .DEPTH(GX_PREDS),
      .WIDTH(GX_PVAL_W),
      .AW   (GX_PRED_W)
  ) u_gx_prd_value (
      .clk  (clk),
      .req  ((gx_prd_tbl_go && gx_csr_tbl_sel == GX_TBL_PRED_VALUE) || gx_prd_seq_read),
      .we   (gx_prd_tbl_write),
      .addr (gx_prd_seq_read ? gx_prd_seq_pred : gx_csr_tbl_addr[GX_PRED_W-1:0]),
      .wdata(gx_csr_tbl_wdata[GX_PVAL_W-1:0]),
      .rdata(gx_prd_value_rdata)
  );

  // Idle

  assign gx_prd_dp_empty = !gx_prd_dec_busy && (gx_prd_slot_used == {(GX_PRD_SLOT_W + 1) {1'b0}}) &&
      (gx_prd_out_wr_q == gx_prd_out_rd_q) && !gx_prd_te_valid_q;
  assign gx_prd_idle = gx_prd_dp_empty;

endmodule
