// Predicate unit testbench
`timescale 1ns / 1ps
module tb_gx_prd;

  `include "gx_params.vh"

  localparam int TIMEOUT = 20000;

  // Most cycles of an end tag or a document end through an empty unit, from the specification
  localparam int PRD_END_MAX = 2;

  // Symbols of the test image
  localparam int SYM_DOC = 1;
  localparam int SYM_ITEM = 2;
  localparam int SYM_AMT = 3;
  localparam int SYM_CCY = 10;
  localparam int SYM_NM = 11;
  localparam int SYM_ID = 12;
  localparam int SYM_REF = 13;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    bit [8*GX_W-1:0] data;
    int nbytes;
    bit isval;
    bit [GX_W-1:0] refmask;
    bit [3:0] event_code;
    int off;
    bit [1:0] status;
    bit [3:0] code;
    int sym;
  } token_t;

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
    int sym;
    bytes_t value;
  } pred_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Ports
  logic gx_sym_tok_valid = 1'b0;
  logic [8*GX_W-1:0] gx_sym_tok_data = '0;
  logic [2:0] gx_sym_tok_nbytes = '0;
  logic gx_sym_tok_isval = 1'b0;
  logic [GX_W-1:0] gx_sym_tok_refmask = '0;
  logic [3:0] gx_sym_tok_event = '0;
  logic [GX_OFF_W-1:0] gx_sym_tok_off = '0;
  logic [1:0] gx_sym_tok_status = '0;
  logic [3:0] gx_sym_tok_code = '0;
  logic [GX_SYM_W-1:0] gx_sym_tok_sym = '0;
  wire gx_prd_tok_ready;
  wire gx_prd_te_valid;
  wire [2:0] gx_prd_te_kind;
  wire [GX_SYM_W-1:0] gx_prd_te_sym;
  wire [GX_PRED_W-1:0] gx_prd_te_pred;
  wire gx_prd_te_empty;
  wire [GX_OFF_W-1:0] gx_prd_te_off;
  wire [1:0] gx_prd_te_status;
  wire [3:0] gx_prd_te_code;
  logic gx_nfa_te_ready = 1'b0;
  logic gx_csr_tbl_req = 1'b0;
  logic gx_csr_tbl_we = 1'b0;
  logic [3:0] gx_csr_tbl_sel = '0;
  logic [GX_TBL_ADDR_W-1:0] gx_csr_tbl_addr = '0;
  logic [GX_TBL_DATA_W-1:0] gx_csr_tbl_wdata = '0;
  wire gx_prd_tbl_ack;
  wire [GX_TBL_DATA_W-1:0] gx_prd_tbl_rdata;
  wire gx_prd_credit_ret;
  wire gx_prd_idle;

  gx_prd u_dut (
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

  // Pass these where an argument is empty: one simulator takes no empty queue literal there
  bytes_t no_bytes;
  int no_cuts[$];

  // Reference CRC, table image and value decoder

  function automatic bit [31:0] crc32c(bytes_t data);
    bit [31:0] crc = 32'hFFFFFFFF;
    foreach (data[i]) begin
      crc ^= {24'd0, data[i]};
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ 32'h82F63B78) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic bytes_t key_bytes(int sym, bytes_t value);
    bytes_t key;
    key.push_back(sym[7:0]);
    key.push_back(sym[15:8]);
    foreach (value[i]) key.push_back(value[i]);
    return key;
  endfunction

  function automatic bytes_t str_bytes(string text);
    bytes_t out;
    for (int i = 0; i < text.len(); i++) out.push_back(text[i]);
    return out;
  endfunction

  function automatic string show(bytes_t value);
    string text = "\"";
    foreach (value[i]) begin
      if (value[i] >= 8'h20 && value[i] < 8'h7F) text = {text, string'(value[i])};
      else text = {text, $sformatf("\\x%02x", value[i])};
    end
    return {text, "\""};
  endfunction

  pred_t preds[$];
  bit [GX_PBUCKET_W-1:0] bank_image[2][GX_PBKT];
  int bank_fill[2][GX_PBKT];

  function automatic bit [GX_PENT_W-1:0] hash_entry(bit [31:0] key, int len, int id);
    bit [GX_PENT_W-1:0] entry = '0;
    entry[GX_PE_VALID] = 1'b1;
    entry[GX_PE_TAG+:10] = key[31:22];
    entry[GX_PE_LEN+:6] = len[5:0];
    entry[GX_PE_PRED+:GX_PRED_W] = id[GX_PRED_W-1:0];
    return entry;
  endfunction

  function automatic void place_entry(int bank, int bucket, bit [GX_PENT_W-1:0] entry);
    int slot = bank_fill[bank][bucket];
    if (slot >= 4) $fatal(1, "bucket %0d of bank %0d is full", bucket, bank);
    bank_image[bank][bucket][GX_PENT_W*slot+:GX_PENT_W] = entry;
    bank_fill[bank][bucket] = slot + 1;
  endfunction

  function automatic int bucket_of(bit [31:0] key, int bank);
    return bank == 0 ? int'(key[GX_PBKT_W-1:0]) : int'(key[2*GX_PBKT_W-1:GX_PBKT_W]);
  endfunction

  // Add a predicate to the image, bank 0 first
  function automatic int add_pred(int sym, bytes_t value, int force_bank = -1);
    pred_t pred;
    bit [31:0] key = crc32c(key_bytes(sym, value));
    int id = preds.size();
    int bank;
    pred.sym   = sym;
    pred.value = value;
    preds.push_back(pred);
    bank = force_bank >= 0 ? force_bank : (bank_fill[0][bucket_of(key, 0)] < 4 ? 0 : 1);
    place_entry(bank, bucket_of(key, bank), hash_entry(key, value.size(), id));
    return id;
  endfunction

  // Point the probe of (sym, value) at another predicate, as a tag and length collision would
  function automatic void add_collision(int sym, bytes_t value, int id);
    bit [31:0] key = crc32c(key_bytes(sym, value));
    place_entry(0, bucket_of(key, 0), hash_entry(key, value.size(), id));
  endfunction

  function automatic bit [GX_PVAL_W-1:0] value_entry(int id);
    bit [GX_PVAL_W-1:0] entry = '0;
    foreach (preds[id].value[k]) entry[8*k+:8] = preds[id].value[k];
    entry[GX_PV_LEN+:6] = preds[id].value.size();
    entry[GX_PV_SYM+:GX_NSYM_W] = preds[id].sym;
    return entry;
  endfunction

  function automatic void utf8_push(ref bytes_t out, int cp);
    if (cp < 'h80) out.push_back(cp);
    else if (cp < 'h800) begin
      out.push_back(8'hC0 | (cp >> 6));
      out.push_back(8'h80 | (cp & 'h3F));
    end else if (cp < 'h10000) begin
      out.push_back(8'hE0 | (cp >> 12));
      out.push_back(8'h80 | ((cp >> 6) & 'h3F));
      out.push_back(8'h80 | (cp & 'h3F));
    end else begin
      out.push_back(8'hF0 | (cp >> 18));
      out.push_back(8'h80 | ((cp >> 12) & 'h3F));
      out.push_back(8'h80 | ((cp >> 6) & 'h3F));
      out.push_back(8'h80 | (cp & 'h3F));
    end
  endfunction

  // Decode a raw attribute value as XML 1.0 prescribes
  function automatic bytes_t decode(bytes_t raw);
    bytes_t out;
    int i = 0;
    while (i < raw.size()) begin
      if (raw[i] == "&") begin
        string name = "";
        int j = i + 1;
        while (raw[j] != ";") begin
          name = {name, string'(raw[j])};
          j++;
        end
        if (name[0] == "#") begin
          int cp = 0;
          if (name[1] == "x") begin
            for (int k = 2; k < name.len(); k++) begin
              byte c = name[k];
              cp = cp * 16 + (c >= "a" ? c - "a" + 10 : c >= "A" ? c - "A" + 10 : c - "0");
            end
          end else begin
            for (int k = 1; k < name.len(); k++) cp = cp * 10 + (name[k] - "0");
          end
          utf8_push(out, cp);
        end else begin
          case (name)
            "lt": out.push_back("<");
            "gt": out.push_back(">");
            "amp": out.push_back("&");
            "apos": out.push_back("'");
            "quot": out.push_back("\"");
            default: $fatal(1, "bad entity %s", name);
          endcase
        end
        i = j + 1;
      end else if (raw[i] == 8'h0D) begin
        out.push_back(" ");
        i += (i + 1 < raw.size() && raw[i+1] == 8'h0A) ? 2 : 1;
      end else if (raw[i] == 8'h09 || raw[i] == 8'h0A) begin
        out.push_back(" ");
        i++;
      end else begin
        out.push_back(raw[i]);
        i++;
      end
    end
    return out;
  endfunction

  function automatic int find_pred(int sym, bytes_t value);
    foreach (preds[p]) if (preds[p].sym == sym && preds[p].value == value) return p;
    return -1;
  endfunction

  // Document builder

  token_t tokq[$];
  bit whole_tokens;
  tag_event_t expq[$];
  int exp_credits;
  int offset;
  bit dropping;
  bit tag_open;
  int open_sym;
  int open_preds[$];

  function automatic void push_token(int event_code, int sym = 0, int status = 0, int code = 0);
    token_t tok = '{default: 0};
    tok.event_code = event_code;
    tok.sym = sym;
    tok.off = offset;
    tok.status = status;
    tok.code = code;
    offset += 3;
    tokq.push_back(tok);
  endfunction

  function automatic void expect_event(int kind, int sym = 0, int pred = 0, bit empty = 0,
                                       int off = 0, int status = 0, int code = 0);
    tag_event_t item;
    item.kind = kind;
    item.sym = sym;
    item.pred = pred;
    item.empty = empty;
    item.off = off;
    item.status = status;
    item.code = code;
    expq.push_back(item);
  endfunction

  function automatic void doc_stag_name(int sym);
    if (dropping) exp_credits++;
    else begin
      tag_open = 1;
      open_sym = sym;
      open_preds.delete();
    end
    push_token(GX_EV_STAG_NAME, sym);
  endfunction

  function automatic void doc_stag(int sym);
    if (dropping) exp_credits++;
    else expect_event(GX_TE_START, sym, 0, 0, offset);
    push_token(GX_EV_STAG, sym);
  endfunction

  function automatic void doc_close(bit empty);
    if (!dropping) begin
      foreach (open_preds[p]) expect_event(GX_TE_PRED, 0, open_preds[p]);
      expect_event(GX_TE_START, open_sym, 0, empty, offset);
      tag_open = 0;
    end
    push_token(empty ? GX_EV_STAG_EMPTY : GX_EV_STAG_CLOSE);
  endfunction

  function automatic void doc_etag(int sym);
    if (!dropping) expect_event(GX_TE_END);
    push_token(GX_EV_ETAG, sym);
  endfunction

  function automatic void doc_exc(int status, int code);
    if (!dropping) begin
      expect_event(GX_TE_EXC, 0, 0, 0, offset, status, code);
      if (tag_open) exp_credits++;
      tag_open = 0;
      dropping = 1;
    end
    push_token(GX_EV_EXC, 0, status, code);
  endfunction

  function automatic void doc_end();
    expect_event(GX_TE_DOC_END, 0, 0, 0, offset);
    push_token(GX_EV_DOC_END);
    dropping = 0;
    tag_open = 0;
  endfunction

  // Cut raw value bytes into tokens, at every index in cuts and at random elsewhere
  function automatic void push_value_bytes(bytes_t raw, int cuts[$], int stop, bit end_event,
                                           bit event_alone);
    bit inref[$];
    bit in_ref = 0;
    int i = 0;
    foreach (raw[k]) begin
      if (raw[k] == "&") in_ref = 1;
      inref.push_back(in_ref);
      if (raw[k] == ";") in_ref = 0;
    end
    while (i < stop) begin
      token_t tok = '{default: 0};
      int size = whole_tokens ? GX_W : $urandom_range(GX_W, 1);
      if (size > stop - i) size = stop - i;
      for (int k = 1; k < size; k++) begin
        foreach (cuts[c]) if (cuts[c] == i + k && size > k) size = k;
      end
      tok.isval = 1;
      tok.nbytes = size;
      tok.off = offset;
      for (int k = 0; k < size; k++) begin
        tok.data[8*k+:8] = raw[i+k];
        tok.refmask[k]   = inref[i+k];
      end
      i += size;
      offset += size;
      if (i == stop && end_event && !event_alone) begin
        tok.event_code = GX_EV_ATTR_VALUE;
      end
      tokq.push_back(tok);
    end
    if (end_event && (event_alone || stop == 0)) push_token(GX_EV_ATTR_VALUE);
  endfunction

  function automatic void doc_attr(int sym, bytes_t raw, int cuts[$] = {}, int alone = -1);
    bytes_t value = decode(raw);
    int pred = -1;
    push_token(GX_EV_ATTR_NAME, sym);
    push_value_bytes(raw, cuts, raw.size(), 1, alone < 0 ? $urandom_range(1) : alone);
    if (sym < GX_SYMS && value.size() <= GX_PVAL_MAX) pred = find_pred(sym, value);
    if (!dropping && pred >= 0) open_preds.push_back(pred);
  endfunction

  // Start a value and cut it off with an exception after stop raw bytes
  function automatic void doc_attr_cut(int sym, bytes_t raw, int stop, int code);
    push_token(GX_EV_ATTR_NAME, sym);
    push_value_bytes(raw, no_cuts, stop, 0, 0);
    doc_exc(GX_ST_MALFORMED, code);
  endfunction

  // Drivers and monitor

  int tok_gap_pct;
  int te_stall_pct;
  int errors;
  int seen_credits;
  int progress;
  int seen_events;
  int seen_preds;
  bit monitor_on;

  int tok_accepts;
  int tok_stalls;
  int cycle;
  int doc_end_cycles  [$];
  int doc_end_latency;
  always @(posedge clk) begin
    cycle++;
    if (rst_n && gx_sym_tok_valid && gx_prd_tok_ready && gx_sym_tok_event == GX_EV_DOC_END)
      doc_end_cycles.push_back(cycle);
    if (rst_n && gx_prd_te_valid && gx_nfa_te_ready && gx_prd_te_kind == GX_TE_DOC_END &&
        doc_end_cycles.size() != 0)
      doc_end_latency = cycle - doc_end_cycles.pop_front();
    if (rst_n && gx_prd_credit_ret) seen_credits++;
    if (rst_n && gx_sym_tok_valid && gx_prd_tok_ready) tok_accepts++;
    if (rst_n && gx_sym_tok_valid && !gx_prd_tok_ready) tok_stalls++;
  end

  int passed;
  int failed;

  `include "gx_prd_end_path.svh"

  // Drive tokens as the resolver would
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        gx_sym_tok_valid <= 1'b0;
        continue;
      end
      if (gx_sym_tok_valid && !gx_prd_tok_ready) continue;
      if (gx_sym_tok_valid) progress++;
      if (tokq.size() != 0 && $urandom_range(99) >= tok_gap_pct) begin
        token_t tok;
        tok = tokq.pop_front();
        gx_sym_tok_valid <= 1'b1;
        gx_sym_tok_data <= tok.data;
        gx_sym_tok_nbytes <= tok.nbytes[2:0];
        gx_sym_tok_isval <= tok.isval;
        gx_sym_tok_refmask <= tok.refmask;
        gx_sym_tok_event <= tok.event_code;
        gx_sym_tok_off <= tok.off[GX_OFF_W-1:0];
        gx_sym_tok_status <= tok.status;
        gx_sym_tok_code <= tok.code;
        gx_sym_tok_sym <= tok.sym[GX_SYM_W-1:0];
      end else begin
        gx_sym_tok_valid <= 1'b0;
        gx_sym_tok_data <= '0;
        gx_sym_tok_nbytes <= '0;
        gx_sym_tok_refmask <= '0;
        gx_sym_tok_event <= '0;
      end
    end
  end

  // Throttle the tag event consumer
  always @(posedge clk) gx_nfa_te_ready <= ($urandom_range(99) >= te_stall_pct);

  // Compare tag events, with the PRED items of a start tag as a set
  int got_preds [$];
  int want_preds[$];
  always @(posedge clk) begin
    if (rst_n && monitor_on && gx_prd_te_valid && gx_nfa_te_ready) begin
      progress++;
      seen_events++;
      if (gx_prd_te_kind == GX_TE_PRED) begin
        seen_preds++;
        got_preds.push_back(gx_prd_te_pred);
      end else begin
        tag_event_t want;
        want_preds.delete();
        while (expq.size() != 0 && expq[0].kind == GX_TE_PRED) begin
          want = expq.pop_front();
          want_preds.push_back(want.pred);
        end
        got_preds.sort();
        want_preds.sort();
        if (got_preds != want_preds) begin
          $display("ERROR: PRED set %p, expected %p", got_preds, want_preds);
          errors++;
        end
        got_preds.delete();
        if (expq.size() == 0) begin
          $display("ERROR: unexpected tag event kind %0d", gx_prd_te_kind);
          errors++;
        end else begin
          want = expq.pop_front();
          if (gx_prd_te_kind != want.kind ||
              (want.kind == GX_TE_START && (gx_prd_te_sym != want.sym ||
               gx_prd_te_empty != want.empty || gx_prd_te_off != want.off)) ||
              ((want.kind == GX_TE_EXC || want.kind == GX_TE_DOC_END) && gx_prd_te_off != want.off) ||
              (want.kind == GX_TE_EXC && (gx_prd_te_status != want.status ||
               gx_prd_te_code != want.code))) begin
            $display(
                "ERROR: got kind %0d sym %0d empty %0d off %0d status %0d code %0d, expected %p",
                gx_prd_te_kind, gx_prd_te_sym, gx_prd_te_empty, gx_prd_te_off, gx_prd_te_status,
                gx_prd_te_code, want);
            errors++;
          end
        end
      end
    end
  end

  // Table bus

  // Make one access and leave the request up
  task automatic tbl_access(bit we, int sel, int addr, bit [GX_TBL_DATA_W-1:0] wdata,
                            output bit [GX_TBL_DATA_W-1:0] rdata);
    int waited = 0;
    gx_csr_tbl_req <= 1'b1;
    gx_csr_tbl_we <= we;
    gx_csr_tbl_sel <= sel[3:0];
    gx_csr_tbl_addr <= addr[GX_TBL_ADDR_W-1:0];
    gx_csr_tbl_wdata <= wdata;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 100) $fatal(1, "no table ack for select %0d", sel);
    end while (!gx_prd_tbl_ack);
    rdata = gx_prd_tbl_rdata;
  endtask

  // Release the bus after the last access of a sequence. An access leaves its request up, so
  // that no time step holds two writes to it: the simulators disagree on which of them wins.
  task automatic tbl_release();
    gx_csr_tbl_req <= 1'b0;
    gx_csr_tbl_we  <= 1'b0;
  endtask

  task automatic load_tables();
    bit [GX_TBL_DATA_W-1:0] unused;
    for (int bank = 0; bank < 2; bank++) begin
      for (int bucket = 0; bucket < GX_PBKT; bucket++) begin
        tbl_access(1, GX_TBL_PRED_HASH0 + bank, bucket, {
                   {(GX_TBL_DATA_W - GX_PBUCKET_W) {1'b1}}, bank_image[bank][bucket]}, unused);
      end
    end
    foreach (preds[id]) begin
      tbl_access(1, GX_TBL_PRED_VALUE, id, {{(GX_TBL_DATA_W - GX_PVAL_W) {1'b1}}, value_entry(id)},
                 unused);
    end
    tbl_release();
  endtask

  // Cases


  // End a run that stops making progress: no token, tag event or table ack for a long time,
  // which is past the stall limit of a single case
  localparam int WATCHDOG_CYCLES = 2 * TIMEOUT;
  int stalled = 0;
  always @(posedge clk) begin
    if (!rst_n || (gx_sym_tok_valid && gx_prd_tok_ready) ||
        (gx_prd_te_valid && gx_nfa_te_ready) || gx_prd_tbl_ack) begin
      stalled <= 0;
    end else if (stalled >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no token, tag event or table ack in %0d cycles, %0d passed, %0d failed",
             WATCHDOG_CYCLES, passed, failed);
    end else begin
      stalled <= stalled + 1;
    end
  end

  task automatic wait_drained(string name);
    int last = -1;
    int still = 0;
    while (tokq.size() != 0 || expq.size() != 0 || !gx_prd_idle || gx_sym_tok_valid) begin
      @(posedge clk);
      if (progress == last) still++;
      else still = 0;
      last = progress;
      if (still > TIMEOUT) begin
        $display("ERROR: %s stalled with %0d tokens and %0d events left", name, tokq.size(),
                 expq.size());
        errors++;
        tokq.delete();
        expq.delete();
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic run_case(string name);
    int errors_before = errors;
    int credits_before = seen_credits;
    int want_credits = exp_credits;
    int events_before = seen_events;
    int preds_before = seen_preds;
    wait_drained(name);
    if (seen_credits - credits_before != want_credits) begin
      $display("ERROR: %s returned %0d credits, expected %0d", name, seen_credits - credits_before,
               want_credits);
      errors++;
    end
    exp_credits = 0;
    if (errors == errors_before) begin
      passed++;
      $display("case %s: pass (%0d tag events, %0d PRED, %0d credits)", name,
               seen_events - events_before, seen_preds - preds_before, want_credits);
    end else begin
      failed++;
      $display("case %s: FAIL", name);
    end
  endtask

  function automatic bytes_t repeat_text(string text, int count);
    bytes_t out;
    repeat (count) for (int i = 0; i < text.len(); i++) out.push_back(text[i]);
    return out;
  endfunction

  // Encode a value at random with references and literal white space
  function automatic bytes_t encode_random(bytes_t value);
    bytes_t raw;
    int i = 0;
    while (i < value.size()) begin
      int cp;
      int n;
      bytes_t piece;
      string text;
      if (value[i] < 8'h80) begin
        cp = value[i];
        n  = 1;
      end else if (value[i] < 8'hE0) begin
        cp = ((value[i] & 'h1F) << 6) | (value[i+1] & 'h3F);
        n  = 2;
      end else if (value[i] < 8'hF0) begin
        cp = ((value[i] & 'h0F) << 12) | ((value[i+1] & 'h3F) << 6) | (value[i+2] & 'h3F);
        n  = 3;
      end else begin
        cp = ((value[i] & 'h07) << 18) | ((value[i+1] & 'h3F) << 12) | ((value[i+2] & 'h3F) << 6) |
            (value[i+3] & 'h3F);
        n = 4;
      end
      case ($urandom_range(
          5
      ))
        0: text = $sformatf("&#%0d;", cp);
        1: text = $sformatf("&#x%0h;", cp);
        2: begin
          text = $sformatf("%0h", cp);
          text = {"&#x", text.toupper(), ";"};
        end
        default: begin
          text = "";
          if (cp == "<") text = "&lt;";
          else if (cp == ">" && $urandom_range(1)) text = "&gt;";
          else if (cp == "&") text = "&amp;";
          else if (cp == "\"") text = "&quot;";
          else if (cp == "'" && $urandom_range(1)) text = "&apos;";
          else if (cp == 9 || cp == 10 || cp == 13) text = $sformatf("&#%0d;", cp);
          else if (cp == " ") begin
            case ($urandom_range(
                4
            ))
              0: text = "\t";
              1: text = "\n";
              2: text = "\r";
              3: text = "\r\n";
              default: text = " ";
            endcase
          end
        end
      endcase
      if (text == "") for (int k = 0; k < n; k++) raw.push_back(value[i+k]);
      else for (int k = 0; k < text.len(); k++) raw.push_back(text[k]);
      i += n;
    end
    return raw;
  endfunction

  // A random value near the predicates
  function automatic bytes_t random_value();
    bytes_t value;
    int pick = $urandom_range(9);
    if (pick < 6 && preds.size() != 0) begin
      value = preds[$urandom_range(preds.size()-1)].value;
      if (pick == 5 && value.size() != 0) value[$urandom_range(value.size()-1)] ^= 8'h01;
    end else begin
      int len = $urandom_range(pick == 9 ? 40 : 6);
      repeat (len) value.push_back($urandom_range(8'h7E, 8'h20));
    end
    return value;
  endfunction

  function automatic int random_attr_sym();
    case ($urandom_range(
        4
    ))
      0: return SYM_CCY;
      1: return SYM_NM;
      2: return SYM_ID;
      3: return SYM_REF;
      default: return GX_SYM_UNKNOWN;
    endcase
  endfunction

  // One random document, with an exception now and then
  function automatic void random_doc();
    int tags = $urandom_range(12, 1);
    int exc_at = $urandom_range(3) == 0 ? $urandom_range(tags - 1) : -1;
    for (int t = 0; t < tags; t++) begin
      int attrs = $urandom_range(3) == 0 ? 0 : $urandom_range(4, 1);
      int syms[$];
      if (attrs == 0 && $urandom_range(1)) doc_stag(SYM_ITEM + $urandom_range(2));
      else begin
        doc_stag_name(SYM_ITEM + $urandom_range(2));
        for (int a = 0; a < attrs; a++) begin
          int sym = random_attr_sym();
          if (sym inside {syms} && sym != GX_SYM_UNKNOWN) continue;
          syms.push_back(sym);
          if (t == exc_at && a == attrs - 1) begin
            bytes_t raw = encode_random(random_value());
            doc_attr_cut(sym, raw, raw.size() == 0 ? 0 : $urandom_range(raw.size() - 1),
                         GX_MAL_REFSYNTAX);
          end else doc_attr(sym, encode_random(random_value()));
        end
        if (t == exc_at && !dropping) doc_exc(GX_ST_MALFORMED, GX_MAL_SYNTAX);
        doc_close($urandom_range(1));
      end
      if ($urandom_range(2) == 0) doc_etag(SYM_ITEM);
    end
    doc_end();
  endfunction

  // Sequence

  int p_eur, p_usd, p_gbp, p_ent, p_u1, p_u2, p_u3, p_u4, p_id32, p_sp, p_tab, p_lf, p_cr;
  int p_empty, p_amps, p_long, p_crlf, p_nm_eur;
  bytes_t id32;
  bytes_t long32;

  initial begin
    bit [GX_TBL_DATA_W-1:0] rdata;
    errors = 0;
    passed = 0;
    failed = 0;
    tok_gap_pct = 0;
    te_stall_pct = 0;
    monitor_on = 1;
    offset = 0;
    exp_credits = 0;

    // Build the image
    p_eur = add_pred(SYM_CCY, str_bytes("EUR"));
    p_usd = add_pred(SYM_CCY, str_bytes("USD"));
    p_ent = add_pred(SYM_NM, str_bytes("a<b>c&d'e\"f"));
    p_u1 = add_pred(SYM_NM, str_bytes("A"));
    p_u2 = add_pred(SYM_NM, '{8'hC3, 8'hA9});
    p_u3 = add_pred(SYM_NM, '{8'hE2, 8'h82, 8'hAC});
    p_u4 = add_pred(SYM_NM, '{8'hF0, 8'h9F, 8'h98, 8'h80});
    id32 = str_bytes("0123456789abcdefghijklmnopqrstuv");
    p_id32 = add_pred(SYM_ID, id32);
    p_sp = add_pred(SYM_ID, str_bytes("x y z"));
    p_tab = add_pred(SYM_ID, '{"x", 8'h09, "y"});
    p_lf = add_pred(SYM_ID, '{"x", 8'h0A, "y"});
    p_cr = add_pred(SYM_ID, '{"x", 8'h0D, "y"});
    p_empty = add_pred(SYM_REF, no_bytes);
    p_amps = add_pred(SYM_NM, repeat_text("&", 8));
    long32 = repeat_text("x", 2);
    for (int k = 0; k < 10; k++) begin
      long32.push_back(8'hE2);
      long32.push_back(8'h82);
      long32.push_back(8'hAC);
    end
    p_long = add_pred(SYM_REF, long32);
    p_crlf = add_pred(SYM_REF, str_bytes("a b  c"));
    add_collision(SYM_CCY, str_bytes("GBP"), p_eur);
    p_gbp = add_pred(SYM_CCY, str_bytes("GBP"));
    add_collision(SYM_NM, str_bytes("EUR"), p_eur);
    p_nm_eur = -1;

    // Reset and load
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    $display("loading %0d predicates through the table bus", preds.size());
    load_tables();

    // Read back
    begin
      int bad;
      bad = 0;
      for (int k = 0; k < 8; k++) begin
        int bank;
        int bucket;
        bank   = k % 2;
        bucket = bucket_of(crc32c(key_bytes(preds[k].sym, preds[k].value)), bank);
        tbl_access(0, GX_TBL_PRED_HASH0 + bank, bucket, '0, rdata);
        if (rdata != {{(GX_TBL_DATA_W - GX_PBUCKET_W) {1'b0}}, bank_image[bank][bucket]}) bad++;
      end
      foreach (preds[id]) begin
        tbl_access(0, GX_TBL_PRED_VALUE, id, '0, rdata);
        if (rdata != {{(GX_TBL_DATA_W - GX_PVAL_W) {1'b0}}, value_entry(id)}) bad++;
      end
      // Leave another unit's select unanswered
      gx_csr_tbl_req <= 1'b1;
      gx_csr_tbl_sel <= GX_TBL_NFA_HDR;
      gx_csr_tbl_we  <= 1'b0;
      repeat (10) begin
        @(posedge clk);
        if (gx_prd_tbl_ack || gx_prd_tbl_rdata != '0) bad++;
      end
      gx_csr_tbl_req <= 1'b0;
      @(posedge clk);
      if (bad != 0) begin
        errors += bad;
        $display("ERROR: %0d table readback mismatches", bad);
      end
      run_case("table_readback");
    end

    // Plain values
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_CCY, str_bytes("EUR"));
    doc_close(0);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_CCY, str_bytes("USD"), no_cuts, 1);
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_CCY, str_bytes("JPY"));
    doc_close(1);
    doc_etag(SYM_DOC);
    doc_end();
    run_case("plain_values");

    // Predefined entities
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_NM, str_bytes("a&lt;b&gt;c&amp;d&apos;e&quot;f"));
    doc_close(1);
    doc_end();
    run_case("predefined_entities");

    // Character references to one to four UTF-8 bytes
    for (int form = 0; form < 2; form++) begin
      string fmt;
      fmt = form == 0 ? "&#%0d;" : "&#x%0h;";
      doc_stag_name(SYM_DOC);
      doc_close(0);
      doc_stag_name(SYM_ITEM);
      doc_attr(SYM_NM, str_bytes($sformatf(fmt, 'h41)));
      doc_close(1);
      doc_stag_name(SYM_ITEM);
      doc_attr(SYM_NM, str_bytes($sformatf(fmt, 'hE9)));
      doc_close(1);
      doc_stag_name(SYM_ITEM);
      doc_attr(SYM_NM, str_bytes($sformatf(fmt, 'h20AC)));
      doc_close(1);
      doc_stag_name(SYM_ITEM);
      doc_attr(SYM_NM, str_bytes($sformatf(fmt, 'h1F600)));
      doc_close(1);
      doc_etag(SYM_DOC);
      doc_end();
    end
    run_case("char_refs_utf8");

    // A reference that decodes to the predicate value
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_CCY, str_bytes("&#x45;UR"));
    doc_close(0);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_CCY, str_bytes("&#69;UR"));
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_CCY, str_bytes("&#x0045;&#85;&#x52;"));
    doc_close(1);
    doc_end();
    run_case("ref_to_predicate");

    // Exactly 32 and 33 decoded bytes
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_ID, id32);
    doc_close(0);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_ID, {id32, str_bytes("w")});
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_ID, {str_bytes("&#48;"), id32[1:31]});
    doc_close(1);
    doc_end();
    run_case("length_32_33");

    // Raw values longer than 32 bytes that decode short enough
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_NM, repeat_text("&amp;", 8));
    doc_close(0);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_REF, {str_bytes("xx"), repeat_text("&#x20AC;", 10)});
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_REF, {str_bytes("xx"), repeat_text("&#8364;", 10), str_bytes("y")});
    doc_close(1);
    doc_end();
    run_case("long_raw_values");

    // Literal white space against referenced characters
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_ID, '{"x", 8'h09, "y", 8'h0A, "z"});
    doc_close(0);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_ID, '{"x", 8'h0D, "y", 8'h0D, 8'h0A, "z"}, '{4});
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_ID, str_bytes("x&#9;y"));
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_ID, str_bytes("x&#10;y"));
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_ID, str_bytes("x&#13;y"));
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_ID, '{"x", 8'h09, "y"});
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_ID, '{"x", 8'h0D, "&", "#", "1", "0", ";", "y"});
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_REF, '{"a", 8'h0D, 8'h0A, "b", 8'h0D, 8'h0A, 8'h0D, 8'h0A, "c"}, '{2, 7});
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_REF, '{"a", 8'h0D, 8'h0A, "b", 8'h0A, 8'h0D, "c"}, '{2});
    doc_close(1);
    doc_end();
    run_case("white_space");

    // Literal CR LF in the same token as reference bytes
    whole_tokens = 1;
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_REF, '{"a", 8'h0D, 8'h0A, "&", "#", "9", "8", ";", 8'h0D, 8'h0A, " ", "c"});
    doc_close(0);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_REF, '{"a", 8'h0D, 8'h0A, "&", "#", "9", "8", ";", 8'h0D}, no_cuts, 0);
    doc_close(1);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_ID, '{"&", "#", "1", "2", "0", ";", 8'h0D, 8'h0A, "y", 8'h0D, 8'h0A, "z"});
    doc_close(1);
    doc_end();
    whole_tokens = 0;
    run_case("white_space_mixed_token");

    // Two attributes, two predicates, and a name that does not own the value
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_CCY, str_bytes("EUR"));
    doc_attr(SYM_NM, str_bytes("A"));
    doc_close(0);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_NM, str_bytes("EUR"));
    doc_attr(SYM_ID, str_bytes("USD"));
    doc_attr(GX_SYM_UNKNOWN, str_bytes("EUR"));
    doc_close(1);
    doc_end();
    run_case("two_attributes_other_name");

    // Tag and length collision in the hash
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_CCY, str_bytes("GBP"));
    doc_close(1);
    doc_end();
    run_case("tag_length_collision");

    // Empty values
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_REF, no_bytes);
    doc_attr(SYM_CCY, no_bytes);
    doc_close(0);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_REF, str_bytes("z"));
    doc_close(1);
    doc_end();
    run_case("empty_values");

    // Exceptions, the drop after them and credit returns
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_CCY, str_bytes("EUR"));
    doc_close(0);
    doc_stag_name(SYM_AMT);
    doc_attr(SYM_CCY, str_bytes("USD"));
    doc_exc(GX_ST_MALFORMED, GX_MAL_DUPATTR);
    doc_attr(SYM_CCY, str_bytes("EUR"));
    doc_close(0);
    doc_stag(SYM_ITEM);
    doc_stag_name(SYM_ITEM);
    doc_close(1);
    doc_etag(SYM_DOC);
    doc_end();
    doc_stag(SYM_DOC);
    doc_stag_name(SYM_AMT);
    doc_attr_cut(SYM_CCY, str_bytes("E&#x45;UR"), 4, GX_MAL_REFSYNTAX);
    doc_stag_name(SYM_AMT);
    doc_end();
    doc_stag(SYM_DOC);
    doc_exc(GX_ST_OVERFLOW, GX_OVF_DEPTH);
    doc_end();
    doc_stag_name(SYM_DOC);
    doc_attr(SYM_CCY, str_bytes("USD"));
    doc_close(1);
    doc_end();
    run_case("exceptions_and_drop");

    // Throughput of plain start tags with one and two attributes
    begin
      int accepts_before;
      int stalls_before;
      int tokens;
      int stalls;
      whole_tokens = 1;
      for (int attrs = 1; attrs <= 2; attrs++) begin
        accepts_before = tok_accepts;
        stalls_before  = tok_stalls;
        doc_stag_name(SYM_DOC);
        doc_close(0);
        for (int t = 0; t < 100; t++) begin
          doc_stag_name(SYM_AMT);
          doc_attr(SYM_CCY, str_bytes(t % 2 ? "EUR" : "CHF"), no_cuts, 0);
          if (attrs == 2) doc_attr(SYM_ID, str_bytes("x y z"), no_cuts, 0);
          doc_close(1);
        end
        doc_etag(SYM_DOC);
        doc_end();
        wait_drained("throughput");
        tokens = tok_accepts - accepts_before;
        stalls = tok_stalls - stalls_before;
        $display(
            "throughput: %0d attribute(s) a tag, %0d tokens, %0d stall cycles, DOC_END in %0d cycles",
            attrs, tokens, stalls, doc_end_latency);
        if (stalls > 100) begin
          $display("ERROR: more than one stall cycle a start tag");
          errors++;
        end
      end
      whole_tokens = 0;
      run_case("throughput");
    end

    // Random documents under backpressure both ways
    for (int round = 0; round < 4; round++) begin
      tok_gap_pct  = round == 0 ? 0 : 10 * round;
      te_stall_pct = round == 3 ? 0 : 20 * round;
      for (int d = 0; d < 60; d++) random_doc();
      run_case($sformatf("random_backpressure_%0d_%0d", tok_gap_pct, te_stall_pct));
    end

    // Reset in mid-traffic, then a token or a table read in the first cycle after it
    for (int round = 0; round < 4; round++) begin
      tok_gap_pct  = 10 * round;
      te_stall_pct = 20 * round;
      random_doc();
      random_doc();
      repeat ($urandom_range(60, 4)) @(posedge clk);
      monitor_on = 0;
      rst_n <= 1'b0;
      gx_csr_tbl_req <= 1'b0;
      @(posedge clk);
      tokq.delete();
      repeat (2) begin
        @(posedge clk);
        if (gx_prd_tok_ready || gx_prd_te_valid || gx_prd_tbl_ack || gx_prd_credit_ret) begin
          $display("ERROR: an output is active in reset");
          errors++;
        end
      end
      expq.delete();
      got_preds.delete();
      doc_end_cycles.delete();
      exp_credits = 0;
      dropping = 0;
      tag_open = 0;
      monitor_on = 1;
      rst_n <= 1'b1;
      if (round % 2 == 0) begin
        doc_stag_name(SYM_DOC);
        doc_attr(SYM_CCY, str_bytes("&#x45;UR"));
        doc_close(1);
        doc_end();
      end else begin
        tbl_access(0, GX_TBL_PRED_VALUE, p_gbp, '0, rdata);
        if (rdata != {{(GX_TBL_DATA_W - GX_PVAL_W) {1'b0}}, value_entry(p_gbp)}) begin
          $display("ERROR: table read after reset returned %h", rdata);
          errors++;
        end
        tbl_release();
        random_doc();
      end
      run_case($sformatf("reset_mid_traffic_%0d", round));
    end
    tok_gap_pct  = 0;
    te_stall_pct = 0;

    // A start tag with 32 satisfied predicates behind a stalled consumer
    begin
      int extra[$];
      te_stall_pct = 95;
      for (int k = 0; k < 32; k++) begin
        bytes_t value;
        value = str_bytes($sformatf("v%0d", k));
        extra.push_back(add_pred(100 + k, value));
      end
      load_tables();
      doc_stag_name(SYM_DOC);
      for (int k = 0; k < 32; k++) doc_attr(100 + k, str_bytes($sformatf("v%0d", k)));
      doc_close(0);
      doc_etag(SYM_DOC);
      doc_end();
      run_case("thirty_two_predicates");
      te_stall_pct = 0;
    end

    // End tag and document end through an empty unit
    run_end_path(PRD_END_MAX);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("gx_prd unit test failed");
    $finish;
  end

endmodule
