// Streaming first children

class gx_stream_tests extends gx_loop_tests;
  function new(gx_env env);
    super.new(env);
  endfunction

  static task start(gx_env env, string name);
    gx_stream_tests tests = new(env);
    tests.run_stream(name);
  endtask

  task run_stream(string name);
    case (name)
      "stream_overflow": begin
        active_in_parent();
        table_in_parent();
      end
      "stream_dedup": deep_runs();
      "stream_cut": begin
        exception_in_child();
        end_in_child();
      end
      "stream_reset": reset_in_child();
      "stream_shapes": begin
        empty_parent();
        depth_in_first_children();
        wide_parent();
      end
      default: env.scoreboard.note_failure($sformatf("no stream test named %s", name));
    endcase
    check_stream_progress(name);
  endtask

  // Every step within its parent set plus 16 cycles, except those on a corrupted image
  function void check_stream_progress(string name);
    int late = env.steps_late - late_in_fault;
    if (env.progress.connected !== 1'b1) begin
      fail($sformatf("%s: the design's step monitor is not connected, so the bound cannot be checked",
                     name));
      return;
    end
    $display("progress: %0d steps, %0d over their active-state count plus 16, worst slack %0d",
             env.steps_seen, env.steps_late, env.worst_step_slack);
    if (late_in_fault > 0)
      $display("progress: %0d late steps ran on the corrupted image and are not counted",
               late_in_fault);
    if (late > 0)
      env.scoreboard.note_miss("progress", $sformatf(
                               "%s: %0d steps over their parent set plus 16 cycles, worst slack %0d",
                               name, late, env.worst_step_slack));
  endfunction

  // Nesting of the chain set that keeps the parent sets large in both builds
  function int chain_length();
    return env.small_build ? 24 : 64;
  endfunction

  // ACTIVE raised on a parent whose first child already streams from it
  task active_in_parent();
    int k = chain_length();
    int capacity = env.sizes.active;
    int used = 1;
    int parent[$];
    string open_text = "<r>";
    string close_text = "</r>";
    string over_name = "";
    string none[$];
    int next[$];
    gx_query queries[$];
    chain_set(k, queries);
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;

    // Nest t elements until the next one passes the active-state entries
    parent.push_back(env.compiler.start_state());
    env.compiler.next_set(parent, "r", none, none, 0, next);
    used += next.size();
    parent = next;
    for (int level = 0; level < env.sizes.depth - 3; level++) begin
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
    $display("stream: %0d of %0d entries used, %s adds %0d with its first child behind it", used,
             capacity, over_name, next.size());

    // Send the overflowing parent with two children, then the entries one short
    begin
      string children = "<c/><c/>";
      string text = {open_text, "<", over_name, ">", children, "</", over_name, ">", close_text};
      int want_offset = open_text.len() + over_name.len() + 1;
      gx_doc_item item = env.send(gx_string_bytes(text), "ACTIVE in a parent while its child streams");
      want_status(item, GX_OVERFLOW, 5);
      if (item.expected.offset != want_offset)
        fail($sformatf("model gives ACTIVE at %0d, the construction at %0d", item.expected.offset,
                       want_offset));
      item = env.send(gx_string_bytes({open_text, children, close_text}),
                      "the same children one level up");
      want_status(item, GX_OK, 0);
    end
    env.wait_results();
    progress_line("ACTIVE in a streaming parent");
  endtask

  // TABLE raised on a parent whose first child already streams from it. The overflow bits of
  // the 64 buckets from the home of one probe of g are set, so only g's start tag faults.
  task table_in_parent();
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
      bit hit[int];
      for (int i = 0; i < k; i++) paths.push_back($sformatf("//t%0d//c", i));
      paths.push_back($sformatf("//t0//%s", name));
      parse_set(paths, queries);
      load(queries, "spread");

      // Corrupt the chain of the descendant state of //t0 on g in every bank it may use
      victim = env.compiler.root.desc_child.children["2 t0"].desc_child.number;
      sym = env.compiler.symbol_of[name];
      c = gx_crc32c(gx_trans_key_bytes(victim, sym));
      home = c & (env.sizes.trans_buckets - 1);
      for (int bank = 0; bank < env.sizes.nfa_banks; bank++) begin
        if (victim < env.compiler.spread_first && bank != env.sizes.bank_of(victim)) continue;
        for (int hop = 0; hop < env.sizes.chain_limit; hop++)
          hit[env.sizes.trans_address(bank, (home + hop) % env.sizes.trans_buckets)] = 1;
      end
      corrupted.delete();
      foreach (env.compiler.entries[i]) begin
        gx_tbl_entry_t e = env.compiler.entries[i];
        if (e.sel == GX_SEL_TRANS && hit.exists(e.addr)) e.data[env.sizes.trans_overflow_bit] = 1;
        corrupted.push_back(e);
      end
      text = {chain_open(k), repeat_text("<c/>", 6), "<", name, "><c/><c/></", name, ">",
              repeat_text("<c/>", 6), chain_close(k)};
      want_offset = chain_open(k).len() + 24 + name.len() + 1;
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
        $display("[%0d] overflow bits set on the chains from bucket %0d, probe of state %0d on %s",
                 env.ctl.cycle, home, victim, name);
      end
    end
    if (gname == "") begin
      fail("no element name gives a fault on its own start tag alone");
      env.load_queries(queries);
      return;
    end

    // Expect TABLE at g's start tag, then a clean document on the same image
    begin
      gx_result want = new();
      gx_result ok;
      int late_before = env.steps_late;
      gx_bytes_t clean = gx_string_bytes({chain_open(k), repeat_text("<c/>", 6), chain_close(k)});
      want.status = GX_OVERFLOW;
      want.field  = 6;
      want.offset = want_offset;
      void'(send_expected(gx_string_bytes(text), "TABLE in a parent while its child streams", want));
      ok = env.image.run(clean);
      if (ok.status != GX_OK)
        fail($sformatf("image simulator on the clean document: %s", ok.to_string()));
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
    progress_line("TABLE in a streaming parent");
  endtask

  // Marked duplicates in the child's set: //a//b and //a//a over deep runs of a, each a the
  // first child of the one above
  task deep_runs();
    gx_query queries[$];
    int depth = env.small_build ? 40 : 120;
    string shapes[$] = '{"b at the bottom", "b first in every a", "b last in every a"};
    parse_set('{"//a//b", "//a//a", "//a", "//b", "/r//a//a//b", "//a/a"}, queries);
    start_steps();
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    foreach (shapes[s]) begin
      string open_text = "<r>";
      string close_text = "</r>";
      gx_bytes_t doc;
      gx_doc_item item;
      for (int level = 0; level < depth; level++) begin
        open_text = {open_text, s == 1 ? "<a><b/>" : "<a>"};
        close_text = {s == 2 ? "<b/></a>" : "</a>", close_text};
      end
      doc = gx_string_bytes({open_text, "<b/>", close_text});
      if (watching) count_steps(doc, $sformatf("%0d nested a, %s", depth, shapes[s]));
      item = env.send(doc, $sformatf("%0d nested a, %s", depth, shapes[s]));
      want_status(item, GX_OK, 0);
      env.wait_results();
    end
    stop_steps("deep runs of a");
    progress_line("deep runs of a");
  endtask

  // A violation upstream of the step unit arrives while a first child streams
  task exception_in_child();
    int k = chain_length();
    gx_query queries[$];
    string violations[$] = '{"\\xFF", "</x>", "&bogus;", "<c a='<'/>", "<c/>\\x01"};
    int codes[5] = '{1, 12, 10, 6, 2};
    chain_set(k, queries);
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    foreach (violations[v]) begin
      gx_bytes_t doc = gx_string_bytes({chain_open(k), "<c>"});
      gx_bytes_t bad = gx_unescape(violations[v]);
      gx_bytes_t tail = gx_string_bytes({"</c>", chain_close(k)});
      gx_doc_item item;
      foreach (bad[i]) doc.push_back(bad[i]);
      foreach (tail[i]) doc.push_back(tail[i]);
      item = env.send(doc, $sformatf("violation %s in a streaming child", violations[v]));
      want_status(item, GX_MALFORMED, codes[v]);
      item = env.send(gx_string_bytes({chain_open(k), "<c/>", chain_close(k)}), "good after it");
      want_status(item, GX_OK, 0);
    end
    env.wait_results();
    progress_line("violations in a streaming child");
  endtask

  // The document ends while its last first child streams, whole and cut by tlast. Under the
  // root with 32 satisfied predicates the child steps 65 states a few bytes before the end.
  task end_in_child();
    int k = chain_length();
    gx_query queries[$];
    gx_doc_item item;
    string endings[$] = '{"<c/></r>", "<c><c/></c></r>", "<e><c/></e></r>"};
    string cuts[$] = '{"<c>", "<c><c>"};
    chain_set(k, queries);
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    item = env.send(gx_string_bytes({chain_open(k), "<c/>", chain_close(k)}),
                    "end after a streaming child");
    want_status(item, GX_OK, 0);
    foreach (cuts[i]) begin
      item = env.send(gx_string_bytes({chain_open(k), cuts[i]}), $sformatf(
                      "tlast right after %s", cuts[i]));
      want_status(item, GX_MALFORMED, 3);
    end
    item = env.send(gx_string_bytes({chain_open(k), "<c/>", chain_close(k)}), "good after them");
    want_status(item, GX_OK, 0);
    env.wait_results();

    fan_set(32, queries);
    load(queries, "spread");
    foreach (endings[i]) begin
      item = env.send(gx_string_bytes({fan_root(32), endings[i]}), $sformatf(
                      "root of 65 targets, then %s", endings[i]));
      want_status(item, GX_OK, 0);
    end
    foreach (cuts[i]) begin
      item = env.send(gx_string_bytes({fan_root(32), cuts[i]}), $sformatf(
                      "root of 65 targets, tlast right after %s", cuts[i]));
      want_status(item, GX_MALFORMED, 3);
    end
    item = env.send(gx_string_bytes({fan_root(32), "<e/></r>"}), "good after them");
    want_status(item, GX_OK, 0);
    env.wait_results();
    progress_line("document ends in a streaming child");
  endtask

  // Reset at several delays after a first child's start tag is taken, while the child streams
  // from a large parent, then the same document again
  task reset_in_child();
    int k = chain_length();
    int delays[4] = '{4, 12, 20, 32};
    gx_query queries[$];
    gx_bytes_t doc;
    gx_doc_item item;
    string head;
    chain_set(k, queries);
    load(queries, "spread");
    head = {chain_open(k), "<c>"};
    doc = gx_string_bytes({head, repeat_text("<c/>", 40), "</c>", chain_close(k)});
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    foreach (delays[d]) begin
      longint unsigned sent_before = env.driver.bytes_sent;
      item = env.send(doc, $sformatf("cut by reset %0d cycles after the child", delays[d]));
      while (env.driver.bytes_sent < sent_before + head.len()) @(posedge env.ctl.clk);
      repeat (delays[d]) @(posedge env.ctl.clk);

      // Pulse rst_n at a falling edge, as the checkers' reset properties need
      @(negedge env.ctl.clk);
      $display("[%0d] reset with %0d bytes of the document taken, the child's tag ends at byte %0d",
               env.ctl.cycle, env.driver.bytes_sent - sent_before, head.len());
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
      env.check_reg(GX_REG_SPREAD_FIRST, env.sizes.states, "SPREAD_FIRST after reset");

      // Write the image registers again, the tables kept their contents
      load(queries, "spread");
      env.check_reg(GX_REG_SPREAD_FIRST, env.compiler.spread_first, "SPREAD_FIRST after the load");
      item = env.send(doc, "the same document after the reset");
      want_status(item, GX_OK, 0);
      void'(env.send(gx_string_bytes({chain_open(k), "<c/>", chain_close(k)}),
                     "a short one after it"));
      env.wait_results();
      progress_line($sformatf("reset %0d cycles after a streaming child", delays[d]));
    end
  endtask

  // An empty element's step writes no set, so the sibling after it steps from the parent
  task empty_parent();
    int k = chain_length();
    gx_query queries[$];
    string bodies[$] = '{"<t0/><c/>", "<t1 x='1'/><c/><t2/>", "<c/><t3/><t3/><c><c/></c>"};
    chain_set(k, queries);
    start_steps();
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    foreach (bodies[b]) begin
      gx_bytes_t doc = gx_string_bytes({chain_open(k), bodies[b], chain_close(k)});
      string label = $sformatf("empty parents %s", bodies[b]);
      gx_doc_item item;
      if (watching) count_steps(doc, label);
      item = env.send(doc, label);
      want_status(item, GX_OK, 0);
      env.wait_results();
    end
    stop_steps("empty-element parents");
    progress_line("empty-element parents");
  endtask

  // A chain of first children up to the depth limit and one level past it
  task depth_in_first_children();
    int depth = env.sizes.depth;
    gx_query queries[$];
    gx_doc_item item;
    string open_text = "";
    string close_text = "";
    parse_set('{"//a//a", "//a", "/a/a/a", "//a/*"}, queries);
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    for (int level = 0; level < depth; level++) begin
      open_text = {open_text, "<a>"};
      close_text = {close_text, "</a>"};
    end
    item = env.send(gx_string_bytes({open_text, close_text}), $sformatf(
                    "%0d nested a, the depth limit exactly", depth));
    want_status(item, GX_OK, 0);
    item = env.send(gx_string_bytes({open_text, "<a>", close_text, "</a>"}), $sformatf(
                    "%0d nested a, one past the depth limit", depth + 1));
    want_status(item, GX_OVERFLOW, 4);
    if (item.expected.offset != open_text.len() + 2)
      fail($sformatf("model gives DEPTH at %0d, the construction at %0d", item.expected.offset,
                     open_text.len() + 2));
    item = env.send(gx_string_bytes({open_text, close_text}), "the depth limit again");
    want_status(item, GX_OK, 0);
    env.wait_results();
    progress_line("depth limit in first children");
  endtask

  // Queries /r/(n1|*)/.../(n8|*)/c, //c and //n8: element n8 holds 258 states and feeds its
  // first child c
  task wide_parent();
    string paths[$];
    gx_query queries[$];
    string open_text = "<r>";
    string close_text = "</r>";
    gx_bytes_t doc;
    gx_doc_item item;
    for (int combo = 0; combo < 256; combo++) begin
      string p = "/r";
      for (int level = 1; level <= 8; level++)
        p = {p, combo[level-1] ? "/*" : $sformatf("/n%0d", level)};
      paths.push_back({p, "/c"});
    end
    paths.push_back("//c");
    paths.push_back("//n8");
    parse_set(paths, queries);
    for (int level = 1; level <= 8; level++) begin
      open_text = {open_text, $sformatf("<n%0d>", level)};
      close_text = {$sformatf("</n%0d>", level), close_text};
    end
    doc = gx_string_bytes({open_text, "<c/><c/>", close_text});
    start_steps();
    load(queries, "spread");
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;

    // Check the construction with the compiler's counter
    begin
      string none[$];
      int parent[$];
      int next[$];
      string names[$] = '{"r", "n1", "n2", "n3", "n4", "n5", "n6", "n7", "n8"};
      parent.push_back(env.compiler.start_state());
      foreach (names[i]) begin
        env.compiler.next_set(parent, names[i], none, none, 0, next);
        parent = next;
      end
      $display("stream: element n8 holds %0d states", parent.size());
      if (parent.size() <= 256)
        fail($sformatf("element n8 holds %0d states, the case needs more than 256", parent.size()));
    end
    if (watching) count_steps(doc, "a parent of more than 256 states");
    item = env.send(doc, "a parent of more than 256 states feeding its first child");
    want_status(item, GX_OK, 0);
    if (item.expected.ids.size() != 258)
      fail($sformatf("model gives %0d IDs, the construction 258", item.expected.ids.size()));
    stop_steps("parent of more than 256 states");
    progress_line("parent of more than 256 states");
  endtask
endclass
