// XML publish-subscribe filter top
module gx_xpf (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tvalid,
    s_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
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
    s_axil_rready
);

  // Take the shared definitions, most of which the top only passes on
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Widths of the NFA to stack link
  localparam GX_XPF_SPW = GX_SPW;
  localparam GX_XPF_USED_W = GX_ACT_W + 1;
  localparam GX_XPF_SEQ_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [31:0] s_axis_tdata;
  input wire [3:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  output wire [31:0] m_axis_tdata;
  output wire m_axis_tlast;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  input wire [11:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [11:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // Synchronized reset
  wire gx_xpf_rst_n;

  // Groups
  wire gx_ing_grp_valid;
  wire gx_lex_grp_ready;
  wire [8*GX_W-1:0] gx_ing_grp_data;
  wire [2:0] gx_ing_grp_count;
  wire [GX_OFF_W-1:0] gx_ing_grp_off;
  wire gx_ing_grp_end;
  wire gx_ing_grp_mark;
  wire [1:0] gx_ing_grp_mark_idx;
  wire [1:0] gx_ing_grp_mark_status;
  wire [3:0] gx_ing_grp_mark_code;
  wire [2:0] gx_ing_bytes;
  wire gx_ing_idle;

  // Tokens from the lexer
  wire gx_lex_tok_valid;
  wire gx_sym_tok_ready;
  wire [8*GX_W-1:0] gx_lex_tok_data;
  wire [2:0] gx_lex_tok_nbytes;
  wire gx_lex_tok_isval;
  wire [GX_W-1:0] gx_lex_tok_refmask;
  wire [3:0] gx_lex_tok_event;
  wire [GX_OFF_W-1:0] gx_lex_tok_off;
  wire [1:0] gx_lex_tok_status;
  wire [3:0] gx_lex_tok_code;
  wire gx_lex_idle;

  // Tokens from the resolver
  wire gx_sym_tok_valid;
  wire gx_prd_tok_ready;
  wire [8*GX_W-1:0] gx_sym_tok_data;
  wire [2:0] gx_sym_tok_nbytes;
  wire gx_sym_tok_isval;
  wire [GX_W-1:0] gx_sym_tok_refmask;
  wire [3:0] gx_sym_tok_event;
  wire [GX_OFF_W-1:0] gx_sym_tok_off;
  wire [1:0] gx_sym_tok_status;
  wire [3:0] gx_sym_tok_code;
  wire [GX_SYM_W-1:0] gx_sym_tok_sym;
  wire gx_sym_idle;

  // Tag events
  wire gx_prd_te_valid;
  wire gx_nfa_te_ready;
  wire [2:0] gx_prd_te_kind;
  wire [GX_SYM_W-1:0] gx_prd_te_sym;
  wire [GX_PRED_W-1:0] gx_prd_te_pred;
  wire gx_prd_te_empty;
  wire [GX_OFF_W-1:0] gx_prd_te_off;
  wire [1:0] gx_prd_te_status;
  wire [3:0] gx_prd_te_code;
  wire gx_prd_idle;

  // Accept events
  wire gx_nfa_ae_valid;
  wire gx_res_ae_ready;
  wire [1:0] gx_nfa_ae_kind;
  wire [GX_QID_W-1:0] gx_nfa_ae_state;
  wire [GX_OFF_W-1:0] gx_nfa_ae_off;
  wire [1:0] gx_nfa_ae_status;
  wire [3:0] gx_nfa_ae_code;
  wire gx_nfa_idle;
  wire gx_nfa_table_fault;

  // NFA to stack
  wire gx_nfa_op_valid;
  wire gx_stk_op_ready;
  wire gx_nfa_op_begin;
  wire gx_nfa_op_commit;
  wire gx_nfa_op_pop;
  wire gx_nfa_op_reset;
  wire [GX_XPF_SPW-1:0] gx_nfa_op_mask;
  wire [GX_XPF_SPW-1:0] gx_nfa_op_marks;
  wire [GX_XPF_SPW*GX_STATE_W-1:0] gx_nfa_op_states;
  wire gx_stk_cm_valid;
  wire gx_stk_cm_ovf;
  wire [GX_XPF_USED_W-1:0] gx_stk_cm_count;
  wire gx_stk_dv_valid;
  wire [GX_SPW-1:0] gx_stk_dv_dup;
  wire gx_nfa_rd_req;
  wire [GX_DEPTH_W-1:0] gx_nfa_rd_depth;
  wire gx_nfa_rd_live;
  wire [GX_XPF_SEQ_W-1:0] gx_nfa_rd_seq;
  wire gx_stk_pw_valid;
  wire gx_nfa_pw_ready;
  wire [GX_XPF_SPW-1:0] gx_stk_pw_mask;
  wire [GX_XPF_SPW*GX_STATE_W-1:0] gx_stk_pw_states;
  wire gx_stk_pw_last;
  wire gx_stk_idle;
  wire gx_stk_ready;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GX_DEPTH_W-1:0] gx_stk_depth;
  /* verilator lint_on UNUSEDSIGNAL */

  // Results
  wire gx_res_idle;
  wire gx_res_ready;
  wire gx_res_done;
  wire [1:0] gx_res_done_status;
  wire [3:0] gx_res_done_code;
  wire [GX_CNT_W-1:0] gx_res_done_count;

  // Credits
  wire gx_sym_credit_ret;
  wire gx_prd_credit_ret;
  wire gx_nfa_credit_ret;

  // Control and table bus
  wire gx_csr_accepting;
  wire [GX_OFF_W-1:0] gx_csr_doc_limit;
  wire [GX_STATE_W-1:0] gx_csr_start_state;
  wire [GX_STATE_W:0] gx_csr_accept_count;
  wire [GX_STATE_W:0] gx_csr_spread_first;
  wire gx_csr_tbl_req;
  wire gx_csr_tbl_we;
  wire [3:0] gx_csr_tbl_sel;
  wire [GX_TBL_ADDR_W-1:0] gx_csr_tbl_addr;
  wire [GX_TBL_DATA_W-1:0] gx_csr_tbl_wdata;
  wire gx_sym_tbl_ack;
  wire [GX_TBL_DATA_W-1:0] gx_sym_tbl_rdata;
  wire gx_prd_tbl_ack;
  wire [GX_TBL_DATA_W-1:0] gx_prd_tbl_rdata;
  wire gx_nfa_tbl_ack;
  wire [GX_TBL_DATA_W-1:0] gx_nfa_tbl_rdata;
  wire gx_res_tbl_ack;
  wire [GX_TBL_DATA_W-1:0] gx_res_tbl_rdata;

  gx_rst_sync u_gx_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(gx_xpf_rst_n)
  );

  gx_ing u_gx_ing (
      .clk(clk),
      .rst_n(gx_xpf_rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .gx_csr_accepting(gx_csr_accepting),
      .gx_csr_doc_limit(gx_csr_doc_limit),
      .gx_lex_grp_ready(gx_lex_grp_ready),
      .gx_ing_grp_valid(gx_ing_grp_valid),
      .gx_ing_grp_data(gx_ing_grp_data),
      .gx_ing_grp_count(gx_ing_grp_count),
      .gx_ing_grp_off(gx_ing_grp_off),
      .gx_ing_grp_end(gx_ing_grp_end),
      .gx_ing_grp_mark(gx_ing_grp_mark),
      .gx_ing_grp_mark_idx(gx_ing_grp_mark_idx),
      .gx_ing_grp_mark_status(gx_ing_grp_mark_status),
      .gx_ing_grp_mark_code(gx_ing_grp_mark_code),
      .gx_ing_bytes(gx_ing_bytes),
      .gx_ing_idle(gx_ing_idle)
  );

  gx_lex u_gx_lex (
      .clk(clk),
      .rst_n(gx_xpf_rst_n),
      .gx_ing_grp_valid(gx_ing_grp_valid),
      .gx_lex_grp_ready(gx_lex_grp_ready),
      .gx_ing_grp_data(gx_ing_grp_data),
      .gx_ing_grp_count(gx_ing_grp_count),
      .gx_ing_grp_off(gx_ing_grp_off),
      .gx_ing_grp_end(gx_ing_grp_end),
      .gx_ing_grp_mark(gx_ing_grp_mark),
      .gx_ing_grp_mark_idx(gx_ing_grp_mark_idx),
      .gx_ing_grp_mark_status(gx_ing_grp_mark_status),
      .gx_ing_grp_mark_code(gx_ing_grp_mark_code),
      .gx_lex_tok_valid(gx_lex_tok_valid),
      .gx_sym_tok_ready(gx_sym_tok_ready),
      .gx_lex_tok_data(gx_lex_tok_data),
      .gx_lex_tok_nbytes(gx_lex_tok_nbytes),
      .gx_lex_tok_isval(gx_lex_tok_isval),
      .gx_lex_tok_refmask(gx_lex_tok_refmask),
      .gx_lex_tok_event(gx_lex_tok_event),
      .gx_lex_tok_off(gx_lex_tok_off),
      .gx_lex_tok_status(gx_lex_tok_status),
      .gx_lex_tok_code(gx_lex_tok_code),
      .gx_sym_credit_ret(gx_sym_credit_ret),
      .gx_prd_credit_ret(gx_prd_credit_ret),
      .gx_nfa_credit_ret(gx_nfa_credit_ret),
      .gx_lex_idle(gx_lex_idle)
  );

  gx_sym u_gx_sym (
      .clk(clk),
      .rst_n(gx_xpf_rst_n),
      .gx_lex_tok_valid(gx_lex_tok_valid),
      .gx_sym_tok_ready(gx_sym_tok_ready),
      .gx_lex_tok_data(gx_lex_tok_data),
      .gx_lex_tok_nbytes(gx_lex_tok_nbytes),
      .gx_lex_tok_isval(gx_lex_tok_isval),
      .gx_lex_tok_refmask(gx_lex_tok_refmask),
      .gx_lex_tok_event(gx_lex_tok_event),
      .gx_lex_tok_off(gx_lex_tok_off),
      .gx_lex_tok_status(gx_lex_tok_status),
      .gx_lex_tok_code(gx_lex_tok_code),
      .gx_sym_tok_valid(gx_sym_tok_valid),
      .gx_prd_tok_ready(gx_prd_tok_ready),
      .gx_sym_tok_data(gx_sym_tok_data),
      .gx_sym_tok_nbytes(gx_sym_tok_nbytes),
      .gx_sym_tok_isval(gx_sym_tok_isval),
      .gx_sym_tok_refmask(gx_sym_tok_refmask),
      .gx_sym_tok_event(gx_sym_tok_event),
      .gx_sym_tok_off(gx_sym_tok_off),
      .gx_sym_tok_status(gx_sym_tok_status),
      .gx_sym_tok_code(gx_sym_tok_code),
      .gx_sym_tok_sym(gx_sym_tok_sym),
      .gx_csr_tbl_req(gx_csr_tbl_req),
      .gx_csr_tbl_we(gx_csr_tbl_we),
      .gx_csr_tbl_sel(gx_csr_tbl_sel),
      .gx_csr_tbl_addr(gx_csr_tbl_addr),
      .gx_csr_tbl_wdata(gx_csr_tbl_wdata),
      .gx_sym_tbl_ack(gx_sym_tbl_ack),
      .gx_sym_tbl_rdata(gx_sym_tbl_rdata),
      .gx_sym_credit_ret(gx_sym_credit_ret),
      .gx_sym_idle(gx_sym_idle)
  );

  gx_prd u_gx_prd (
      .clk(clk),
      .rst_n(gx_xpf_rst_n),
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
      .gx_prd_te_valid(gx_prd_te_valid),
      .gx_prd_te_kind(gx_prd_te_kind),
      .gx_prd_te_sym(gx_prd_te_sym),
      .gx_prd_te_pred(gx_prd_te_pred),
      .gx_prd_te_empty(gx_prd_te_empty),
      .gx_prd_te_off(gx_prd_te_off),
      .gx_prd_te_status(gx_prd_te_status),
      .gx_prd_te_code(gx_prd_te_code),
      .gx_nfa_te_ready(gx_nfa_te_ready),
      .gx_csr_tbl_req(gx_csr_tbl_req),
      .gx_csr_tbl_we(gx_csr_tbl_we),
      .gx_csr_tbl_sel(gx_csr_tbl_sel),
      .gx_csr_tbl_addr(gx_csr_tbl_addr),
      .gx_csr_tbl_wdata(gx_csr_tbl_wdata),
      .gx_prd_tbl_ack(gx_prd_tbl_ack),
      .gx_prd_tbl_rdata(gx_prd_tbl_rdata),
      .gx_prd_credit_ret(gx_prd_credit_ret),
      .gx_prd_idle(gx_prd_idle)
  );

  gx_nfa u_gx_nfa (
      .clk(clk),
      .rst_n(gx_xpf_rst_n),
      .gx_prd_te_valid(gx_prd_te_valid),
      .gx_nfa_te_ready(gx_nfa_te_ready),
      .gx_prd_te_kind(gx_prd_te_kind),
      .gx_prd_te_sym(gx_prd_te_sym),
      .gx_prd_te_pred(gx_prd_te_pred),
      .gx_prd_te_empty(gx_prd_te_empty),
      .gx_prd_te_off(gx_prd_te_off),
      .gx_prd_te_status(gx_prd_te_status),
      .gx_prd_te_code(gx_prd_te_code),
      .gx_nfa_ae_valid(gx_nfa_ae_valid),
      .gx_res_ae_ready(gx_res_ae_ready),
      .gx_nfa_ae_kind(gx_nfa_ae_kind),
      .gx_nfa_ae_state(gx_nfa_ae_state),
      .gx_nfa_ae_off(gx_nfa_ae_off),
      .gx_nfa_ae_status(gx_nfa_ae_status),
      .gx_nfa_ae_code(gx_nfa_ae_code),
      .gx_csr_start_state(gx_csr_start_state),
      .gx_csr_accept_count(gx_csr_accept_count),
      .gx_csr_spread_first(gx_csr_spread_first),
      .gx_csr_tbl_req(gx_csr_tbl_req),
      .gx_csr_tbl_we(gx_csr_tbl_we),
      .gx_csr_tbl_sel(gx_csr_tbl_sel),
      .gx_csr_tbl_addr(gx_csr_tbl_addr),
      .gx_csr_tbl_wdata(gx_csr_tbl_wdata),
      .gx_nfa_tbl_ack(gx_nfa_tbl_ack),
      .gx_nfa_tbl_rdata(gx_nfa_tbl_rdata),
      .gx_nfa_credit_ret(gx_nfa_credit_ret),
      .gx_nfa_idle(gx_nfa_idle),
      .gx_nfa_table_fault(gx_nfa_table_fault),
      .gx_nfa_op_valid(gx_nfa_op_valid),
      .gx_stk_op_ready(gx_stk_op_ready),
      .gx_nfa_op_begin(gx_nfa_op_begin),
      .gx_nfa_op_commit(gx_nfa_op_commit),
      .gx_nfa_op_pop(gx_nfa_op_pop),
      .gx_nfa_op_reset(gx_nfa_op_reset),
      .gx_nfa_op_mask(gx_nfa_op_mask),
      .gx_nfa_op_marks(gx_nfa_op_marks),
      .gx_nfa_op_states(gx_nfa_op_states),
      .gx_stk_cm_valid(gx_stk_cm_valid),
      .gx_stk_cm_ovf(gx_stk_cm_ovf),
      .gx_stk_cm_count(gx_stk_cm_count),
      .gx_stk_dv_valid(gx_stk_dv_valid),
      .gx_stk_dv_dup  (gx_stk_dv_dup),
      .gx_nfa_rd_req(gx_nfa_rd_req),
      .gx_nfa_rd_depth(gx_nfa_rd_depth),
      .gx_nfa_rd_live(gx_nfa_rd_live),
      .gx_nfa_rd_seq(gx_nfa_rd_seq),
      .gx_stk_pw_valid(gx_stk_pw_valid),
      .gx_nfa_pw_ready(gx_nfa_pw_ready),
      .gx_stk_pw_mask(gx_stk_pw_mask),
      .gx_stk_pw_states(gx_stk_pw_states),
      .gx_stk_pw_last(gx_stk_pw_last)
  );

  gx_stk u_gx_stk (
      .clk(clk),
      .rst_n(gx_xpf_rst_n),
      .gx_nfa_op_valid(gx_nfa_op_valid),
      .gx_stk_op_ready(gx_stk_op_ready),
      .gx_nfa_op_begin(gx_nfa_op_begin),
      .gx_nfa_op_commit(gx_nfa_op_commit),
      .gx_nfa_op_pop(gx_nfa_op_pop),
      .gx_nfa_op_reset(gx_nfa_op_reset),
      .gx_nfa_op_mask(gx_nfa_op_mask),
      .gx_nfa_op_marks(gx_nfa_op_marks),
      .gx_nfa_op_states(gx_nfa_op_states),
      .gx_stk_cm_valid(gx_stk_cm_valid),
      .gx_stk_cm_ovf(gx_stk_cm_ovf),
      .gx_stk_cm_count(gx_stk_cm_count),
      .gx_stk_dv_valid(gx_stk_dv_valid),
      .gx_stk_dv_dup  (gx_stk_dv_dup),
      .gx_nfa_rd_req(gx_nfa_rd_req),
      .gx_nfa_rd_depth(gx_nfa_rd_depth),
      .gx_nfa_rd_live(gx_nfa_rd_live),
      .gx_nfa_rd_seq(gx_nfa_rd_seq),
      .gx_stk_pw_valid(gx_stk_pw_valid),
      .gx_nfa_pw_ready(gx_nfa_pw_ready),
      .gx_stk_pw_mask(gx_stk_pw_mask),
      .gx_stk_pw_states(gx_stk_pw_states),
      .gx_stk_pw_last(gx_stk_pw_last),
      .gx_stk_idle(gx_stk_idle),
      .gx_stk_ready(gx_stk_ready),
      .gx_stk_depth(gx_stk_depth)
  );

  gx_res u_gx_res (
      .clk(clk),
      .rst_n(gx_xpf_rst_n),
      .gx_nfa_ae_valid(gx_nfa_ae_valid),
      .gx_nfa_ae_kind(gx_nfa_ae_kind),
      .gx_nfa_ae_state(gx_nfa_ae_state),
      .gx_nfa_ae_off(gx_nfa_ae_off),
      .gx_nfa_ae_status(gx_nfa_ae_status),
      .gx_nfa_ae_code(gx_nfa_ae_code),
      .gx_res_ae_ready(gx_res_ae_ready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .gx_csr_tbl_req(gx_csr_tbl_req),
      .gx_csr_tbl_we(gx_csr_tbl_we),
      .gx_csr_tbl_sel(gx_csr_tbl_sel),
      .gx_csr_tbl_addr(gx_csr_tbl_addr),
      .gx_csr_tbl_wdata(gx_csr_tbl_wdata),
      .gx_res_tbl_ack(gx_res_tbl_ack),
      .gx_res_tbl_rdata(gx_res_tbl_rdata),
      .gx_res_idle(gx_res_idle),
      .gx_res_ready(gx_res_ready),
      .gx_res_done(gx_res_done),
      .gx_res_done_status(gx_res_done_status),
      .gx_res_done_code(gx_res_done_code),
      .gx_res_done_count(gx_res_done_count)
  );

  gx_csr u_gx_csr (
      .clk(clk),
      .rst_n(gx_xpf_rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .gx_csr_accepting(gx_csr_accepting),
      .gx_csr_doc_limit(gx_csr_doc_limit),
      .gx_csr_start_state(gx_csr_start_state),
      .gx_csr_accept_count(gx_csr_accept_count),
      .gx_csr_spread_first(gx_csr_spread_first),
      .gx_csr_tbl_req(gx_csr_tbl_req),
      .gx_csr_tbl_we(gx_csr_tbl_we),
      .gx_csr_tbl_sel(gx_csr_tbl_sel),
      .gx_csr_tbl_addr(gx_csr_tbl_addr),
      .gx_csr_tbl_wdata(gx_csr_tbl_wdata),
      .gx_sym_tbl_ack(gx_sym_tbl_ack),
      .gx_sym_tbl_rdata(gx_sym_tbl_rdata),
      .gx_prd_tbl_ack(gx_prd_tbl_ack),
      .gx_prd_tbl_rdata(gx_prd_tbl_rdata),
      .gx_nfa_tbl_ack(gx_nfa_tbl_ack),
      .gx_nfa_tbl_rdata(gx_nfa_tbl_rdata),
      .gx_res_tbl_ack(gx_res_tbl_ack),
      .gx_res_tbl_rdata(gx_res_tbl_rdata),
      .gx_lex_idle(gx_lex_idle),
      .gx_sym_idle(gx_sym_idle),
      .gx_prd_idle(gx_prd_idle),
      .gx_nfa_idle(gx_nfa_idle),
      .gx_stk_idle(gx_stk_idle),
      .gx_res_idle(gx_res_idle),
      .gx_stk_ready(gx_stk_ready),
      .gx_res_ready(gx_res_ready),
      .gx_ing_idle(gx_ing_idle),
      .gx_ing_bytes(gx_ing_bytes),
      .gx_res_done(gx_res_done),
      .gx_res_done_status(gx_res_done_status),
      .gx_res_done_code(gx_res_done_code),
      .gx_res_done_count(gx_res_done_count),
      .gx_nfa_table_fault(gx_nfa_table_fault)
  );

endmodule
