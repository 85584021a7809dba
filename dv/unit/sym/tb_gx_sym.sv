// Name resolver unit testbench
module tb_gx_sym;

  `include "gx_params.vh"

  localparam int NameWords = 32;
  localparam logic [31:0] CrcPoly = 32'h82F63B78;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    logic [8*GX_W-1:0] data;
    int unsigned nbytes;
    bit isval;
    logic [GX_W-1:0] refmask;
    int unsigned event_code;
    int unsigned off;
    int unsigned status;
    int unsigned code;
    int unsigned sym;
  } tok_t;

  typedef struct {
    bit valid;
    int unsigned tag;
    int unsigned len;
    int unsigned sym;
    int unsigned ptr;
  } entry_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // Device ports
  logic gx_lex_tok_valid;
  logic gx_sym_tok_ready;
  logic [8*GX_W-1:0] gx_lex_tok_data;
  logic [2:0] gx_lex_tok_nbytes;
  logic gx_lex_tok_isval;
  logic [GX_W-1:0] gx_lex_tok_refmask;
  logic [3:0] gx_lex_tok_event;
  logic [GX_OFF_W-1:0] gx_lex_tok_off;
  logic [1:0] gx_lex_tok_status;
  logic [3:0] gx_lex_tok_code;
  logic gx_sym_tok_valid;
  logic gx_prd_tok_ready;
  logic [8*GX_W-1:0] gx_sym_tok_data;
  logic [2:0] gx_sym_tok_nbytes;
  logic gx_sym_tok_isval;
  logic [GX_W-1:0] gx_sym_tok_refmask;
  logic [3:0] gx_sym_tok_event;
  logic [GX_OFF_W-1:0] gx_sym_tok_off;
  logic [1:0] gx_sym_tok_status;
  logic [3:0] gx_sym_tok_code;
  logic [GX_SYM_W-1:0] gx_sym_tok_sym;
  logic gx_csr_tbl_req;
  logic gx_csr_tbl_we;
  logic [3:0] gx_csr_tbl_sel;
  logic [GX_TBL_ADDR_W-1:0] gx_csr_tbl_addr;
  logic [GX_TBL_DATA_W-1:0] gx_csr_tbl_wdata;
  logic gx_sym_tbl_ack;
  logic [GX_TBL_DATA_W-1:0] gx_sym_tbl_rdata;
  logic gx_sym_credit_ret;
  logic gx_sym_idle;

  gx_sym u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .gx_lex_tok_valid  (gx_lex_tok_valid),
      .gx_sym_tok_ready  (gx_sym_tok_ready),
      .gx_lex_tok_data   (gx_lex_tok_data),
      .gx_lex_tok_nbytes (gx_lex_tok_nbytes),
      .gx_lex_tok_isval  (gx_lex_tok_isval),
      .gx_lex_tok_refmask(gx_lex_tok_refmask),
      .gx_lex_tok_event  (gx_lex_tok_event),
      .gx_lex_tok_off    (gx_lex_tok_off),
      .gx_lex_tok_status (gx_lex_tok_status),
      .gx_lex_tok_code   (gx_lex_tok_code),
      .gx_sym_tok_valid  (gx_sym_tok_valid),
      .gx_prd_tok_ready  (gx_prd_tok_ready),
      .gx_sym_tok_data   (gx_sym_tok_data),
      .gx_sym_tok_nbytes (gx_sym_tok_nbytes),
      .gx_sym_tok_isval  (gx_sym_tok_isval),
      .gx_sym_tok_refmask(gx_sym_tok_refmask),
      .gx_sym_tok_event  (gx_sym_tok_event),
      .gx_sym_tok_off    (gx_sym_tok_off),
      .gx_sym_tok_status (gx_sym_tok_status),
      .gx_sym_tok_code   (gx_sym_tok_code),
      .gx_sym_tok_sym    (gx_sym_tok_sym),
      .gx_csr_tbl_req    (gx_csr_tbl_req),
      .gx_csr_tbl_we     (gx_csr_tbl_we),
      .gx_csr_tbl_sel    (gx_csr_tbl_sel),
      .gx_csr_tbl_addr   (gx_csr_tbl_addr),
      .gx_csr_tbl_wdata  (gx_csr_tbl_wdata),
      .gx_sym_tbl_ack    (gx_sym_tbl_ack),
      .gx_sym_tbl_rdata  (gx_sym_tbl_rdata),
      .gx_sym_credit_ret (gx_sym_credit_ret),
      .gx_sym_idle       (gx_sym_idle)
  );

  // Score
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
      $display("[%0t] PASS %s", $time, what);
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endfunction

  // CRC-32C, one bit at a time
  function automatic logic [31:0] crc_raw(logic [31:0] state, bytes_t name);
    logic [31:0] c = state;
    foreach (name[i]) begin
      c ^= {24'd0, name[i]};
      for (int b = 0; b < 8; b++) c = c[0] ? ((c >> 1) ^ CrcPoly) : (c >> 1);
    end
    return c;
  endfunction

  function automatic logic [31:0] crc32c(bytes_t name);
    return crc_raw(32'hFFFF_FFFF, name) ^ 32'hFFFF_FFFF;
  endfunction

  // Append four bytes that bring the CRC-32C of the name to the target
  function automatic bytes_t forge(bytes_t prefix, logic [31:0] target);
    logic [31:0] c = target ^ 32'hFFFF_FFFF;
    logic [31:0] patch;
    bytes_t name = prefix;
    for (int b = 0; b < 32; b++) c = c[31] ? (((c ^ CrcPoly) << 1) | 32'd1) : (c << 1);
    patch = c ^ crc_raw(32'hFFFF_FFFF, prefix);
    for (int k = 0; k < 4; k++) name.push_back(patch[8*k+:8]);
    return name;
  endfunction

  function automatic bytes_t str_bytes(string s);
    bytes_t b;
    for (int i = 0; i < s.len(); i++) b.push_back(s[i]);
    return b;
  endfunction

  function automatic string key_of(bytes_t name);
    string s = "";
    foreach (name[i]) s = {s, $sformatf("%02x", name[i])};
    return s;
  endfunction

  function automatic bytes_t rand_name(int len, string prefix);
    bytes_t b = str_bytes(prefix);
    while (b.size() < len) b.push_back(8'(97 + $urandom_range(0, 25)));
    while (b.size() > len) void'(b.pop_back());
    return b;
  endfunction

  // Table image
  entry_t bank[2][GX_NHBKT][4];
  logic [63:0] store_img[int];
  int unsigned store_next = 0;
  int unsigned known[string];
  int unsigned next_sym = 0;

  function automatic int unsigned bucket_of(bytes_t name, int b);
    logic [31:0] c = crc32c(name);
    return b == 0 ? c % GX_NHBKT : (c / GX_NHBKT) % GX_NHBKT;
  endfunction

  function automatic int unsigned store_bytes(bytes_t name);
    int unsigned first = store_next;
    foreach (name[k]) begin
      int unsigned w = first + k / 8;
      if (!store_img.exists(w)) store_img[w] = 64'd0;
      store_img[w][8*(k%8)+:8] = name[k];
    end
    // Fill the rest of the last word with bytes that the compare must ignore
    for (int k = name.size(); k % 8 != 0; k++) store_img[first+k/8][8*(k%8)+:8] = 8'($urandom);
    store_next += (name.size() + 7) / 8;
    return first;
  endfunction

  function automatic bit place(entry_t e, int force_bank, int unsigned b0, int unsigned b1);
    for (int b = 0; b < 2; b++) begin
      int unsigned bk = b == 0 ? b0 : b1;
      if (force_bank >= 0 && b != force_bank) continue;
      for (int k = 0; k < 4; k++) begin
        if (!bank[b][bk][k].valid) begin
          bank[b][bk][k] = e;
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Add a name with the next symbol; force_bank < 0 takes the first free entry
  function automatic int unsigned add_name(bytes_t name, int force_bank = -1);
    entry_t e;
    logic [31:0] c = crc32c(name);
    e.valid = 1;
    e.tag   = c[31:22];
    e.len   = name.size();
    e.sym   = next_sym;
    e.ptr   = store_bytes(name);
    if (!place(e, force_bank, bucket_of(name, 0), bucket_of(name, 1))) begin
      $error("table: no room for name of length %0d", name.size());
      failed++;
    end
    known[key_of(name)] = next_sym;
    next_sym++;
    return e.sym;
  endfunction

  // Add an entry that agrees with the name in valid, tag and length but holds other bytes
  function automatic void add_decoy(bytes_t name, bytes_t stored, int force_bank, int unsigned sym);
    entry_t e;
    logic [31:0] c = crc32c(name);
    e.valid = 1;
    e.tag   = c[31:22];
    e.len   = name.size();
    e.sym   = sym;
    e.ptr   = store_bytes(stored);
    if (!place(e, force_bank, bucket_of(name, 0), bucket_of(name, 1))) failed++;
  endfunction

  function automatic logic [GX_TBL_DATA_W-1:0] bucket_bits(int b, int unsigned bk);
    logic [GX_TBL_DATA_W-1:0] bits = '0;
    for (int k = 0; k < 4; k++) begin
      entry_t e = bank[b][bk][k];
      logic [GX_NENT_W-1:0] f = '0;
      if (e.valid) begin
        f[0] = 1'b1;
        f[10:1] = e.tag;
        f[18:11] = e.len;
        f[GX_NE_SYM+:GX_NSYM_W] = e.sym;
        f[GX_NE_PTR+:GX_NSTORE_W] = e.ptr;
      end
      bits[k*GX_NENT_W+:GX_NENT_W] = f;
    end
    return bits;
  endfunction

  // Table bus
  task automatic tbl_access(bit we, int sel, int addr, logic [GX_TBL_DATA_W-1:0] wdata,
                            output logic [GX_TBL_DATA_W-1:0] rdata, output bit acked,
                            input int wait_max = 64);
    int waited = 0;
    acked = 0;
    @(posedge clk);
    gx_csr_tbl_req <= 1'b1;
    gx_csr_tbl_we <= we;
    gx_csr_tbl_sel <= 4'(sel);
    gx_csr_tbl_addr <= 16'(addr);
    gx_csr_tbl_wdata <= wdata;
    do begin
      @(posedge clk);
      waited++;
      if (gx_sym_tbl_ack) begin
        acked = 1;
        rdata = gx_sym_tbl_rdata;
      end
    end while (!acked && waited < wait_max);
    gx_csr_tbl_req <= 1'b0;
    gx_csr_tbl_we <= 1'b0;
    gx_csr_tbl_wdata <= {$urandom, $urandom};
  endtask

  task automatic tbl_write(int sel, int addr, logic [GX_TBL_DATA_W-1:0] wdata);
    logic [GX_TBL_DATA_W-1:0] unused;
    bit acked;
    tbl_access(1, sel, addr, wdata, unused, acked);
    if (!acked) begin
      $error("table: write %0d/%0d got no ack", sel, addr);
      failed++;
    end
  endtask

  task automatic load_table();
    int unsigned words = 0;
    for (int b = 0; b < 2; b++)
      for (int bk = 0; bk < GX_NHBKT; bk++) begin
        logic [GX_TBL_DATA_W-1:0] bits = bucket_bits(b, bk);
        // Stuff bits above the entry width, which must be dropped
        bits[GX_TBL_DATA_W-1:GX_NBUCKET_W] = {$urandom, $urandom, $urandom};
        tbl_write(b == 0 ? GX_TBL_NAME_HASH0 : GX_TBL_NAME_HASH1, bk, bits);
      end
    foreach (store_img[w]) begin
      tbl_write(GX_TBL_NAME_STORE, w, {{(GX_TBL_DATA_W - 64) {1'b1}}, store_img[w]});
      words++;
    end
    $display("[%0t] table: %0d buckets a bank, %0d store words, %0d names", $time, GX_NHBKT, words,
             known.num());
  endtask

  // Token source and sink
  tok_t in_q[$];
  tok_t out_q[$];
  tok_t exp_q[$];
  int unsigned in_gap_pct = 0;
  int unsigned out_stall_pct = 0;
  int unsigned credits = 0;
  int unsigned exp_credits = 0;
  int unsigned offset = 0;
  longint unsigned cycle = 0;
  longint unsigned first_in_cycle = 0;
  longint unsigned last_out_cycle = 0;
  bit measuring = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Drive tokens, holding each until taken
  initial begin
    gx_lex_tok_valid = 1'b0;
    forever begin
      bit taken;
      @(posedge clk);
      taken = gx_lex_tok_valid && gx_sym_tok_ready;
      if (taken) begin
        if (measuring && first_in_cycle == 0) first_in_cycle = cycle;
        void'(in_q.pop_front());
        gx_lex_tok_valid <= 1'b0;
      end
      if ((taken || !gx_lex_tok_valid) && in_q.size() != 0 && $urandom_range(
              0, 99
          ) >= in_gap_pct) begin
        tok_t t;
        t = in_q[0];
        gx_lex_tok_valid <= 1'b1;
        gx_lex_tok_data <= t.data;
        gx_lex_tok_nbytes <= 3'(t.nbytes);
        gx_lex_tok_isval <= t.isval;
        gx_lex_tok_refmask <= t.refmask;
        gx_lex_tok_event <= 4'(t.event_code);
        gx_lex_tok_off <= GX_OFF_W'(t.off);
        gx_lex_tok_status <= 2'(t.status);
        gx_lex_tok_code <= 4'(t.code);
      end
    end
  end

  // Collect tokens under random backpressure
  initial begin
    gx_prd_tok_ready = 1'b0;
    forever begin
      @(posedge clk);
      if (gx_sym_tok_valid && gx_prd_tok_ready) begin
        tok_t t;
        t.data = gx_sym_tok_data;
        t.nbytes = gx_sym_tok_nbytes;
        t.isval = gx_sym_tok_isval;
        t.refmask = gx_sym_tok_refmask;
        t.event_code = gx_sym_tok_event;
        t.off = gx_sym_tok_off;
        t.status = gx_sym_tok_status;
        t.code = gx_sym_tok_code;
        t.sym = gx_sym_tok_sym;
        out_q.push_back(t);
        last_out_cycle = cycle;
      end
      gx_prd_tok_ready <= ($urandom_range(0, 99) >= out_stall_pct);
    end
  end

  always @(posedge clk) if (rst_n && gx_sym_credit_ret) credits++;

  // Time end tags and document ends from the input handshake of their event token to the
  // output handshake of the item
  longint unsigned etag_in_cycles[$];
  longint unsigned end_in_cycles[$];
  int unsigned etag_share[$];
  int unsigned end_share[$];
  always @(posedge clk) begin
    if (rst_n && gx_lex_tok_valid && gx_sym_tok_ready) begin
      if (gx_lex_tok_event == GX_EV_ETAG) etag_in_cycles.push_back(cycle);
      if (gx_lex_tok_event == GX_EV_DOC_END) end_in_cycles.push_back(cycle);
    end
    if (rst_n && gx_sym_tok_valid && gx_prd_tok_ready) begin
      if (gx_sym_tok_event == GX_EV_ETAG && etag_in_cycles.size() != 0)
        etag_share.push_back(int'(cycle - etag_in_cycles.pop_front()));
      if (gx_sym_tok_event == GX_EV_DOC_END && end_in_cycles.size() != 0)
        end_share.push_back(int'(cycle - end_in_cycles.pop_front()));
    end
  end

  // End a run that stops making progress: no token in or out and no table ack for a long time
  localparam int WATCHDOG_CYCLES = 20000;
  int stalled = 0;
  always @(posedge clk) begin
    if (!rst_n || (gx_lex_tok_valid && gx_sym_tok_ready) || (gx_sym_tok_valid && gx_prd_tok_ready) ||
        gx_sym_tbl_ack) begin
      stalled <= 0;
    end else if (stalled >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no token taken or table ack in %0d cycles, %0d passed, %0d failed",
             WATCHDOG_CYCLES, passed, failed);
    end else begin
      stalled <= stalled + 1;
    end
  end

  // Reference model of the checks, from the interface specification
  bytes_t m_name;
  bit m_drop = 0;
  int m_depth = 0;
  int unsigned m_stk_sym[$];
  int unsigned m_stk_len[$];
  logic [31:0] m_stk_crc[$];
  int unsigned m_attr_sym[$];
  int unsigned m_attr_len[$];
  logic [31:0] m_attr_crc[$];

  function automatic bit same_name(int unsigned sym_a, int unsigned len_a, logic [31:0] crc_a,
                                   int unsigned sym_b, int unsigned len_b, logic [31:0] crc_b);
    bit known_a = sym_a != GX_SYM_UNKNOWN;
    bit known_b = sym_b != GX_SYM_UNKNOWN;
    if (known_a && known_b) return sym_a == sym_b;
    if (!known_a && !known_b) return len_a == len_b && crc_a == crc_b;
    return 0;
  endfunction

  function automatic void model_reset();
    m_depth = 0;
    m_stk_sym.delete();
    m_stk_len.delete();
    m_stk_crc.delete();
    m_attr_sym.delete();
    m_attr_len.delete();
    m_attr_crc.delete();
  endfunction

  function automatic tok_t exc_tok(int unsigned off, int unsigned status, int unsigned code);
    tok_t t;
    t.data = '0;
    t.nbytes = 0;
    t.isval = 0;
    t.refmask = '0;
    t.event_code = GX_EV_EXC;
    t.off = off;
    t.status = status;
    t.code = code;
    t.sym = 0;
    return t;
  endfunction

  function automatic void model(tok_t t);
    bit is_name_ev = t.event_code inside {GX_EV_STAG_NAME, GX_EV_STAG, GX_EV_ATTR_NAME, GX_EV_ETAG};
    bit is_start = t.event_code inside {GX_EV_STAG_NAME, GX_EV_STAG};
    tok_t o = t;
    int unsigned sym = 0;
    int unsigned len = 0;
    logic [31:0] crc = 0;
    if (!t.isval) for (int i = 0; i < t.nbytes; i++) m_name.push_back(t.data[8*i+:8]);
    if (t.event_code == GX_EV_NONE && !(t.isval && t.nbytes != 0)) return;
    if (is_name_ev) begin
      string k = key_of(m_name);
      sym = known.exists(k) ? known[k] : GX_SYM_UNKNOWN;
      len = m_name.size();
      crc = crc32c(m_name);
      o.data = '0;
      o.nbytes = 0;
      o.isval = 0;
      o.refmask = '0;
      o.sym = sym;
    end else begin
      for (int i = 0; i < GX_W; i++) begin
        if (!(t.isval && i < t.nbytes)) begin
          o.data[8*i+:8] = 8'd0;
          o.refmask[i]   = 1'b0;
        end
      end
      if (!t.isval) o.nbytes = 0;
      o.sym = 0;
    end
    if (is_name_ev || t.event_code != GX_EV_NONE) m_name.delete();
    if (m_drop && t.event_code != GX_EV_DOC_END) begin
      if (is_start) exp_credits++;
      return;
    end
    case (t.event_code)
      GX_EV_DOC_END: begin
        m_drop = 0;
        model_reset();
      end
      GX_EV_EXC: begin
        m_drop = 1;
        model_reset();
      end
      GX_EV_STAG_NAME, GX_EV_STAG: begin
        if (m_depth == GX_DEPTH) begin
          o = exc_tok(t.off, GX_ST_OVERFLOW, GX_OVF_DEPTH);
          exp_credits++;
          m_drop = 1;
          model_reset();
        end else begin
          m_depth++;
          m_stk_sym.push_back(sym);
          m_stk_len.push_back(len);
          m_stk_crc.push_back(crc);
          m_attr_sym.delete();
          m_attr_len.delete();
          m_attr_crc.delete();
        end
      end
      GX_EV_ATTR_NAME: begin
        bit dup = 0;
        foreach (m_attr_sym[i])
        if (same_name(m_attr_sym[i], m_attr_len[i], m_attr_crc[i], sym, len, crc)) dup = 1;
        if (dup) begin
          o = exc_tok(t.off, GX_ST_MALFORMED, GX_MAL_DUPATTR);
          m_drop = 1;
          model_reset();
        end else begin
          m_attr_sym.push_back(sym);
          m_attr_len.push_back(len);
          m_attr_crc.push_back(crc);
        end
      end
      GX_EV_ETAG: begin
        if (m_depth == 0 || !same_name(
                m_stk_sym[$], m_stk_len[$], m_stk_crc[$], sym, len, crc
            )) begin
          o = exc_tok(t.off, GX_ST_MALFORMED, GX_MAL_MISMATCH);
          m_drop = 1;
          model_reset();
        end else begin
          m_depth--;
          void'(m_stk_sym.pop_back());
          void'(m_stk_len.pop_back());
          void'(m_stk_crc.pop_back());
        end
      end
      GX_EV_STAG_EMPTY: begin
        if (m_depth > 0) begin
          m_depth--;
          void'(m_stk_sym.pop_back());
          void'(m_stk_len.pop_back());
          void'(m_stk_crc.pop_back());
        end
      end
      default: ;
    endcase
    exp_q.push_back(o);
  endfunction

  // Token builders, as the lexer would send them
  function automatic void send(tok_t t);
    in_q.push_back(t);
    model(t);
  endfunction

  function automatic tok_t blank(int unsigned ev);
    tok_t t;
    t.data = {GX_W{8'($urandom)}};
    t.nbytes = 0;
    t.isval = 0;
    t.refmask = GX_W'($urandom);
    t.event_code = ev;
    t.off = offset;
    t.status = 0;
    t.code = 0;
    t.sym = 0;
    return t;
  endfunction

  // Split bytes into chunks of 1 to GX_W; the event rides on the last chunk or follows alone
  bit event_rides = 0;

  function automatic void send_bytes(bytes_t b, bit isval, int unsigned ev);
    int i = 0;
    bit alone = !event_rides && $urandom_range(0, 3) == 0;
    while (i < b.size()) begin
      int   n = event_rides ? GX_W : $urandom_range(1, GX_W);
      tok_t t = blank(GX_EV_NONE);
      if (n > b.size() - i) n = b.size() - i;
      for (int k = 0; k < n; k++) t.data[8*k+:8] = b[i+k];
      t.nbytes = n;
      t.isval  = isval;
      i += n;
      offset += n;
      if (i == b.size() && !alone) t.event_code = ev;
      t.off = offset;
      send(t);
    end
    if (alone || b.size() == 0) begin
      offset++;
      send(blank(ev));
    end
  endfunction

  function automatic void ev(int unsigned e);
    offset += 1;
    send(blank(e));
  endfunction

  function automatic void stag(bytes_t name, bit has_attrs);
    offset++;
    send_bytes(name, 0, has_attrs ? GX_EV_STAG_NAME : GX_EV_STAG);
  endfunction

  function automatic void attr(bytes_t name, bytes_t value);
    offset++;
    send_bytes(name, 0, GX_EV_ATTR_NAME);
    offset += 2;
    send_bytes(value, 1, GX_EV_ATTR_VALUE);
  endfunction

  function automatic void etag(bytes_t name);
    offset += 2;
    send_bytes(name, 0, GX_EV_ETAG);
  endfunction

  function automatic void doc_end();
    ev(GX_EV_DOC_END);
    offset = 0;
  endfunction

  function automatic void exc(int unsigned status, int unsigned code);
    tok_t t = blank(GX_EV_EXC);
    t.status = status;
    t.code   = code;
    send(t);
  endfunction

  // Count the EXC tokens of one code the model expects, against a hand count
  function automatic void expect_exc(int unsigned status, int unsigned code, int want, string what);
    int seen = 0;
    foreach (exp_q[i])
    if (exp_q[i].event_code == GX_EV_EXC && exp_q[i].status == status && exp_q[i].code == code)
      seen++;
    check(seen == want, $sformatf("%s: model expects %0d, hand count %0d", what, seen, want));
  endfunction

  // Wait for the stream to drain and compare it with the model
  task automatic settle_and_compare(string what);
    int guard = 0;
    int mismatches = 0;
    while ((in_q.size() != 0 || gx_lex_tok_valid || !gx_sym_idle || out_q.size() < exp_q.size())
           && guard < 400000) begin
      @(posedge clk);
      guard++;
    end
    repeat (8) @(posedge clk);
    if (out_q.size() != exp_q.size()) begin
      $display("  %s: %0d tokens out, %0d expected", what, out_q.size(), exp_q.size());
      mismatches++;
    end
    for (int i = 0; i < out_q.size() && i < exp_q.size(); i++) begin
      tok_t g = out_q[i];
      tok_t e = exp_q[i];
      if (g.event_code != e.event_code || g.off != e.off || g.status != e.status ||
          g.code != e.code || g.isval != e.isval || g.nbytes != e.nbytes ||
          g.data !== e.data || g.refmask !== e.refmask || g.sym != e.sym) begin
        if (mismatches < 5)
          $display(
              {
                "  %s: token %0d got ev %0d off %0d st %0d code %0d sym %0d n %0d data %h,",
                " expected ev %0d off %0d st %0d code %0d sym %0d n %0d data %h"
              },
              what,
              i,
              g.event_code,
              g.off,
              g.status,
              g.code,
              g.sym,
              g.nbytes,
              g.data,
              e.event_code,
              e.off,
              e.status,
              e.code,
              e.sym,
              e.nbytes,
              e.data
          );
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d tokens match the model", what, exp_q.size()));
    check(credits == exp_credits, $sformatf(
          "%s: %0d credits returned, %0d expected", what, credits, exp_credits));
    out_q.delete();
    exp_q.delete();
    credits = 0;
    exp_credits = 0;
  endtask

  // Names of the tests
  bytes_t k_short, k_b1a, k_b1b, k_long, k_max, k_lasta, k_lastb, u_lastc;
  bytes_t k_pair1, k_pair2, u_pair1, u_pair2, k_cross, u_cross, k_decoyed, u_decoyed;
  bytes_t k_longp1, k_longp2;
  bytes_t shared[$];
  bytes_t vocab[$];
  int unsigned sym_of_shared[$];

  function automatic bytes_t flip_last(bytes_t name);
    bytes_t b = name;
    b[b.size()-1] ^= 8'h01;
    return b;
  endfunction

  // Find five names in one bank-0 bucket
  function automatic void find_shared();
    int unsigned count[int unsigned];
    int unsigned best = 0;
    bytes_t cands[$];
    for (int i = 0; i < 6 * GX_NHBKT; i++) begin
      bytes_t b = str_bytes($sformatf("Sh%0d", i));
      int unsigned bk = bucket_of(b, 0);
      cands.push_back(b);
      if (!count.exists(bk)) count[bk] = 0;
      count[bk]++;
      if (count[bk] >= 5 && best == 0) best = bk + 1;
    end
    foreach (cands[i])
    if (bucket_of(cands[i], 0) == best - 1 && shared.size() < 5) shared.push_back(cands[i]);
  endfunction

  function automatic void build_names();
    k_short = str_bytes("a");
    k_b1a = str_bytes("Dbtr");
    k_b1b = str_bytes("CdtrAcct");
    k_long = rand_name(211, "LongKnownName_");
    k_max = rand_name(255, "MaxName_");
    k_lasta = rand_name(37, "PmtInfIdentification_");
    k_lastb = k_lasta;
    k_lastb[k_lastb.size()-1] = k_lasta[k_lasta.size()-1] ^ 8'h02;
    u_lastc = k_lasta;
    u_lastc[u_lastc.size()-1] = k_lasta[k_lasta.size()-1] ^ 8'h04;
    k_pair1 = rand_name(16, "KnownPair");
    k_pair2 = forge(rand_name(12, "KnP"), crc32c(k_pair1));
    u_pair1 = rand_name(14, "UnkPair");
    u_pair2 = forge(rand_name(10, "UnP"), crc32c(u_pair1));
    k_cross = rand_name(23, "CrossKnown");
    u_cross = forge(rand_name(19, "CrossUnk"), crc32c(k_cross));
    k_longp1 = rand_name(230, "LongPairA");
    k_longp2 = forge(rand_name(226, "LongPairB"), crc32c(k_longp1));
    k_decoyed = rand_name(29, "Decoyed");
    u_decoyed = rand_name(21, "UnkDecoyed");
    find_shared();
    for (int i = 0; i < 40; i++) vocab.push_back(rand_name($urandom_range(2, 20), ""));
  endfunction

  task automatic fill_table();
    void'(add_name(k_short));
    // Force one name into bank 1 and let the bucket of shared names overflow into it
    void'(add_name(k_b1a, 1));
    void'(add_name(k_b1b, 1));
    foreach (shared[i]) sym_of_shared.push_back(add_name(shared[i]));
    void'(add_name(k_long));
    void'(add_name(k_max));
    void'(add_name(k_lasta));
    void'(add_name(k_lastb));
    // The decoy sits in a lower entry than the real name, so it is compared first
    add_decoy(k_decoyed, flip_last(k_decoyed), 0, 77);
    void'(add_name(k_decoyed));
    add_decoy(u_decoyed, flip_last(u_decoyed), -1, 78);
    void'(add_name(k_pair1));
    void'(add_name(k_pair2));
    void'(add_name(k_cross));
    void'(add_name(k_longp1));
    void'(add_name(k_longp2));
    void'(add_name(str_bytes("RmtInfStr")));
    foreach (vocab[i]) if (!known.exists(key_of(vocab[i]))) void'(add_name(vocab[i]));
    next_sym = GX_SYMS - 1;
    void'(add_name(str_bytes("TopSymbol")));
  endtask

  function automatic int unsigned sym_of(bytes_t name);
    string k = key_of(name);
    return known.exists(k) ? known[k] : GX_SYM_UNKNOWN;
  endfunction

  // Readback of every select, and silence on the others
  task automatic test_readback();
    logic [GX_TBL_DATA_W-1:0] rd;
    bit acked;
    int unsigned bk = bucket_of(shared[0], 0);
    int unsigned bk1 = bucket_of(k_b1a, 1);
    logic [GX_TBL_DATA_W-1:0] want;
    tbl_access(0, GX_TBL_NAME_HASH0, bk, '0, rd, acked);
    want = bucket_bits(0, bk);
    check(acked && rd === want,
          "readback: bank 0 bucket of the shared names, zero above the entry");
    tbl_access(0, GX_TBL_NAME_HASH1, bk1, '0, rd, acked);
    want = bucket_bits(1, bk1);
    check(acked && rd === want, "readback: bank 1 bucket");
    tbl_access(0, GX_TBL_NAME_STORE, 0, '0, rd, acked);
    check(acked && rd === {448'd0, store_img[0]}, "readback: name store word 0");
    tbl_access(0, GX_TBL_NAME_STORE, store_next - 1, '0, rd, acked);
    check(acked && rd === {448'd0, store_img[store_next-1]}, "readback: last name store word");
    for (int sel = 3; sel < 16; sel++) begin
      tbl_access(1, sel, bk, '1, rd, acked, 16);
      if (acked) break;
      tbl_access(0, sel, bk, '0, rd, acked, 16);
      if (acked) break;
    end
    check(!acked, "readback: selects 3 to 15 get no ack");
    tbl_access(0, GX_TBL_NAME_HASH0, bk, '0, rd, acked);
    check(acked && rd === bucket_bits(0, bk), "readback: foreign writes left bank 0 alone");
  endtask

  // Known and unknown names in one document each
  task automatic test_names();
    bytes_t list[$];
    list = {
      k_short,
      k_b1a,
      k_b1b,
      k_long,
      k_max,
      k_lasta,
      k_lastb,
      k_decoyed,
      k_pair1,
      k_pair2,
      k_cross,
      k_longp1,
      k_longp2,
      str_bytes("TopSymbol")
    };
    foreach (shared[i]) list.push_back(shared[i]);
    foreach (list[i]) begin
      stag(list[i], 0);
      etag(list[i]);
    end
    doc_end();
    settle_and_compare("known names, both banks, shared bucket, long, last byte, collisions");
    check(sym_of(k_b1b) != GX_SYM_UNKNOWN && bank[1][bucket_of(k_b1b, 1)][0].valid,
          "names: a bank 1 name is in the table");

    list = {
      u_lastc,
      u_pair1,
      u_pair2,
      u_cross,
      u_decoyed,
      flip_last(k_decoyed),
      rand_name(255, "UnknownMax"),
      rand_name(1, "q"),
      flip_last(k_long)
    };
    foreach (list[i]) begin
      stag(list[i], 0);
      etag(list[i]);
    end
    doc_end();
    settle_and_compare("unknown names, last-byte and tag-length collisions");
    check(sym_of(u_cross) == GX_SYM_UNKNOWN && crc32c(u_cross) == crc32c(k_cross
          ) && u_cross.size() == k_cross.size(),
          "names: forged unknown shares CRC and length with a known name");
  endtask

  // Each MISMATCH case in its own document
  task automatic test_mismatch();
    stag(k_short, 0);
    stag(k_b1a, 0);
    etag(k_b1b);
    doc_end();
    stag(k_short, 0);
    stag(u_lastc, 0);
    etag(rand_name(u_lastc.size(), "Zz"));
    doc_end();
    stag(k_short, 0);
    stag(u_pair1, 0);
    etag(u_pair2);
    etag(k_short);
    doc_end();
    stag(k_pair1, 0);
    etag(k_pair2);
    doc_end();
    stag(k_cross, 0);
    etag(u_cross);
    doc_end();
    stag(k_longp1, 0);
    etag(k_longp2);
    doc_end();
    stag(k_lasta, 0);
    etag(k_lastb);
    doc_end();
    expect_exc(GX_ST_MALFORMED, GX_MAL_MISMATCH, 6, "MISMATCH: six of seven documents");
    settle_and_compare("MISMATCH: known, unknown, equal-CRC unknown pair passes, known pairs fail");
  endtask

  // Send one document and check idle on the cycle after its last token leaves
  task automatic idle_after_doc(string what);
    int left = 0;
    int guard = 0;
    while (left < exp_q.size() && guard < 2000) begin
      @(posedge clk);
      guard++;
      if (gx_sym_tok_valid && gx_prd_tok_ready) left++;
    end
    @(posedge clk);
    check(left == exp_q.size() && gx_sym_idle === 1'b1, $sformatf(
          "idle after a document: %s, idle the cycle after its last token", what));
    settle_and_compare({"idle after a document: ", what});
  endtask

  // A document end reads nothing from the tag stack, so the block is idle as soon as it leaves
  task automatic test_idle_after_doc();
    int unsigned gap = in_gap_pct;
    int unsigned stall = out_stall_pct;
    in_gap_pct = 0;
    out_stall_pct = 0;
    repeat (4) @(posedge clk);

    stag(k_short, 0);
    stag(k_b1a, 0);
    etag(k_b1a);
    etag(k_short);
    doc_end();
    idle_after_doc("nested elements");

    stag(k_short, 0);
    stag(k_b1a, 0);
    stag(k_lasta, 0);
    doc_end();
    idle_after_doc("three elements left open");

    stag(k_short, 0);
    etag(k_b1a);
    doc_end();
    idle_after_doc("MISMATCH");

    doc_end();
    idle_after_doc("no element");

    in_gap_pct = gap;
    out_stall_pct = stall;
  endtask

  task automatic test_dupattr();
    bytes_t v = str_bytes("EUR");
    stag(k_short, 1);
    attr(k_b1a, v);
    attr(k_b1b, v);
    attr(k_b1a, v);
    ev(GX_EV_STAG_CLOSE);
    etag(k_short);
    doc_end();
    stag(k_short, 1);
    attr(u_lastc, v);
    attr(u_lastc, v);
    ev(GX_EV_STAG_CLOSE);
    doc_end();
    stag(k_short, 1);
    attr(u_pair1, v);
    attr(u_pair2, v);
    doc_end();
    stag(k_short, 1);
    attr(k_pair1, v);
    attr(k_pair2, v);
    attr(k_cross, v);
    attr(u_cross, v);
    ev(GX_EV_STAG_EMPTY);
    doc_end();
    // Thirty-two names, the last repeating the first, then a clean tag of 32
    stag(k_short, 1);
    for (int i = 0; i < 31; i++) attr(vocab[i], v);
    attr(vocab[0], v);
    doc_end();
    stag(k_short, 1);
    for (int i = 0; i < 31; i++) attr(vocab[i], v);
    attr(u_lastc, v);
    ev(GX_EV_STAG_CLOSE);
    stag(k_b1a, 1);
    attr(vocab[0], v);
    ev(GX_EV_STAG_EMPTY);
    etag(k_short);
    doc_end();
    expect_exc(GX_ST_MALFORMED, GX_MAL_DUPATTR, 4, "DUPATTR: four of six documents");
    settle_and_compare("DUPATTR: known, unknown, forged pairs, 32 attributes, fresh set per tag");
  endtask

  task automatic test_depth(bit use_stag);
    for (int i = 0; i < GX_DEPTH; i++) begin
      stag(vocab[i%vocab.size()], use_stag ? 0 : 1);
      if (!use_stag) ev(GX_EV_STAG_CLOSE);
    end
    for (int i = GX_DEPTH - 1; i >= 0; i--) etag(vocab[i%vocab.size()]);
    doc_end();
    for (int i = 0; i < GX_DEPTH; i++) stag(vocab[i%vocab.size()], 0);
    stag(k_short, use_stag ? 0 : 1);
    if (!use_stag) attr(k_b1a, str_bytes("x"));
    etag(k_short);
    stag(k_short, 0);
    doc_end();
    stag(k_short, 0);
    etag(k_short);
    doc_end();
    expect_exc(GX_ST_OVERFLOW, GX_OVF_DEPTH, 1, "DEPTH: one overflow in three documents");
    settle_and_compare(
        $sformatf(
        "DEPTH: %0d levels pass, one more overflows (%s)", GX_DEPTH, use_stag ? "STAG" : "STAG_NAME"
        ));
  endtask

  task automatic test_exc();
    stag(k_short, 1);
    attr(k_b1a, str_bytes("12"));
    exc(GX_ST_MALFORMED, GX_MAL_SYNTAX);
    stag(k_b1b, 0);
    doc_end();
    stag(k_short, 0);
    send_bytes(str_bytes("Cut"), 0, GX_EV_NONE);
    exc(GX_ST_OVERFLOW, GX_OVF_NAMELEN);
    doc_end();
    stag(k_short, 0);
    send_bytes(k_long, 0, GX_EV_NONE);
    exc(GX_ST_OVERFLOW, GX_OVF_NAMELEN);
    stag(k_long, 0);
    doc_end();
    stag(k_long, 0);
    send_bytes(rand_name(90, "CutLong"), 0, GX_EV_NONE);
    doc_end();
    stag(k_short, 0);
    stag(k_b1a, 0);
    etag(k_b1b);
    stag(k_short, 1);
    attr(k_b1a, str_bytes("v"));
    exc(GX_ST_MALFORMED, GX_MAL_EOF);
    stag(k_short, 0);
    doc_end();
    exc(GX_ST_MALFORMED, GX_MAL_ROOT);
    doc_end();
    stag(k_short, 0);
    etag(k_short);
    doc_end();
    settle_and_compare("exceptions pass, drop until DOC_END, credits of dropped start tags");
  endtask

  int unsigned etags_checked = 0;
  int unsigned etags_probed = 0;

  // Random documents with known, unknown and colliding names and random faults
  task automatic random_docs(int docs, string what);
    int unsigned checked = etags_checked;
    int unsigned probed = etags_probed;
    bytes_t pool[$];
    pool = vocab;
    pool.push_back(k_pair1);
    pool.push_back(k_pair2);
    pool.push_back(u_pair1);
    pool.push_back(u_pair2);
    pool.push_back(k_cross);
    pool.push_back(u_cross);
    pool.push_back(k_long);
    pool.push_back(u_lastc);
    pool.push_back(k_lasta);
    pool.push_back(k_lastb);
    for (int i = 0; i < 8; i++) pool.push_back(rand_name($urandom_range(1, 24), "U"));
    for (int d = 0; d < docs; d++) begin
      bytes_t open[$];
      int elems = $urandom_range(1, 60);
      int fault = $urandom_range(0, 5);
      for (int e = 0; e < elems; e++) begin
        int action = $urandom_range(0, 9);
        if (open.size() != 0 && (action < 4 || open.size() >= GX_DEPTH)) begin
          bytes_t n = open.pop_back();
          if (fault == 1 && $urandom_range(0, 15) == 0) n = pool[$urandom_range(0, pool.size()-1)];
          etag(n);
        end else begin
          bytes_t n = pool[$urandom_range(0, pool.size()-1)];
          int attrs = $urandom_range(0, 3) == 0 ? $urandom_range(1, 5) : 0;
          bit empty = $urandom_range(0, 3) == 0;
          stag(n, attrs != 0 || empty);
          for (int a = 0; a < attrs; a++) begin
            bytes_t an = pool[$urandom_range(0, pool.size()-1)];
            bytes_t av = rand_name($urandom_range(0, 12), "");
            attr(an, av);
          end
          if (attrs != 0 || empty) ev(empty ? GX_EV_STAG_EMPTY : GX_EV_STAG_CLOSE);
          if (!empty) open.push_back(n);
        end
        if (fault == 2 && $urandom_range(0, 40) == 0) exc(GX_ST_MALFORMED, GX_MAL_SYNTAX);
      end
      if (fault != 3) while (open.size() != 0) etag(open.pop_back());
      doc_end();
    end
    settle_and_compare(what);
    $display("[%0t] %s: %0d end tags decided in the collector, %0d sent to the hash probe", $time,
             what, etags_checked - checked, etags_probed - probed);
    check(etags_checked != checked && etags_probed != probed, {what, ": both end-tag routes taken"});
  endtask

  // Long names behind a stalled output, so the name ring fills
  task automatic test_ring_full();
    stag(k_short, 0);
    for (int i = 0; i < 24; i++) begin
      bytes_t n = i % 3 == 0 ? k_max : (i % 3 == 1 ? rand_name(255, "RingUnknown") : k_longp1);
      stag(n, 0);
      etag(n);
    end
    etag(k_short);
    doc_end();
    out_stall_pct = 100;
    repeat (3000) @(posedge clk);
    check(!gx_sym_tok_ready && in_q.size() != 0,
          "name ring: input held back while the output is stalled");
    out_stall_pct = 20;
    settle_and_compare("name ring: long names while the output is stalled");
  endtask

  // Deep nesting moved up and down quickly through the stack's top flops
  task automatic test_stack_walk();
    bytes_t open[$];
    for (int step = 0; step < 6 * GX_DEPTH; step++) begin
      bit up = open.size() == 0 || (open.size() < GX_DEPTH && $urandom_range(0, 99) < 55);
      if (step > 3 * GX_DEPTH && open.size() > 8) up = $urandom_range(0, 99) < 30;
      if (up) begin
        bytes_t n = $urandom_range(
            0, 3
        ) == 0 ? rand_name(
            $urandom_range(1, 9), "W"
        ) : vocab[$urandom_range(
            0, vocab.size()-1
        )];
        stag(n, 0);
        open.push_back(n);
      end else begin
        etag(open.pop_back());
      end
    end
    while (open.size() != 0) etag(open.pop_back());
    doc_end();
    settle_and_compare("tag stack: random walk to the depth limit, back to back");
  endtask


  // Wait until every token sent so far has left and the unit is idle
  task automatic wait_idle();
    int guard = 0;
    while ((in_q.size() != 0 || gx_lex_tok_valid || !gx_sym_idle || out_q.size() < exp_q.size())
           && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
  endtask

  int unsigned worst_etag_share = 0;
  int unsigned worst_end_share = 0;

  // Open elements, let the unit go idle, then close them back to back and end the document.
  // Each end tag's share runs from the handshake of the token with its last name byte and
  // its event to the handshake of the end tag leaving the unit.
  task automatic end_path_case(bytes_t names[$], string what, int leaf = 0);
    int unsigned etag_worst = 0;
    int unsigned etag_sum = 0;
    event_rides = 1;
    for (int i = 0; i < names.size() - leaf; i++) stag(names[i], 0);
    wait_idle();
    for (int i = names.size() - leaf; i < names.size(); i++) stag(names[i], 0);
    etag_in_cycles.delete();
    end_in_cycles.delete();
    etag_share.delete();
    end_share.delete();
    for (int i = names.size() - 1; i >= 0; i--) etag(names[i]);
    doc_end();
    wait_idle();
    event_rides = 0;
    foreach (etag_share[i]) begin
      etag_sum += etag_share[i];
      if (etag_share[i] > etag_worst) etag_worst = etag_share[i];
    end
    check(etag_share.size() == names.size() && end_share.size() == 1, $sformatf(
          "end path: %s, every end tag and the document end timed", what));
    if (etag_share.size() != 0 && end_share.size() != 0) begin
      $display("[%0t] end path: %s: end tags %0d to %0d cycles (last %0d), document end %0d",
               $time, what, etag_share.min()[0], etag_worst, etag_share[$], end_share[0]);
      if (etag_worst > worst_etag_share) worst_etag_share = etag_worst;
      if (end_share[0] > worst_end_share) worst_end_share = end_share[0];
    end
    settle_and_compare({"end path: ", what});
  endtask


  // Count the end tags that the check stage takes, by route
  always @(posedge clk) begin
    if (rst_n && u_dut.u_gx_sym_check.gx_sym_fire && !u_dut.u_gx_sym_check.gx_sym_skip &&
        u_dut.u_gx_sym_check.gx_sym_ev_etag) begin
      if (u_dut.u_gx_sym_check.gx_sym_res_chk) etags_checked++;
      else etags_probed++;
    end
  end

  // Open a name, let the unit go idle so that the collector holds the open element, then
  // close it with another name and check the route that the end tag took
  task automatic end_check_case(bytes_t open_name, bytes_t close_name, bit want_checked,
                                bit want_mismatch, string what);
    int unsigned checked = etags_checked;
    int unsigned probed = etags_probed;
    event_rides = $urandom_range(0, 1);
    stag(k_b1b, 0);
    stag(open_name, 0);
    wait_idle();
    etag(close_name);
    etag(k_b1b);
    doc_end();
    wait_idle();
    event_rides = 0;
    check(want_checked ? etags_checked != checked : etags_probed != probed, $sformatf(
          "end check: %s, %s", what, want_checked ? "decided in the collector" :
          "sent to the hash probe"));
    expect_exc(GX_ST_MALFORMED, GX_MAL_MISMATCH, want_mismatch, {"end check: ", what});
    settle_and_compare({"end check: ", what});
  endtask

  task automatic test_end_checks();
    bytes_t k_nine = str_bytes("RmtInfStr");
    bytes_t u_one = str_bytes("z");
    end_check_case(k_short, k_short, 1, 0, "known name of 1 byte matches");
    end_check_case(k_b1a, k_b1a, 1, 0, "known name of 4 bytes matches");
    end_check_case(k_b1b, k_b1b, 1, 0, "known name of 8 bytes matches");
    end_check_case(k_nine, k_nine, 1, 0, "known name of 9 bytes matches");
    end_check_case(k_max, k_max, 1, 0, "known name of 255 bytes matches");
    end_check_case(k_short, u_one, 1, 1, "known name of 1 byte closed by an unknown one");
    end_check_case(k_nine, str_bytes("RmtInfStx"), 1, 1,
                   "known name of 9 bytes closed by one differing in its last byte");
    end_check_case(k_max, flip_last(k_max), 1, 1,
                   "known name of 255 bytes closed by one differing in its last byte");
    end_check_case(k_lasta, k_lastb, 1, 1, "known name closed by a known one differing at the end");
    end_check_case(k_pair1, k_pair2, 1, 1,
                   "known name closed by a known one of equal length and CRC-32C");
    end_check_case(k_longp1, k_longp2, 1, 1,
                   "known name of 230 bytes closed by a known one of equal length and CRC-32C");
    end_check_case(k_cross, u_cross, 1, 1,
                   "known name closed by an unknown one of equal length and CRC-32C");
    end_check_case(k_b1a, k_b1b, 1, 1, "known name closed by a longer known one");
    end_check_case(k_b1b, k_b1a, 1, 1, "known name closed by a shorter known one");
    end_check_case(u_pair1, u_pair1, 1, 0, "unknown name matches");
    end_check_case(u_pair1, u_pair2, 1, 0,
                   "unknown name closed by an unknown one of equal length and CRC-32C");
    end_check_case(u_one, k_short, 1, 1, "unknown name of 1 byte closed by a known one");
    end_check_case(u_decoyed, u_decoyed, 0, 0,
                   "unknown name that shares tag and length with an entry matches");
    end_check_case(u_cross, k_cross, 0, 1,
                   "unknown name closed by a known one of equal length and CRC-32C");
    end_check_case(u_cross, u_cross, 0, 0, "unknown name with a known CRC-32C twin matches");
  endtask

  task automatic test_end_path();
    bytes_t k_nine = str_bytes("RmtInfStr");
    bytes_t u_nine = str_bytes("RmtInfStx");
    bytes_t u_eight = str_bytes("CdtrAccx");
    in_gap_pct = 0;
    out_stall_pct = 0;
    repeat (4) @(posedge clk);
    end_path_case({k_b1b}, "known root of 8 bytes");
    end_path_case({k_b1b, k_short}, "known names of 8 and 1 bytes");
    end_path_case({k_b1b, k_nine}, "known name of 9 bytes");
    end_path_case({k_b1b, k_max}, "known name of 255 bytes");
    end_path_case({k_b1b, u_nine, u_eight}, "unknown names of 9 and 8 bytes");
    end_path_case({k_b1b, k_lasta, k_b1a, k_short, k_long, k_nine, k_pair1},
                  "seven known levels back to back");
    end_path_case({k_b1b, k_lasta, k_b1a, k_nine, k_short}, "a leaf opened just before the end",
                  1);
    $display("[%0t] end path: worst end tag %0d cycles, worst document end %0d cycles", $time,
             worst_etag_share, worst_end_share);
  endtask

  // Typical input without backpressure: names of 2 to 20 bytes in documents
  task automatic test_throughput(real need);
    int unsigned doc_bytes = 0;
    real rate;
    in_gap_pct = 0;
    out_stall_pct = 0;
    repeat (4) @(posedge clk);
    for (int d = 0; d < 8; d++) begin
      bytes_t open[$];
      for (int e = 0; e < 150; e++) begin
        if (open.size() > 1 && $urandom_range(0, 1) == 0) begin
          bytes_t n = open.pop_back();
          etag(n);
          doc_bytes += 3 + n.size() + $urandom_range(0, 4);
        end else begin
          bytes_t n = vocab[$urandom_range(0, vocab.size()-1)];
          bit has_attr = $urandom_range(0, 4) == 0;
          stag(n, has_attr);
          doc_bytes += 2 + n.size() + $urandom_range(0, 8);
          if (has_attr) begin
            bytes_t an = vocab[$urandom_range(0, vocab.size()-1)];
            bytes_t av = rand_name($urandom_range(3, 8), "");
            attr(an, av);
            ev(GX_EV_STAG_CLOSE);
            doc_bytes += 4 + an.size() + av.size();
          end
          open.push_back(n);
        end
      end
      while (open.size() != 0) begin
        bytes_t n = open.pop_back();
        etag(n);
        doc_bytes += 3 + n.size();
      end
      doc_end();
    end
    first_in_cycle = 0;
    measuring = 1;
    settle_and_compare("throughput run");
    measuring = 0;
    rate = real'(doc_bytes) / real'(last_out_cycle - first_in_cycle + 1);
    $display("[%0t] throughput: %0d document bytes in %0d cycles, %.2f bytes a cycle", $time,
             doc_bytes, last_out_cycle - first_in_cycle + 1, rate);
    check(rate >= need, $sformatf("throughput: %.2f bytes a cycle, at least %.1f", rate, need));
  endtask

  initial begin
    gx_csr_tbl_req = 1'b0;
    gx_csr_tbl_we = 1'b0;
    gx_csr_tbl_sel = 4'd0;
    gx_csr_tbl_addr = '0;
    gx_csr_tbl_wdata = '0;
    $display("[0] tb_gx_sym: GX_W %0d, %0d buckets a bank, depth %0d", GX_W, GX_NHBKT, GX_DEPTH);
    build_names();
    fill_table();

    // Assert reset on an edge so that the reset branches run, not the start values
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    check(gx_sym_idle === 1'b1, "reset: idle while reset is asserted");
    rst_n <= 1'b1;

    // Watch idle on every cycle after the release
    begin
      automatic int busy_cycles = 0;
      repeat (5) begin
        @(posedge clk);
        if (gx_sym_idle !== 1'b1) busy_cycles++;
      end
      check(busy_cycles == 0, $sformatf(
            "reset: idle on each of the 5 cycles after release, %0d not idle", busy_cycles));
    end
    load_table();
    test_readback();

    in_gap_pct = 20;
    out_stall_pct = 20;
    test_names();
    test_mismatch();
    test_idle_after_doc();
    test_dupattr();
    test_depth(0);
    test_depth(1);
    test_exc();
    test_stack_walk();
    test_ring_full();

    in_gap_pct = 0;
    out_stall_pct = 0;
    random_docs(40, "random documents, no backpressure");
    in_gap_pct = 30;
    out_stall_pct = 50;
    random_docs(40, "random documents, heavy backpressure");
    in_gap_pct = 0;
    out_stall_pct = 80;
    random_docs(20, "random documents, output mostly stalled");

    test_end_checks();
    test_end_path();
    test_throughput(GX_W == 4 ? 2.5 : 0.9);

    // Tables can be read again once the block is drained
    test_readback();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_gx_sym: %0d checks failed", failed);
    $finish;
  end

  // Give up on a hang
  initial begin
    #40_000_000;
    $error("tb_gx_sym: time limit reached");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
