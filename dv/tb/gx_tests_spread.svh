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

    // Descendant state of //x with a named key, met by first children and later siblings
    duplicate_case("descendant of x", '{"//x//y", "//x/z"}, '{"//x/"}, 2'b01, 1,
                   '{"first child", "later sibling", "first child with children"},
                   '{"<x><x><y><z/></y></x></x>",
                     "<x><x><y><w/><z/></y></x></x>",
                     "<x><x><y><z><y/></z><w/></y></x></x>"},
                   '{"0", "0", "0"}, "<x><z/><y/></x>", "0 1");

    // Runs of x, so that the state meets its duplicate in several steps in a row
    duplicate_case("runs of x", '{"//x//y", "//x/z"}, '{"//x/"}, 2'b01, 1,
                   '{"four x", "root r, three x", "x under another element"},
                   '{"<x><x><x><x><y><z/></y></x></x></x></x>",
                     "<r><x><x><x><y><w/><z/></y></x></x></x></r>",
                     "<r><x><a><x><x><z/><y><z/></y></x></x></a></x></r>"},
                   '{"0", "0", "0 1"}, "<r><y/><x><z/></x></r>", "1");

    // Wildcard before and after the descendant step
    duplicate_case("descendant of a wildcard", '{"//*//y", "//x/z"}, '{"//*/"}, 2'b01, 1,
                   '{"root x", "root r, later sibling", "nested y"},
                   '{"<x><x><y><z/></y></x></x>",
                     "<r><a><y><w/><z/></y></a></r>",
                     "<r><y><y><z/></y></y></r>"},
                   '{"0", "0", "0"}, "<y><x><z/></x></y>", "1");
    duplicate_case("wildcard under the descendant of x", '{"//x//*", "//x/z"}, '{"//x/"}, 2'b00,
                   1, '{"root x", "root r, later sibling"},
                   '{"<x><x><y><z/></y></x></x>",
                     "<r><x><x><y><w/><z/></y></x></x></r>"},
                   '{"0", "0"}, "<z><x/></z>", "");

    // Predicate on the step above the spread state, satisfied or not
    duplicate_case("descendant of x with k 1", '{"//x[@k='1']//y", "//x/z"}, '{"//x[@k='1']/"},
                   2'b01, 1,
                   '{"both x satisfy", "inner x fails", "neither x satisfies",
                     "three x under r", "two x satisfy, a third fails"},
                   '{"<x k='1'><x k='1'><y><z/></y></x></x>",
                     "<x k='1'><x k='2'><y><w/><z/></y></x></x>",
                     "<x k='2'><x k='2'><y><z/></y></x></x>",
                     "<r k='1'><x k='1' j='1'><x><x k='1'><y><z/></y></x></x></x></r>",
                     "<x k='1'><x k=\"1\"><x k='0'><y><z/></y></x></x></x>"},
                   '{"0", "0", "", "0", "0"}, "<x k='0'><z/><y/></x>", "1");

    // Two spread states, each with a duplicate in the same parent set
    duplicate_case("descendants of x and of a wildcard", '{"//x//y", "//*//z", "//x/z"},
                   '{"//x/", "//*/"}, -1, 2,
                   '{"first child", "unknown first child, later sibling", "under w"},
                   '{"<x><x><y><z/></y></x></x>",
                     "<r><x><x><y><q/><z/></y></x></x></r>",
                     "<w><x><w><x><y><z/></y></x></w></x></w>"},
                   '{"0 1", "0 1", "0 1"}, "<x><z/></x>", "1 2");

    // Duplicate whose header allows the predicated key only, and both keys
    duplicate_case("predicated key only", '{"//x//*[@k='1']", "//x/z"}, '{"//x/"}, 2'b10, 1,
                   '{"satisfied", "later siblings", "not satisfied"},
                   '{"<x><x><y><z k='1'/></y></x></x>",
                     "<x><x><y><w/><z k='2'/><z k='1'/></y></x></x>",
                     "<x><x><y><z k='2'/></y></x></x>"},
                   '{"0", "0", ""}, "<x k='1'><z k='1'/></x>", "0 1");
    duplicate_case("named and predicated keys", '{"//x//y", "//x//*[@k='1']", "//x/z"},
                   '{"//x/"}, 2'b11, 1,
                   '{"both probes", "later sibling", "named probe only"},
                   '{"<x><x><y><z k='1'/></y></x></x>",
                     "<x><x><y><w/><y k='1'/></y></x></x>",
                     "<x><x><y><z/><w k='2'/></y></x></x>"},
                   '{"0 1", "0 1", "0"}, "<x><z/></x>", "2");
  endtask

  // Query IDs written as a list of numbers
  function void want_ids(string text, output int ids[$]);
    int value = -1;
    ids.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] >= "0" && text[i] <= "9") begin
        value = (value < 0 ? 0 : value * 10) + (text[i] - "0");
      end else if (value >= 0) begin
        ids.push_back(value);
        value = -1;
      end
    end
  endfunction

  // Add a header target word to the next set's counts
  function void count_target(int word, ref int count[int]);
    if (!word[0]) return;
    if (!count.exists(word >> 2)) count[word >> 2] = 0;
    count[word >> 2]++;
  endfunction

  // Walk the document's start tags through the loaded image and count the steps whose parent
  // set received a spread state more than once, split into first children and later siblings,
  // with the most such states in one step and the header bits 1:0 of each (bit n of heads for
  // the value n)
  function void duplicate_meetings(string text, output int first_steps, output int later_steps,
                                   output int widest, output bit [3:0] heads, output string met);
    gx_tag_event tags[$];
    gx_state_set open[$];
    gx_state_set twice[$];
    int children[$];
    bit listed[int];
    gx_state_set top = new();
    gx_state_set none = new();
    first_steps = 0;
    later_steps = 0;
    widest = 0;
    heads = 0;
    met = "";
    top.states.push_back(env.image.start_state);
    open.push_back(top);
    twice.push_back(none);
    children.push_back(0);
    env.image.reader.read(gx_string_bytes(text), tags);
    foreach (tags[i]) begin
      gx_tag_event tag = tags[i];
      gx_state_set next;
      gx_state_set doubled;
      bit satisfied[int];
      int count[int];
      int sym;
      satisfied.delete();
      count.delete();

      // Close the element
      if (tag.is_end) begin
        if (open.size() > 1) begin
          void'(open.pop_back());
          void'(twice.pop_back());
          void'(children.pop_back());
        end
        continue;
      end

      // Note the spread states that this step takes twice
      if (twice[$].states.size() > 0) begin
        if (children[$] == 0) first_steps++;
        else later_steps++;
        if (twice[$].states.size() > widest) widest = twice[$].states.size();
        foreach (twice[$].states[k]) begin
          int s = twice[$].states[k];
          bit [511:0] header = env.image.entry(GX_SEL_HDR, s);
          heads[header[1:0]] = 1'b1;
          if (!listed.exists(s))
            met = {met, $sformatf("%s%0d (%s, bank %0d, header bits 1:0 %b)",
                                  listed.size() > 0 ? ", " : "", s,
                                  env.compiler.prefix_of(env.compiler.by_number[s]),
                                  env.sizes.bank_of(s), header[1:0])};
          listed[s] = 1;
        end
      end
      children[$]++;

      // Count every contribution to the next set, as the specification lists them
      sym = env.image.resolve(tag.name);
      foreach (tag.attr_names[a])
        env.image.lookup_pred(env.image.resolve(tag.attr_names[a]), tag.attr_values[a], satisfied);
      foreach (open[$].states[p]) begin
        int s = open[$].states[p];
        bit [511:0] header = env.image.entry(GX_SEL_HDR, s);
        bit by_name[int];
        bit by_wild[int];
        by_name.delete();
        by_wild.delete();
        if (header[2]) count_target((s << 2) | 1, count);
        count_target(gx_get(header, env.sizes.hdr_wild_a, env.sizes.tgt_w), count);
        count_target(gx_get(header, env.sizes.hdr_wild_b, env.sizes.tgt_w), count);
        count_target(gx_get(header, env.sizes.hdr_desc, env.sizes.tgt_w), count);
        if (header[0] && sym != env.sizes.sym_unknown)
          void'(env.image.probe(s, sym, satisfied, by_name));
        if (header[1] && satisfied.size() > 0)
          void'(env.image.probe(s, env.sizes.sym_wild, satisfied, by_wild));
        foreach (by_name[t]) count_target((t << 2) | 1, count);
        foreach (by_wild[t]) count_target((t << 2) | 1, count);
      end
      next = new();
      doubled = new();
      foreach (count[s]) begin
        next.states.push_back(s);
        if (count[s] > 1 && s >= env.image.spread_first) doubled.states.push_back(s);
      end
      if (!tag.empty) begin
        open.push_back(next);
        twice.push_back(doubled);
        children.push_back(0);
      end
    end
  endfunction

  // Send a document as random beats with holes and beats without bytes, and check the model
  // against the result the specification gives
  function void send_random(string text, string label, int want[$]);
    gx_doc_item item = env.send(gx_string_bytes(text), label);
    gx_result   written = ok_result(want);
    if (!item.expected.same_as(written))
      fail($sformatf("model on %s: %s, the specification gives %s", label,
                     item.expected.to_string(), written.to_string()));
  endfunction

  // Load the set with the states of the prefixes spread, and again with every state spread.
  // The documents must make a spread state meet its own duplicate, one of them with the header
  // bits 1:0 given (any when negative), and one step must meet at least together such states.
  // Every document is sent in the four packings and as random beats under output
  // backpressure, each followed by the ordinary document.
  task duplicate_case(string label, string paths[$], string prefixes[$], int bits, int together,
                      string names[$], string docs[$], string wants[$], string ordinary,
                      string ordinary_want);
    gx_query queries[$];
    int ordinary_ids[$];
    want_ids(ordinary_want, ordinary_ids);
    parse_set(paths, queries);
    for (int all = 0; all < 2; all++) begin
      string mode = all ? "every state spread" : "spread by prefix";
      string title = $sformatf("%s, %s", label, mode);
      bit [3:0] heads_seen = 0;
      int meeting_docs = 0;
      int most_together = 0;

      // Compile and load with the chosen states spread
      foreach (prefixes[i]) if (!all) env.compiler.spread_prefixes[prefixes[i]] = 1;
      env.compiler.spread_all = all;
      env.load_queries(queries);
      env.compiler.spread_prefixes.delete();
      env.compiler.spread_all = 0;
      env.check_reg(GX_REG_SPREAD_FIRST, env.compiler.spread_first, "SPREAD_FIRST");
      if (env.compiler.spread_count == 0) fail($sformatf("%s: no state is spread", title));
      $display("[%0d] %s: %0d spread states from %0d", env.ctl.cycle, title,
               env.compiler.spread_count, env.compiler.spread_first);

      // Find the steps that meet a duplicate of a spread state
      foreach (docs[d]) begin
        int first_steps;
        int later_steps;
        int widest;
        bit [3:0] heads;
        string met;
        duplicate_meetings(docs[d], first_steps, later_steps, widest, heads, met);
        if (first_steps + later_steps > 0) meeting_docs++;
        if (widest > most_together) most_together = widest;
        heads_seen |= heads;
        $display("[%0d] %s, %s: %0d first children and %0d later siblings meet a duplicate%s%s",
                 env.ctl.cycle, title, names[d], first_steps, later_steps,
                 met != "" ? ", spread states " : "", met);
      end
      if (meeting_docs == 0)
        fail($sformatf("%s: no document makes a spread state meet its duplicate", title));
      if (bits >= 0 && !heads_seen[bits])
        fail($sformatf("%s: no spread state met with its duplicate has header bits 1:0 %b", title,
                       2'(bits)));
      if (most_together < together)
        fail($sformatf("%s: one step meets at most %0d doubled spread states, the case needs %0d",
                       title, most_together, together));

      // Send every document in each packing, each followed by the ordinary document
      for (int style = 0; style < 5; style++) begin
        string pass = style < 4 ? style_names[style] : "random beats with output backpressure";
        if (style == 4) begin
          env.driver.set_stimulus(30, 30, 10, 50);
          env.monitor.backpressure_percent = 40;
        end
        foreach (docs[d]) begin
          int want[$];
          string doc_label = $sformatf("%s, %s, %s", title, names[d], pass);
          string after = $sformatf("%s, ordinary document after %s, %s", title, names[d], pass);
          want_ids(wants[d], want);
          if (style < 4) begin
            void'(send_want(docs[d], doc_label, want, style));
            void'(send_want(ordinary, after, ordinary_ids, style));
          end else begin
            send_random(docs[d], doc_label, want);
            send_random(ordinary, after, ordinary_ids);
          end
        end
        env.wait_results();
        env.driver.set_stimulus(0, 0, 0, 0);
        env.monitor.backpressure_percent = 0;
        progress_line($sformatf("%s, %s", title, pass));
      end
    end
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
