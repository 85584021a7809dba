// Control and status registers
module gx_csr (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    gx_csr_accepting,
    gx_csr_doc_limit,
    gx_csr_start_state,
    gx_csr_accept_count,
    gx_csr_spread_first,
    gx_csr_tbl_req,
    gx_csr_tbl_we,
    gx_csr_tbl_sel,
    gx_csr_tbl_addr,
    gx_csr_tbl_wdata,
    gx_sym_tbl_ack,
    gx_sym_tbl_rdata,
    gx_prd_tbl_ack,
    gx_prd_tbl_rdata,
    gx_nfa_tbl_ack,
    gx_nfa_tbl_rdata,
    gx_res_tbl_ack,
    gx_res_tbl_rdata,
    gx_lex_idle,
    gx_sym_idle,
    gx_prd_idle,
    gx_nfa_idle,
    gx_stk_idle,
    gx_res_idle,
    gx_stk_ready,
    gx_res_ready,
    gx_ing_idle,
    gx_ing_bytes,
    gx_res_done,
    gx_res_done_status,
    gx_res_done_code,
    gx_res_done_count,
    gx_nfa_table_fault
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Bus widths and responses
  localparam GX_CSR_ADDR_W = 12;
  localparam GX_CSR_DATA_W = 32;
  localparam GX_CSR_WORD_W = GX_CSR_ADDR_W - 2;
  localparam GX_CSR_STAGE_WORDS = GX_TBL_DATA_W / GX_CSR_DATA_W;
  localparam [1:0] GX_CSR_RESP_OKAY = 2'd0;
  localparam [1:0] GX_CSR_RESP_SLVERR = 2'd2;

  // Register word addresses
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_ID = 10'h000;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_VERSION = 10'h001;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_BUILD = 10'h002;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CAP_QUERIES = 10'h004;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CAP_STATES = 10'h005;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CAP_TRANS_BUCKETS = 10'h006;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CAP_SYMS = 10'h007;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CAP_NAME_BUCKETS = 10'h008;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_NAME_STORE_WORDS = 10'h009;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CAP_PREDS = 10'h00A;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CAP_PRED_BUCKETS = 10'h00B;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CAP_DEPTH = 10'h00C;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CAP_ACTIVE = 10'h00D;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CHAIN_LIMIT = 10'h00E;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CAP_NFA_BANKS = 10'h00F;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CTRL = 10'h010;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_STATUS = 10'h011;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_START_STATE = 10'h012;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_ACCEPT_COUNT = 10'h013;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_DOC_LIMIT = 10'h014;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_SPREAD_FIRST = 10'h015;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_TBL_SEL = 10'h020;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_TBL_ADDR = 10'h021;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_TBL_CMD = 10'h022;
  localparam [GX_CSR_WORD_W-5:0] GX_CSR_W_TBL_DATA_ROW = 6'h03;

  // Constant register values
  localparam [GX_CSR_DATA_W-1:0] GX_CSR_ID = 32'h47585046;
  localparam [GX_CSR_DATA_W-1:0] GX_CSR_VERSION = 32'h00010000;
`ifdef GX_BUILD_SMALL
  localparam GX_CSR_SMALL = 1;
`else
  localparam GX_CSR_SMALL = 0;
`endif
  localparam [GX_CSR_DATA_W-1:0] GX_CSR_BUILD = GX_CSR_SMALL * 65536 + GX_LANES * 256 + GX_W;

  // Table commands and sizes
  localparam [GX_CSR_DATA_W-1:0] GX_CSR_CMD_WRITE = 32'd1;
  localparam [GX_CSR_DATA_W-1:0] GX_CSR_CMD_READ = 32'd2;
  localparam [GX_TBL_ADDR_W-1:0] GX_CSR_SIZE_NAME_HASH = GX_NHBKT;
  localparam [GX_TBL_ADDR_W-1:0] GX_CSR_SIZE_NAME_STORE = GX_NSTORE;
  localparam [GX_TBL_ADDR_W-1:0] GX_CSR_SIZE_PRED_HASH = GX_PBKT;
  localparam [GX_TBL_ADDR_W-1:0] GX_CSR_SIZE_PRED_VALUE = GX_PREDS;
  localparam [GX_TBL_ADDR_W:0] GX_CSR_SIZE_NFA_HDR = GX_STATES;
  localparam [GX_TBL_ADDR_W:0] GX_CSR_SIZE_NFA_TRANS = GX_NBANKS * GX_TBKT;
  localparam [GX_TBL_ADDR_W-1:0] GX_CSR_SIZE_ACCEPT_MAP = GX_QUERIES;
  localparam [GX_TBL_ADDR_W-1:0] GX_CSR_SIZE_QUERY_LIST = GX_QUERIES;

  // Counters, in register order, then per code and per limit
  localparam GX_CSR_CNT_DOCS = 0;
  localparam GX_CSR_CNT_OK = 1;
  localparam GX_CSR_CNT_MALFORMED = 2;
  localparam GX_CSR_CNT_OVERFLOW = 3;
  localparam GX_CSR_CNT_BYTES = 4;
  localparam GX_CSR_CNT_MATCHES = 5;
  localparam GX_CSR_CNT_TABLE_FAULTS = 6;
  localparam GX_CSR_CNT_REJECTED = 7;
  localparam GX_CSR_CNT_MAL_BASE = 7;
  localparam GX_CSR_MAL_CODES = 14;
  localparam GX_CSR_CNT_OVF_BASE = GX_CSR_CNT_MAL_BASE + GX_CSR_MAL_CODES;
  localparam GX_CSR_OVF_CODES = 6;
  localparam GX_CSR_CNTS = GX_CSR_CNT_OVF_BASE + GX_CSR_OVF_CODES + 1;
  localparam GX_CSR_CNT_W = 32;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CNT_BASE = 10'h040;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CNT_MAL_BASE = 10'h050;
  localparam [GX_CSR_WORD_W-1:0] GX_CSR_W_CNT_OVF_BASE = 10'h060;

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
  // Address bits 1:0 are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GX_CSR_ADDR_W-1:0] s_axil_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [GX_CSR_DATA_W-1:0] s_axil_wdata;
  // Every write is a whole word, so the strobes are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GX_CSR_DATA_W/8-1:0] s_axil_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GX_CSR_ADDR_W-1:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [GX_CSR_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // Control into the datapath
  output wire gx_csr_accepting;
  output wire [GX_OFF_W-1:0] gx_csr_doc_limit;
  output wire [GX_STATE_W-1:0] gx_csr_start_state;
  output wire [GX_STATE_W:0] gx_csr_accept_count;
  output wire [GX_STATE_W:0] gx_csr_spread_first;

  // Table bus
  output wire gx_csr_tbl_req;
  output wire gx_csr_tbl_we;
  output wire [3:0] gx_csr_tbl_sel;
  output wire [GX_TBL_ADDR_W-1:0] gx_csr_tbl_addr;
  output wire [GX_TBL_DATA_W-1:0] gx_csr_tbl_wdata;
  input wire gx_sym_tbl_ack;
  input wire [GX_TBL_DATA_W-1:0] gx_sym_tbl_rdata;
  input wire gx_prd_tbl_ack;
  input wire [GX_TBL_DATA_W-1:0] gx_prd_tbl_rdata;
  input wire gx_nfa_tbl_ack;
  input wire [GX_TBL_DATA_W-1:0] gx_nfa_tbl_rdata;
  input wire gx_res_tbl_ack;
  input wire [GX_TBL_DATA_W-1:0] gx_res_tbl_rdata;

  // Unit state
  input wire gx_lex_idle;
  input wire gx_sym_idle;
  input wire gx_prd_idle;
  input wire gx_nfa_idle;
  input wire gx_stk_idle;
  input wire gx_res_idle;
  input wire gx_stk_ready;
  input wire gx_res_ready;
  input wire gx_ing_idle;
  input wire [2:0] gx_ing_bytes;

  // Counter events
  input wire gx_res_done;
  input wire [1:0] gx_res_done_status;
  input wire [3:0] gx_res_done_code;
  input wire [GX_CNT_W-1:0] gx_res_done_count;
  input wire gx_nfa_table_fault;

  // Slave and request state
  reg gx_csr_ready_q;
  reg gx_csr_aw_held_q;
  reg gx_csr_w_held_q;
  reg gx_csr_ar_held_q;
  reg [GX_CSR_WORD_W-1:0] gx_csr_aw_word_q;
  reg [GX_CSR_WORD_W-1:0] gx_csr_ar_word_q;
  reg [GX_CSR_DATA_W-1:0] gx_csr_wdata_q;
  reg gx_csr_bvalid_q;
  reg [1:0] gx_csr_bresp_q;
  reg gx_csr_rvalid_q;
  reg [GX_CSR_DATA_W-1:0] gx_csr_rdata_q;

  // Control, image and table stage registers
  reg gx_csr_enable_q;
  reg gx_csr_drain_q;
  reg gx_csr_accepting_q;
  reg gx_csr_drained_q;
  reg gx_csr_rd_wait_q;
  reg [GX_STATE_W-1:0] gx_csr_start_state_q;
  reg [GX_STATE_W:0] gx_csr_accept_count_q;
  reg [GX_STATE_W:0] gx_csr_spread_first_q;
  reg [GX_OFF_W-1:0] gx_csr_doc_limit_q;
  reg [3:0] gx_csr_tbl_sel_q;
  reg [GX_TBL_ADDR_W-1:0] gx_csr_tbl_addr_q;
  reg [GX_TBL_DATA_W-1:0] gx_csr_tbl_data_q;
  reg gx_csr_tbl_req_q;
  reg gx_csr_tbl_we_q;

  // Counter pipeline
  reg [GX_CSR_CNTS-1:0] gx_csr_cnt_event_s1;
  reg [GX_CSR_CNTS-1:0] gx_csr_cnt_clear_s1;
  reg [2:0] gx_csr_bytes_s1;
  reg [GX_CNT_W-1:0] gx_csr_matches_s1;
  reg [GX_CSR_CNTS*GX_CSR_CNT_W-1:0] gx_csr_cnt_q;

  // Take word addresses
  wire [GX_CSR_WORD_W-1:0] gx_csr_awword = s_axil_awaddr[GX_CSR_ADDR_W-1:2];
  wire [GX_CSR_WORD_W-1:0] gx_csr_arword = s_axil_araddr[GX_CSR_ADDR_W-1:2];

  // Accept a channel while idle and its holding register is free
  wire gx_csr_slave_idle = gx_csr_ready_q & ~gx_csr_bvalid_q & ~gx_csr_rvalid_q & ~gx_csr_tbl_req_q &
      ~gx_csr_rd_wait_q;
  assign s_axil_awready = gx_csr_slave_idle & ~gx_csr_aw_held_q;
  assign s_axil_wready  = gx_csr_slave_idle & ~gx_csr_w_held_q;
  assign s_axil_arready = gx_csr_slave_idle & ~gx_csr_ar_held_q;
  wire gx_csr_aw_take = s_axil_awvalid & s_axil_awready;
  wire gx_csr_w_take = s_axil_wvalid & s_axil_wready;
  wire gx_csr_ar_take = s_axil_arvalid & s_axil_arready;

  // Serve a complete write ahead of a read
  wire gx_csr_wr_go = gx_csr_slave_idle & gx_csr_aw_held_q & gx_csr_w_held_q;
  wire gx_csr_rd_go = gx_csr_slave_idle & gx_csr_ar_held_q & ~gx_csr_wr_go;

  // Decode the write address
  wire gx_csr_wr_ctrl = gx_csr_aw_word_q == GX_CSR_W_CTRL;
  wire gx_csr_wr_start = gx_csr_aw_word_q == GX_CSR_W_START_STATE;
  wire gx_csr_wr_accept = gx_csr_aw_word_q == GX_CSR_W_ACCEPT_COUNT;
  wire gx_csr_wr_limit = gx_csr_aw_word_q == GX_CSR_W_DOC_LIMIT;
  wire gx_csr_wr_spread = gx_csr_aw_word_q == GX_CSR_W_SPREAD_FIRST;
  wire gx_csr_wr_sel = gx_csr_aw_word_q == GX_CSR_W_TBL_SEL;
  wire gx_csr_wr_addr = gx_csr_aw_word_q == GX_CSR_W_TBL_ADDR;
  wire gx_csr_wr_cmd = gx_csr_aw_word_q == GX_CSR_W_TBL_CMD;
  wire gx_csr_wr_data = gx_csr_aw_word_q[GX_CSR_WORD_W-1:4] == GX_CSR_W_TBL_DATA_ROW;
  wire [3:0] gx_csr_wr_data_word = gx_csr_aw_word_q[3:0];

  // Check a table command
  reg gx_csr_addr_ok;
  always @* begin
    case (gx_csr_tbl_sel_q)
      GX_TBL_NAME_HASH0, GX_TBL_NAME_HASH1:
      gx_csr_addr_ok = gx_csr_tbl_addr_q < GX_CSR_SIZE_NAME_HASH;
      GX_TBL_NAME_STORE: gx_csr_addr_ok = gx_csr_tbl_addr_q < GX_CSR_SIZE_NAME_STORE;
      GX_TBL_PRED_HASH0, GX_TBL_PRED_HASH1:
      gx_csr_addr_ok = gx_csr_tbl_addr_q < GX_CSR_SIZE_PRED_HASH;
      GX_TBL_PRED_VALUE: gx_csr_addr_ok = gx_csr_tbl_addr_q < GX_CSR_SIZE_PRED_VALUE;
      GX_TBL_NFA_HDR: gx_csr_addr_ok = {1'b0, gx_csr_tbl_addr_q} < GX_CSR_SIZE_NFA_HDR;
      GX_TBL_NFA_TRANS: gx_csr_addr_ok = {1'b0, gx_csr_tbl_addr_q} < GX_CSR_SIZE_NFA_TRANS;
      GX_TBL_ACCEPT_MAP: gx_csr_addr_ok = gx_csr_tbl_addr_q < GX_CSR_SIZE_ACCEPT_MAP;
      GX_TBL_QUERY_LIST: gx_csr_addr_ok = gx_csr_tbl_addr_q < GX_CSR_SIZE_QUERY_LIST;
      default: gx_csr_addr_ok = 1'b0;
    endcase
  end

  wire gx_csr_cmd_write = gx_csr_wdata_q == GX_CSR_CMD_WRITE;
  wire gx_csr_cmd_read = gx_csr_wdata_q == GX_CSR_CMD_READ;
  wire gx_csr_cmd_any = gx_csr_wr_cmd & (gx_csr_cmd_write | gx_csr_cmd_read);
  wire gx_csr_cmd_ok = gx_csr_addr_ok & gx_csr_drained_q;

  // Check DOC_LIMIT against 1 to 2^24
  wire gx_csr_limit_ok = (gx_csr_wdata_q[GX_CSR_DATA_W-1:GX_OFF_W] == 0) &
      (gx_csr_wdata_q[GX_OFF_W-1] ? (gx_csr_wdata_q[GX_OFF_W-2:0] == 0) :
                                     (gx_csr_wdata_q[GX_OFF_W-2:0] != 0));

  // Decide the write's outcome
  wire gx_csr_image_ok = gx_csr_drained_q & (~gx_csr_wr_limit | gx_csr_limit_ok);
  wire gx_csr_tbl_go = gx_csr_wr_go & gx_csr_cmd_any & gx_csr_cmd_ok;
  wire gx_csr_reject = gx_csr_wr_go &
      ((gx_csr_cmd_any & ~gx_csr_cmd_ok) |
       ((gx_csr_wr_start | gx_csr_wr_accept | gx_csr_wr_limit | gx_csr_wr_spread) &
        ~gx_csr_image_ok));
  wire gx_csr_image_we = gx_csr_wr_go & gx_csr_image_ok;

  // Select the acknowledging unit's entry
  wire gx_csr_tbl_ack = gx_csr_tbl_req_q &
      (gx_sym_tbl_ack | gx_prd_tbl_ack | gx_nfa_tbl_ack | gx_res_tbl_ack);
  wire [GX_TBL_DATA_W-1:0] gx_csr_tbl_rdata = ({GX_TBL_DATA_W{gx_sym_tbl_ack}} & gx_sym_tbl_rdata) |
      ({GX_TBL_DATA_W{gx_prd_tbl_ack}} & gx_prd_tbl_rdata) |
      ({GX_TBL_DATA_W{gx_nfa_tbl_ack}} & gx_nfa_tbl_rdata) |
      ({GX_TBL_DATA_W{gx_res_tbl_ack}} & gx_res_tbl_rdata);

  // Set READY once the sweep is done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_csr_ready_q <= 1'b0;
    else if (gx_stk_ready && gx_res_ready) gx_csr_ready_q <= 1'b1;
  end

  // Hold the address and data channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_csr_aw_held_q <= 1'b0;
      gx_csr_w_held_q  <= 1'b0;
      gx_csr_ar_held_q <= 1'b0;
      gx_csr_aw_word_q <= {GX_CSR_WORD_W{1'b0}};
      gx_csr_ar_word_q <= {GX_CSR_WORD_W{1'b0}};
      gx_csr_wdata_q   <= {GX_CSR_DATA_W{1'b0}};
    end else begin
      if (gx_csr_aw_take || gx_csr_wr_go) gx_csr_aw_held_q <= gx_csr_aw_take;
      if (gx_csr_aw_take) begin
        gx_csr_aw_word_q <= gx_csr_awword;
      end
      if (gx_csr_w_take || gx_csr_wr_go) gx_csr_w_held_q <= gx_csr_w_take;
      if (gx_csr_w_take) begin
        gx_csr_wdata_q <= s_axil_wdata;
      end
      if (gx_csr_ar_take || gx_csr_rd_go) gx_csr_ar_held_q <= gx_csr_ar_take;
      if (gx_csr_ar_take) begin
        gx_csr_ar_word_q <= gx_csr_arword;
      end
    end
  end

  // Run a table command until a unit acknowledges it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_csr_tbl_req_q <= 1'b0;
      gx_csr_tbl_we_q  <= 1'b0;
    end else begin
      if (gx_csr_tbl_go || gx_csr_tbl_ack) gx_csr_tbl_req_q <= gx_csr_tbl_go;
      if (gx_csr_tbl_go) gx_csr_tbl_we_q <= gx_csr_cmd_write;
    end
  end

  // Answer a write
  wire gx_csr_wr_answer = gx_csr_wr_go && !gx_csr_tbl_go;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_csr_bvalid_q <= 1'b0;
      gx_csr_bresp_q  <= GX_CSR_RESP_OKAY;
    end else begin
      if (gx_csr_wr_answer || gx_csr_tbl_ack || s_axil_bready)
        gx_csr_bvalid_q <= gx_csr_wr_answer || gx_csr_tbl_ack;
      if (gx_csr_wr_answer || gx_csr_tbl_ack)
        gx_csr_bresp_q <= (gx_csr_wr_answer && gx_csr_reject) ? GX_CSR_RESP_SLVERR :
            GX_CSR_RESP_OKAY;
    end
  end

  // Write the control register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_csr_enable_q <= 1'b0;
      gx_csr_drain_q  <= 1'b0;
    end else if (gx_csr_wr_go && gx_csr_wr_ctrl) begin
      gx_csr_enable_q <= gx_csr_wdata_q[0];
      gx_csr_drain_q  <= gx_csr_wdata_q[1];
    end
  end

  // Write the image registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_csr_start_state_q  <= {GX_STATE_W{1'b0}};
      gx_csr_accept_count_q <= {(GX_STATE_W + 1) {1'b0}};
      gx_csr_doc_limit_q    <= GX_DOC_MAX;
      gx_csr_spread_first_q <= GX_STATES[GX_STATE_W:0];
    end else if (gx_csr_image_we) begin
      if (gx_csr_wr_start) gx_csr_start_state_q <= gx_csr_wdata_q[GX_STATE_W-1:0];
      if (gx_csr_wr_accept) gx_csr_accept_count_q <= gx_csr_wdata_q[GX_STATE_W:0];
      if (gx_csr_wr_limit) gx_csr_doc_limit_q <= gx_csr_wdata_q[GX_OFF_W-1:0];
      if (gx_csr_wr_spread) gx_csr_spread_first_q <= gx_csr_wdata_q[GX_STATE_W:0];
    end
  end

  // Write the table select and address
  //
  // These and the entry stage take no reset, because they reach the table memories and a
  // reset in the cycle of a table write must change only the write enable.
  always @(posedge clk) begin
    if (gx_csr_wr_go) begin
      if (gx_csr_wr_sel) gx_csr_tbl_sel_q <= gx_csr_wdata_q[3:0];
      if (gx_csr_wr_addr) gx_csr_tbl_addr_q <= gx_csr_wdata_q[GX_TBL_ADDR_W-1:0];
    end
  end

  // Load the entry stage from software or from a table read
  genvar stage_word;
  generate
    for (
        stage_word = 0; stage_word < GX_CSR_STAGE_WORDS; stage_word = stage_word + 1
    ) begin : g_stage
      localparam [3:0] GX_CSR_WORD = stage_word;
      wire gx_csr_stage_read = gx_csr_tbl_ack && !gx_csr_tbl_we_q;
      wire gx_csr_stage_write = gx_csr_wr_go && gx_csr_wr_data &&
          gx_csr_wr_data_word == GX_CSR_WORD;
      always @(posedge clk) begin
        if (gx_csr_stage_read || gx_csr_stage_write) begin
          gx_csr_tbl_data_q[GX_CSR_DATA_W*stage_word+:GX_CSR_DATA_W] <= gx_csr_stage_read ?
              gx_csr_tbl_rdata[GX_CSR_DATA_W*stage_word+:GX_CSR_DATA_W] : gx_csr_wdata_q;
        end
      end
    end
  endgenerate

  // Accept documents after the sweep while enabled and not draining
  wire gx_csr_accepting_d = gx_csr_ready_q & gx_csr_enable_q & ~gx_csr_drain_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_csr_accepting_q <= 1'b0;
    else gx_csr_accepting_q <= gx_csr_accepting_d;
  end

  // Decide DRAINED
  //
  // Set it the cycle after the input is closed and every idle flag is high, READY rising
  // included. Clear it only when the input opens, because a unit may leave idle while it
  // serves a table access.
  wire gx_csr_entry_busy = ~gx_csr_ready_q | gx_csr_accepting_d | gx_csr_accepting_q |
      ~gx_ing_idle;
  wire gx_csr_units_idle = gx_ing_idle & gx_lex_idle & gx_sym_idle & gx_prd_idle &
      gx_nfa_idle & gx_stk_idle & gx_res_idle;
  wire gx_csr_ready_rise = ~gx_csr_ready_q & gx_stk_ready & gx_res_ready;
  wire gx_csr_quiet = (gx_csr_ready_q | gx_csr_ready_rise) & ~gx_csr_accepting_d &
      ~gx_csr_accepting_q & gx_csr_units_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_csr_drained_q <= 1'b0;
    else if (gx_csr_drained_q) gx_csr_drained_q <= ~gx_csr_entry_busy;
    else gx_csr_drained_q <= gx_csr_quiet;
  end

  // Decode counter events
  wire gx_csr_done_ok = gx_res_done & (gx_res_done_status == GX_ST_OK);
  wire gx_csr_done_mal = gx_res_done & (gx_res_done_status == GX_ST_MALFORMED);
  wire gx_csr_done_ovf = gx_res_done & (gx_res_done_status == GX_ST_OVERFLOW);
  reg [GX_CSR_CNTS-1:0] gx_csr_cnt_event;
  integer code;
  always @* begin
    gx_csr_cnt_event = {GX_CSR_CNTS{1'b0}};
    gx_csr_cnt_event[GX_CSR_CNT_DOCS] = gx_res_done;
    gx_csr_cnt_event[GX_CSR_CNT_OK] = gx_csr_done_ok;
    gx_csr_cnt_event[GX_CSR_CNT_MALFORMED] = gx_csr_done_mal;
    gx_csr_cnt_event[GX_CSR_CNT_OVERFLOW] = gx_csr_done_ovf;
    gx_csr_cnt_event[GX_CSR_CNT_BYTES] = gx_ing_bytes != 3'd0;
    gx_csr_cnt_event[GX_CSR_CNT_MATCHES] = gx_csr_done_ok & (gx_res_done_count != 0);
    gx_csr_cnt_event[GX_CSR_CNT_TABLE_FAULTS] = gx_nfa_table_fault;
    gx_csr_cnt_event[GX_CSR_CNT_REJECTED] = gx_csr_reject;
    for (code = 1; code <= GX_CSR_MAL_CODES; code = code + 1) begin
      gx_csr_cnt_event[GX_CSR_CNT_MAL_BASE+code] = gx_csr_done_mal & (gx_res_done_code == code[3:0]);
    end
    for (code = 1; code <= GX_CSR_OVF_CODES; code = code + 1) begin
      gx_csr_cnt_event[GX_CSR_CNT_OVF_BASE+code] = gx_csr_done_ovf & (gx_res_done_code == code[3:0]);
    end
  end

  // Map register words to counters
  function [GX_CSR_WORD_W-1:0] gx_csr_cnt_word;
    input [GX_CSR_WORD_W-1:0] index;
    begin
      if (index <= GX_CSR_CNT_REJECTED) gx_csr_cnt_word = GX_CSR_W_CNT_BASE + index;
      else if (index <= GX_CSR_CNT_MAL_BASE + GX_CSR_MAL_CODES)
        gx_csr_cnt_word = GX_CSR_W_CNT_MAL_BASE + index - GX_CSR_CNT_MAL_BASE;
      else gx_csr_cnt_word = GX_CSR_W_CNT_OVF_BASE + index - GX_CSR_CNT_OVF_BASE;
    end
  endfunction

  // Register events and clears ahead of the adders
  reg [GX_CSR_CNTS-1:0] gx_csr_cnt_clear;
  reg [GX_CSR_CNTS-1:0] gx_csr_cnt_read_hit;
  integer counter;
  always @* begin
    for (counter = 0; counter < GX_CSR_CNTS; counter = counter + 1) begin
      gx_csr_cnt_clear[counter] = gx_csr_wr_go &
          (gx_csr_aw_word_q == gx_csr_cnt_word(counter[GX_CSR_WORD_W-1:0]));
      gx_csr_cnt_read_hit[counter] = gx_csr_ar_word_q ==
          gx_csr_cnt_word(counter[GX_CSR_WORD_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_csr_cnt_event_s1 <= {GX_CSR_CNTS{1'b0}};
      gx_csr_cnt_clear_s1 <= {GX_CSR_CNTS{1'b0}};
      gx_csr_bytes_s1     <= 3'd0;
      gx_csr_matches_s1   <= {GX_CNT_W{1'b0}};
    end else begin
      gx_csr_cnt_event_s1 <= gx_csr_cnt_event;
      gx_csr_cnt_clear_s1 <= gx_csr_cnt_clear;
      gx_csr_bytes_s1     <= gx_ing_bytes;
      gx_csr_matches_s1   <= gx_res_done_count;
    end
  end

  // Clear or advance each counter, the clear winning
  genvar cnt_index;
  generate
    for (cnt_index = 0; cnt_index < GX_CSR_CNTS; cnt_index = cnt_index + 1) begin : g_cnt
      wire [GX_CSR_CNT_W-1:0] gx_csr_cnt_step;
      if (cnt_index == GX_CSR_CNT_BYTES) begin : g_bytes
        assign gx_csr_cnt_step = {{(GX_CSR_CNT_W - 3) {1'b0}}, gx_csr_bytes_s1};
      end else if (cnt_index == GX_CSR_CNT_MATCHES) begin : g_matches
        assign gx_csr_cnt_step = {{(GX_CSR_CNT_W - GX_CNT_W) {1'b0}}, gx_csr_matches_s1};
      end else begin : g_one
        assign gx_csr_cnt_step = {{(GX_CSR_CNT_W - 1) {1'b0}}, 1'b1};
      end
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gx_csr_cnt_q[GX_CSR_CNT_W*cnt_index+:GX_CSR_CNT_W] <= {GX_CSR_CNT_W{1'b0}};
        end else if (gx_csr_cnt_clear_s1[cnt_index]) begin
          gx_csr_cnt_q[GX_CSR_CNT_W*cnt_index+:GX_CSR_CNT_W] <= {GX_CSR_CNT_W{1'b0}};
        end else if (gx_csr_cnt_event_s1[cnt_index]) begin
          gx_csr_cnt_q[GX_CSR_CNT_W*cnt_index+:GX_CSR_CNT_W] <=
              gx_csr_cnt_q[GX_CSR_CNT_W*cnt_index+:GX_CSR_CNT_W] + gx_csr_cnt_step;
        end
      end
    end
  endgenerate

  // Select a counter for a read
  reg [GX_CSR_DATA_W-1:0] gx_csr_cnt_read;
  always @* begin
    gx_csr_cnt_read = {GX_CSR_DATA_W{1'b0}};
    for (counter = 0; counter < GX_CSR_CNTS; counter = counter + 1) begin
      gx_csr_cnt_read = gx_csr_cnt_read |
          ({GX_CSR_DATA_W{gx_csr_cnt_read_hit[counter]}} &
           gx_csr_cnt_q[GX_CSR_CNT_W*counter+:GX_CSR_CNT_W]);
    end
  end

  // Select the read value
  reg [GX_CSR_DATA_W-1:0] gx_csr_read_value;
  always @* begin
    case (gx_csr_ar_word_q)
      GX_CSR_W_ID: gx_csr_read_value = GX_CSR_ID;
      GX_CSR_W_VERSION: gx_csr_read_value = GX_CSR_VERSION;
      GX_CSR_W_BUILD: gx_csr_read_value = GX_CSR_BUILD;
      GX_CSR_W_CAP_QUERIES: gx_csr_read_value = GX_QUERIES;
      GX_CSR_W_CAP_STATES: gx_csr_read_value = GX_STATES;
      GX_CSR_W_CAP_TRANS_BUCKETS: gx_csr_read_value = GX_TBKT;
      GX_CSR_W_CAP_SYMS: gx_csr_read_value = GX_SYMS;
      GX_CSR_W_CAP_NAME_BUCKETS: gx_csr_read_value = GX_NHBKT;
      GX_CSR_W_NAME_STORE_WORDS: gx_csr_read_value = GX_NSTORE;
      GX_CSR_W_CAP_PREDS: gx_csr_read_value = GX_PREDS;
      GX_CSR_W_CAP_PRED_BUCKETS: gx_csr_read_value = GX_PBKT;
      GX_CSR_W_CAP_DEPTH: gx_csr_read_value = GX_DEPTH;
      GX_CSR_W_CAP_ACTIVE: gx_csr_read_value = GX_ACTIVE;
      GX_CSR_W_CHAIN_LIMIT: gx_csr_read_value = GX_CHAIN_LIMIT;
      GX_CSR_W_CAP_NFA_BANKS: gx_csr_read_value = GX_NBANKS;
      GX_CSR_W_CTRL:
      gx_csr_read_value = {{(GX_CSR_DATA_W - 2) {1'b0}}, gx_csr_drain_q, gx_csr_enable_q};
      GX_CSR_W_STATUS:
      gx_csr_read_value = {
        {(GX_CSR_DATA_W - 3) {1'b0}}, gx_csr_accepting_q, gx_csr_ready_q, gx_csr_drained_q
      };
      GX_CSR_W_START_STATE:
      gx_csr_read_value = {{(GX_CSR_DATA_W - GX_STATE_W) {1'b0}}, gx_csr_start_state_q};
      GX_CSR_W_ACCEPT_COUNT:
      gx_csr_read_value = {{(GX_CSR_DATA_W - GX_STATE_W - 1) {1'b0}}, gx_csr_accept_count_q};
      GX_CSR_W_DOC_LIMIT:
      gx_csr_read_value = {{(GX_CSR_DATA_W - GX_OFF_W) {1'b0}}, gx_csr_doc_limit_q};
      GX_CSR_W_SPREAD_FIRST:
      gx_csr_read_value = {{(GX_CSR_DATA_W - GX_STATE_W - 1) {1'b0}}, gx_csr_spread_first_q};
      GX_CSR_W_TBL_SEL: gx_csr_read_value = {{(GX_CSR_DATA_W - 4) {1'b0}}, gx_csr_tbl_sel_q};
      GX_CSR_W_TBL_ADDR:
      gx_csr_read_value = {{(GX_CSR_DATA_W - GX_TBL_ADDR_W) {1'b0}}, gx_csr_tbl_addr_q};
      default: gx_csr_read_value = gx_csr_cnt_read;
    endcase
    if (gx_csr_ar_word_q[GX_CSR_WORD_W-1:4] == GX_CSR_W_TBL_DATA_ROW)
      gx_csr_read_value = gx_csr_tbl_data_q[GX_CSR_DATA_W*gx_csr_ar_word_q[3:0]+:GX_CSR_DATA_W];
  end

  // Answer a read one cycle after it is served, because a counter event takes
  // two cycles to reach its counter and a read must see every result whose
  // header left before the read address was taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_csr_rd_wait_q <= 1'b0;
    else gx_csr_rd_wait_q <= gx_csr_rd_go;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_csr_rvalid_q <= 1'b0;
      gx_csr_rdata_q  <= {GX_CSR_DATA_W{1'b0}};
    end else if (gx_csr_rd_wait_q) begin
      gx_csr_rvalid_q <= 1'b1;
      gx_csr_rdata_q  <= gx_csr_read_value;
    end else if (s_axil_rready) begin
      gx_csr_rvalid_q <= 1'b0;
    end
  end

  assign s_axil_bresp = gx_csr_bresp_q;
  assign s_axil_bvalid = gx_csr_bvalid_q;
  assign s_axil_rdata = gx_csr_rdata_q;
  assign s_axil_rresp = GX_CSR_RESP_OKAY;
  assign s_axil_rvalid = gx_csr_rvalid_q;
  assign gx_csr_accepting = gx_csr_accepting_q;
  assign gx_csr_doc_limit = gx_csr_doc_limit_q;
  assign gx_csr_start_state = gx_csr_start_state_q;
  assign gx_csr_accept_count = gx_csr_accept_count_q;
  assign gx_csr_spread_first = gx_csr_spread_first_q;
  assign gx_csr_tbl_req = gx_csr_tbl_req_q;
  assign gx_csr_tbl_we = gx_csr_tbl_we_q;
  assign gx_csr_tbl_sel = gx_csr_tbl_sel_q;
  assign gx_csr_tbl_addr = gx_csr_tbl_addr_q;
  assign gx_csr_tbl_wdata = gx_csr_tbl_data_q;

endmodule
