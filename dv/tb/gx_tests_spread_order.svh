// Spread token order test

class gx_spread_order_tests;
  gx_env env;
  gx_spread_tests sender;

  // Eleven queries whose ID is their index, each accepted by the state of the same number
  string paths[$] = '{
      "/*//*[@p='EURO']",
      "/d/c//*[@p='EURO']",
      "/*/c//*[@p='EURO']",
      "/d/*//*[@p='EURO']",
      "/*/*//*[@p='EURO']",
      "/d/c/c//*[@p='EURO']",
      "/*/c/c//*[@p='EURO']",
      "/d/*/c//*[@p='EURO']",
      "/*/*/c//*[@p='EURO']",
      "/d/c/*//*[@p='EURO']",
      "/d//c/zz"
  };

  // States after the child-step prefixes, and the descendant states after them in bank 1
  string child_prefixes[$] = '{
      "/d", "/*", "/d/c", "/*/c", "/d/*", "/*/*", "/d/c/c", "/*/c/c", "/d/*/c", "/*/*/c", "/d/c/*"
  };
  int child_states[$] = '{20, 29, 38, 47, 50, 59, 68, 77, 86, 95, 98};
  string desc_prefixes[$] = '{
      "/*/", "/d/c/", "/*/c/", "/d/*/", "/*/*/", "/d/c/c/", "/*/c/c/", "/d/*/c/", "/*/*/c/",
      "/d/c/*/"
  };
  int desc_states[$] = '{145, 153, 161, 169, 177, 185, 193, 201, 209, 217};

  // The two documents of the case, and the ordinary one sent after them under other pacing
  string case_docs[2] = '{"<d><c><c><c><c p='EURO'></c><c></c></c></c></c></d>",
                          "<d><c p='EURO'/></d>"};
  string case_wants[2] = '{"0 1 2 3 4 5 6 7 8 9", "0"};
  string ordinary = "<d><c><zz/></c></d>";
  string ordinary_want = "10";

  function new(gx_env env);
    this.env = env;
    sender = new(env);
  endfunction

  static task start(gx_env env, string name);
    gx_spread_order_tests tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "spread_order": all_cases();
      default: fail($sformatf("no spread order test named %s", name));
    endcase
  endtask

  function void fail(string text);
    env.scoreboard.note_failure(text);
  endfunction

  function void progress_line(string what);
    $display("[%0d] %s: %0d passed, %0d failed so far", env.ctl.cycle, what, env.scoreboard.passed,
             env.scoreboard.failed);
  endfunction

  // First state number of the spread states: 16000 when the build has the numbers, else 1664
  function int spread_base();
    return env.sizes.states > 16000 ? 16000 : 1664;
  endfunction

  // Number every state of the set. The descendant states move from bank 1 to desc_bank and
  // the spread state after /d from bank 0 to spread_bank. Every other number is the case's
  // own and below 256, so the small build takes the same numbers with the spread state at
  // 1664 + spread_bank, and its two banks see the bank numbers modulo 2.
  function void numbering(int desc_bank, int spread_bank, output int numbers[string],
                          output int spread_state);
    numbers.delete();
    foreach (paths[i]) numbers[paths[i]] = i;
    numbers[""] = 130;
    foreach (child_prefixes[i]) numbers[child_prefixes[i]] = child_states[i];
    foreach (desc_prefixes[i]) numbers[desc_prefixes[i]] = desc_states[i] - 1 + desc_bank;
    spread_state = spread_base() + spread_bank;
    numbers["/d/"] = spread_state;
    numbers["/d//c"] = 139;
  endfunction

  // Targets of one state on a symbol, with the given predicates satisfied, read from the image
  function bit image_reaches(int state, int sym, bit satisfied[int], int target);
    bit next[int];
    void'(env.image.probe(state, sym, satisfied, next));
    return next.exists(target);
  endfunction

  function int header_target(int state, int lsb);
    bit [511:0] header = env.image.entry(GX_SEL_HDR, state);
    int word = gx_get(header, lsb, env.sizes.tgt_w);
    return word[0] ? word >> 2 : -1;
  endfunction

  // Check the loaded image against the numbering: every state has its number, and the header
  // or the transitions of the state above it lead there as the specification reads them
  task check_image(string title, int numbers[string], int spread_state);
    bit satisfied[int];
    int wrong = 0;
    bit euro[int];

    // Symbols, and predicate 0 as the only one
    if (env.image.resolve("d") != 1 || env.image.resolve("c") != 2 ||
        env.image.resolve("zz") != 3 || env.image.resolve("p") != 4)
      fail($sformatf("%s: symbols d, c, zz, p are %0d, %0d, %0d, %0d, the case needs 1 to 4", title,
                     env.image.resolve("d"), env.image.resolve("c"), env.image.resolve("zz"),
                     env.image.resolve("p")));
    env.image.lookup_pred(4, "EURO", euro);
    if (env.compiler.pred_symbol.size() != 1 || euro.size() != 1 || !euro.exists(0))
      fail($sformatf("%s: predicate 0 is not (p, EURO) or not the only one", title));
    satisfied[0] = 1;
    foreach (numbers[prefix]) begin
      gx_trie_node n = null;
      int number = numbers[prefix];
      int found = -1;
      if (number < env.compiler.by_number.size()) n = env.compiler.by_number[number];
      if (n == null || env.compiler.prefix_of(n) != prefix) begin
        fail($sformatf("%s: state %0d is not the state of '%s'", title, number, prefix));
        wrong++;
        continue;
      end
      if (n.parent == null) continue;

      // Find the state through its parent's header or transitions
      if (n.is_desc) begin
        found = header_target(n.parent.number, env.sizes.hdr_desc);
      end else if (n.test == "*" && !n.has_pred) begin
        found = header_target(n.parent.number, env.sizes.hdr_wild_a);
      end else begin
        int sym = n.test == "*" ? env.sizes.sym_wild : env.image.resolve(n.test);
        if (image_reaches(n.parent.number, sym, satisfied, number)) found = number;
      end
      if (found != number) begin
        fail($sformatf("%s: the image does not lead from state %0d to state %0d of '%s'", title,
                       n.parent.number, number, prefix));
        wrong++;
      end
    end

    // Header bits of the descendant states and of the spread state
    foreach (desc_prefixes[i]) begin
      int state = numbers[desc_prefixes[i]];
      bit [511:0] header = env.image.entry(GX_SEL_HDR, state);
      if (header[2:0] != 3'b110) begin
        fail($sformatf("%s: header bits 2:0 of state %0d are %b, the case needs 110", title, state,
                       header[2:0]));
        wrong++;
      end
    end
    begin
      bit [511:0] header = env.image.entry(GX_SEL_HDR, spread_state);
      if (header[2:0] != 3'b101) begin
        fail($sformatf("%s: header bits 2:0 of spread state %0d are %b, the case needs 101", title,
                       spread_state, header[2:0]));
        wrong++;
      end
    end

    // Read the headers of the crossing states back while drained
    env.drain();
    foreach (numbers[prefix]) begin
      bit [511:0] data;
      int resp;
      int state = numbers[prefix];
      if (prefix != "/d/" && prefix != "/*/*/c/") continue;
      env.axil.read_entry(GX_SEL_HDR, state, data, resp);
      if (resp != GX_RESP_OKAY || data !== env.image.entry(GX_SEL_HDR, state))
        fail($sformatf("%s: header of state %0d reads back differently (response %0d)", title,
                       state, resp));
    end
    env.enable();

    // Image registers
    env.check_reg(GX_REG_START_STATE, 130, "START_STATE");
    env.check_reg(GX_REG_ACCEPT_COUNT, 11, "ACCEPT_COUNT");
    env.check_reg(GX_REG_SPREAD_FIRST, spread_base(), "SPREAD_FIRST");
    env.check_reg(GX_REG_CTRL, 1, "CTRL");
    $display("[%0d] %s: %0d states at their numbers, %0d wrong; START_STATE 130, ACCEPT_COUNT %0d, SPREAD_FIRST %0d, spread state %0d",
             env.ctl.cycle, title, numbers.size() - wrong, wrong, env.compiler.accept_count,
             env.compiler.spread_first, spread_state);
  endtask

  // Count the pairs of consecutive start tags in which the older step probes a header below
  // SPREAD_FIRST in one bank and the newer step holds a probing spread state of another bank.
  // In the large build a bank is a lane, so the spread state's token meets the older probes
  // in that lane. A pair is crowded when the newer step also holds eight or more states of
  // that bank, as in the case, whose groups take the lane's output credits of the newer step
  // ahead of the token's probe.
  function void crossings(string text, output int pairs, output int crowded, output string best);
    gx_tag_event tags[$];
    gx_state_set open[$];
    gx_state_set top = new();
    int older_banks[int];
    string older_name = "";
    int most = -1;
    pairs = 0;
    crowded = 0;
    best = "";
    top.states.push_back(env.image.start_state);
    open.push_back(top);
    env.image.reader.read(gx_string_bytes(text), tags);
    foreach (tags[i]) begin
      gx_tag_event tag = tags[i];
      gx_state_set next = new();
      bit satisfied[int];
      int probe_banks[int];
      int bank_states[int];
      int tokens[$];
      int sym;
      bit crossed = 0;
      bit crowd = 0;

      // Close the element
      if (tag.is_end) begin
        if (open.size() > 1) void'(open.pop_back());
        continue;
      end

      // Sort the parent set's probing states into header probes by bank and spread tokens
      sym = env.image.resolve(tag.name);
      foreach (tag.attr_names[a])
        env.image.lookup_pred(env.image.resolve(tag.attr_names[a]), tag.attr_values[a], satisfied);
      foreach (open[$].states[p]) begin
        int s = open[$].states[p];
        bit [511:0] header = env.image.entry(GX_SEL_HDR, s);
        int b = env.sizes.bank_of(s);
        bank_states[b] = bank_states.exists(b) ? bank_states[b] + 1 : 1;
        if (!((header[0] && sym != env.sizes.sym_unknown) || (header[1] && satisfied.size() > 0)))
          continue;
        if (s >= env.image.spread_first) tokens.push_back(s);
        else probe_banks[b] = probe_banks.exists(b) ? probe_banks[b] + 1 : 1;
      end

      // Meet the older step's probes with this step's tokens
      foreach (tokens[k]) begin
        foreach (older_banks[b]) begin
          int held = bank_states.exists(b) ? bank_states[b] : 0;
          if (b == env.sizes.bank_of(tokens[k])) continue;
          crossed = 1;
          if (held < 8) continue;
          crowd = 1;
          if (held * 1024 + older_banks[b] <= most) continue;
          most = held * 1024 + older_banks[b];
          best = $sformatf(
              "<%s> then <%s>, %0d states of bank %0d probe in the older step, spread state %0d of bank %0d probes in the newer step, which holds %0d states of bank %0d",
              older_name, tag.name, older_banks[b], b, tokens[k], env.sizes.bank_of(tokens[k]),
              held, b);
        end
      end
      pairs += crossed;
      crowded += crowd;
      older_banks = probe_banks;
      older_name = tag.attr_names.size() > 0 ?
          $sformatf("%s %s='%s'", tag.name, tag.attr_names[0], tag.attr_values[0]) : tag.name;

      void'(env.image.step(open[$].states, sym, satisfied, next.states));
      if (!tag.empty) open.push_back(next);
    end
  endfunction

  // Send the two documents of the case in one packing, and the ordinary document after them
  // unless the pass is the case's own dense one
  function void send_case(string title, string pass, int style, bit with_ordinary);
    int want[$];
    foreach (case_docs[d]) begin
      string label = $sformatf("%s, document %0d, %s", title, d + 1, pass);
      sender.want_ids(case_wants[d], want);
      if (style < 4) void'(sender.send_want(case_docs[d], label, want, style));
      else sender.send_random(case_docs[d], label, want);
    end
    if (!with_ordinary) return;
    sender.want_ids(ordinary_want, want);
    if (style < 4)
      void'(sender.send_want(ordinary, $sformatf("%s, ordinary document, %s", title, pass), want,
                             style));
    else sender.send_random(ordinary, $sformatf("%s, ordinary document, %s", title, pass), want);
  endfunction

  // Load the set with one numbering, check the image and the crossing, and send the case in
  // the given passes: 0 dense, 1 to 3 the other packings, 4 random beats with output
  // backpressure, 5 dense beats with output backpressure
  task one_case(int desc_bank, int spread_bank, int passes[$]);
    string pass_names[6] = '{"dense beats", "one byte a beat", "a beat per tag", "random holes",
                             "random beats with output backpressure",
                             "dense beats with output backpressure"};
    string title = $sformatf("descendant states in bank %0d, spread state in bank %0d",
                             env.sizes.bank_of(desc_states[0] - 1 + desc_bank),
                             env.sizes.bank_of(spread_base() + spread_bank));
    gx_query queries[$];
    int numbers[string];
    int spread_state;
    string best;
    int pairs;
    int crowded;

    // Compile with the given numbers and load
    sender.parse_set(paths, queries);
    numbering(desc_bank, spread_bank, numbers, spread_state);
    env.compiler.given_symbols = '{"d": 1, "c": 2, "zz": 3, "p": 4};
    env.compiler.given_numbers = numbers;
    env.compiler.given_spread_first = spread_base();
    env.load_queries(queries);
    env.compiler.given_symbols.delete();
    env.compiler.given_numbers.delete();
    env.compiler.given_spread_first = -1;
    check_image(title, numbers, spread_state);

    // The first document must hold a crowded crossing step pair
    crossings(case_docs[0], pairs, crowded, best);
    $display("[%0d] %s: document 1 holds %0d crossing step pairs, %0d crowded%s%s", env.ctl.cycle,
             title, pairs, crowded, crowded > 0 ? ", most crowded " : "", best);
    if (crowded == 0) fail($sformatf("%s: document 1 holds no crowded crossing step pair", title));

    // Send the case in each pass
    foreach (passes[i]) begin
      int pass = passes[i];
      env.driver.set_stimulus(0, 0, 0, 0);
      env.monitor.backpressure_percent = 0;
      if (pass == 4) begin
        env.driver.set_stimulus(30, 30, 10, 50);
        env.monitor.backpressure_percent = 40;
      end
      if (pass == 5) env.monitor.backpressure_percent = 70;
      send_case(title, pass_names[pass], pass == 5 ? 0 : pass, pass != 0);
      env.wait_results();
      progress_line($sformatf("%s, %s", title, pass_names[pass]));
    end
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
  endtask

  // Run the case as numbered and then each variant, or with +GX_CASE=n only the case (0) or
  // variant n. Every variant keeps the descendant states out of bank 3, which holds /d//c.
  task all_cases();
    int variants[6][2] = '{'{0, 1}, '{2, 0}, '{4, 3}, '{5, 4}, '{6, 1}, '{7, 5}};
    bit arranged[int];
    int only = -1;
    void'($value$plusargs("GX_CASE=%d", only));
    env.scoreboard.print_limit = 64;

    // The case as numbered, dense and then in every other pacing
    if (only <= 0) one_case(1, 0, '{0, 1, 2, 3, 4, 5});
    arranged[env.sizes.bank_of(desc_states[0]) * 64 + env.sizes.bank_of(spread_base())] = 1;

    // The same shape with the crossing in other banks. The small build's two banks leave only
    // one other arrangement, and variants that repeat one or share a bank are skipped there.
    foreach (variants[v]) begin
      int desc_bank = env.sizes.bank_of(desc_states[0] - 1 + variants[v][0]);
      int spread_bank = env.sizes.bank_of(spread_base() + variants[v][1]);
      if (only > 0 && only != v + 1) continue;
      if (desc_bank == spread_bank || arranged.exists(desc_bank * 64 + spread_bank)) continue;
      arranged[desc_bank * 64 + spread_bank] = 1;
      one_case(variants[v][0], variants[v][1], '{0, 4});
    end

    // The case as numbered again after the variants
    if (only < 0) one_case(1, 0, '{0});
  endtask
endclass
