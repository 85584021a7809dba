// Spread state header tests

class gx_spread_tests;
  gx_env env;
  string style_names[4] = '{"whole beats", "one byte a beat", "a beat per tag", "random holes"};

  function new(gx_env env);
    this.env = env;
  endfunction

  static task start(gx_env env, string name);
    gx_spread_tests tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "spread_header": header_bits();
      "spread_dup": duplicate_cases();
      default: fail($sformatf("no spread test named %s", name));
    endcase
  endtask

  function void fail(string text);
    env.scoreboard.note_failure(text);
  endfunction

  function void parse_set(string paths[$], output gx_query queries[$]);
    queries.delete();
    foreach (paths[i]) begin
      gx_query q;
      string   err;
      if (!gx_parse_query(paths[i], i, q, err)) $fatal(1, "query %s: %s", paths[i], err);
      queries.push_back(q);
    end
  endfunction

  function void progress_line(string what);
    $display("[%0d] %s: %0d passed, %0d failed so far", env.ctl.cycle, what, env.scoreboard.passed,
             env.scoreboard.failed);
  endfunction

  function gx_result ok_result(int ids[$]);
    gx_result r = new();
    r.status = GX_OK;
    r.ids = ids;
    r.field = ids.size();
    return r;
  endfunction

  // Send a document and check the model against the result the specification gives
  function gx_doc_item send_want(string text, string label, int want[$], int style);
    gx_doc_item item = env.send(gx_string_bytes(text), label);
    gx_result   written = ok_result(want);
    if (!item.expected.same_as(written))
      fail($sformatf("model on %s: %s, the specification gives %s", label,
                     item.expected.to_string(), written.to_string()));
    packing(item.bytes, style, item.layout);
    return item;
  endfunction

  // Beats of a document: 0 whole beats, 1 one byte a beat in a turning lane, 2 a new beat at
  // every tag with a beat without bytes before it, 3 random holes and tlast on a beat without
  // bytes
  function void packing(gx_bytes_t doc, int style, output bit [3:0] layout[$]);
    int at = 0;
    layout.delete();
    while (at < doc.size()) begin
      bit [3:0] keep;
      bit [3:0] fitted = 0;
      case (style)
        1: keep = 4'b0001 << (at % 4);
        3: keep = 4'($urandom_range(15, 1));
        default: keep = 4'hF;
      endcase
      for (int lane = 0; lane < 4; lane++) begin
        if (!keep[lane] || at >= doc.size()) continue;
        if (style == 2 && fitted != 0 && doc[at] == "<") break;
        fitted[lane] = 1'b1;
        at++;
      end
      layout.push_back(fitted);
      if (style == 2 && at < doc.size() && doc[at] == "<") layout.push_back(4'h0);
    end
    if (style == 3) layout.push_back(4'h0);
  endfunction

  // Spread states that meet a cancelled duplicate of themselves in one step
  task duplicate_cases();
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    env.scoreboard.print_limit = 64;
    duplicate_case("descendant state spread by its prefix", '{"//x//y", "//x/z"}, "//x/", 0,
                   "<x><x><y><z/></y></x></x>", '{0});
    duplicate_case("every state spread", '{"//x//y", "//x/z"}, "", 1,
                   "<x><x><y><z/></y></x></x>", '{0});
  endtask

  // Load a set with the states of one prefix, or all of them, spread, and send the document in
  // every packing
  task duplicate_case(string label, string paths[$], string prefix, bit all, string doc,
                      int want[$]);
    gx_query queries[$];
    parse_set(paths, queries);
    if (prefix != "") env.compiler.spread_prefixes[prefix] = 1;
    env.compiler.spread_all = all;
    env.load_queries(queries);
    env.compiler.spread_prefixes.delete();
    env.compiler.spread_all = 0;
    env.check_reg(GX_REG_SPREAD_FIRST, env.compiler.spread_first, "SPREAD_FIRST");
    if (env.compiler.spread_count == 0) fail($sformatf("%s: no state is spread", label));
    $display("[%0d] %s: %0d spread states from %0d", env.ctl.cycle, label,
             env.compiler.spread_count, env.compiler.spread_first);
    for (int style = 0; style < 4; style++)
      void'(send_want(doc, $sformatf("%s, %s", label, style_names[style]), want, style));
    env.wait_results();
    progress_line(label);
  endtask

  // The four cases of a spread state R (the state of /r) whose header excludes a probe. Each
  // places something that only the excluded probe would read in a bank other than R's own.
  task header_bits();
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;

    // Print every failure, because each case fails in its own way
    env.scoreboard.print_limit = 64;
    run_case("named children, full wildcard chain",
             '{"/r/x/c", "/r/y", "/r/z", "//*[@k='1']", "//w"}, 2'b01, 1, "*",
             "<r><q k='1'/></r>", '{3}, "<r><x><c/></x><y/></r>", '{0, 1});
    run_case("predicated wildcard children, full chain on x",
             '{"/r/*[@k='1']/a", "/r/*[@k='2']/b", "//x"}, 2'b10, 1, "x", "<r><x/></r>", '{2},
             "<r><p k='1'><a/></p></r>", '{0});
    run_case("predicated wildcard children, entry on x",
             '{"/r/*[@k='1']/a", "/r/*[@k='2']/b", "/d", "//x"}, 2'b10, 0, "x", "<r><x/></r>",
             '{3}, "<r><p k='2'><b/><x/></p></r>", '{1, 3});
    run_case("named children, entry on the wildcard",
             '{"/r/x/c", "/r/y", "/r/z", "//*[@k='1']", "//w", "/d"}, 2'b01, 0, "*",
             "<r><q k='1'/></r>", '{3}, "<r><x><c/></x><w/></r>", '{0, 4});
  endtask

  // Load a set with R spread, check R's header, and then place either the overflow bits of
  // the 64 buckets from R's home bucket on the symbol, or an entry (R, symbol, no predicate)
  // that targets the accepting state of /d, in another bank. The document's result must not
  // change, and neither must that of the ordinary document after it.
  task run_case(string label, string paths[$], bit [1:0] want_bits, bit full_chain, string symbol,
                string doc, int want[$], string ordinary, int ordinary_want[$]);
    gx_query queries[$];
    gx_tbl_entry_t patched[$];
    bit [511:0] bucket[int];
    bit changed[int];
    bit [511:0] header;
    int state;
    int own_bank;
    int bank;
    int sym;
    int home;
    int resp;
    int placed_at = -1;
    int banks = env.sizes.nfa_banks;
    int buckets = env.sizes.trans_buckets;

    // Compile with R spread
    parse_set(paths, queries);
    env.compiler.spread_prefixes["/r"] = 1;
    env.load_queries(queries);
    env.compiler.spread_prefixes.delete();
    if (!env.compiler.root.children.exists("1 r")) begin
      fail($sformatf("%s: the compiled set has no state for /r", label));
      return;
    end
    state = env.compiler.root.children["1 r"].number;
    own_bank = env.sizes.bank_of(state);
    if (state < env.compiler.spread_first)
      fail($sformatf("%s: R = state %0d is below SPREAD_FIRST %0d", label, state,
                     env.compiler.spread_first));
    foreach (env.compiler.entries[i]) begin
      gx_tbl_entry_t e = env.compiler.entries[i];
      if (e.sel == GX_SEL_TRANS) bucket[e.addr] = e.data;
      if (e.sel == GX_SEL_HDR && e.addr == state) header = e.data;
    end
    if (header[1:0] != want_bits)
      fail($sformatf("%s: R's header bits 1 and 0 are %b, the case needs %b", label, header[1:0],
                     want_bits));

    // Choose the bank: another one of the large build, the lane's other bank in the small one
    bank = (own_bank + 1 + $urandom_range(banks - 2)) % banks;
    sym  = symbol == "*" ? env.sizes.sym_wild : env.compiler.symbol_of[symbol];
    home = gx_crc32c(gx_trans_key_bytes(state, sym)) & (buckets - 1);

    // Set the chain's overflow bits, or place the entry where the chain rule finds it
    for (int hop = 0; hop < env.sizes.chain_limit; hop++) begin
      int at = env.sizes.trans_address(bank, (home + hop) % buckets);
      if (!full_chain) begin
        for (int k = 0; k < 4 && placed_at < 0; k++) begin
          int lsb = k * env.sizes.trans_entry_w;
          int target = env.compiler.target_word(env.compiler.root.children["1 d"]);
          if (bucket[at][lsb]) continue;
          bucket[at] = gx_set(bucket[at], lsb, 1, 1);
          bucket[at] = gx_set(bucket[at], lsb + env.sizes.te_state, env.sizes.state_w, state);
          bucket[at] = gx_set(bucket[at], lsb + env.sizes.te_sym, env.sizes.sym_w, sym);
          bucket[at] = gx_set(bucket[at], lsb + env.sizes.te_pkey, env.sizes.pkey_w,
                              env.sizes.pkey_none);
          bucket[at] = gx_set(bucket[at], lsb + env.sizes.te_tgt_a, env.sizes.tgt_w, target);
          bucket[at] = gx_set(bucket[at], lsb + env.sizes.te_tgt_b, env.sizes.tgt_w, 0);
          placed_at = at;
        end
        changed[at] = 1;
        if (placed_at >= 0) break;
      end
      bucket[at][env.sizes.trans_overflow_bit] = 1'b1;
      changed[at] = 1;
    end
    if (!full_chain && placed_at < 0) begin
      fail($sformatf("%s: no free entry within the chain limit from bucket %0d of bank %0d", label,
                     home, bank));
      return;
    end
    foreach (env.compiler.entries[i]) begin
      gx_tbl_entry_t e = env.compiler.entries[i];
      if (e.sel == GX_SEL_TRANS && changed.exists(e.addr)) e.data = bucket[e.addr];
      patched.push_back(e);
    end

    // Write the changed buckets while drained and read R's header and SPREAD_FIRST back
    env.drain();
    foreach (changed[at]) begin
      gx_tbl_entry_t e;
      e.sel  = GX_SEL_TRANS;
      e.addr = at;
      e.data = bucket[at];
      env.axil.write_entry(e, resp);
      env.axil.written[(longint'(e.sel)<<32)|longint'(e.addr)] = e.data;
      if (resp != GX_RESP_OKAY) fail($sformatf("%s: bucket write got response %0d", label, resp));
    end
    begin
      bit [511:0] data;
      env.axil.read_entry(GX_SEL_HDR, state, data, resp);
      if (resp != GX_RESP_OKAY || data !== header)
        fail($sformatf("%s: R's header reads back differently (response %0d)", label, resp));
    end
    env.check_reg(GX_REG_SPREAD_FIRST, env.compiler.spread_first, "SPREAD_FIRST");
    env.write_reg('h118, 0, GX_RESP_OKAY, "CNT_TABLE_FAULTS");
    env.enable();
    env.image.load(patched, env.compiler.start_state(), env.compiler.accept_count);
    if (env.image.errors.size() > 0) fail($sformatf("%s: image check: %s", label, env.image.errors[0]));
    if (full_chain)
      $display("[%0d] %s: R = state %0d in bank %0d, SPREAD_FIRST %0d, header bits 1:0 %b; overflow bits set in buckets %0d to %0d of bank %0d",
               env.ctl.cycle, label, state, own_bank, env.compiler.spread_first, header[1:0], home,
               (home + env.sizes.chain_limit - 1) % buckets, bank);
    else
      $display("[%0d] %s: R = state %0d in bank %0d, SPREAD_FIRST %0d, header bits 1:0 %b; entry (R, %s) to state %0d placed in bucket %0d of bank %0d, home %0d",
               env.ctl.cycle, label, state, own_bank, env.compiler.spread_first, header[1:0],
               symbol, env.compiler.root.children["1 d"].number, placed_at % buckets, bank, home);

    // Send the document in every packing, each followed by an ordinary one
    for (int style = 0; style < 4; style++) begin
      gx_doc_item item = send_want(doc, $sformatf("%s, %s", label, style_names[style]), want,
                                   style);
      string keeps = "";
      foreach (item.layout[i]) keeps = {keeps, $sformatf(" %h", item.layout[i])};
      $display("[%0d] %s: %0d beats, tkeep%s", env.ctl.cycle, item.label, item.layout.size(), keeps);
      void'(send_want(ordinary, $sformatf("%s, ordinary document after %s", label,
                                          style_names[style]), ordinary_want, style));
    end
    env.wait_results();
    env.check_reg('h118, 0, "CNT_TABLE_FAULTS");
    progress_line(label);
  endtask
endclass
