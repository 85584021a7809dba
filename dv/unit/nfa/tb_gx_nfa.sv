// NFA step engine and active-state stack testbench
`timescale 1ns / 1ps
module tb_gx_nfa;

  `include "gx_params.vh"

`ifdef GX_NFA_TB_GEN_W
  localparam int GEN_W = `GX_NFA_TB_GEN_W;
`else
  localparam int GEN_W = 4;
`endif
  localparam int SPW = GX_SPW;
  localparam int USED_W = GX_ACT_W + 1;
  localparam int BOUND = 16;

  // Symbols of the test images
  localparam int SYM_A = 1;
  localparam int SYM_B = 2;
  localparam int SYM_C = 3;
  localparam int SYM_D = 4;

  typedef struct {
    int kind;
    int sym;
    int pred;
    bit empty;
    int off;
    int status;
    int code;
  } tag_event_t;

  typedef struct {
    int kind;
    int state;
    int off;
    int status;
    int code;
  } accept_event_t;

  typedef struct {
    int parent;
    int set_size;
    int probes;
    bit check_set;
    int doc;
  } step_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // Tag events
  logic gx_prd_te_valid = 1'b0;
  logic gx_nfa_te_ready;
  logic [2:0] gx_prd_te_kind = '0;
  logic [GX_SYM_W-1:0] gx_prd_te_sym = '0;
  logic [GX_PRED_W-1:0] gx_prd_te_pred = '0;
  logic gx_prd_te_empty = 1'b0;
  logic [GX_OFF_W-1:0] gx_prd_te_off = '0;
  logic [1:0] gx_prd_te_status = '0;
  logic [3:0] gx_prd_te_code = '0;

  // Accept events
  logic gx_nfa_ae_valid;
  logic gx_res_ae_ready = 1'b1;
  logic [1:0] gx_nfa_ae_kind;
  logic [GX_QID_W-1:0] gx_nfa_ae_state;
  logic [GX_OFF_W-1:0] gx_nfa_ae_off;
  logic [1:0] gx_nfa_ae_status;
  logic [3:0] gx_nfa_ae_code;

  // Registers and table bus
  logic [GX_STATE_W-1:0] gx_csr_start_state = '0;
  logic [GX_STATE_W:0] gx_csr_accept_count = '0;
  logic [GX_STATE_W:0] gx_csr_spread_first = GX_STATES;
  logic gx_csr_tbl_req = 1'b0;
  logic gx_csr_tbl_we = 1'b0;
  logic [3:0] gx_csr_tbl_sel = '0;
  logic [GX_TBL_ADDR_W-1:0] gx_csr_tbl_addr = '0;
  logic [GX_TBL_DATA_W-1:0] gx_csr_tbl_wdata = '0;
  logic gx_nfa_tbl_ack;
  logic [GX_TBL_DATA_W-1:0] gx_nfa_tbl_rdata;
  logic gx_nfa_credit_ret;
  logic gx_nfa_idle;
  logic gx_nfa_table_fault;

  // Stack interface
  logic gx_nfa_op_valid;
  logic gx_stk_op_ready;
  logic gx_nfa_op_begin;
  logic gx_nfa_op_commit;
  logic gx_nfa_op_pop;
  logic gx_nfa_op_reset;
  logic [SPW-1:0] gx_nfa_op_mask;
  logic [SPW-1:0] gx_nfa_op_marks;
  logic [SPW*GX_STATE_W-1:0] gx_nfa_op_states;
  logic gx_stk_cm_valid;
  logic gx_stk_cm_ovf;
  logic [USED_W-1:0] gx_stk_cm_count;
  logic gx_stk_dv_valid;
  logic [GX_SPW-1:0] gx_stk_dv_dup;
  logic gx_nfa_rd_req;
  logic [GX_DEPTH_W-1:0] gx_nfa_rd_depth;
  logic gx_nfa_rd_live;
  logic [1:0] gx_nfa_rd_seq;
  logic gx_stk_pw_valid;
  logic gx_nfa_pw_ready;
  logic [SPW-1:0] gx_stk_pw_mask;
  logic [SPW*GX_STATE_W-1:0] gx_stk_pw_states;
  logic gx_stk_pw_last;
  logic gx_stk_idle;
  logic gx_stk_ready;
  logic [GX_DEPTH_W-1:0] gx_stk_depth;

  gx_nfa u_nfa (
      .clk                (clk),
      .rst_n              (rst_n),
      .gx_prd_te_valid    (gx_prd_te_valid),
      .gx_nfa_te_ready    (gx_nfa_te_ready),
      .gx_prd_te_kind     (gx_prd_te_kind),
      .gx_prd_te_sym      (gx_prd_te_sym),
      .gx_prd_te_pred     (gx_prd_te_pred),
      .gx_prd_te_empty    (gx_prd_te_empty),
      .gx_prd_te_off      (gx_prd_te_off),
      .gx_prd_te_status   (gx_prd_te_status),
      .gx_prd_te_code     (gx_prd_te_code),
      .gx_nfa_ae_valid    (gx_nfa_ae_valid),
      .gx_res_ae_ready    (gx_res_ae_ready),
      .gx_nfa_ae_kind     (gx_nfa_ae_kind),
      .gx_nfa_ae_state    (gx_nfa_ae_state),
      .gx_nfa_ae_off      (gx_nfa_ae_off),
      .gx_nfa_ae_status   (gx_nfa_ae_status),
      .gx_nfa_ae_code     (gx_nfa_ae_code),
      .gx_csr_start_state (gx_csr_start_state),
      .gx_csr_accept_count(gx_csr_accept_count),
      .gx_csr_spread_first(gx_csr_spread_first),
      .gx_csr_tbl_req     (gx_csr_tbl_req),
      .gx_csr_tbl_we      (gx_csr_tbl_we),
      .gx_csr_tbl_sel     (gx_csr_tbl_sel),
      .gx_csr_tbl_addr    (gx_csr_tbl_addr),
      .gx_csr_tbl_wdata   (gx_csr_tbl_wdata),
      .gx_nfa_tbl_ack     (gx_nfa_tbl_ack),
      .gx_nfa_tbl_rdata   (gx_nfa_tbl_rdata),
      .gx_nfa_credit_ret  (gx_nfa_credit_ret),
      .gx_nfa_idle        (gx_nfa_idle),
      .gx_nfa_table_fault (gx_nfa_table_fault),
      .gx_nfa_op_valid    (gx_nfa_op_valid),
      .gx_stk_op_ready    (gx_stk_op_ready),
      .gx_nfa_op_begin    (gx_nfa_op_begin),
      .gx_nfa_op_commit   (gx_nfa_op_commit),
      .gx_nfa_op_pop      (gx_nfa_op_pop),
      .gx_nfa_op_reset    (gx_nfa_op_reset),
      .gx_nfa_op_mask     (gx_nfa_op_mask),
      .gx_nfa_op_marks    (gx_nfa_op_marks),
      .gx_nfa_op_states   (gx_nfa_op_states),
      .gx_stk_cm_valid    (gx_stk_cm_valid),
      .gx_stk_cm_ovf      (gx_stk_cm_ovf),
      .gx_stk_cm_count    (gx_stk_cm_count),
      .gx_stk_dv_valid    (gx_stk_dv_valid),
      .gx_stk_dv_dup      (gx_stk_dv_dup),
      .gx_nfa_rd_req      (gx_nfa_rd_req),
      .gx_nfa_rd_depth    (gx_nfa_rd_depth),
      .gx_nfa_rd_live     (gx_nfa_rd_live),
      .gx_nfa_rd_seq      (gx_nfa_rd_seq),
      .gx_stk_pw_valid    (gx_stk_pw_valid),
      .gx_nfa_pw_ready    (gx_nfa_pw_ready),
      .gx_stk_pw_mask     (gx_stk_pw_mask),
      .gx_stk_pw_states   (gx_stk_pw_states),
      .gx_stk_pw_last     (gx_stk_pw_last)
  );

  gx_stk #(
      .GEN_W(GEN_W)
  ) u_stk (
      .clk             (clk),
      .rst_n           (rst_n),
      .gx_nfa_op_valid (gx_nfa_op_valid),
      .gx_stk_op_ready (gx_stk_op_ready),
      .gx_nfa_op_begin (gx_nfa_op_begin),
      .gx_nfa_op_commit(gx_nfa_op_commit),
      .gx_nfa_op_pop   (gx_nfa_op_pop),
      .gx_nfa_op_reset (gx_nfa_op_reset),
      .gx_nfa_op_mask  (gx_nfa_op_mask),
      .gx_nfa_op_marks (gx_nfa_op_marks),
      .gx_nfa_op_states(gx_nfa_op_states),
      .gx_stk_cm_valid (gx_stk_cm_valid),
      .gx_stk_cm_ovf   (gx_stk_cm_ovf),
      .gx_stk_cm_count (gx_stk_cm_count),
      .gx_stk_dv_valid (gx_stk_dv_valid),
      .gx_stk_dv_dup   (gx_stk_dv_dup),
      .gx_nfa_rd_req   (gx_nfa_rd_req),
      .gx_nfa_rd_depth (gx_nfa_rd_depth),
      .gx_nfa_rd_live  (gx_nfa_rd_live),
      .gx_nfa_rd_seq   (gx_nfa_rd_seq),
      .gx_stk_pw_valid (gx_stk_pw_valid),
      .gx_nfa_pw_ready (gx_nfa_pw_ready),
      .gx_stk_pw_mask  (gx_stk_pw_mask),
      .gx_stk_pw_states(gx_stk_pw_states),
      .gx_stk_pw_last  (gx_stk_pw_last),
      .gx_stk_idle     (gx_stk_idle),
      .gx_stk_ready    (gx_stk_ready),
      .gx_stk_depth    (gx_stk_depth)
  );

  // Bucket reads past the first of a chain, counted for the bound waiver
  logic [GX_LANES-1:0] chain_reads;
  genvar gl;
  generate
    for (gl = 0; gl < GX_LANES; gl++) begin : g_hops
      assign chain_reads[gl] = u_nfa.g_lane[gl].u_lane.gx_nfa_spawn;
    end
  endgenerate

  int passed = 0;
  int failed = 0;
  int case_errors = 0;

  function automatic void fail(input string what);
    case_errors++;
    if (case_errors <= 10) $display("  FAIL %s", what);
  endfunction

  // CRC-32C of a probe key, as the specification defines it
  function automatic int unsigned key_crc(input int state, input int sym);
    bit [31:0] crc = 32'hFFFF_FFFF;
    bit [7:0] bytes[4];
    bytes[0] = state[7:0];
    bytes[1] = state[15:8];
    bytes[2] = sym[7:0];
    bytes[3] = sym[15:8];
    foreach (bytes[n]) begin
      crc = crc ^ {24'd0, bytes[n]};
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic int bucket_of(input int state, input int sym);
    return key_crc(state, sym) % GX_TBKT;
  endfunction

  // Image held by the testbench
  logic [GX_HDR_W-1:0] hdr_img[int];
  logic [GX_TBUCKET_W-1:0] bkt_img[GX_NBANKS][int];
  bit hdr_dirty[int];
  bit bkt_dirty[GX_NBANKS][int];

  function automatic int tgt(input int state, input bit mark);
    return (state << 2) | (int'(mark) << 1) | 1;
  endfunction

  function automatic void set_hdr(input int state, input bit named, input bit pwild,
                                  input bit self_loop, input int wild_a, input int wild_b,
                                  input int desc);
    logic [GX_HDR_W-1:0] h = '0;
    h[GX_HDR_NAMED] = named;
    h[GX_HDR_PWILD] = pwild;
    h[GX_HDR_SELF] = self_loop;
    h[GX_HDR_WILD_A+:GX_TGT_W] = wild_a;
    h[GX_HDR_WILD_B+:GX_TGT_W] = wild_b;
    h[GX_HDR_DESC+:GX_TGT_W] = desc;
    hdr_img[state] = h;
  endfunction

  function automatic logic [GX_TBUCKET_W-1:0] get_bkt(input int bank, input int index);
    if (bkt_img[bank].exists(index)) return bkt_img[bank][index];
    return '0;
  endfunction

  // Place a transition in the first free entry of its chain
  function automatic void add_trans(input int state, input int sym, input int pkey, input int ta,
                                    input int tb, input int in_bank = -1);
    int bank = in_bank >= 0 ? in_bank : state % GX_NBANKS;
    int index = bucket_of(state, sym);
    logic [GX_TENT_W-1:0] ent = '0;
    logic [GX_TBUCKET_W-1:0] bkt;
    ent[GX_TE_VALID] = 1'b1;
    ent[GX_TE_STATE+:GX_STATE_W] = state;
    ent[GX_TE_SYM+:GX_SYM_W] = sym;
    ent[GX_TE_PKEY+:GX_PKEY_W] = pkey;
    ent[GX_TE_TGT_A+:GX_TGT_W] = ta;
    ent[GX_TE_TGT_B+:GX_TGT_W] = tb;
    for (int hop = 0; hop < GX_TBKT; hop++) begin
      bkt = get_bkt(bank, index);
      for (int k = 0; k < 4; k++) begin
        if (!bkt[k*GX_TENT_W+GX_TE_VALID]) begin
          bkt[k*GX_TENT_W+:GX_TENT_W] = ent;
          bkt_img[bank][index] = bkt;
          return;
        end
      end
      bkt[GX_TBUCKET_W-1] = 1'b1;
      bkt_img[bank][index] = bkt;
      index = (index + 1) % GX_TBKT;
    end
  endfunction

  // Fill buckets with entries of a state that is never active
  function automatic void fill_chain(input int bank, input int first, input int count,
                                     input bit overflow_last);
    logic [GX_TBUCKET_W-1:0] bkt;
    for (int n = 0; n < count; n++) begin
      int index = (first + n) % GX_TBKT;
      bkt = '0;
      for (int k = 0; k < 4; k++) begin
        bkt[k*GX_TENT_W+GX_TE_VALID] = 1'b1;
        bkt[k*GX_TENT_W+GX_TE_STATE+:GX_STATE_W] = GX_STATES - GX_NBANKS + bank;
        bkt[k*GX_TENT_W+GX_TE_SYM+:GX_SYM_W] = k;
        bkt[k*GX_TENT_W+GX_TE_PKEY+:GX_PKEY_W] = GX_PKEY_NONE;
      end
      bkt[GX_TBUCKET_W-1]  = (n != count - 1) || overflow_last;
      bkt_img[bank][index] = bkt;
    end
  endfunction

  // Table bus
  task automatic tbl_access(input bit we, input int sel, input int addr,
                            input logic [GX_TBL_DATA_W-1:0] wdata,
                            output logic [GX_TBL_DATA_W-1:0] rdata);
    int waited = 0;
    @(posedge clk);
    gx_csr_tbl_req <= 1'b1;
    gx_csr_tbl_we <= we;
    gx_csr_tbl_sel <= sel;
    gx_csr_tbl_addr <= addr;
    gx_csr_tbl_wdata <= wdata;
    do begin
      @(posedge clk);
      waited++;
    end while (!gx_nfa_tbl_ack && waited < 50);
    rdata = gx_nfa_tbl_rdata;
    if (!gx_nfa_tbl_ack) fail($sformatf("no table ack for select %0d", sel));
    gx_csr_tbl_req <= 1'b0;
  endtask

  task automatic tbl_write(input int sel, input int addr, input logic [GX_TBL_DATA_W-1:0] wdata);
    logic [GX_TBL_DATA_W-1:0] unused;
    tbl_access(1'b1, sel, addr, wdata, unused);
  endtask

  // Write the image, zeroing what the last one left
  task automatic load_image();
    foreach (hdr_dirty[s]) if (!hdr_img.exists(s)) tbl_write(GX_TBL_NFA_HDR, s, '0);
    for (int b = 0; b < GX_NBANKS; b++)
      foreach (bkt_dirty[b][i])
        if (!bkt_img[b].exists(i)) tbl_write(GX_TBL_NFA_TRANS, b * GX_TBKT + i, '0);
    hdr_dirty.delete();
    for (int b = 0; b < GX_NBANKS; b++) bkt_dirty[b].delete();
    foreach (hdr_img[s]) begin
      tbl_write(GX_TBL_NFA_HDR, s, GX_TBL_DATA_W'(hdr_img[s]));
      hdr_dirty[s] = 1'b1;
    end
    for (int b = 0; b < GX_NBANKS; b++)
      foreach (bkt_img[b][i]) begin
        tbl_write(GX_TBL_NFA_TRANS, b * GX_TBKT + i, GX_TBL_DATA_W'(bkt_img[b][i]));
        bkt_dirty[b][i] = 1'b1;
      end
  endtask

  task automatic new_image(input int start, input int accept_count);
    hdr_img.delete();
    for (int b = 0; b < GX_NBANKS; b++) bkt_img[b].delete();
    gx_csr_start_state  = start;
    gx_csr_accept_count = accept_count;
    gx_csr_spread_first = GX_STATES;
  endtask

  // Reference model of the step
  function automatic logic [GX_HDR_W-1:0] model_hdr(input int state);
    if (hdr_img.exists(state)) return hdr_img[state];
    return '0;
  endfunction

  function automatic void add_target(ref int raw[$], input int field);
    if (field & 1) raw.push_back(field >> 2);
  endfunction

  function automatic void model_probe(input int state, input int sym, input int preds[$],
                                      ref int raw[$], ref bit fault);
    // A spread state's keys may sit in every bank
    if (state >= gx_csr_spread_first) begin
      for (int b = 0; b < GX_NBANKS; b++) model_probe_bank(state, sym, preds, b, raw, fault);
    end else begin
      model_probe_bank(state, sym, preds, state % GX_NBANKS, raw, fault);
    end
  endfunction

  function automatic void model_probe_bank(input int state, input int sym, input int preds[$],
                                           input int bank, ref int raw[$], ref bit fault);
    int index = bucket_of(state, sym);
    logic [GX_TBUCKET_W-1:0] bkt;
    for (int hop = 0; hop < GX_CHAIN_LIMIT; hop++) begin
      bkt = get_bkt(bank, index);
      for (int k = 0; k < 4; k++) begin
        logic [GX_TENT_W-1:0] ent = bkt[k*GX_TENT_W+:GX_TENT_W];
        int pkey = ent[GX_TE_PKEY+:GX_PKEY_W];
        bit key_ok = pkey == GX_PKEY_NONE;
        foreach (preds[p]) if (preds[p] == pkey) key_ok = 1'b1;
        if (ent[GX_TE_VALID] && ent[GX_TE_STATE+:GX_STATE_W] == state &&
            ent[GX_TE_SYM+:GX_SYM_W] == sym && key_ok) begin
          add_target(raw, ent[GX_TE_TGT_A+:GX_TGT_W]);
          add_target(raw, ent[GX_TE_TGT_B+:GX_TGT_W]);
        end
      end
      if (!bkt[GX_TBUCKET_W-1]) return;
      index = (index + 1) % GX_TBKT;
    end
    fault = 1'b1;
  endfunction

  function automatic void model_step(input int parent[$], input int sym, input int preds[$],
                                     output int raw[$], output bit fault, output int probes);
    raw = {};
    fault = 1'b0;
    probes = 0;
    foreach (parent[n]) begin
      int t = parent[n];
      logic [GX_HDR_W-1:0] h = model_hdr(t);
      if (h[GX_HDR_SELF]) raw.push_back(t);
      add_target(raw, h[GX_HDR_DESC+:GX_TGT_W]);
      add_target(raw, h[GX_HDR_WILD_A+:GX_TGT_W]);
      add_target(raw, h[GX_HDR_WILD_B+:GX_TGT_W]);
      if (h[GX_HDR_NAMED] && sym < GX_SYM_UNKNOWN) begin
        probes++;
        model_probe(t, sym, preds, raw, fault);
      end
      if (h[GX_HDR_PWILD] && preds.size() > 0) begin
        probes++;
        model_probe(t, GX_SYM_WILD, preds, raw, fault);
      end
    end
  endfunction

  // Documents of the current case
  tag_event_t events[$];
  int next_off;

  // Events held until the stream queue is nearly full, with the cycles to wait after that,
  // by the event's index
  localparam int STREAM_WORDS = GX_SPW >= 8 ? 16 : 32;
  localparam int FILL_MARGIN = 4;
  int hold_for_fill[int];

  function automatic void ev_hold_for_fill(input int cycles);
    hold_for_fill[events.size()] = cycles;
  endfunction

  // Cycles without an event before the next event
  int delay_before[int];

  function automatic void ev_delay(input int cycles);
    delay_before[events.size()] = cycles;
  endfunction

  function automatic void ev_start(input int sym, input bit empty, input int preds[$] = {});
    tag_event_t e;
    foreach (preds[p]) begin
      e = '{kind: GX_TE_PRED, sym: 0, pred: preds[p], empty: 0, off: 0, status: 0, code: 0};
      events.push_back(e);
    end
    next_off += 7;
    e = '{
        kind: GX_TE_START,
        sym: sym,
        pred: 0,
        empty: empty,
        off: next_off,
        status: 0,
        code: 0
    };
    events.push_back(e);
  endfunction

  function automatic void ev_end();
    tag_event_t e = '{
        kind: GX_TE_END,
        sym: 0,
        pred: 0,
        empty: 0,
        off: 0,
        status: 0,
        code: 0
    };
    next_off += 4;
    events.push_back(e);
  endfunction

  function automatic void ev_doc_end();
    tag_event_t e;
    next_off += 1;
    e = '{kind: GX_TE_DOC_END, sym: 0, pred: 0, empty: 0, off: next_off, status: 0, code: 0};
    events.push_back(e);
    next_off = 0;
  endfunction

  function automatic void ev_exc(input int status, input int code);
    tag_event_t e;
    next_off += 3;
    e = '{
        kind: GX_TE_EXC,
        sym: 0,
        pred: 0,
        empty: 0,
        off: next_off,
        status: status,
        code: code
    };
    events.push_back(e);
  endfunction

  // Expected results from the model
  accept_event_t exp_ae[$];
  step_t exp_steps[$];
  int exp_after_fault[$];
  int exp_starts;
  int exp_table_faults;

  function automatic void run_model();
    int stack[$][$];
    int used = 1;
    int preds[$];
    bit faulted = 0;
    int accepts[$];
    stack = {};
    stack.push_back('{int'(gx_csr_start_state)});
    foreach (events[n]) begin
      tag_event_t e = events[n];
      case (e.kind)
        GX_TE_PRED: if (!faulted) preds.push_back(e.pred);
        GX_TE_START: begin
          exp_starts++;
          if (!faulted) begin
            int raw[$];
            int next[$];
            bit fault;
            int probes;
            int seen[int];
            step_t st;
            model_step(stack[stack.size()-1], e.sym, preds, raw, fault, probes);
            foreach (raw[r]) begin
              if (raw[r] < gx_csr_accept_count) accepts.push_back(raw[r]);
              if (!seen.exists(raw[r])) begin
                seen[raw[r]] = 1;
                next.push_back(raw[r]);
              end
            end
            st.parent = stack[stack.size()-1].size();
            st.probes = probes;
            st.set_size = e.empty ? 0 : next.size();
            st.check_set = 1'b1;
            st.doc = exp_after_fault.size();
            if (fault) begin
              exp_ae.push_back('{GX_AE_EXC, 0, e.off, GX_ST_OVERFLOW, GX_OVF_TABLE});
              exp_table_faults++;
              faulted = 1;
              st.check_set = 1'b0;
            end else if (!e.empty) begin
              if (used + next.size() > GX_ACTIVE) begin
                exp_ae.push_back('{GX_AE_EXC, 0, e.off, GX_ST_OVERFLOW, GX_OVF_ACTIVE});
                faulted = 1;
                st.check_set = 1'b0;
              end else begin
                stack.push_back(next);
                used += next.size();
              end
            end
            exp_steps.push_back(st);
          end
          preds = {};
        end
        GX_TE_END: begin
          if (!faulted) begin
            used -= stack[stack.size()-1].size();
            void'(stack.pop_back());
          end
        end
        GX_TE_EXC: begin
          if (!faulted) exp_ae.push_back('{GX_AE_EXC, 0, e.off, e.status, e.code});
          faulted = 1;
        end
        default: begin
          if (!faulted) begin
            // Expect each accepting state once per document
            accepts.sort();
            foreach (accepts[a])
            if (a == 0 || accepts[a] != accepts[a-1])
              exp_ae.push_back('{GX_AE_ACCEPT, accepts[a], 0, 0, 0});
          end
          exp_ae.push_back('{GX_AE_DOC_END, 0, e.off, 0, 0});
          exp_after_fault.push_back(faulted);
          accepts = {};
          preds = {};
          faulted = 0;
          used = 1;
          stack = {};
          stack.push_back('{int'(gx_csr_start_state)});
        end
      endcase
    end
  endfunction

  // Monitors
  accept_event_t got_ae[$];
  int credits = 0;
  int table_faults = 0;
  int stall_cycles = 0;
  localparam int RING = 1 << 16;
  int stall_ring[RING];
  int hop_ring[RING];
  int hold_ring[RING];
  int hold_total = 0;
  int hop_total = 0;
  int waived = 0;
  int cycle = 0;
  int bound_fails = 0;
  int bound_misses = 0;

  // Note the steps in launch order, which is their resolve order, with whether each fell back
  // from its stream to the stack. A fallback re-reads the parent's whole segment, which the
  // bound does not allow for, so such a step is reported as a missed target, not a failure.
  bit fell_back_fifo[$];
  always @(posedge clk) begin
    if (u_nfa.gx_nfa_launch) fell_back_fifo.push_back(1'b0);
    if (u_nfa.u_issue.gx_nfa_fall_back && fell_back_fifo.size() != 0)
      fell_back_fifo[fell_back_fifo.size()-1] = 1'b1;
  end
  int worst_slack = 1 << 30;
  step_t got_steps[$];
  int back_doc = 0;
  int span_first = 0;
  int span_last = 0;
  int first_cycle_seen = 0;
  int stk_pre_reset_depth[$];
  bit stk_reset_seen;

  // End a run that stops making progress: busy, yet no event in or out and no table ack.
  // The limit sits above the post-reset sweep, during which nothing moves either.
  localparam int WATCHDOG_CYCLES = 50000;
  int stalled = 0;
  always @(posedge clk) begin
    if (!rst_n || !gx_stk_ready || (gx_prd_te_valid && gx_nfa_te_ready) ||
        (gx_nfa_ae_valid && gx_res_ae_ready) || gx_nfa_tbl_ack ||
        (gx_nfa_idle && gx_stk_idle && !gx_prd_te_valid)) begin
      stalled <= 0;
    end else if (stalled >= WATCHDOG_CYCLES) begin
      $display("  FAIL watchdog: busy for %0d cycles with no event taken or sent", WATCHDOG_CYCLES);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $error("gx_nfa unit test stopped by its watchdog");
      $finish;
    end else begin
      stalled <= stalled + 1;
    end
  end

  // Streaming coverage
  int stream_launches = 0;
  int stream_fallbacks = 0;
  int stream_cancels = 0;
  int stream_launch_losses = 0;
  always @(posedge clk) begin
    if (u_nfa.gx_nfa_launch_stream) stream_launches++;
    if (u_nfa.gx_nfa_launch_stream && u_nfa.gx_nfa_sc_in &&
        !(u_nfa.gx_nfa_sc_room && u_nfa.gx_nfa_sc_intact_in) &&
        u_nfa.gx_nfa_sc_seg_in == u_nfa.gx_nfa_fr_seq_q)
      stream_launch_losses++;
    if (u_nfa.u_issue.gx_nfa_fall_back) stream_fallbacks++;
    stream_cancels += u_nfa.u_gx_nfa_chk.lane_cancels;
  end

  // Cancelled duplicates of spread states in the lanes: header reads by the owner, or by the
  // one lane of the small build, and tokens that the other lanes take. Note the verdicts that
  // a lane takes while a later verdict of the same owner waits behind them in its FIFO, and
  // the most verdicts that one FIFO holds.
  logic [GX_LANES-1:0] dup_reads;
  logic [GX_LANES-1:0] dup_tokens;
  logic [GX_LANES-1:0] early_takes;
  int sv_counts[GX_LANES][GX_LANES];
  generate
    for (gl = 0; gl < GX_LANES; gl++) begin : g_dup
      assign dup_reads[gl] = u_nfa.g_lane[gl].u_lane.gx_nfa_r2_v &&
          u_nfa.g_lane[gl].u_lane.gx_nfa_r2_hdr && u_nfa.g_lane[gl].u_lane.gx_nfa_r2_spread &&
          u_nfa.g_lane[gl].u_lane.gx_nfa_r2_dead;
      assign dup_tokens[gl] = u_nfa.g_lane[gl].u_lane.gx_nfa_tk_take &&
          u_nfa.g_lane[gl].u_lane.gx_nfa_tk_dead;
      for (genvar go = 0; go < GX_LANES; go++) begin : g_owner
        assign sv_counts[gl][go] = int'(u_nfa.g_lane[gl].u_lane.u_iq.g_sv[go].gx_nfa_sv_count_q);
      end
      always_comb begin
        early_takes[gl] = 1'b0;
        for (int o = 0; o < GX_LANES; o++)
          if (u_nfa.g_lane[gl].u_lane.gx_nfa_sv_take[o] && sv_counts[gl][o] >= 2)
            early_takes[gl] = 1'b1;
      end
    end
  endgenerate
  int spread_dup_reads = 0;
  int spread_dup_tokens = 0;
  int spread_early_takes = 0;
  int spread_sv_peak = 0;
  int case_sv_peak = 0;
  always @(posedge clk) begin
    spread_dup_reads += $countones(dup_reads);
    spread_dup_tokens += $countones(dup_tokens);
    spread_early_takes += $countones(early_takes);
    for (int l = 0; l < GX_LANES; l++)
      for (int o = 0; o < GX_LANES; o++)
        if (sv_counts[l][o] > case_sv_peak) case_sv_peak = sv_counts[l][o];
    if (case_sv_peak > spread_sv_peak) spread_sv_peak = case_sv_peak;
  end

  // A token of a spread state that meets a header of the other step in its lane: ready to
  // leave the issue queue while the header is in R1, where its probes are not yet queued
  // (a crossing, told apart by what the header pushes at R2), or taken while the header is
  // in R2 and writes its probe in the same cycle. A token may also pass a header of its own
  // step. Counted in every lane, in the large build only.
  localparam int CROSS_KINDS = 6;
  localparam int CROSS_PROBE = 0;
  localparam int CROSS_DEAD = 1;
  localparam int CROSS_PLAIN = 2;
  localparam int CROSS_HELD = 3;
  localparam int CROSS_R2 = 4;
  localparam int CROSS_OWN = 5;
  logic [GX_LANES-1:0] tk_ready;
  logic [GX_LANES-1:0] tk_r1_other;
  logic [GX_LANES-1:0] tk_r1_own;
  logic [GX_LANES-1:0] tk_r2_other;
  logic [GX_LANES-1:0] tk_taken;
  logic [GX_LANES-1:0] hdr_probe;
  logic [GX_LANES-1:0] hdr_dead;
  generate
    for (gl = 0; gl < GX_LANES; gl++) begin : g_cross
      assign tk_ready[gl] = u_nfa.g_lane[gl].u_lane.gx_nfa_in_other &&
          u_nfa.g_lane[gl].u_lane.gx_nfa_iq_count_q != 0 &&
          u_nfa.g_lane[gl].u_lane.gx_nfa_in_settled && u_nfa.g_lane[gl].u_lane.gx_nfa_in_room;
      assign tk_r1_other[gl] = u_nfa.g_lane[gl].u_lane.gx_nfa_r1_v &&
          u_nfa.g_lane[gl].u_lane.gx_nfa_r1_hdr &&
          u_nfa.g_lane[gl].u_lane.gx_nfa_r1_step != u_nfa.g_lane[gl].u_lane.gx_nfa_in_step;
      assign tk_r1_own[gl] = u_nfa.g_lane[gl].u_lane.gx_nfa_r1_v &&
          u_nfa.g_lane[gl].u_lane.gx_nfa_r1_hdr &&
          u_nfa.g_lane[gl].u_lane.gx_nfa_r1_step == u_nfa.g_lane[gl].u_lane.gx_nfa_in_step;
      assign tk_r2_other[gl] = u_nfa.g_lane[gl].u_lane.gx_nfa_pq_push &&
          u_nfa.g_lane[gl].u_lane.gx_nfa_r2_step != u_nfa.g_lane[gl].u_lane.gx_nfa_in_step;
      assign tk_taken[gl] = u_nfa.g_lane[gl].u_lane.gx_nfa_tk_take;
      assign hdr_probe[gl] = u_nfa.g_lane[gl].u_lane.gx_nfa_pq_push;
      assign hdr_dead[gl] = u_nfa.g_lane[gl].u_lane.gx_nfa_r2_v &&
          u_nfa.g_lane[gl].u_lane.gx_nfa_r2_dead;
    end
  endgenerate
  logic [GX_LANES-1:0] crossed_q = '0;
  logic [GX_LANES-1:0] own_q = '0;
  logic [GX_LANES-1:0] cross_lanes = '0;
  int cross_seen[CROSS_KINDS] = '{default: 0};
  always @(posedge clk) begin
    if (GX_LANES > 1) begin
      for (int l = 0; l < GX_LANES; l++) begin
        if (crossed_q[l] && hdr_probe[l]) begin
          cross_seen[CROSS_PROBE]++;
          cross_lanes[l] = 1'b1;
        end else if (crossed_q[l] && hdr_dead[l]) begin
          cross_seen[CROSS_DEAD]++;
        end else if (crossed_q[l]) begin
          cross_seen[CROSS_PLAIN]++;
        end
        if (tk_taken[l] && crossed_q[l]) cross_seen[CROSS_HELD]++;
        if (tk_taken[l] && !crossed_q[l] && tk_r2_other[l]) cross_seen[CROSS_R2]++;
        if (own_q[l] && hdr_probe[l]) cross_seen[CROSS_OWN]++;
      end
      crossed_q <= rst_n ? tk_ready & tk_r1_other : '0;
      own_q <= rst_n ? tk_taken & tk_r1_own : '0;
    end
  end

  bit trace = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (trace) begin
      if (gx_prd_te_valid && gx_nfa_te_ready)
        $display(
            "%0d te kind %0d sym %0d empty %0d",
            cycle,
            gx_prd_te_kind,
            gx_prd_te_sym,
            gx_prd_te_empty
        );
      if (u_nfa.u_gx_nfa_chk.step_done_q)
        $display(
            "%0d done parent %0d set %0d", cycle, u_nfa.u_gx_nfa_chk.step_states_q, u_nfa.u_gx_nfa_chk.step_set_q
        );
      if (gx_nfa_op_valid && gx_stk_op_ready)
        $display(
            "%0d op begin %0d commit %0d pop %0d reset %0d mask %b",
            cycle,
            gx_nfa_op_begin,
            gx_nfa_op_commit,
            gx_nfa_op_pop,
            gx_nfa_op_reset,
            gx_nfa_op_mask
        );
      if (gx_nfa_ae_valid && gx_res_ae_ready)
        $display("%0d ae kind %0d state %0d", cycle, gx_nfa_ae_kind, gx_nfa_ae_state);
    end
    if (gx_nfa_ae_valid && gx_res_ae_ready)
      got_ae.push_back('{gx_nfa_ae_kind, gx_nfa_ae_state, gx_nfa_ae_off, gx_nfa_ae_status,
                       gx_nfa_ae_code});
    if (gx_nfa_credit_ret) credits <= credits + 1;
    if (gx_nfa_table_fault) table_faults <= table_faults + 1;
    if ((gx_nfa_ae_valid && !gx_res_ae_ready) || (gx_nfa_op_valid && !gx_stk_op_ready))
      stall_cycles <= stall_cycles + 1;
    hop_total <= hop_total + $countones(chain_reads);
    if (gx_nfa_op_valid && !gx_stk_op_ready && gx_nfa_op_begin) hold_total <= hold_total + 1;
    stall_ring[cycle%RING] <= stall_cycles;
    hop_ring[cycle%RING] <= hop_total;
    hold_ring[cycle%RING] <= hold_total;
    if (rst_n && u_nfa.u_gx_nfa_chk.step_done_q) begin
      int took;
      int allowed;
      int hops;
      int from;
      bit fell_back;
      step_t st;
      fell_back = fell_back_fifo.size() != 0 ? fell_back_fifo.pop_front() : 1'b0;
      // The step ran from its start to the cycle before this one
      took = u_nfa.u_gx_nfa_chk.step_cycles_q;
      from = cycle - 1 - took - u_nfa.u_gx_nfa_chk.step_wait_q;
      if (got_steps.size() == 0) first_cycle_seen = from;
      allowed = u_nfa.u_gx_nfa_chk.step_states_q + BOUND + (stall_cycles - stall_ring[from%RING]);
      hops = hop_total - hop_ring[from%RING];
      // Chain walks are outside the bound, so a step in flight during one is not checked.
      // Nor is one in flight while the stack holds a generation back for its sweep, because
      // the narrow generation of this test wraps far more often than the full one does.
      if (hops != 0 || hold_total != hold_ring[from%RING]) begin
        waived++;
        allowed = took;
      end else if (allowed - took < worst_slack) begin
        worst_slack = allowed - took;
      end
      if (took > allowed && fell_back) begin
        bound_misses++;
        $display("MISS progress: a step of %0d parent states that fell back to the stack took %0d cycles, bound %0d, at cycle %0d",
                 u_nfa.u_gx_nfa_chk.step_states_q, took, allowed, cycle);
      end else if (took > allowed) begin
        bound_fails++;
        fail($sformatf(
             "step took %0d cycles, bound %0d (parent %0d) at cycle %0d",
             took,
             allowed,
             u_nfa.u_gx_nfa_chk.step_states_q,
             cycle
             ));
      end
      st.parent = u_nfa.u_gx_nfa_chk.step_states_q;
      st.set_size = u_nfa.u_gx_nfa_chk.step_set_q;
      st.probes = u_nfa.u_gx_nfa_chk.step_probes_q;
      st.check_set = 1'b1;
      if (got_steps.size() == 0) span_first = first_cycle_seen;
      span_last = cycle;
      st.doc = u_nfa.u_gx_nfa_chk.step_doc_q;
      got_steps.push_back(st);
    end
    if (gx_nfa_ae_valid && gx_res_ae_ready && gx_nfa_ae_kind == GX_AE_DOC_END)
      back_doc <= back_doc + 1;
    if (u_stk.gx_stk_v_s3 && u_stk.gx_stk_reset_s3) stk_pre_reset_depth.push_back(gx_stk_depth);
    if (stk_reset_seen && gx_stk_depth != 0) fail("stack not at depth zero after a reset");
    stk_reset_seen <= u_stk.gx_stk_v_s3 && u_stk.gx_stk_reset_s3;
  end

  // Accept backpressure
  int ae_stall = 0;
  bit ae_random = 0;

  // Latency from DOC_END in to DOC_END out
  int doc_in_times[$];
  int doc_lat_min = 1 << 30;
  int doc_lat_max = 0;
  always @(posedge clk) begin
    if (gx_prd_te_valid && gx_nfa_te_ready && gx_prd_te_kind == GX_TE_DOC_END)
      doc_in_times.push_back(cycle);
    if (gx_nfa_ae_valid && gx_res_ae_ready && gx_nfa_ae_kind == GX_AE_DOC_END &&
        doc_in_times.size() != 0) begin
      automatic int latency = cycle - doc_in_times.pop_front();
      if (!ae_random && latency < doc_lat_min) doc_lat_min <= latency;
      if (!ae_random && latency > doc_lat_max) doc_lat_max <= latency;
    end
  end

  // Coverage of the dedup hazards, where a write in flight changed the word that S2 reads
  int inflight_hits = 0;
  int shared_writes = 0;
  int table_hits = 0;
  int wraps_in_doc = 0;
  always @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (u_stk.gx_stk_lk_s2[b]) begin
        if (u_stk.gx_stk_hit[b] && u_stk.gx_stk_dd_view[b] != u_stk.gx_stk_dd_rdata[b])
          inflight_hits <= inflight_hits + 1;
        else if (u_stk.gx_stk_hit[b]) table_hits <= table_hits + 1;
        if (!u_stk.gx_stk_hit[b] && u_stk.gx_stk_dd_view[b] != u_stk.gx_stk_dd_rdata[b])
          shared_writes <= shared_writes + 1;
      end
    end
    if (gx_nfa_op_valid && gx_stk_op_ready && gx_nfa_op_begin && (&u_stk.gx_stk_gen_q) &&
        gx_stk_depth != 0)
      wraps_in_doc <= wraps_in_doc + 1;
  end

  // A case with a hang limit below the watchdog's ends at a hang instead of the whole run
  int hang_cycles = 0;
  bit hung = 0;
  function automatic bit hang_seen();
    return hang_cycles != 0 && stalled >= hang_cycles;
  endfunction

  // Drive the tag events
  int te_gap = 0;
  task automatic drive_events();
    int waited;
    foreach (events[n]) begin
      while (te_gap > 0 && ($urandom % 100) < te_gap) @(posedge clk);
      if (hold_for_fill.exists(n)) begin
        gx_prd_te_valid <= 1'b0;
        waited = 0;
        while (u_nfa.u_stream.gx_nfa_sc_count_q + FILL_MARGIN < STREAM_WORDS && waited < 100000) begin
          @(posedge clk);
          waited++;
        end
        if (waited == 100000) fail("stream queue never filled");
        repeat (hold_for_fill[n]) @(posedge clk);
      end
      if (delay_before.exists(n)) begin
        gx_prd_te_valid <= 1'b0;
        repeat (delay_before[n]) @(posedge clk);
      end
      gx_prd_te_valid <= 1'b1;
      gx_prd_te_kind <= events[n].kind;
      gx_prd_te_sym <= events[n].sym;
      gx_prd_te_pred <= events[n].pred;
      gx_prd_te_empty <= events[n].empty;
      gx_prd_te_off <= events[n].off;
      gx_prd_te_status <= events[n].status;
      gx_prd_te_code <= events[n].code;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!gx_nfa_te_ready && waited < 1000000 && !hang_seen());
      gx_prd_te_valid <= 1'b0;
      if (!gx_nfa_te_ready) begin
        fail("tag events not taken (hang)");
        hung = 1;
        return;
      end
    end
  endtask

  always @(posedge clk) begin
    if (ae_random) gx_res_ae_ready <= ($urandom % 100) >= ae_stall;
    else gx_res_ae_ready <= 1'b1;
  end

  task automatic wait_idle();
    int quiet = 0;
    int waited = 0;
    while (quiet < 8 && waited < 2000000 && !hang_seen()) begin
      @(posedge clk);
      waited++;
      if (gx_nfa_idle && gx_stk_idle && !gx_prd_te_valid) quiet++;
      else quiet = 0;
    end
    if (quiet < 8) begin
      fail("block did not go idle (hang)");
      hung = 1;
    end
  endtask

  // Reset the block after a case that hung, so that the cases after it still run
  task automatic recover();
    $display("  reset after the hang, at cycle %0d", cycle);
    gx_prd_te_valid <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (!gx_stk_ready) @(posedge clk);

    // Restart the document count with the bound checker's, which the reset cleared
    back_doc = 0;
    fell_back_fifo = {};
    doc_in_times = {};
    hung = 0;
  endtask

  // Compare one document's accept events, in any order
  function automatic void check_results();
    int e = 0;
    int g = 0;
    int doc = 0;
    while (e < exp_ae.size()) begin
      int exp_acc[$];
      int got_acc[$];
      accept_event_t exp_last;
      accept_event_t got_exc;
      bit got_has_exc = 0;
      bit exp_has_exc = 0;
      while (e < exp_ae.size() && exp_ae[e].kind != GX_AE_DOC_END) begin
        if (exp_ae[e].kind == GX_AE_ACCEPT) exp_acc.push_back(exp_ae[e].state);
        else begin
          exp_has_exc = 1;
          exp_last = exp_ae[e];
        end
        e++;
      end
      while (g < got_ae.size() && got_ae[g].kind != GX_AE_DOC_END) begin
        if (got_ae[g].kind == GX_AE_ACCEPT) begin
          if (got_has_exc) fail($sformatf("doc %0d: accept after EXC", doc));
          got_acc.push_back(got_ae[g].state);
        end else begin
          if (got_has_exc) fail($sformatf("doc %0d: second EXC", doc));
          got_has_exc = 1;
          got_exc = got_ae[g];
        end
        g++;
      end
      if (g >= got_ae.size()) begin
        fail($sformatf("doc %0d: no DOC_END", doc));
        return;
      end
      if (got_ae[g].off != exp_ae[e].off) fail($sformatf("doc %0d: DOC_END offset", doc));
      if (exp_has_exc) begin
        if (!got_has_exc) fail($sformatf("doc %0d: EXC missing", doc));
        else if (got_exc.off != exp_last.off || got_exc.status != exp_last.status ||
                 got_exc.code != exp_last.code)
          fail($sformatf(
               "doc %0d: EXC %0d/%0d at %0d, expected %0d/%0d at %0d",
               doc,
               got_exc.status,
               got_exc.code,
               got_exc.off,
               exp_last.status,
               exp_last.code,
               exp_last.off
               ));
      end else begin
        if (got_has_exc) fail($sformatf("doc %0d: unexpected EXC", doc));
        got_acc.sort();
        if (got_acc != exp_acc)
          fail($sformatf("doc %0d: %0d accepts, expected %0d", doc, got_acc.size(), exp_acc.size()
               ));
      end
      e++;
      g++;
      doc++;
    end
    if (g != got_ae.size()) fail("accept events after the last DOC_END");
  endfunction

  // Compare the steps of each document in order; a failed document may finish extra steps
  function automatic void check_steps(input int first_doc);
    int g = 0;
    for (int d = 0; d < exp_after_fault.size(); d++) begin
      step_t mine  [$];
      step_t theirs[$];
      foreach (exp_steps[n]) if (exp_steps[n].doc == d) mine.push_back(exp_steps[n]);
      while (g < got_steps.size() && got_steps[g].doc - first_doc == d) begin
        theirs.push_back(got_steps[g]);
        g++;
      end
      if (theirs.size() < mine.size() || (!exp_after_fault[d] && theirs.size() != mine.size()))
        fail($sformatf("doc %0d: %0d steps finished, expected %0d", d, theirs.size(), mine.size()));
      foreach (mine[n]) begin
        if (n < theirs.size() && (theirs[n].parent != mine[n].parent ||
            theirs[n].probes != mine[n].probes ||
            (mine[n].check_set && theirs[n].set_size != mine[n].set_size)))
          fail($sformatf(
               "doc %0d step %0d: parent %0d set %0d probes %0d, expected %0d %0d %0d",
               d,
               n,
               theirs[n].parent,
               theirs[n].set_size,
               theirs[n].probes,
               mine[n].parent,
               mine[n].set_size,
               mine[n].probes
               ));
      end
    end
    if (g != got_steps.size()) fail("steps finished after the last document");
  endfunction

  // Accepting states that a case states for each document, to check its image against
  int want_acc[$][$];

  function automatic void check_wanted();
    int doc = 0;
    int acc[$];
    if (want_acc.size() == 0) return;
    foreach (exp_ae[e]) begin
      if (exp_ae[e].kind == GX_AE_ACCEPT) acc.push_back(exp_ae[e].state);
      if (exp_ae[e].kind == GX_AE_DOC_END) begin
        acc.sort();
        if (doc >= want_acc.size() || acc != want_acc[doc])
          fail($sformatf("doc %0d: the model expects %0d accepting states, not those the case states", doc, acc.size()));
        acc = {};
        doc++;
      end
    end
    if (doc != want_acc.size()) fail("the model expects another number of documents");
    want_acc = {};
  endfunction

  int credits_before;
  int faults_before;
  int doc_before;

  // Crossings that a case must reach, by kind, and the lanes of the crossings with a probe
  int cross_need[CROSS_KINDS] = '{default: 0};
  int cross_need_lanes = 0;
  int cross_before[CROSS_KINDS];

  function automatic void check_crossings(input int start_seen[CROSS_KINDS]);
    int got[CROSS_KINDS];
    bit wanted = cross_need_lanes != 0;
    foreach (got[k]) begin
      got[k] = cross_seen[k] - start_seen[k];
      if (cross_need[k] != 0) wanted = 1;
    end
    if (!wanted || GX_LANES == 1) return;
    $display("  token crossings at R1: %0d with a probe in %0d lanes, %0d with a cancelled header, %0d with a header that queues no probe",
             got[CROSS_PROBE], $countones(cross_lanes), got[CROSS_DEAD], got[CROSS_PLAIN]);
    $display("  tokens taken: %0d after a crossing, %0d as a header of the other step queues its probe at R2, %0d ahead of a probe of their own step",
             got[CROSS_HELD], got[CROSS_R2], got[CROSS_OWN]);
    if (got[CROSS_PROBE] < cross_need[CROSS_PROBE] ||
        $countones(cross_lanes) < cross_need_lanes)
      fail("crossing with a probe not reached in enough lanes");
    if (got[CROSS_DEAD] < cross_need[CROSS_DEAD]) fail("crossing with a cancelled header not reached");
    if (got[CROSS_PLAIN] < cross_need[CROSS_PLAIN]) fail("crossing with a header that queues no probe not reached");
    if (got[CROSS_R2] < cross_need[CROSS_R2]) fail("token beside a probe written at R2 not reached");
    if (got[CROSS_OWN] < cross_need[CROSS_OWN]) fail("token ahead of a probe of its own step not reached");
  endfunction


  task automatic run_case(input string name, input int stall = 0);
    int depth_fail = 0;
    case_errors = 0;
    $display("case %s: %0d events", name, events.size());
    exp_ae = {};
    exp_steps = {};
    exp_after_fault = {};
    exp_starts = 0;
    exp_table_faults = 0;
    run_model();
    check_wanted();
    got_ae = {};
    got_steps = {};
    stk_pre_reset_depth = {};
    credits_before = credits;
    faults_before = table_faults;
    doc_before = back_doc;
    ae_stall = stall;
    ae_random = stall != 0;
    load_image();
    cross_before = cross_seen;
    cross_lanes = '0;
    drive_events();
    wait_idle();
    if (hung) recover();
    ae_random = 0;
    check_crossings(cross_before);
    check_results();
    check_steps(doc_before);
    if (credits - credits_before != exp_starts)
      fail($sformatf("%0d credits returned, expected %0d", credits - credits_before, exp_starts));
    if (table_faults - faults_before != exp_table_faults)
      fail($sformatf(
           "%0d table faults, expected %0d", table_faults - faults_before, exp_table_faults));
    foreach (stk_pre_reset_depth[d])
      if (d < exp_after_fault.size() && !exp_after_fault[d] && stk_pre_reset_depth[d] != 0)
        depth_fail++;
    if (depth_fail != 0)
      fail($sformatf("%0d documents left the stack above depth zero", depth_fail));
    if (gx_stk_depth != 0) fail("stack not at depth zero when idle");
    if (got_steps.size() != 0)
      $display("  %0d steps in %0d cycles", got_steps.size(), span_last - span_first + 1);
    if (doc_lat_max != 0) $display("  DOC_END latency %0d to %0d cycles", doc_lat_min, doc_lat_max);
    doc_lat_min = 1 << 30;
    doc_lat_max = 0;
    if (waived != 0)
      $display("  bound not checked for %0d steps in flight during a chain walk or generation hold",
               waived);
    waived = 0;
    if (case_errors == 0) begin
      passed++;
      $display("  pass (worst bound slack %0d cycles)", worst_slack);
    end else begin
      failed++;
      $display("  %0d errors", case_errors);
    end
    worst_slack = 1 << 30;
    events = {};
    hold_for_fill.delete();
    delay_before.delete();
    cross_need = '{default: 0};
    cross_need_lanes = 0;
    hang_cycles = 0;
  endtask

  // Cases
  localparam int S0 = 40;

  task automatic case_child_wild();
    new_image(S0, 8);
    set_hdr(S0, 1, 0, 0, 0, 0, 0);
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(20, 0), 0);
    set_hdr(20, 1, 0, 0, tgt(1, 0), tgt(2, 1), 0);
    add_trans(20, SYM_B, GX_PKEY_NONE, tgt(0, 0), 0);
    add_trans(20, SYM_C, GX_PKEY_NONE, tgt(3, 0), tgt(21, 0));
    set_hdr(21, 1, 0, 0, tgt(4, 0), 0, 0);
    add_trans(21, SYM_A, GX_PKEY_NONE, tgt(5, 0), 0);
    ev_start(SYM_A, 0);
    ev_start(SYM_B, 1);
    ev_start(GX_SYM_UNKNOWN, 1);
    ev_start(SYM_C, 0);
    ev_start(SYM_A, 1);
    ev_start(SYM_B, 0);
    ev_end();
    ev_end();
    ev_end();
    ev_doc_end();
    ev_start(SYM_B, 1);
    ev_doc_end();
    ev_start(GX_SYM_UNKNOWN, 0);
    ev_start(SYM_A, 1);
    ev_end();
    ev_doc_end();
    for (int n = 0; n < 20; n++) begin
      ev_start(SYM_A, 0);
      repeat (1 + $urandom % 4) begin
        ev_start(1 + $urandom % 3, $urandom % 2);
        if (!events[events.size()-1].empty) begin
          ev_start(1 + $urandom % 3, 1);
          ev_end();
        end
      end
      ev_end();
      ev_doc_end();
    end
  endtask

  // Descendant states for //a//a and //a//b
  task automatic case_descendant(input int depth);
    new_image(S0, 2);
    set_hdr(S0, 1, 0, 0, 0, 0, tgt(11, 1));
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(12, 1), 0);
    set_hdr(11, 1, 0, 1, 0, 0, 0);
    add_trans(11, SYM_A, GX_PKEY_NONE, tgt(12, 1), 0);
    set_hdr(12, 1, 0, 0, 0, 0, tgt(13, 1));
    add_trans(12, SYM_A, GX_PKEY_NONE, tgt(0, 1), 0);
    add_trans(12, SYM_B, GX_PKEY_NONE, tgt(1, 1), 0);
    set_hdr(13, 1, 0, 1, 0, 0, 0);
    add_trans(13, SYM_A, GX_PKEY_NONE, tgt(0, 1), 0);
    add_trans(13, SYM_B, GX_PKEY_NONE, tgt(1, 1), 0);
    for (int n = 0; n < depth; n++) begin
      ev_start(SYM_A, 0);
      if (n % 5 == 4) ev_start(SYM_B, 1);
    end
    ev_start(SYM_B, 0);
    ev_start(SYM_A, 1);
    ev_end();
    repeat (depth) ev_end();
    ev_doc_end();
    for (int n = 0; n < depth; n++) ev_start(n % 3 == 1 ? SYM_B : SYM_A, 0);
    repeat (depth) ev_end();
    ev_doc_end();
  endtask

  // Copied transitions with two targets, and one marked state reached twice in a step
  task automatic case_copies();
    new_image(S0, 4);
    set_hdr(S0, 1, 0, 0, 0, 0, 0);
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(30, 1), tgt(31, 1));
    set_hdr(30, 1, 0, 1, 0, 0, 0);
    set_hdr(31, 1, 0, 1, 0, 0, tgt(33, 1));
    add_trans(30, SYM_A, GX_PKEY_NONE, tgt(31, 1), tgt(32, 0));
    add_trans(31, SYM_A, GX_PKEY_NONE, tgt(30, 1), tgt(0, 1));
    add_trans(31, SYM_B, GX_PKEY_NONE, tgt(1, 1), tgt(2, 0));
    set_hdr(33, 1, 0, 1, 0, 0, 0);
    add_trans(33, SYM_B, GX_PKEY_NONE, tgt(1, 1), tgt(3, 0));
    for (int d = 0; d < 3; d++) begin
      repeat (6 + d * 3) ev_start(SYM_A, 0);
      ev_start(SYM_B, 1);
      ev_start(SYM_B, 0);
      ev_end();
      repeat (6 + d * 3) ev_end();
      ev_doc_end();
    end
  endtask

  // Five or more marked targets from every parent, past the dedup rate
  task automatic case_fanout();
    new_image(S0, 4);
    set_hdr(S0, 1, 0, 0, 0, 0, 0);
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(30, 1), tgt(31, 1));
    set_hdr(30, 1, 0, 1, tgt(31, 1), tgt(31, 1), tgt(31, 1));
    set_hdr(31, 1, 0, 1, tgt(30, 1), tgt(32, 1), tgt(33, 1));
    add_trans(30, SYM_A, GX_PKEY_NONE, tgt(31, 1), tgt(31, 1));
    add_trans(31, SYM_A, GX_PKEY_NONE, tgt(30, 1), tgt(0, 1));
    add_trans(31, SYM_B, GX_PKEY_NONE, tgt(1, 1), tgt(2, 0));
    set_hdr(32, 0, 0, 1, tgt(33, 1), 0, 0);
    set_hdr(33, 0, 0, 1, tgt(32, 1), tgt(3, 1), 0);
    for (int d = 0; d < 3; d++) begin
      repeat (6 + d * 3) ev_start(SYM_A, 0);
      ev_start(SYM_B, 1);
      ev_start(SYM_B, 0);
      ev_end();
      repeat (6 + d * 3) ev_end();
      ev_doc_end();
    end
  endtask

  // Predicated keys on names and on the wildcard
  task automatic case_predicates();
    int p32[$];
    new_image(S0, 8);
    set_hdr(S0, 1, 1, 0, 0, 0, 0);
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(0, 0), 0);
    add_trans(S0, SYM_A, 5, tgt(1, 0), 0);
    add_trans(S0, SYM_A, 9, tgt(2, 0), tgt(50, 0));
    add_trans(S0, GX_SYM_WILD, 7, tgt(3, 0), 0);
    add_trans(S0, GX_SYM_WILD, GX_PREDS - 1, tgt(4, 0), 0);
    set_hdr(50, 0, 1, 0, 0, 0, 0);
    add_trans(50, GX_SYM_WILD, 5, tgt(5, 0), 0);
    for (int p = 0; p < 32; p++) p32.push_back(p == 31 ? GX_PREDS - 1 : 100 + p);
    p32[17] = 5;
    p32[3]  = 9;
    p32[30] = 7;
    ev_start(SYM_A, 1);
    ev_doc_end();
    ev_start(SYM_A, 1, '{5});
    ev_doc_end();
    ev_start(SYM_B, 1, '{7});
    ev_doc_end();
    ev_start(SYM_A, 1, '{9, 7});
    ev_doc_end();
    ev_start(SYM_A, 0, '{9, 200});
    ev_start(SYM_C, 1, '{5});
    ev_start(SYM_C, 1, '{6});
    ev_end();
    ev_doc_end();
    ev_start(SYM_A, 1, p32);
    ev_doc_end();
    ev_start(GX_SYM_UNKNOWN, 0, p32);
    ev_end();
    ev_doc_end();
  endtask

  // Chains of several buckets, and a looped chain
  task automatic case_chains();
    int h;
    new_image(S0, 8);
    set_hdr(S0, 1, 1, 0, 0, 0, 0);
    h = bucket_of(S0, SYM_A);
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(0, 0), 0);
    add_trans(S0, SYM_A, 3, tgt(1, 0), 0);
    bkt_img[S0%GX_NBANKS][h][GX_TBUCKET_W-1] = 1'b1;
    fill_chain(S0 % GX_NBANKS, (h + 1) % GX_TBKT, 3, 1);
    add_trans(S0, SYM_A, 4, tgt(2, 0), tgt(60, 0));
    set_hdr(60, 1, 0, 0, 0, 0, 0);
    h = bucket_of(60, SYM_B);
    fill_chain(60 % GX_NBANKS, h, GX_CHAIN_LIMIT - 1, 1);
    add_trans(60, SYM_B, GX_PKEY_NONE, tgt(3, 0), 0);
    h = bucket_of(60, SYM_C);
    if (!bkt_img[60%GX_NBANKS].exists(h)) begin
      fill_chain(60 % GX_NBANKS, h, GX_CHAIN_LIMIT + 8, 1);
    end
    ev_start(SYM_A, 1, '{3});
    ev_doc_end();
    ev_start(SYM_A, 0, '{3, 4});
    ev_start(SYM_B, 1);
    ev_end();
    ev_doc_end();
    ev_start(SYM_A, 0, '{4});
    ev_start(SYM_C, 0);
    ev_start(SYM_B, 1);
    ev_start(SYM_B, 0);
    ev_end();
    ev_end();
    ev_end();
    ev_doc_end();
    ev_start(SYM_A, 0, '{4});
    ev_start(SYM_B, 0);
    ev_end();
    ev_end();
    ev_doc_end();
  endtask

  // Every overflow bit of one bank set
  task automatic case_looped_bank();
    new_image(S0, 8);
    set_hdr(S0, 1, 0, 0, 0, 0, 0);
    fill_chain(S0 % GX_NBANKS, 0, GX_TBKT, 1);
    ev_start(SYM_A, 0);
    ev_start(SYM_B, 1);
    ev_end();
    ev_doc_end();
    ev_start(SYM_B, 1);
    ev_doc_end();
  endtask

  // Upstream exceptions and empty documents
  task automatic case_exceptions();
    new_image(S0, 8);
    set_hdr(S0, 1, 0, 0, 0, 0, tgt(11, 1));
    set_hdr(11, 1, 0, 1, tgt(2, 0), 0, 0);
    add_trans(11, SYM_A, GX_PKEY_NONE, tgt(0, 0), 0);
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(1, 0), 0);
    ev_start(SYM_A, 0);
    ev_start(SYM_A, 0);
    ev_start(SYM_B, 1);
    ev_exc(GX_ST_MALFORMED, GX_MAL_MISMATCH);
    ev_doc_end();
    ev_exc(GX_ST_MALFORMED, GX_MAL_EOF);
    ev_doc_end();
    ev_doc_end();
    ev_start(SYM_A, 0);
    ev_start(SYM_A, 0);
    ev_end();
    ev_end();
    ev_doc_end();
    ev_start(SYM_A, 0);
    ev_exc(GX_ST_OVERFLOW, GX_OVF_DEPTH);
    ev_doc_end();
    ev_start(SYM_A, 1);
    ev_doc_end();
  endtask

  // Find a chain of self-loop states and leaves whose sets fill the active-state entries exactly
  task automatic active_shape(output int k_self, output int r_leaf, output int levels);
    k_self = 0;
    r_leaf = 0;
    levels = 0;
    for (int k = 4; k <= 96 && levels == 0; k++) begin
      for (int r = 0; r <= k && levels == 0; r++) begin
        int used = 1;
        for (int n = 1; n < GX_DEPTH && used < GX_ACTIVE; n++) begin
          used += (n < k ? n : k) + (n - 1 < r ? n - 1 : r);
          if (used == GX_ACTIVE) begin
            k_self = k;
            r_leaf = r;
            levels = n;
          end
        end
      end
    end
  endtask

  // Sets that fill the active-state entries exactly, and one entry more
  task automatic case_active();
    int k_self;
    int r_leaf;
    int levels;
    active_shape(k_self, r_leaf, levels);
    $display("  %0d self-loop states, %0d leaves, %0d levels", k_self, r_leaf, levels);
    new_image(S0, 2);
    set_hdr(S0, 1, 0, 0, 0, 0, tgt(1000, 1));
    add_trans(S0, SYM_B, GX_PKEY_NONE, tgt(1, 0), 0);
    for (int j = 0; j < k_self; j++)
      set_hdr(1000 + j, 0, 0, 1, j < r_leaf ? tgt(1200 + j, 0) : 0, 0, j + 1 < k_self ? tgt(
              1000 + j + 1, 1) : 0);
    for (int pass = 0; pass < 2; pass++) begin
      ev_start(pass == 0 ? SYM_A : SYM_B, 0);
      repeat (levels - 2) ev_start(SYM_C, 0);
      // Siblings in flight around the step that reaches the limit
      repeat (3) ev_start(SYM_D, 1);
      ev_start(SYM_C, 0);
      repeat (3) ev_start(SYM_D, 1);
      ev_start(SYM_C, 1);
      repeat (levels) ev_end();
      ev_doc_end();
    end
  endtask

  // Predicated start tags dropped after ACTIVE, then a document whose root matches only with
  // their predicate
  task automatic case_active_preds();
    int k_self;
    int r_leaf;
    int levels;
    active_shape(k_self, r_leaf, levels);
    new_image(S0, 2);
    set_hdr(S0, 1, 0, 0, 0, 0, tgt(1000, 1));
    add_trans(S0, SYM_A, 5, tgt(0, 0), 0);
    for (int j = 0; j < k_self; j++)
      set_hdr(1000 + j, 0, 0, 1, j < r_leaf ? tgt(1200 + j, 0) : 0, 0, j + 1 < k_self ? tgt(
              1000 + j + 1, 1) : 0);

    // Pass ACTIVE at the last C, then send predicated tags that must be discarded
    ev_start(SYM_A, 0);
    repeat (levels) ev_start(SYM_C, 0);
    repeat (3) ev_start(SYM_C, 0, '{5});
    ev_start(SYM_A, 1, '{5});
    repeat (levels + 4) ev_end();
    ev_doc_end();

    // Expect no match without the attribute, and a match with it
    ev_start(SYM_A, 1);
    ev_doc_end();
    ev_start(SYM_A, 1, '{5});
    ev_doc_end();
  endtask

  // Wide sibling runs at one depth
  task automatic case_siblings();
    new_image(S0, 4);
    set_hdr(S0, 1, 0, 0, 0, 0, tgt(11, 1));
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(12, 0), 0);
    set_hdr(11, 1, 1, 1, 0, 0, 0);
    add_trans(11, SYM_B, GX_PKEY_NONE, tgt(0, 1), 0);
    add_trans(11, GX_SYM_WILD, 3, tgt(1, 1), 0);
    set_hdr(12, 1, 0, 0, tgt(2, 0), 0, tgt(11, 1));
    add_trans(12, SYM_B, GX_PKEY_NONE, tgt(0, 1), tgt(3, 0));
    for (int d = 0; d < 4; d++) begin
      ev_start(SYM_A, 0);
      repeat (30) begin
        int preds[$];
        if ($urandom % 3 == 0) preds.push_back(3);
        ev_start(SYM_B, $urandom % 2, preds);
        if (!events[events.size()-1].empty) ev_end();
      end
      ev_end();
      ev_doc_end();
    end
  endtask

  // Back-to-back siblings for the step rate
  task automatic case_sibling_rate();
    new_image(S0, 4);
    set_hdr(S0, 1, 0, 0, 0, 0, 0);
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(12, 0), tgt(13, 0));
    set_hdr(12, 1, 0, 0, tgt(2, 0), 0, 0);
    set_hdr(13, 1, 0, 0, 0, 0, 0);
    add_trans(12, SYM_B, GX_PKEY_NONE, tgt(0, 0), 0);
    add_trans(13, SYM_B, GX_PKEY_NONE, tgt(1, 0), 0);
    ev_start(SYM_A, 0);
    repeat (64) ev_start(SYM_B, 1);
    repeat (32) begin
      ev_start(SYM_B, 0);
      ev_end();
    end
    ev_end();
    ev_doc_end();
  endtask

  // A tree whose last level has 81 states (three children a state, four levels) in the large
  // build and 64 (two children, six levels) in the small one, whose steps take one state and
  // collect two targets a cycle. With one_lane set every state of the last level falls in
  // lane 0, otherwise the states are numbered in turn and spread evenly over the lanes.
  localparam int TREE_BRANCH = GX_SPW >= 8 ? 3 : 2;
  localparam int TREE_LEVELS = GX_SPW >= 8 ? 4 : 6;
  int tree_last[$];
  task automatic build_tree(input bit one_lane);
    int level[$];
    int next_id = 100;
    int last_id = 400;
    new_image(S0, 4);
    level.push_back(S0);
    for (int depth = 0; depth < TREE_LEVELS; depth++) begin
      int children[$];
      foreach (level[n]) begin
        int c[3] = '{0, 0, 0};
        for (int k = 0; k < TREE_BRANCH; k++) begin
          if (depth == TREE_LEVELS - 1) begin
            c[k] = last_id;
            last_id += one_lane ? GX_LANES : 1;
          end else begin
            c[k] = next_id;
            next_id++;
          end
          children.push_back(c[k]);
        end
        set_hdr(level[n], 0, 0, 0, tgt(c[0], 0), tgt(c[1], 0), c[2] == 0 ? 0 : tgt(c[2], 0));
      end
      level = children;
    end
    tree_last = level;
    // Each leaf reaches an accepting state on b and a state of its own on c
    foreach (level[n]) begin
      set_hdr(level[n], 1, 0, 0, 0, 0, 0);
      add_trans(level[n], SYM_B, GX_PKEY_NONE, tgt(n % 4, 0), 0);
      add_trans(level[n], SYM_C, GX_PKEY_NONE, tgt(1500 + n, 0), 0);
    end
  endtask

  task automatic case_tree(input bit one_lane);
    build_tree(one_lane);
    for (int d = 0; d < 2; d++) begin
      repeat (TREE_LEVELS) ev_start(SYM_A, 0);
      repeat (16) ev_start(d == 0 ? SYM_B : SYM_C, 1);
      ev_start(SYM_C, 0);
      ev_start(SYM_A, 1);
      ev_end();
      repeat (TREE_LEVELS) ev_end();
      ev_doc_end();
    end
  endtask

  // A table fault in one lane among overlapping steps, and the documents after it
  task automatic case_lane_fault();
    int h;
    int victim;
    build_tree(0);
    victim = tree_last[GX_LANES + 3];
    h = bucket_of(victim, SYM_D);
    set_hdr(victim, 1, 0, 0, 0, 0, 0);
    fill_chain(victim % GX_NBANKS, h, GX_CHAIN_LIMIT + 2, 1);
    repeat (TREE_LEVELS) ev_start(SYM_A, 0);
    repeat (6) ev_start(SYM_C, 1);
    ev_start(SYM_D, 1);
    repeat (6) ev_start(SYM_B, 1);
    ev_start(SYM_D, 0);
    ev_end();
    repeat (TREE_LEVELS) ev_end();
    ev_doc_end();
    repeat (TREE_LEVELS) ev_start(SYM_A, 0);
    repeat (6) ev_start(SYM_B, 1);
    repeat (TREE_LEVELS) ev_end();
    ev_doc_end();
  endtask

  // Streaming first children: ACTIVE reached and passed in a parent whose child streams
  task automatic case_stream_active();
    int k_self;
    int r_leaf;
    int levels;
    active_shape(k_self, r_leaf, levels);
    new_image(S0, 2);
    set_hdr(S0, 1, 0, 0, 0, 0, tgt(1000, 1));
    for (int j = 0; j < k_self; j++)
      set_hdr(1000 + j, 0, 0, 1, j < r_leaf ? tgt(1200 + j, 0) : 0, 0, j + 1 < k_self ? tgt(
              1000 + j + 1, 1) : 0);
    for (int pass = 0; pass < 2; pass++) begin
      ev_start(SYM_A, 0);
      repeat (levels - 1 + pass) ev_start(SYM_C, 0);
      ev_start(SYM_C, 0);
      ev_start(SYM_C, 1);
      repeat (levels + 1 + pass) ev_end();
      ev_doc_end();
    end
  endtask

  // A table fault in a parent whose child streams, and the document after it
  task automatic case_stream_fault();
    new_image(S0, 4);
    set_hdr(S0, 1, 0, 0, 0, 0, 0);
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(60, 0), tgt(1, 0));
    set_hdr(60, 1, 0, 1, 0, 0, 0);
    add_trans(60, SYM_A, GX_PKEY_NONE, tgt(2, 0), 0);
    fill_chain(60 % GX_NBANKS, bucket_of(60, SYM_B), GX_CHAIN_LIMIT + 4, 1);
    ev_start(SYM_A, 0);
    ev_start(SYM_B, 0);
    ev_start(SYM_A, 0);
    ev_start(SYM_A, 1);
    repeat (3) ev_end();
    ev_doc_end();
    ev_start(SYM_A, 0);
    ev_start(SYM_A, 0);
    ev_start(SYM_A, 1);
    repeat (2) ev_end();
    ev_doc_end();
  endtask

  // Document ends and upstream exceptions while a child streams, and an empty first child
  task automatic case_stream_ends();
    new_image(S0, 4);
    set_hdr(S0, 1, 0, 0, 0, 0, tgt(11, 1));
    set_hdr(11, 1, 0, 1, tgt(2, 0), 0, 0);
    add_trans(11, SYM_A, GX_PKEY_NONE, tgt(0, 0), tgt(12, 1));
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(1, 0), 0);
    set_hdr(12, 1, 0, 1, 0, 0, 0);
    add_trans(12, SYM_B, GX_PKEY_NONE, tgt(3, 0), 0);
    // The stack's pre-reset depth is checked only up to the first exception, which sends a
    // reset of its own, so the document that must end at depth zero comes first
    ev_start(SYM_A, 0);
    ev_start(SYM_B, 1);
    ev_start(SYM_A, 0);
    ev_start(SYM_B, 1);
    ev_end();
    ev_start(SYM_A, 0);
    ev_end();
    ev_end();
    ev_doc_end();
    ev_start(SYM_A, 0);
    ev_start(SYM_A, 0);
    ev_start(SYM_A, 0);
    ev_exc(GX_ST_MALFORMED, GX_MAL_EOF);
    ev_doc_end();
    ev_start(SYM_A, 0);
    ev_start(SYM_A, 0);
    ev_exc(GX_ST_MALFORMED, GX_MAL_MISMATCH);
    ev_doc_end();
  endtask

  // A parent set of 512 states feeding a child, past the stream queue. Each level doubles the
  // set, which keeps every step of the one-lane build within its bound.
  task automatic case_stream_wide();
    int level[$];
    int next_id = 100;
    new_image(S0, 4);
    set_hdr(S0, 1, 0, 0, 0, 0, 0);
    for (int p = 0; p < 8; p++) begin
      add_trans(S0, SYM_A, p, tgt(next_id, 0), tgt(next_id + 1, 0));
      level.push_back(next_id);
      level.push_back(next_id + 1);
      next_id += 2;
    end
    for (int depth = 0; depth < 5; depth++) begin
      int children[$];
      foreach (level[n]) begin
        set_hdr(level[n], 0, 0, 0, tgt(next_id, 0), 0, tgt(next_id + 1, 0));
        children.push_back(next_id);
        children.push_back(next_id + 1);
        next_id += 2;
      end
      level = children;
    end
    foreach (level[n]) begin
      set_hdr(level[n], 1, 0, 0, 0, 0, 0);
      add_trans(level[n], SYM_B, GX_PKEY_NONE, tgt(n % 4, 1), 0);
    end
    ev_start(SYM_A, 0, '{0, 1, 2, 3, 4, 5, 6, 7});
    repeat (5) ev_start(SYM_A, 0);
    ev_start(SYM_B, 0);
    ev_start(SYM_C, 1);
    repeat (7) ev_end();
    ev_doc_end();
    ev_start(SYM_A, 0, '{0, 1, 2, 3, 4, 5, 6, 7});
    repeat (5) ev_start(SYM_A, 0);
    ev_start(SYM_D, 1);
    ev_start(SYM_B, 1);
    repeat (6) ev_end();
    ev_doc_end();

    // Three parents with 64 predicated targets each, all targets in one lane, so that their
    // operations overflow the stream queue while the child streams and it falls back
    new_image(S0, 4);
    set_hdr(S0, 0, 0, 0, tgt(41, 0), tgt(42, 0), tgt(43, 0));
    for (int i = 0; i < 3; i++) begin
      set_hdr(41 + i, 1, 0, 0, 0, 0, 0);
      for (int p = 0; p < 32; p++)
        add_trans(41 + i, SYM_C, p, tgt(8 * (64 + 64 * i + 2 * p), 0),
                  tgt(8 * (65 + 64 * i + 2 * p), 0));
    end
    begin
      int preds[$];
      for (int p = 0; p < 32; p++) preds.push_back(p);
      ev_start(SYM_A, 0);
      ev_start(SYM_C, 0, preds);
    end
    ev_start(SYM_B, 0);
    ev_start(SYM_D, 1);
    repeat (3) ev_end();
    ev_doc_end();
  endtask

  // A first child whose start tag comes as its parent's last operation meets a full stream
  // queue. The parent is one state whose satisfied keys give two targets each, so its
  // operations carry two targets each, and about STREAM_WORDS + 1 of them fill the queue
  // exactly when its commit comes. The child's tag waits until the queue is nearly full and
  // then a few cycles more, with a different count and key count in each document, so that
  // in some of them the child launches in the very cycle the capture loses the commit word.
  // That child must fall back to the stack, because no later word of its parent comes.
  localparam int LATE_HOLDS = 12;
  localparam int LATE_KEYS = 4;

  task automatic case_stream_late_child();
    new_image(S0, 4);
    set_hdr(S0, 0, 0, 0, tgt(41, 0), 0, 0);
    set_hdr(41, 1, 0, 0, 0, 0, 0);
    add_trans(41, SYM_C, GX_PKEY_NONE, tgt(100, 0), tgt(101, 0));
    for (int p = 0; p < STREAM_WORDS; p++)
      add_trans(41, SYM_C, p, tgt(102 + 2 * p, 0), tgt(103 + 2 * p, 0));
    for (int keys = STREAM_WORDS - LATE_KEYS + 1; keys <= STREAM_WORDS; keys++) begin
      int preds[$];
      for (int p = 0; p < keys; p++) preds.push_back(p);
      for (int hold = 0; hold < LATE_HOLDS; hold++) begin
        ev_start(SYM_A, 0);
        ev_start(SYM_C, 0, preds);
        ev_hold_for_fill(hold);
        ev_start(SYM_B, 1);
        repeat (2) ev_end();
        ev_doc_end();
      end
    end
  endtask

  // A spread state with 32 predicated keys placed over every bank, and its parent in a stream
  task automatic case_spread();
    int preds[$];
    new_image(S0, 8);
    gx_csr_spread_first = 900;
    set_hdr(S0, 1, 0, 0, 0, 0, 0);
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(900, 0), tgt(901, 0));
    set_hdr(900, 1, 1, 0, 0, 0, 0);
    set_hdr(901, 1, 0, 1, 0, 0, 0);
    add_trans(900, SYM_A, GX_PKEY_NONE, tgt(0, 0), 0);
    add_trans(901, SYM_A, GX_PKEY_NONE, tgt(1, 0), tgt(901, 1), 0);
    for (int p = 0; p < 32; p++) begin
      preds.push_back(p);
      add_trans(900, SYM_A, p, tgt(600 + 2 * p, 0), tgt(601 + 2 * p, p % 3 == 0), p % GX_NBANKS);
    end
    add_trans(900, GX_SYM_WILD, 7, tgt(2, 0), tgt(700, 1), (900 + 1) % GX_NBANKS);
    add_trans(900, GX_SYM_WILD, 8, tgt(3, 0), 0, 900 % GX_NBANKS);
    ev_start(SYM_A, 0);
    ev_start(SYM_A, 0, preds);
    ev_start(SYM_B, 1, '{7, 8});
    ev_end();
    ev_start(SYM_A, 0, '{8, 3});
    ev_start(SYM_C, 1);
    ev_end();
    ev_start(SYM_A, 0);
    ev_start(SYM_A, 1, '{1});
    repeat (2) ev_end();
    ev_doc_end();
  endtask

  // True when bucket index lies in the buckets that a chain from first can reach
  function automatic bit in_reach(input int index, input int first);
    return (index - first + GX_TBKT) % GX_TBKT <= GX_CHAIN_LIMIT;
  endfunction

  // True when a spread state sits outside bank junk and its key on sym starts clear of chain
  function automatic bit clear_of(input int state, input int sym, input int junk, input int chain);
    return state % GX_NBANKS != junk && !in_reach(bucket_of(state, sym), chain);
  endfunction

  // First spread state from start, in steps of GX_NBANKS, whose key on probe_sym stays clear of
  // a chain at the home bucket of (state, chain_sym) in bank junk, and a second one after it
  // whose two keys stay clear of that chain
  task automatic pick_spread(input int start, input int chain_sym, input int probe_sym,
                             input int junk, output int first, output int second);
    int chain;
    bit clear;
    first = start;
    while (!clear_of(first, probe_sym, junk, bucket_of(first, chain_sym))) first += GX_NBANKS;
    chain  = bucket_of(first, chain_sym);
    second = first;
    do begin
      second++;
      clear = clear_of(second, probe_sym, junk, chain) && clear_of(second, chain_sym, junk, chain);
    end while (!clear);
  endtask

  // A spread state whose header allows named keys only: its wildcard key is not probed in
  // any bank, so a full chain at that key's home bucket in another bank costs nothing and a
  // wildcard entry there is not delivered
  task automatic case_spread_named();
    int junk;
    int r_chain;
    int r_entry;
    new_image(S0, 8);
    gx_csr_spread_first = 900;
    junk = (S0 + 1) % GX_NBANKS;
    pick_spread(900, GX_SYM_WILD, SYM_B, junk, r_chain, r_entry);
    set_hdr(S0, 1, 0, 0, 0, 0, 0);
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(r_chain, 0), 0);
    add_trans(S0, SYM_D, GX_PKEY_NONE, tgt(r_entry, 0), 0);
    set_hdr(r_chain, 1, 0, 0, tgt(1, 0), 0, 0);
    add_trans(r_chain, SYM_B, GX_PKEY_NONE, tgt(2, 0), 0, (r_chain + 2) % GX_NBANKS);
    fill_chain(junk, bucket_of(r_chain, GX_SYM_WILD), GX_CHAIN_LIMIT, 1);
    set_hdr(r_entry, 1, 0, 0, 0, 0, 0);
    add_trans(r_entry, GX_SYM_WILD, GX_PKEY_NONE, tgt(3, 0), 0, (r_entry + 1) % GX_NBANKS);
    add_trans(r_entry, SYM_B, GX_PKEY_NONE, tgt(4, 0), 0, (r_entry + 1) % GX_NBANKS);
    ev_start(SYM_A, 0);
    ev_start(GX_SYM_UNKNOWN, 1, '{5});
    ev_end();
    ev_doc_end();
    ev_start(SYM_A, 0);
    ev_start(SYM_B, 1, '{5});
    ev_end();
    ev_doc_end();
    ev_start(SYM_D, 0);
    ev_start(GX_SYM_UNKNOWN, 1, '{5});
    ev_end();
    ev_doc_end();
    ev_start(SYM_D, 0);
    ev_start(SYM_B, 1, '{5});
    ev_end();
    ev_doc_end();
  endtask

  // The mirror case: a spread state whose header allows the wildcard key only
  task automatic case_spread_wild();
    int junk;
    int r_chain;
    int r_entry;
    new_image(S0, 8);
    gx_csr_spread_first = 900;
    junk = (S0 + 1) % GX_NBANKS;
    pick_spread(900, SYM_C, GX_SYM_WILD, junk, r_chain, r_entry);
    set_hdr(S0, 1, 0, 0, 0, 0, 0);
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(r_chain, 0), 0);
    add_trans(S0, SYM_D, GX_PKEY_NONE, tgt(r_entry, 0), 0);
    set_hdr(r_chain, 0, 1, 0, 0, 0, 0);
    add_trans(r_chain, GX_SYM_WILD, 5, tgt(5, 0), 0, (r_chain + 2) % GX_NBANKS);
    fill_chain(junk, bucket_of(r_chain, SYM_C), GX_CHAIN_LIMIT, 1);
    set_hdr(r_entry, 0, 1, 0, 0, 0, 0);
    add_trans(r_entry, SYM_C, GX_PKEY_NONE, tgt(6, 0), 0, (r_entry + 1) % GX_NBANKS);
    add_trans(r_entry, GX_SYM_WILD, 5, tgt(7, 0), 0, (r_entry + 1) % GX_NBANKS);
    ev_start(SYM_A, 0);
    ev_start(SYM_C, 1);
    ev_end();
    ev_doc_end();
    ev_start(SYM_A, 0);
    ev_start(SYM_C, 1, '{5});
    ev_end();
    ev_doc_end();
    ev_start(SYM_D, 0);
    ev_start(SYM_C, 1);
    ev_end();
    ev_doc_end();
    ev_start(SYM_D, 0);
    ev_start(SYM_C, 1, '{5});
    ev_end();
    ev_doc_end();
  endtask

  // Steps of many spread states with every header kind, half of them in one lane, with
  // entries that the headers allow and exclude over the banks, and siblings back to back. The
  // one lane of the small build reads both banks for each spread state, so it takes fewer.
  localparam int SPREAD_MANY = GX_LANES > 1 ? 64 : 16;
  task automatic case_spread_many();
    int spread[$];
    int preds[$];
    int half = SPREAD_MANY / 2;
    new_image(S0, 8);
    gx_csr_spread_first = 1000;
    for (int k = 0; k < half; k++) spread.push_back(1001 + GX_NBANKS * k);
    for (int k = 0; k < half; k++) spread.push_back(1300 + k);
    set_hdr(S0, 1, 0, 0, 0, 0, 0);
    for (int p = 0; p < half; p++) begin
      add_trans(S0, SYM_A, p, tgt(spread[2*p], 0), tgt(spread[2*p+1], 0));
      preds.push_back(p);
    end
    add_trans(S0, SYM_C, GX_PKEY_NONE, tgt(spread[2], 0), tgt(spread[3], 0));
    add_trans(S0, SYM_C, 1, tgt(spread[half+2], 0), tgt(spread[half+3], 0));
    add_trans(S0, SYM_C, 2, tgt(spread[9], 0), tgt(spread[12], 0));
    foreach (spread[k]) begin
      int s = spread[k];
      set_hdr(s, k % 4 == 1 || k % 4 == 3, k % 8 == 2 || k % 8 == 3, 0, 0, 0, 0);
      add_trans(s, SYM_B, GX_PKEY_NONE, tgt(k % 8, 1), tgt(1600 + k, 0), (s + k) % GX_NBANKS);
      add_trans(s, GX_SYM_WILD, 5, tgt((k + 3) % 8, 1), 0, (s + k + 3) % GX_NBANKS);
      set_hdr(1600 + k, 1, 0, 0, 0, 0, 0);
    end
    for (int d = 0; d < 3; d++) begin
      ev_start(SYM_A, 0, preds);
      ev_start(SYM_B, d == 2);
      if (d != 2) begin
        ev_start(SYM_D, 1);
        ev_end();
      end
      ev_start(SYM_B, 1);
      ev_start(SYM_D, 1);
      ev_end();
      ev_doc_end();
    end
    ev_start(SYM_C, 0, '{1, 2});
    ev_start(GX_SYM_UNKNOWN, 1, '{5});
    ev_start(SYM_B, 1, '{5});
    ev_start(GX_SYM_UNKNOWN, 1);
    ev_end();
    ev_doc_end();
  endtask

  // True when no bucket of a chain of len buckets and the entry after them, from the home of
  // the key (state, sym) in bank, holds an entry or is the home of another key that one of
  // the states probes there
  function automatic bit chain_clear(input int bank, input int state, input int sym,
                                     input int len, input int states[$]);
    int syms[4] = '{SYM_A, SYM_B, SYM_C, GX_SYM_WILD};
    int first = bucket_of(state, sym);
    for (int n = 0; n <= len; n++) begin
      int index = (first + n) % GX_TBKT;
      if (bkt_img[bank].exists(index)) return 0;
      foreach (states[k])
        if (states[k] >= gx_csr_spread_first || states[k] % GX_NBANKS == bank)
          foreach (syms[y])
            if (bucket_of(states[k], syms[y]) == index && !(states[k] == state && syms[y] == sym))
              return 0;
    end
    return 1;
  endfunction

  // The descendant state D of //x//y reached at <y> twice, through the state X of //x and
  // through its own self-loop, and with e given a second spread state E that X reaches as its
  // wildcard child, also twice. Dedup cancels one copy of each. The first child <z/> streams
  // the parent set with the cancelled copies still in it, and its siblings read the committed
  // set, which holds one copy. Bit 0 of d_bits and e_bits lets the header allow the named key
  // and bit 1 the predicated wildcard key. The entries sit in banks other than the owner's,
  // which in the large build only the other lanes' tokens reach.
  localparam int SLOW_HOPS = 20;
  task automatic case_spread_dup(input int d, input int e, input bit [1:0] d_bits,
                                 input bit [1:0] e_bits, input bit x_spread, input bit slow = 0);
    int d1 = x_spread ? 930 : 21;
    int x = x_spread ? 940 : 22;
    int spread[$];
    int probed[$];
    int walkers[$];
    int preds[4][$];
    new_image(S0, 8);
    gx_csr_spread_first = 900;
    set_hdr(S0, 1, 0, 0, 0, 0, tgt(d1, 1));
    add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(x, 1), 0);
    set_hdr(d1, 1, 0, 1, 0, 0, 0);
    add_trans(d1, SYM_A, GX_PKEY_NONE, tgt(x, 1), 0, x_spread ? (d1 + 1) % GX_NBANKS : -1);
    set_hdr(x, 1, 0, 0, e != 0 ? tgt(e, 1) : 0, 0, tgt(d, 1));
    add_trans(x, SYM_C, GX_PKEY_NONE, tgt(3, 0), 0, x_spread ? (x + 3) % GX_NBANKS : -1);

    // Give each spread state a key on y, z and the wildcard, each in a bank of its own
    spread.push_back(d);
    if (e != 0) spread.push_back(e);
    foreach (spread[k]) begin
      int s = spread[k];
      bit [1:0] bits = k == 0 ? d_bits : e_bits;
      set_hdr(s, bits[0], bits[1], 1, 0, 0, 0);
      add_trans(s, SYM_B, GX_PKEY_NONE, tgt(4 * k, 0), 0, (s + 1) % GX_NBANKS);
      add_trans(s, SYM_C, GX_PKEY_NONE, tgt(4 * k + 1, 0), 0, (s + 2) % GX_NBANKS);
      add_trans(s, GX_SYM_WILD, 5, tgt(4 * k + 2, 0), 0, (s + 3) % GX_NBANKS);
    end

    // With slow set, hold the lane after D's owner busy at <y> with three self-loop states that
    // the root's x reaches and whose keys on y end long chains. The three walks take every
    // issue slot of that lane, so its tokens of D, or the probes they turn into, wait while
    // the owner publishes the verdicts of both copies of D.
    probed = '{S0, d1, x};
    foreach (spread[k]) probed.push_back(spread[k]);
    for (int w = 200 + (d + 1) % GX_LANES; slow && walkers.size() < 3; w += GX_LANES) begin
      int states[$] = probed;
      states.push_back(w);
      if (chain_clear(w % GX_NBANKS, w, SYM_B, SLOW_HOPS, states)) begin
        set_hdr(w, 1, 0, 1, 0, 0, 0);
        fill_chain(w % GX_NBANKS, bucket_of(w, SYM_B), SLOW_HOPS, 1);
        add_trans(w, SYM_B, GX_PKEY_NONE, tgt(7, 1), 0);
        probed.push_back(w);
        walkers.push_back(w);
      end
    end
    foreach (walkers[k]) add_trans(S0, SYM_A, GX_PKEY_NONE, tgt(walkers[k], 1), 0);

    // Shift the first child's launch by its predicates, one more in each document
    preds[1] = '{5};
    preds[2] = '{61, 5};
    preds[3] = '{61, 62, 63};
    foreach (preds[n]) begin
      ev_start(SYM_A, 0);
      ev_start(SYM_A, 0);
      ev_start(SYM_B, 0);
      ev_start(SYM_C, 1, preds[n]);
      ev_start(SYM_C, 1, preds[n]);
      ev_start(SYM_B, 1);
      repeat (3) ev_end();
      ev_doc_end();
    end
  endtask

  // Run a duplicate case and note whether a cancelled copy of a spread state reached the lanes
  string dup_missed[$];
  task automatic run_spread_dup(input string name);
    int reads = spread_dup_reads;
    int tokens = spread_dup_tokens;
    case_sv_peak = 0;
    run_case(name);
    reads = spread_dup_reads - reads;
    tokens = spread_dup_tokens - tokens;
    if (GX_LANES > 1)
      $display("  %0d cancelled copies of spread states read by their owners, %0d taken as tokens, FIFO peak %0d verdicts",
               reads, tokens, case_sv_peak);
    else $display("  %0d cancelled copies of spread states read in the lane", reads);
    if (reads == 0 || (GX_LANES > 1 && tokens == 0)) dup_missed.push_back(name);
  endtask

  // Queries 0 to 9 are //*[@p='EURO']
  // below the child-step prefixes /*, /d/c, /*/c, /d/*, /*/*, /d/c/c, /*/c/c, /d/*/c, /*/*/c and
  // /d/c/*, whose descendant states all sit in bank 1, and query 10 is /d//c/zz, through the
  // spread descendant state of /d. In lane 1 the token of that spread state, first of the
  // sibling <c>'s states, reaches the head of the issue queue while the last descendant state
  // of <c p='EURO'> is in R1, and the sibling's ten states of lane 1 fill its credits there.
  localparam int SYM_D_NAME = 1;
  localparam int SYM_C_NAME = 2;
  localparam int SYM_ZZ_NAME = 3;
  localparam int CROSS_HANG = 20000;

  function automatic void add_child(input int state, input int sym, input int ta, input int tb);
    add_trans(state, sym, GX_PKEY_NONE, ta, tb);
  endfunction

  // A prefix state with its named children, its wildcard child, its descendant state and the
  // descendant state's predicated wildcard key copied
  function automatic void add_prefix(input int state, input int named, input int wild,
                                     input int desc, input int query);
    set_hdr(state, named != 0, 1, 0, wild != 0 ? tgt(wild, 0) : 0, 0, tgt(desc, 1));
    if (named != 0) add_child(state, SYM_C_NAME, tgt(named, 0), 0);
    add_trans(state, GX_SYM_WILD, 0, tgt(query, 1), 0);
    set_hdr(desc, 0, 1, 1, 0, 0, 0);
    add_trans(desc, GX_SYM_WILD, 0, tgt(query, 1), 0);
  endfunction

  task automatic case_cross_report();
    int spread = GX_LANES > 1 ? 16000 : 1664;
    new_image(130, 11);
    gx_csr_spread_first = spread;
    set_hdr(130, 1, 0, 0, tgt(29, 0), 0, 0);
    add_child(130, SYM_D_NAME, tgt(20, 0), 0);
    set_hdr(20, 1, 0, 0, tgt(50, 0), 0, tgt(spread, 1));
    add_child(20, SYM_C_NAME, tgt(38, 0), tgt(139, 1));
    set_hdr(spread, 1, 0, 1, 0, 0, 0);
    add_child(spread, SYM_C_NAME, tgt(139, 1), 0);
    set_hdr(139, 1, 0, 0, 0, 0, 0);
    add_trans(139, SYM_ZZ_NAME, GX_PKEY_NONE, tgt(10, 0), 0);
    add_prefix(29, 47, 59, 145, 0);
    add_prefix(38, 68, 98, 153, 1);
    add_prefix(47, 77, 0, 161, 2);
    add_prefix(50, 86, 0, 169, 3);
    add_prefix(59, 95, 0, 177, 4);
    add_prefix(68, 0, 0, 185, 5);
    add_prefix(77, 0, 0, 193, 6);
    add_prefix(86, 0, 0, 201, 7);
    add_prefix(95, 0, 0, 209, 8);
    add_prefix(98, 0, 0, 217, 9);
    ev_start(SYM_D_NAME, 0);
    repeat (3) ev_start(SYM_C_NAME, 0);
    ev_start(SYM_C_NAME, 0, '{0});
    ev_end();
    ev_start(SYM_C_NAME, 0);
    repeat (5) ev_end();
    ev_doc_end();
    ev_start(SYM_D_NAME, 0);
    ev_start(SYM_C_NAME, 1, '{0});
    ev_end();
    ev_doc_end();
    want_acc = '{'{0, 1, 2, 3, 4, 5, 6, 7, 8, 9}, '{0}};
    cross_need[CROSS_PROBE] = 1;
    hang_cycles = CROSS_HANG;
  endtask

  // The same crossing built from one chain. The root <d> reaches, through the start state's
  // key on d and its predicates, the spread state X and per_lane self-loop states with a
  // predicated wildcard key in each lane of lanes. X comes first of the lane's states in the
  // parent set, so its token follows the last header of the first child <c> in every such
  // lane. With own set a home state with a wildcard key comes before X in each lane, with dup
  // set the last self-loop state of each lane comes again as a cancelled duplicate, and with
  // plain set the last self-loop state of each lane has no wildcard key.
  localparam int CROSS_X_LARGE = 16000;
  localparam int CROSS_X_SMALL = 1664;

  function automatic int cross_state(input int lane, input int index);
    return 144 + lane + 8 * index;
  endfunction

  task automatic cross_image(input int lanes[$], input int per_lane, input bit own,
                             input bit dup, input bit plain, output int root_preds[$]);
    int spread = GX_LANES > 1 ? CROSS_X_LARGE : CROSS_X_SMALL;
    int targets[$];
    new_image(130, 11);
    gx_csr_spread_first = spread;
    set_hdr(130, 1, 0, 0, 0, 0, 0);
    set_hdr(spread, 1, 0, 1, 0, 0, 0);
    add_child(spread, SYM_C_NAME, tgt(139, 1), 0);
    set_hdr(139, 1, 0, 0, 0, 0, 0);
    add_trans(139, SYM_ZZ_NAME, GX_PKEY_NONE, tgt(10, 0), 0);

    // Order the targets: the own-step headers, X, the self-loop states lane by lane in turn,
    // and the duplicates
    foreach (lanes[n]) begin
      int home = cross_state(lanes[n], per_lane);
      if (own) begin
        set_hdr(home, 0, 1, 0, 0, 0, 0);
        add_trans(home, GX_SYM_WILD, 5, tgt(400 + lanes[n], 0), 0);
        targets.push_back(tgt(home, 0));
      end
    end
    targets.push_back(tgt(spread, 1));
    for (int k = 0; k < per_lane; k++) begin
      foreach (lanes[n]) begin
        int state = cross_state(lanes[n], k);
        bit last_plain = plain && k == per_lane - 1;
        set_hdr(state, 0, !last_plain, 1, 0, 0, 0);
        if (!last_plain) add_trans(state, GX_SYM_WILD, 0, tgt((k + n) % 10, 1), 0);
        targets.push_back(tgt(state, 1));
      end
    end
    if (dup) foreach (lanes[n]) targets.push_back(tgt(cross_state(lanes[n], per_lane - 1), 1));

    // Put two targets on each key of the start state on d, the first without a predicate
    root_preds = {};
    for (int k = 0; k < targets.size(); k += 2) begin
      int pkey = k == 0 ? GX_PKEY_NONE : k / 2;
      add_trans(130, SYM_D_NAME, pkey, targets[k], k + 1 < targets.size() ? targets[k+1] : 0);
      if (k != 0) root_preds.push_back(pkey);
    end
  endtask

  // One document of the crossing image: the first child <c> and its sibling, whose first
  // tag event comes delay cycles after the first child's end
  function automatic void cross_doc(input int root_preds[$], input int first_preds[$],
                                    input int sibling_preds[$], input int delay);
    ev_start(SYM_D_NAME, 0, root_preds);
    ev_start(SYM_C_NAME, 0, first_preds);
    ev_end();
    if (delay != 0) ev_delay(delay);
    ev_start(SYM_C_NAME, 0, sibling_preds);
    ev_end();
    ev_end();
    ev_doc_end();
  endfunction

  // Ten self-loop states in each of three lanes, so that every one of them deadlocked
  task automatic case_cross_lanes();
    int root_preds[$];
    cross_image('{1, 4, 6}, 10, 0, 0, 0, root_preds);
    cross_doc(root_preds, '{0}, '{}, 0);
    cross_doc(root_preds, '{0}, '{}, 0);
    cross_need[CROSS_PROBE] = 1;
    cross_need_lanes = 3;
    hang_cycles = CROSS_HANG;
  endtask

  // The sibling's first tag event later by 0 to 24 cycles, so that its token comes while the
  // first child's last header is in R1, in R2 as it queues its probe, and later
  task automatic case_cross_timing();
    int root_preds[$];
    cross_image('{1, 4, 6}, 10, 0, 0, 0, root_preds);
    for (int delay = 0; delay <= 24; delay++) cross_doc(root_preds, '{0}, '{}, delay);
    cross_need[CROSS_PROBE] = 1;
    cross_need[CROSS_R2] = 1;
    hang_cycles = CROSS_HANG;
  endtask

  // A home state of the sibling ahead of the token in each lane, whose wildcard probe the
  // token passes because both belong to the sibling
  task automatic case_cross_own();
    int root_preds[$];
    cross_image('{1, 4, 6}, 10, 1, 0, 0, root_preds);
    for (int delay = 0; delay <= 12; delay++) cross_doc(root_preds, '{0}, '{5}, delay);
    cross_need[CROSS_OWN] = 1;
    hang_cycles = CROSS_HANG;
  endtask

  // The first child's last header of the lane a cancelled duplicate, which queues no probe
  task automatic case_cross_dead();
    int root_preds[$];
    cross_image('{1, 4, 6}, 10, 0, 1, 0, root_preds);
    for (int delay = 0; delay <= 12; delay++) cross_doc(root_preds, '{0}, '{}, delay);
    cross_need[CROSS_DEAD] = 1;
    hang_cycles = CROSS_HANG;
  endtask

  // The first child's last header of the lane without a wildcard key, so that it queues no
  // probe
  task automatic case_cross_plain();
    int root_preds[$];
    cross_image('{1, 4, 6}, 10, 0, 0, 1, root_preds);
    for (int delay = 0; delay <= 12; delay++) cross_doc(root_preds, '{0}, '{}, delay);
    cross_need[CROSS_PLAIN] = 1;
    hang_cycles = CROSS_HANG;
  endtask

  task automatic table_readback();
    logic [GX_TBL_DATA_W-1:0] data;
    logic [GX_TBL_DATA_W-1:0] back;
    int waited = 0;
    logic [GX_TBUCKET_W-1:0] low;
    int other_sel[$] = '{7, 9, GX_TBL_ACCEPT_MAP};
    case_errors = 0;
    $display("case table readback");
    data = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    // Every bank of both tables, with a different entry in each
    for (int b = 0; b < GX_NBANKS; b++) begin
      logic [GX_TBL_DATA_W-1:0] mine = data ^ (GX_TBL_DATA_W'(b) << 3);
      tbl_write(GX_TBL_NFA_HDR, 5 * GX_NBANKS + b, mine);
      tbl_write(GX_TBL_NFA_TRANS, b * GX_TBKT + 7, mine ^ 1);
    end
    for (int b = 0; b < GX_NBANKS; b++) begin
      logic [GX_TBL_DATA_W-1:0] mine = data ^ (GX_TBL_DATA_W'(b) << 3);
      tbl_access(1'b0, GX_TBL_NFA_HDR, 5 * GX_NBANKS + b, '0, back);
      if (back != GX_TBL_DATA_W'(mine[GX_HDR_W-1:0])) fail($sformatf("header read-back, bank %0d", b));
      tbl_access(1'b0, GX_TBL_NFA_TRANS, b * GX_TBKT + 7, '0, back);
      low = GX_TBUCKET_W'(mine ^ 1);
      if (back != GX_TBL_DATA_W'(low)) fail($sformatf("transition read-back, bank %0d", b));
    end
    for (int b = 0; b < GX_NBANKS; b++) begin
      tbl_write(GX_TBL_NFA_HDR, 5 * GX_NBANKS + b, '0);
      tbl_write(GX_TBL_NFA_TRANS, b * GX_TBKT + 7, '0);
    end
    foreach (other_sel[n]) begin
      @(posedge clk);
      gx_csr_tbl_req <= 1'b1;
      gx_csr_tbl_we  <= 1'b0;
      gx_csr_tbl_sel <= other_sel[n];
      repeat (10) begin
        @(posedge clk);
        if (gx_nfa_tbl_ack || gx_nfa_tbl_rdata != '0) waited++;
      end
      gx_csr_tbl_req <= 1'b0;
    end
    if (waited != 0) fail("answered a select it does not own");
    if (case_errors == 0) passed++;
    else failed++;
  endtask

  initial begin
    trace = $test$plusargs("trace");
    $display("gx_nfa unit test, %0d lanes, generation width %0d", GX_LANES, GEN_W);

    // Assert reset on an edge so that the reset branches run, not the start values
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (!gx_stk_ready) @(posedge clk);
    $display("stack ready after %0d cycles", cycle);

    // Clear every bank of both tables
    for (int a = 0; a < GX_STATES; a++) tbl_write(GX_TBL_NFA_HDR, a, '0);
    for (int a = 0; a < GX_NBANKS * GX_TBKT; a++) tbl_write(GX_TBL_NFA_TRANS, a, '0);
    $display("tables cleared at cycle %0d", cycle);

    table_readback();
    case_child_wild();
    run_case("child and wildcard steps");
    case_child_wild();
    run_case("child and wildcard steps, accept backpressure", 60);
    case_descendant(24);
    run_case("descendant self-loops");
    case_copies();
    run_case("copied transitions and repeated marked states");
    case_fanout();
    run_case("heavy marked fan-out");
    case_predicates();
    run_case("predicated keys");
    case_chains();
    run_case("bucket chains and the chain limit");
    case_looped_bank();
    run_case("looped chain");
    case_exceptions();
    run_case("exceptions and empty documents", 30);
    case_siblings();
    te_gap = 30;
    run_case("siblings with input gaps", 20);
    te_gap = 0;
    case_active();
    run_case("active-state capacity");
    case_active_preds();
    run_case("predicated tags dropped after ACTIVE and the next document");
    case_sibling_rate();
    run_case("sibling step rate");
    case_tree(0);
    run_case("steps spread evenly over the lanes");
    case_tree(1);
    run_case("every state of a large step in one lane");
    case_lane_fault();
    run_case("table fault in one lane among overlapping steps");
    case_stream_active();
    run_case("ACTIVE reached and passed in a parent while its child streams");
    case_stream_fault();
    run_case("table fault in a parent while its child streams");
    case_stream_ends();
    run_case("document end, exception and empty child while a child streams");
    case_stream_wide();
    run_case("parent set of 512 states feeding a streaming child");
    case_spread();
    run_case("spread state with 32 predicated keys over the banks");
    case_spread_named();
    run_case("spread state whose header allows named keys only");
    case_spread_wild();
    run_case("spread state whose header allows the wildcard key only");
    case_spread_many();
    run_case("steps of many spread states of every header kind");
    case_stream_late_child();
    run_case("first child launched as its parent's capture loses a word");
    case_spread_dup(907, 0, 2'b01, 2'b00, 0);
    run_spread_dup("spread state and its cancelled copy in one step, named key only");
    case_spread_dup(907, 0, 2'b10, 2'b00, 0);
    run_spread_dup("spread state and its cancelled copy in one step, predicated key only");
    case_spread_dup(907, 0, 2'b11, 2'b00, 0);
    run_spread_dup("spread state and its cancelled copy in one step, both keys");
    case_spread_dup(907, 0, 2'b01, 2'b00, 1);
    run_spread_dup("spread state and its cancelled copy with every state that has keys spread");
    case_spread_dup(907, 909, 2'b01, 2'b10, 0);
    run_spread_dup("two spread states and their cancelled copies, owners in different lanes");
    case_spread_dup(907, 915, 2'b01, 2'b10, 0);
    run_spread_dup("two spread states and their cancelled copies, one owner lane");
    case_spread_dup(907, 915, 2'b11, 2'b11, 0);
    run_spread_dup("two spread states with both keys and their cancelled copies, one owner lane");
    case_spread_dup(907, 0, 2'b01, 2'b00, 0, 1);
    run_spread_dup("spread state and its cancelled copy, one lane held by chain walks");
    case_spread_dup(907, 909, 2'b11, 2'b10, 0, 1);
    run_spread_dup("two spread states and their cancelled copies, owners in different lanes, one lane held by chain walks");
    case_spread_dup(907, 915, 2'b10, 2'b01, 0, 1);
    run_spread_dup("two spread states and their cancelled copies, one owner lane, one lane held by chain walks");
    case_cross_report();
    run_case("spread state's token behind the older step's last header, queries with ten descendant states in lane 1");
    // Only a build of several lanes makes tokens
    if (GX_LANES > 1) begin
      case_cross_lanes();
      run_case("spread state's token behind the older step's last header in three lanes");
      case_cross_timing();
      run_case("spread state's token from the older step's header in R1 to later");
      case_cross_own();
      run_case("spread state's token ahead of a wildcard probe of its own step");
      case_cross_dead();
      run_case("spread state's token behind a cancelled header of the older step");
      case_cross_plain();
      run_case("spread state's token behind a header of the older step without a wildcard probe");
    end
    $display("case streaming coverage: %0d streamed launches, %0d of them as the capture lost a word, %0d fallbacks to the stack, %0d duplicates cancelled in the lanes",
             stream_launches, stream_launch_losses, stream_fallbacks, stream_cancels);
    if (stream_launches == 0 || stream_launch_losses == 0 || stream_fallbacks == 0 ||
        stream_cancels == 0) begin
      $display("  FAIL a streaming path was not reached");
      failed++;
    end else begin
      passed++;
    end

    $display("case spread duplicate coverage: %0d cancelled copies of spread states read by their owners, %0d taken as tokens, %0d verdicts taken with a later one queued behind them, FIFO peak %0d verdicts",
             spread_dup_reads, spread_dup_tokens, spread_early_takes, spread_sv_peak);
    foreach (dup_missed[n])
      $display("  FAIL no cancelled copy reached the lanes in: %s", dup_missed[n]);
    if (dup_missed.size() != 0 || (GX_LANES > 1 && spread_early_takes == 0)) begin
      $display("  FAIL a spread duplicate path was not reached");
      failed++;
    end else begin
      passed++;
    end

    $display(
        "case dedup coverage: %0d in-flight hits, %0d inserts into a word in flight, %0d table hits, %0d generation wraps inside a document",
        inflight_hits, shared_writes, table_hits, wraps_in_doc);
    if (inflight_hits == 0 || shared_writes == 0 || table_hits == 0 ||
        (GEN_W < GX_GEN_W && wraps_in_doc == 0)) begin
      $display("  FAIL a dedup hazard was not reached");
      failed++;
    end else begin
      passed++;
    end
    if (bound_misses != 0) $display("misses: progress %0d", bound_misses);
    else $display("misses: none");
    if (failed == 0 && bound_misses != 0) $display("misses only");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("gx_nfa unit test failed");
    else if (bound_misses != 0)
      $error("customer targets missed, no check failed (%0d misses)", bound_misses);
    $finish;
  end

endmodule
