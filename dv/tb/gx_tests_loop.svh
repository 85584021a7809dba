// Step loop, lane and ingress tests

class gx_loop_tests;
  gx_env env;

  // Parent set sizes of the start tags sent, for comparison with the step monitor
  int want_step_states[$];
  string want_step_labels[$];
  int step_mismatches;
  int late_shown;
  bit watching;
  bit watcher_started;

  // Late steps seen while a deliberately corrupted image was loaded
  int late_in_fault;

  // Cycles and parent sets of the steps reported since start_steps
  int seen_cycles[$];
  int seen_states[$];

  function new(gx_env env);
    this.env = env;
  endfunction

  static task dispatch(gx_env env, string name);
    gx_loop_tests tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "loop_lanes": lanes();
      "loop_overlap": overlap();
      "loop_exception": exception();
      "loop_end": long_step_end();
      "loop_reset": reset_in_step();
      "loop_review": review();
      "ingress_drain": ingress_drain();
      "ingress_rate": ingress_rate();
      "ingress_gap": ingress_gap();
      default: env.scoreboard.note_failure($sformatf("no loop test named %s", name));
    endcase
    check_progress(name);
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

  // Compile and load with one numbering of the states
  task load(gx_query queries[$], string numbering);
    string previous = env.compiler.numbering;
    env.compiler.numbering = numbering;
    env.load_queries(queries);
    env.compiler.numbering = previous;
  endtask

  // Send a document with an expected result of our own, bypassing the model
  function gx_doc_item send_expected(gx_bytes_t doc, string label, gx_result expected);
    gx_doc_item item = new();
    item.index = env.doc_count++;
    item.label = label;
    item.bytes = doc;
    item.expected = expected;
    env.status_count[expected.status]++;
    env.scoreboard.expect_doc(item);
    env.driver.queue_doc(item);
    return item;
  endfunction

  // Check the model's status and code against the one the construction gives
  function void want_status(gx_doc_item item, int status, int field);
    if (item.expected.status != status || (status != GX_OK && item.expected.field != field))
      fail($sformatf("model on %s: %s, the construction gives status %0d code %0d", item.label,
                     item.expected.to_string(), status, field));
  endfunction

  // Step monitor

  // Parent set sizes of every start tag of a well-formed document, from the compiler's counter
  function void count_steps(gx_bytes_t doc, string label = "");
    gx_tag_event tags[$];
    int sets[$][$];
    int root_set[$];
    root_set.push_back(env.compiler.start_state());
    sets.push_back(root_set);
    env.image.reader.read(doc, tags);
    foreach (tags[i]) begin
      if (tags[i].is_end) begin
        if (sets.size() > 1) void'(sets.pop_back());
      end else begin
        int next[$];
        want_step_states.push_back(sets[$].size());
        want_step_labels.push_back($sformatf("%s, <%s> at offset %0d, level %0d", label,
                                             tags[i].name, tags[i].offset, sets.size()));
        env.compiler.next_set(sets[$], tags[i].name, tags[i].attr_names, tags[i].attr_values,
                              tags[i].empty, next);
        if (!tags[i].empty) sets.push_back(next);
      end
    end
  endfunction

  task watch_steps();
    forever begin
      @(posedge env.ctl.clk);
      if (watching && env.progress.connected === 1'b1 && env.progress.step_done === 1'b1) begin
        if (want_step_states.size() == 0) begin
          step_mismatches++;
          fail("step monitor reports a step with none expected");
        end else begin
          int want = want_step_states.pop_front();
          string label = want_step_labels.pop_front();
          int took = int'(env.progress.step_cycles);
          seen_cycles.push_back(took);
          seen_states.push_back(int'(env.progress.step_states));
          if (took > int'(env.progress.step_states) + 16 && late_shown < 12) begin
            late_shown++;
            $display("late step: %s, parent set %0d, %0d cycles against a bound of %0d", label,
                     env.progress.step_states, took, env.progress.step_states + 16);
          end
          if (int'(env.progress.step_states) != want) begin
            step_mismatches++;
            fail($sformatf("step monitor: parent set of %0d states, the counter gives %0d",
                           env.progress.step_states, want));
          end
        end
      end
    end
  endtask

  // Compare the step monitor with the counter on the documents sent until stop_steps
  task start_steps();
    want_step_states.delete();
    want_step_labels.delete();
    seen_cycles.delete();
    seen_states.delete();
    step_mismatches = 0;
    watching = env.progress.connected === 1'b1;
    if (!watching) $display("progress: the design's step monitor is not connected");
    if (!watcher_started) begin
      watcher_started = 1;
      fork
        watch_steps();
      join_none
    end
  endtask

  task stop_steps(string label);
    env.wait_results();
    repeat (4) @(posedge env.ctl.clk);
    if (!watching) return;
    watching = 0;
    $display("progress: %s, %0d steps compared with the counter, %0d differ, %0d not reported",
             label, env.steps_seen, step_mismatches, want_step_states.size());
    if (want_step_states.size() > 0)
      fail($sformatf("%s: %0d steps never reported by the step monitor", label,
                     want_step_states.size()));
    want_step_states.delete();
    want_step_labels.delete();
  endtask

  // Every step of the test within its parent set plus 16 cycles
  function void check_progress(string name);
    if (env.progress.connected !== 1'b1) begin
      $display("progress: the design's step monitor is not connected, the bound is not checked");
      return;
    end
    $display("progress: %0d steps, %0d over their active-state count plus 16, worst slack %0d",
             env.steps_seen, env.steps_late, env.worst_step_slack);
    if (late_in_fault > 0)
      $display("progress: %0d of the late steps ran on the corrupted image, whose probes walk up to the chain limit, and are not counted",
               late_in_fault);
    if (env.steps_late - late_in_fault > 0)
      env.scoreboard.note_miss("progress", $sformatf(
                               "%s: %0d of %0d steps over their active-state count plus 16",
                               name, env.steps_late - late_in_fault, env.steps_seen));
  endfunction

  // Query sets and documents with large steps

  // Queries //t<i>//c and //c. Under <r><t0>...<t<k-1>> the parent set of a child holds the
  // descendant states of the first k - 1 t, the root's descendant state and the last t, k + 1
  // states
  function void chain_set(int k, output gx_query queries[$]);
    string paths[$];
    for (int i = 0; i < k; i++) paths.push_back($sformatf("//t%0d//c", i));
    paths.push_back("//c");
    parse_set(paths, queries);
  endfunction

  function string chain_open(int k);
    string text = "<r>";
    for (int i = 0; i < k; i++) text = {text, $sformatf("<t%0d>", i)};
    return text;
  endfunction

  function string chain_close(int k);
    string text = "";
    for (int i = k - 1; i >= 0; i--) text = {text, $sformatf("</t%0d>", i)};
    return {text, "</r>"};
  endfunction

  function string repeat_text(string text, int count);
    string out = "";
    repeat (count) out = {out, text};
    return out;
  endfunction

  // Queries /r[@a<j>='1']//c and /*[@a<j>='1']/c for j below n, and /r/e: <r> with n such
  // attributes gives each child a parent set of 2n + 1 states
  function void fan_set(int n, output gx_query queries[$]);
    string paths[$];
    for (int j = 0; j < n; j++) paths.push_back($sformatf("/r[@a%0d='1']//c", j));
    for (int j = 0; j < n; j++) paths.push_back($sformatf("/*[@a%0d='1']/c", j));
    paths.push_back("/r/e");
    parse_set(paths, queries);
  endfunction

  function string fan_root(int n);
    string text = "<r";
    for (int j = 0; j < n; j++) text = {text, $sformatf(" a%0d='1'", j)};
    return {text, ">"};
  endfunction

  // Deepest chain whose sets stay within the active-state entries, k (k + 3) / 2 + 2 of them
  function int chain_depth();
    return env.small_build ? 40 : 120;
  endfunction

  // Print the lane load of the largest step since the last clear
  function void lane_line(string label);
    $display("lanes: %s, largest step of %0d states holds %s per lane, busiest lane %.3f of an even split over %0d steps",
             label, env.image.largest_step, env.image.lane_text(env.image.largest_step_lanes),
             env.image.lane_even_sum > 0 ?
                 real'(env.image.lane_busiest_sum) / real'(env.image.lane_even_sum) : 0.0,
             env.image.lane_steps);
  endfunction

  // (a) and (b): a large step in one lane, then split evenly over the lanes
  task lanes();
    int k = chain_depth();
    gx_query queries[$];
    string numberings[$] = '{"one_lane", "in_order", "spread"};
    chain_set(k, queries);
    start_steps();
    foreach (numberings[n]) begin
      string text = {chain_open(k), repeat_text("<c/>", 24), chain_close(k)};
      gx_bytes_t doc = gx_string_bytes(text);
      gx_doc_item item;
      int busiest = 0;
      int even;
      load(queries, numberings[n]);
      env.image.clear_lane_figures();
      if (watching) count_steps(doc, $sformatf("%0d nested t and 24 c, %s", k, numberings[n]));
      item = env.send(doc, $sformatf("%0d nested t and 24 c, %s", k, numberings[n]));
      want_status(item, GX_OK, 0);
      lane_line(numberings[n]);
      foreach (env.image.largest_step_lanes[b])
        if (env.image.largest_step_lanes[b] > busiest) busiest = env.image.largest_step_lanes[b];
      even = (env.image.largest_step + env.sizes.nfa_banks - 1) / env.sizes.nfa_banks;
      if (env.image.largest_step != k + 1)
        fail($sformatf("%s: largest step of %0d states, the construction gives %0d",
                       numberings[n], env.image.largest_step, k + 1));
      if (numberings[n] == "one_lane" && busiest != env.image.largest_step)
        fail($sformatf("one_lane: the largest step spreads over the lanes (%s)",
                       env.image.lane_text(env.image.largest_step_lanes)));
      if (numberings[n] == "in_order" && busiest > even + 1)
        fail($sformatf("in_order: the largest step is not split evenly (%s)",
                       env.image.lane_text(env.image.largest_step_lanes)));

      env.wait_results();
      progress_line($sformatf("nested chain, %s", numberings[n]));
    end
    begin
      gx_query fan[$];
      fan_set(32, fan);
      foreach (numberings[n]) begin
        string text = {fan_root(32), repeat_text("<c/>", 24), "<e/></r>"};
        gx_bytes_t doc = gx_string_bytes(text);
        gx_doc_item item;
        load(fan, numberings[n]);
        env.image.clear_lane_figures();
        if (watching) count_steps(doc, $sformatf("root with 32 attributes and 24 c, %s", numberings[n]));
        item = env.send(doc, $sformatf("root with 32 attributes and 24 c, %s", numberings[n]));
        want_status(item, GX_OK, 0);
        lane_line({"fan of 65, ", numberings[n]});
        if (env.image.largest_step != 65)
          fail($sformatf("fan: largest step of %0d states, the construction gives 65",
                         env.image.largest_step));
        env.wait_results();
      end
    end
    stop_steps("lanes");
  endtask

  // (c) and (d): ACTIVE and TABLE raised between sibling steps
  task overlap();
    active_between_siblings();
    table_between_siblings();
  endtask

  // Nest t elements until the next one would pass the active-state entries
  task active_between_siblings();
    int k = env.small_build ? 24 : 64;
    int capacity = env.sizes.active;
    int used = 1;
    int level = 0;
    int parent[$];
    string names[$];
    string open_text = "<r>";
    string close_text = "</r>";
    string over_name;
    gx_query queries[$];
    string numberings[$] = '{"spread", "one_lane"};
    chain_set(k, queries);
    foreach (numberings[n]) begin
      load(queries, numberings[n]);
      used = 1;
      names.delete();
      parent.delete();
      parent.push_back(env.compiler.start_state());
      begin
        string none[$];
        int next[$];
        env.compiler.next_set(parent, "r", none, none, 0, next);
        used += next.size();
        parent = next;
      end
      open_text = "<r>";
      close_text = "</r>";
      over_name = "";
      for (level = 0; level < env.sizes.depth - 3; level++) begin
        string none[$];
        int next[$];
        string name = $sformatf("t%0d", level % k);
        env.compiler.next_set(parent, name, none, none, 0, next);
        if (used + next.size() > capacity) begin
          over_name = name;
          break;
        end
        used += next.size();
        parent = next;
        open_text = {open_text, "<", name, ">"};
        close_text = {"</", name, ">", close_text};
      end
      if (over_name == "") begin
        fail($sformatf("no nesting within the depth passes the %0d entries", capacity));
        return;
      end
      $display("active: %0d levels use %0d of %0d entries, %s adds %0d", level + 1, used, capacity,
               over_name, parent.size());
      begin
        string siblings = repeat_text("<c/>", 6);
        string text = {open_text, siblings, "<", over_name, ">", siblings, "</", over_name, ">",
                       close_text};
        gx_doc_item item = env.send(gx_string_bytes(text), $sformatf(
                                    "ACTIVE between sibling steps, %s", numberings[n]));
        want_status(item, GX_OVERFLOW, 5);
        if (item.expected.offset != open_text.len() + siblings.len() + over_name.len() + 1)
          fail($sformatf("model gives ACTIVE at %0d, the construction at %0d",
                         item.expected.offset,
                         open_text.len() + siblings.len() + over_name.len() + 1));
        item = env.send(gx_string_bytes({open_text, siblings, close_text}), $sformatf(
                        "the entries one short, %s", numberings[n]));
        want_status(item, GX_OK, 0);
      end
      env.wait_results();
      progress_line($sformatf("ACTIVE between siblings, %s", numberings[n]));
    end
  endtask

  // Set the overflow bit of the 64 buckets from the home of one probe of the element g, so
  // that only that start tag faults while the sibling steps around it run
  task table_between_siblings();
    int k = env.small_build ? 20 : 40;
    gx_query queries[$];
    gx_tbl_entry_t corrupted[$];
    string gname = "";
    string text;
    int want_offset;
    gx_result from_image;
    int resp;
    for (int attempt = 0; attempt < 20 && gname == ""; attempt++) begin
      string paths[$];
      string name = $sformatf("g%0d", attempt);
      int victim;
      int sym;
      bit [31:0] c;
      int home;
      int bank;
      bit hit[int];
      for (int i = 0; i < k; i++) paths.push_back($sformatf("//t%0d//c", i));
      paths.push_back($sformatf("//t0//%s", name));
      parse_set(paths, queries);
      load(queries, "spread");

      // The descendant state of //t0 probes on g
      victim = env.compiler.root.desc_child.children["2 t0"].desc_child.number;
      sym = env.compiler.symbol_of[name];
      c = gx_crc32c(gx_trans_key_bytes(victim, sym));
      home = c & (env.sizes.trans_buckets - 1);
      bank = env.sizes.bank_of(victim);
      for (int hop = 0; hop < env.sizes.chain_limit; hop++)
        hit[env.sizes.trans_address(bank, (home + hop) % env.sizes.trans_buckets)] = 1;
      corrupted.delete();
      foreach (env.compiler.entries[i]) begin
        gx_tbl_entry_t e = env.compiler.entries[i];
        if (e.sel == GX_SEL_TRANS && hit.exists(e.addr)) e.data[env.sizes.trans_overflow_bit] = 1;
        corrupted.push_back(e);
      end
      text = {chain_open(k), repeat_text("<c/>", 6), "<", name, "/>", repeat_text("<c/>", 6),
              chain_close(k)};
      want_offset = chain_open(k).len() + 24 + name.len() + 2;
      env.image.load(corrupted, env.compiler.start_state(), env.compiler.accept_count);
      from_image = env.image.run(gx_string_bytes(text));
      if (from_image.status == GX_OVERFLOW && from_image.field == 6 &&
          from_image.offset == want_offset) begin
        gname = name;
        env.drain();
        foreach (corrupted[i]) begin
          if (corrupted[i].sel == GX_SEL_TRANS && hit.exists(corrupted[i].addr)) begin
            env.axil.write_entry(corrupted[i], resp);
            env.axil.written[(longint'(corrupted[i].sel)<<32)|longint'(corrupted[i].addr)] =
                corrupted[i].data;
            if (resp != GX_RESP_OKAY) fail($sformatf("corrupting write got response %0d", resp));
          end
        end
        env.write_reg('h118, 0, GX_RESP_OKAY, "CNT_TABLE_FAULTS");
        env.enable();
        $display("[%0d] overflow bits set on the 64 buckets from bucket %0d of bank %0d, probe of state %0d on %s",
                 env.ctl.cycle, home, bank, victim, name);
      end
    end
    if (gname == "") begin
      fail("no element name gives a fault on its own start tag alone");
      env.load_queries(queries);
      return;
    end
    begin
      gx_result want = new();
      gx_result ok = new();
      int late_before = env.steps_late;
      gx_bytes_t clean = gx_string_bytes({chain_open(k), repeat_text("<c/>", 6), chain_close(k)});
      want.status = GX_OVERFLOW;
      want.field  = 6;
      want.offset = want_offset;
      void'(send_expected(gx_string_bytes(text), "TABLE between sibling steps", want));
      ok = env.image.run(clean);
      if (ok.status != GX_OK) fail($sformatf("image simulator on the clean document: %s",
                                             ok.to_string()));
      void'(send_expected(clean, "sibling steps after the fault", ok));
      env.wait_results();
      repeat (4) @(posedge env.ctl.clk);
      late_in_fault += env.steps_late - late_before;
      env.check_reg('h118, 1, "CNT_TABLE_FAULTS");
    end

    // Reload the image and check the same document
    env.load_queries(queries);
    begin
      gx_doc_item item = env.send(gx_string_bytes(text), "the same document after the reload");
      want_status(item, GX_OK, 0);
    end
    env.wait_results();
    progress_line("TABLE between siblings");
  endtask

  // (e): lexer violations while large steps are queued ahead of them
  task exception();
    int k = env.small_build ? 24 : 64;
    gx_query queries[$];
    string violations[$] = '{"\\xFF", "<c a='<'/>", "</x>", "&bogus;"};
    int codes[4] = '{1, 6, 12, 10};
    chain_set(k, queries);
    load(queries, "one_lane");
    foreach (violations[v]) begin
      gx_bytes_t doc = gx_string_bytes({chain_open(k), repeat_text("<c/>", 8)});
      gx_bytes_t bad = gx_unescape(violations[v]);
      gx_bytes_t tail = gx_string_bytes({repeat_text("<c/>", 8), chain_close(k)});
      gx_doc_item item;
      foreach (bad[i]) doc.push_back(bad[i]);
      foreach (tail[i]) doc.push_back(tail[i]);
      item = env.send(doc, $sformatf("violation %s after eight queued steps", violations[v]));
      want_status(item, GX_MALFORMED, codes[v]);
      item = env.send(gx_string_bytes({chain_open(k), "<c/>", chain_close(k)}), "good after it");
      want_status(item, GX_OK, 0);
    end
    env.wait_results();
    progress_line("violations behind queued steps");
  endtask

  // (f): the document ends four bytes after its largest step
  task long_step_end();
    gx_query queries[$];
    string numberings[$] = '{"one_lane", "spread"};
    string texts[$] = '{"<c/></r>", "", "</r>"};
    string labels[$] = '{"end after a step of 65 states", "end after 13 steps of 65 states",
                         "end right after the root"};
    texts[1] = {repeat_text("<c/>", 12), "<e/></r>"};
    fan_set(32, queries);
    start_steps();
    foreach (numberings[n]) begin
      load(queries, numberings[n]);
      env.driver.set_stimulus(0, 0, 0, 0);
      env.monitor.backpressure_percent = 0;
      foreach (texts[t]) begin
        gx_bytes_t doc = gx_string_bytes({fan_root(32), texts[t]});
        string label = $sformatf("%s, %s", labels[t], numberings[n]);
        gx_doc_item item;
        if (watching) count_steps(doc, label);
        item = env.send(doc, label);
        want_status(item, GX_OK, 0);
        env.wait_results();
      end
      $display("latency: %s, worst %0d cycles from the last beat to the header", numberings[n],
               env.scoreboard.worst_latency);
    end
    stop_steps("document ends after long steps");
    progress_line("document ends after long steps");
  endtask

  // (g): reset while a long step runs, then a checked document
  task reset_in_step();
    gx_query queries[$];
    gx_bytes_t doc;
    gx_doc_item item;
    longint unsigned sent_before;
    fan_set(32, queries);
    load(queries, "one_lane");
    doc = gx_string_bytes({fan_root(32), repeat_text("<c/>", 60), "</r>"});
    env.driver.set_stimulus(0, 0, 0, 0);
    sent_before = env.driver.bytes_sent;
    item = env.send(doc, "cut by reset");
    while (env.driver.bytes_sent < sent_before + fan_root(32).len() + 40) @(posedge env.ctl.clk);
    repeat (3) @(posedge env.ctl.clk);

    // Pulse rst_n at a falling edge, as the checkers' reset properties need
    @(negedge env.ctl.clk);
    $display("[%0d] reset with %0d bytes of the document taken", env.ctl.cycle,
             env.driver.bytes_sent - sent_before);
    env.ctl.rst_n <= 1'b0;
    env.driver.idle_bus();
    env.axil.idle_bus();
    @(posedge env.ctl.clk);
    env.scoreboard.restart();
    repeat (9) @(posedge env.ctl.clk);
    env.ctl.rst_n <= 1'b1;
    @(posedge env.ctl.clk);
    env.axil.forget_stage();
    env.doc_limit = 16777216;
    env.model.doc_limit = 16777216;
    while (env.driver.busy) @(posedge env.ctl.clk);
    env.wait_ready();

    // Write the image registers again, the tables kept their contents
    load(queries, "one_lane");
    item = env.send(doc, "the same document after the reset");
    want_status(item, GX_OK, 0);
    void'(env.send(gx_string_bytes({fan_root(32), "<e/></r>"}), "a short one after it"));
    env.wait_results();
    progress_line("reset in a long step");
  endtask

  // The review cases that need the step monitor or a computed run
  task review();
    parent_keeps_few();
    heavy_dedup();
    root_fan();
    sibling_after_fan();
    if (!env.small_build) segments_at_capacity();
    else $display("the segment capacity case runs in the large build only");
  endtask

  // Check one step reported since start_steps against its parent set and bound
  function void check_step(int index, int states, string label);
    if (env.progress.connected !== 1'b1) begin
      fail($sformatf("%s: the step monitor is not connected, so the step cannot be timed", label));
      return;
    end
    if (seen_cycles.size() <= index) begin
      fail($sformatf("%s: step %0d never reported", label, index));
      return;
    end
    $display("review: %s, parent set %0d, %0d cycles against a bound of %0d", label,
             seen_states[index], seen_cycles[index], states + 16);
    if (seen_states[index] != states)
      fail($sformatf("%s: parent set of %0d states, the construction gives %0d", label,
                     seen_states[index], states));
    else if (seen_cycles[index] > states + 16)
      env.scoreboard.note_miss("progress", $sformatf("%s: %0d cycles against a bound of %0d",
                                                     label, seen_cycles[index], states + 16));
  endfunction

  // Print the probes of a document, the buckets they read and their longest walks
  function void lookup_line(gx_bytes_t doc, string label);
    gx_result r = env.image.run(doc);
    $display("review: %s, %0d probes read %0d buckets, %0d in their longest walks, %0d spread states from %0d",
             label, env.image.probes, env.image.probe_buckets, env.image.probe_depth,
             env.compiler.spread_count, env.compiler.spread_first);
  endfunction

  // One parent state with 32 satisfied predicates and 65 targets at the root
  task root_fan();
    gx_query queries[$];
    gx_bytes_t doc = gx_string_bytes({fan_root(32), "<c/><e/></r>"});
    gx_doc_item item;
    string names[$];
    string values[$];
    int parent[$];
    int next[$];
    fan_set(32, queries);
    start_steps();
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    for (int j = 0; j < 32; j++) begin
      names.push_back($sformatf("a%0d", j));
      values.push_back("1");
    end
    parent.push_back(env.compiler.start_state());
    env.compiler.next_set(parent, "r", names, values, 0, next);
    $display("review: the root step yields %0d states, %0d spread states in the image",
             next.size(), env.compiler.spread_count);
    if (next.size() != 65) fail($sformatf("the root step yields %0d states, the case needs 65",
                                          next.size()));
    lookup_line(doc, "root step with 32 satisfied predicates");
    if (watching) count_steps(doc, "root step with 32 satisfied predicates");
    item = env.send(doc, "root step with 32 satisfied predicates");
    want_status(item, GX_OK, 0);
    stop_steps("root step with 32 satisfied predicates");
    check_step(0, 1, "root step with 32 satisfied predicates");
    progress_line("root step with 32 satisfied predicates");
  endtask

  // A sibling with one parent state behind a step of 96 predicated targets, 64 of them new
  task sibling_after_fan();
    string paths[$];
    gx_query queries[$];
    string x = "<x";
    gx_bytes_t doc;
    gx_doc_item item;
    for (int i = 1; i <= 32; i++) begin
      paths.push_back($sformatf("/r/a/x[@p%0d='1']", i));
      paths.push_back($sformatf("/r/a//x[@p%0d='1']", i));
      x = {x, $sformatf(" p%0d='1'", i)};
    end
    paths.push_back("/r/s");
    parse_set(paths, queries);
    doc = gx_string_bytes({"<r><a>", x, "/></a><s/></r>"});
    start_steps();
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    lookup_line(doc, "s after x with 32 predicates");
    if (watching) count_steps(doc, "s after x with 32 predicates");
    item = env.send(doc, "s after x with 32 predicates");
    want_status(item, GX_OK, 0);
    if (item.expected.ids.size() != 65)
      fail($sformatf("model gives %0d IDs, the construction 65", item.expected.ids.size()));
    stop_steps("s after x with 32 predicates");
    check_step(2, 1, "x with 32 predicates");
    check_step(3, 1, "s after x");
    progress_line("s after x with 32 predicates");
  endtask

  // An element with a parent set of 129 states keeps 12, and its first child steps 12
  task parent_keeps_few();
    string paths[$];
    gx_query queries[$];
    string text = "<r>";
    string close_text = "</r>";
    string w = "<w";
    gx_bytes_t doc;
    gx_doc_item item;
    for (int i = 0; i < 11; i++) begin
      for (int j = 0; j < 11; j++) begin
        if (i == 10 && j >= 7) continue;
        paths.push_back($sformatf("//t%0d//w[@k%0d='v']", i, j));
      end
    end
    parse_set(paths, queries);
    for (int i = 0; i < 11; i++) begin
      text = {text, $sformatf("<t%0d>", i)};
      close_text = {$sformatf("</t%0d>", i), close_text};
    end
    for (int j = 0; j < 11; j++) w = {w, $sformatf(" k%0d='v'", j)};
    doc = gx_string_bytes({text, w, "><x><y/><y/></x></w>", close_text});
    start_steps();
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    if (watching) count_steps(doc, "a parent of 129 states keeping 12");
    begin
      gx_tag_event tags[$];
      int sets[$][$];
      int root_set[$];
      root_set.push_back(env.compiler.start_state());
      sets.push_back(root_set);
      env.image.reader.read(doc, tags);
      foreach (tags[i]) begin
        if (tags[i].is_end) begin
          void'(sets.pop_back());
        end else begin
          int next[$];
          env.compiler.next_set(sets[$], tags[i].name, tags[i].attr_names, tags[i].attr_values,
                                tags[i].empty, next);
          if (tags[i].name == "x")
            $display("review: x steps %0d states and keeps %0d", sets[$].size(), next.size());
          if (tags[i].name == "x" && (sets[$].size() != 129 || next.size() != 12))
            fail($sformatf("x steps %0d states and keeps %0d, the case needs 129 and 12",
                           sets[$].size(), next.size()));
          if (!tags[i].empty) sets.push_back(next);
        end
      end
    end
    item = env.send(doc, "a parent of 129 states keeping 12, then its first child");
    want_status(item, GX_OK, 0);
    stop_steps("parent of 129 keeping 12");
    progress_line("parent of 129 keeping 12");
  endtask

  // Three self-loop parents with five marked targets each on one start tag
  task heavy_dedup();
    string paths[$];
    gx_query queries[$];
    string w = "<w";
    gx_bytes_t doc;
    gx_doc_item item;
    string prefixes[$] = '{"/r", "/r/s", "/r/s/u"};
    foreach (prefixes[p])
      for (int j = 0; j < 5; j++) paths.push_back($sformatf("%s//w[@k%0d='v']", prefixes[p], j));
    parse_set(paths, queries);
    for (int j = 0; j < 5; j++) w = {w, $sformatf(" k%0d='v'", j)};
    doc = gx_string_bytes({"<r><s><u><x>", w, "/>", w, "/></x></u></s></r>"});
    start_steps();
    load(queries, "spread");
    if (watching) count_steps(doc, "three parents with five marked targets each");
    item = env.send(doc, "three parents with five marked targets each");
    want_status(item, GX_OK, 0);
    if (item.expected.ids.size() != 15)
      fail($sformatf("model gives %0d IDs, the construction 15", item.expected.ids.size()));
    stop_steps("heavy fan-out dedup");
    progress_line("heavy fan-out dedup");
  endtask

  // The segment case's query set at the active-state entries exactly, with padded words. Its
  // sets stop at 33 states, which 253 levels cannot bring to the entries, so the //a chain is
  // lengthened until a run of a and then of u fills them exactly
  task segments_at_capacity();
    gx_query queries[$];
    int capacity = env.sizes.active;
    int depth = env.sizes.depth;
    int run_a = -1;
    int run_u = -1;
    int chain = 16;
    string err;
    for (chain = 16; chain <= 32 && run_a < 0; chain += 4) begin
      string paths[$];
      string none[$];
      int parent[$];
      int next[$];
      int used = 1;
      for (int k = 1; k <= chain; k++) begin
        string p;
        p = "";
        repeat (k) p = {p, "//a"};
        paths.push_back(p);
      end
      paths.push_back("//a/*");
      paths.push_back("//c");
      paths.push_back("/r/b");
      parse_set(paths, queries);
      if (!env.compiler.compile(queries, err)) $fatal(1, "segment set refused: %s", err);
      parent.push_back(env.compiler.start_state());
      env.compiler.next_set(parent, "r", none, none, 0, next);
      used += next.size();
      parent = next;
      for (int a = 1; a < depth - 2 && run_a < 0; a++) begin
        int tail[$];
        int tail_used;
        env.compiler.next_set(parent, "a", none, none, 0, next);
        used += next.size();
        parent = next;
        if (used > capacity) break;
        tail = parent;
        tail_used = used;
        for (int u = 1; a + u < depth - 2; u++) begin
          env.compiler.next_set(tail, "u", none, none, 0, next);
          tail_used += next.size();
          tail = next;
          if (tail_used == capacity && a >= chain) begin
            run_a = a;
            run_u = u;
            break;
          end
          if (tail_used > capacity) break;
        end
      end
      if (run_a < 0) $display("segments: a chain of %0d //a steps cannot fill the entries exactly", chain);
    end
    if (run_a < 0) begin
      fail("no run of a and u fills the entries exactly");
      return;
    end
    load(queries, "spread");

    // Count the padded words of the open sets at that point
    begin
      string none[$];
      int parent[$];
      int next[$];
      int words = 1;
      int padded = 0;
      string names[$];
      string open_text = "<r>";
      string close_text = "</r>";
      names.push_back("r");
      repeat (run_a) names.push_back("a");
      repeat (run_u) names.push_back("u");
      parent.push_back(env.compiler.start_state());
      foreach (names[i]) begin
        env.compiler.next_set(parent, names[i], none, none, 0, next);
        words += (next.size() + env.sizes.word_states - 1) / env.sizes.word_states;
        if (next.size() % env.sizes.word_states != 0) padded++;
        parent = next;
        if (i > 0) begin
          open_text = {open_text, "<", names[i], ">"};
          close_text = {"</", names[i], ">", close_text};
        end
      end
      $display(
          "segments: a chain of %0d //a steps, %0d a and %0d u fill the %0d entries exactly; %0d of %0d sets padded, %0d words of %0d states, %0d without the padding",
          chain - 4, run_a, run_u, capacity, padded, names.size(), words, env.sizes.word_states,
          capacity / env.sizes.word_states);
      begin
        gx_doc_item item;
        item = env.send(gx_string_bytes({open_text, "<c/>", close_text}),
                        "segment set at the entries exactly");
        want_status(item, GX_OK, 0);
        item = env.send(gx_string_bytes({open_text, "<u></u>", close_text}),
                        "segment set one level past the entries");
        want_status(item, GX_OVERFLOW, 5);
        item = env.send(gx_string_bytes({open_text, "<c/>", close_text}),
                        "segment set exactly, again");
        want_status(item, GX_OK, 0);
      end
    end
    env.wait_results();
    progress_line("segments at the entries");
  endtask

  // Ingress and drain

  task read_status(output bit [31:0] status, output longint unsigned at);
    int resp;
    env.axil.read(GX_REG_STATUS, status, resp);
    at = env.ctl.cycle;
    if (resp != GX_RESP_OKAY) fail($sformatf("STATUS read got response %0d", resp));
  endtask

  task ingress_drain();
    drain_in_pause();
    drain_with_results_owed();
  endtask

  // DRAIN written while the source pauses inside a document
  task drain_in_pause();
    gx_query queries[$];
    gx_bytes_t doc;
    gx_doc_item first;
    gx_doc_item second;
    bit [31:0] status;
    longint unsigned at;
    chain_set(8, queries);
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    doc = gx_string_bytes({chain_open(8), repeat_text("<c/>", 40), chain_close(8)});
    first = env.send(doc, "paused document");
    first.pause_at = doc.size() / 2;
    first.pause_cycles = 300;
    while (!first.paused) @(posedge env.ctl.clk);
    env.write_reg(GX_REG_CTRL, 3, GX_RESP_OKAY, "CTRL");
    read_status(status, at);
    if (status[0] || status[2])
      fail($sformatf("STATUS 0x%0h with DRAIN set inside a paused document", status));
    second = env.send(gx_string_bytes("<r><c/></r>"), "document offered during the drain");
    while (!first.sent) @(posedge env.ctl.clk);
    repeat (200) @(posedge env.ctl.clk);
    if (second.first_cycle != 0)
      fail($sformatf("a beat of the next document was taken at cycle %0d during the drain",
                     second.first_cycle));
    read_status(status, at);
    if (!status[0]) fail($sformatf("STATUS 0x%0h 200 cycles after the drained document", status));
    if (env.scoreboard.outstanding() != 1)
      fail($sformatf("%0d results owed after the paused document", env.scoreboard.outstanding()));
    env.enable();
    env.wait_results();
    progress_line("DRAIN inside a paused document");
  endtask

  // DRAINED must rise after the last result word, and within a few cycles of it
  task drain_with_results_owed();
    gx_query queries[$];
    gx_doc_item items[$];
    bit [31:0] status;
    longint unsigned at;
    longint unsigned first_drained = 0;
    int allowed = 8;
    int k = chain_depth();
    chain_set(k, queries);
    load(queries, "one_lane");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    for (int i = 0; i < 4; i++)
      items.push_back(env.send(gx_string_bytes({chain_open(k), repeat_text("<c/>", 16),
                                                chain_close(k)}), $sformatf("owed %0d", i)));
    while (!items[3].sent) @(posedge env.ctl.clk);
    env.write_reg(GX_REG_CTRL, 3, GX_RESP_OKAY, "CTRL");
    if (env.scoreboard.outstanding() == 0)
      $display("drain: every result left before DRAIN was written, the case is weak");
    while (first_drained == 0) begin
      read_status(status, at);
      if (status[0]) begin
        first_drained = at;
        if (env.scoreboard.outstanding() > 0 || env.monitor.last_word_cycle >= at)
          fail($sformatf("DRAINED read at cycle %0d with %0d results owed, last word at %0d", at,
                         env.scoreboard.outstanding(), env.monitor.last_word_cycle));
      end
      if (at > env.monitor.last_word_cycle + 100000) break;
    end
    $display("drain: DRAINED read %0d cycles after the last result word (within %0d asked)",
             first_drained - env.monitor.last_word_cycle, allowed);
    if (first_drained == 0 || first_drained > env.monitor.last_word_cycle + allowed)
      fail($sformatf("DRAINED read %0d cycles after the last result word, more than %0d",
                     first_drained - env.monitor.last_word_cycle, allowed));
    env.enable();
    env.wait_results();
    progress_line("DRAIN with results owed");
  endtask

  // Sources at the unit's rate with short pauses, in input bytes per cycle of lexer work
  task ingress_rate();
    int period = env.small_build ? 4 : 1;
    gx_bytes_t docs[$];
    gx_query queries[$];
    real rate;
    longint unsigned cycles;
    for (int i = 0; i < (env.small_build ? 12 : 32); i++)
      docs.push_back(env.docgen.payment_doc(2048, 4096, 12));
    env.querygen.from_docs(docs, env.small_build ? 128 : 512, 25, 20, 10, queries);
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;

    // Pace one beat every period cycles, and pause 2 to 4 cycles after a fifth of the beats
    env.driver.set_pacing(period, 20, 2, 4);
    env.driver.clear_figures();
    foreach (docs[i]) void'(env.send(docs[i], $sformatf("paced %0d", i)));
    env.wait_results();
    cycles = env.driver.last_cycle - env.driver.first_cycle + 1;
    rate = real'(env.driver.bytes_sent) / real'(cycles - env.driver.pause_total);
    $display(
        "ingress: %0d bytes in %0d cycles with %0d pause cycles, one beat every %0d cycles: %.3f bytes a cycle of lexer work outside the pauses",
        env.driver.bytes_sent, cycles, env.driver.pause_total, period, rate);
    if (env.small_build && rate < 0.9)
      env.scoreboard.note_miss("throughput", $sformatf(
                               "paced source: %.3f bytes a cycle outside the pauses, below 0.9",
                               rate));

    // Leave 2 to 4 idle cycles after every beat, one beat every four cycles on average
    if (env.small_build) begin
      env.driver.set_pacing(1, 100, 2, 4);
      env.driver.clear_figures();
      foreach (docs[i]) void'(env.send(docs[i], $sformatf("jittered %0d", i)));
      env.wait_results();
      cycles = env.driver.last_cycle - env.driver.first_cycle + 1;
      rate = real'(env.driver.bytes_sent) / real'(cycles);
      $display(
          "ingress: %0d bytes in %0d cycles, 2 to 4 idle cycles after every beat (%.3f bytes a cycle offered): %.3f bytes a cycle of lexer work",
          env.driver.bytes_sent, cycles,
          real'(env.driver.bytes_sent) / real'(env.driver.bytes_sent / 4 + env.driver.pause_total),
          rate);
      if (rate < 0.9)
        env.scoreboard.note_miss("throughput", $sformatf(
                                 "jittered source: %.3f bytes a cycle, below 0.9", rate));
    end else begin
      $display("ingress: the large build's figure is reported only, the 0.9 target is the small build's");
    end
    env.driver.set_pacing(0, 0, 2, 4);
  endtask

  // Back-to-back short documents: cycles from one tlast handshake to the next first beat
  task ingress_gap();
    gx_query queries[$];
    gx_doc_item items[$];
    int worst;
    int allowed = env.small_build ? 4 : 1;
    parse_set('{"/a", "/a/b", "//b"}, queries);
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;

    // Send documents that each end on a full beat, which the unit takes in four cycles (small)
    // or one
    for (int i = 0; i < 64; i++)
      items.push_back(env.send(gx_string_bytes(i % 2 ? "<a><b/></a> " : "<a/>"), $sformatf(
                               "short %0d", i)));
    env.wait_results();
    worst = report_gaps(items, "full beats", 0);

    // Send a long stream of <a/> with <a><b/></a> every fourth document
    items.delete();
    for (int i = 0; i < 200; i++)
      items.push_back(env.send(gx_string_bytes(i % 4 == 3 ? "<a><b/></a>" : "<a/>"), $sformatf(
                               "stream %0d", i)));
    env.wait_results();
    worst = max_of(worst, report_gaps(items, "stream of 200", 50));
    if (worst > allowed)
      env.scoreboard.note_miss("gap", $sformatf(
                               "gap of %0d cycles between documents, %0d allowed", worst, allowed));
  endtask

  function int max_of(int a, int b);
    return a > b ? a : b;
  endfunction

  // Print the gaps of a run of documents, and their range after the first settle documents;
  // returns the worst
  function int report_gaps(gx_doc_item items[$], string label, int settle);
    int worst = 0;
    int worst_at = 0;
    int best = 1 << 30;
    int steady_worst = 0;
    int steady_best = 1 << 30;
    longint total = 0;
    longint steady_total = 0;
    int count[int];
    string histogram = "";
    for (int i = 1; i < items.size(); i++) begin
      int gap = int'(items[i].first_cycle - items[i-1].last_cycle);
      if (gap > worst) begin
        worst = gap;
        worst_at = i;
      end
      if (gap < best) best = gap;
      total += gap;
      if (!count.exists(gap)) count[gap] = 0;
      count[gap]++;
      if (i > settle) begin
        if (gap > steady_worst) steady_worst = gap;
        if (gap < steady_best) steady_best = gap;
        steady_total += gap;
      end
    end
    foreach (count[gap]) histogram = {histogram, $sformatf(" %0d:%0d", gap, count[gap])};
    $display("ingress, %s: gap from tlast to the next first beat %0d to %0d cycles, %.2f on average over %0d documents, worst before document %0d",
             label, best, worst, real'(total) / real'(items.size() - 1), items.size(), worst_at);
    if (settle > 0)
      $display("ingress, %s: steady state after document %0d: %0d to %0d cycles, %.2f on average",
               label, settle, steady_best, steady_worst,
               real'(steady_total) / real'(items.size() - 1 - settle));
    $display("ingress, %s: gaps (cycles:count)%s", label, histogram);
    return worst;
  endfunction
endclass
