// Top-level tests

class gx_tests;
  gx_env env;
  int unsigned seed;

  // Case files with a latency line run only in the latency_cases test
  string latency_cases = "skip";
  int latency_skipped;

  // Worst header of the latency cases by limit
  int limit_cases[int];
  int limit_worst[int];
  string limit_worst_case[int];

  function new(gx_env env, int unsigned seed);
    this.env  = env;
    this.seed = seed;
  endfunction

  function int arg(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  // Check the model against an expectation written by hand
  function void expect_model(gx_doc_item item, string want);
    if (item.expected.to_string() != want)
      env.scoreboard.note_failure($sformatf(
                                  "model on document %0d %s: %s, the case expects %s",
                                  item.index,
                                  item.label,
                                  item.expected.to_string(),
                                  want
                                  ));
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

  task run(string name);
    string build = env.small_build ? "small" : "large";
`ifdef GX_BUILD_LARGE_PNR
    build = "large_pnr";
`endif
    env.start();
    env.power_up();
    $display("[%0d] test %s, seed %0d, %s build", env.ctl.cycle, name, seed, build);
    case (name)
      "smoke": smoke();
      "random_wf": random_sets(0);
      "random_full": random_sets(1);
      "payment": payment();
      "malformed": malformed();
      "cases": cases();
      "latency_cases": begin
        latency_cases = "only";
        cases();
      end
      "corner_split", "corner_deep", "limit_active", "doclimit_full", "dedup_wrap", "pred_random", "table_fault": gx_corner_tests::start(env, name);
      "drain", "reset", "reset_table", "random_init", "counters", "seq_wrap", "axil_bp": gx_tests_ctl::dispatch(env, name);
      "loop_lanes", "loop_overlap", "loop_exception", "loop_end", "loop_reset", "loop_review", "ingress_drain", "ingress_rate", "ingress_gap":
      gx_loop_tests::dispatch(env, name);
      "stream_overflow", "stream_dedup", "stream_cut", "stream_reset", "stream_shapes":
      gx_stream_tests::start(env, name);
      "stress_end": gx_probe_end_tests::start(env, name);
      "stress_loop": gx_probe_loop_tests::start(env, name);
      "spread_header", "spread_dup": gx_spread_tests::start(env, name);
      "spread_random": gx_spread_random_tests::start(env, name);
      "spread_order": gx_spread_order_tests::start(env, name);
      default: env.scoreboard.note_failure($sformatf("no test named %s", name));
    endcase
    env.finish();
  endtask

  task smoke();
    string paths[$] = '{"/a", "/a/b", "/a/*", "/*/b"};
    gx_query queries[$];
    string docs[$] = '{
        "<a/>",
        "<a><b/></a>",
        "<a><c/></a>",
        "<x><b/></x>",
        "<?xml version=\"1.0\"?>\\n<a>\\n  <b>text</b>\\n  <c/>\\n</a>\\n",
        "<b><a/></b>",
        "<a><b></a>",
        "<a x='1'><b y=\"2\"></b></a>"
    };
    string want[$] = '{
        "seq 0 OK count 1 ids 0",
        "seq 0 OK count 4 ids 0 1 2 3",
        "seq 0 OK count 2 ids 0 2",
        "seq 0 OK count 1 ids 3",
        "seq 0 OK count 4 ids 0 1 2 3",
        "seq 0 OK count 0 ids",
        "seq 0 MALFORMED code 12 offset 9",
        "seq 0 OK count 4 ids 0 1 2 3"
    };
    int resp;
    parse_set(paths, queries);
    env.load_queries(queries, 32);

    // Check that table accesses and image registers are refused while accepting
    env.write_reg(GX_REG_TBL_CMD, 1, GX_RESP_SLVERR, "TBL_CMD");
    env.write_reg(GX_REG_START_STATE, env.compiler.start_state, GX_RESP_SLVERR, "START_STATE");
    env.check_reg('h11C, 2, "CNT_REJECTED");

    foreach (docs[i]) begin
      gx_doc_item item = env.send(gx_unescape(docs[i]), $sformatf("smoke %0d", i));
      expect_model(item, want[i]);
    end
    env.wait_results();

    env.check_reg(GX_REG_CNT_DOCS, docs.size(), "CNT_DOCS");
    env.check_reg('h104, docs.size() - 1, "CNT_OK");
    env.check_reg('h108, 1, "CNT_MALFORMED");
    env.check_reg(GX_REG_CNT_MAL + 4 * 12, 1, "CNT_MAL[12]");
    env.check_reg('h114, 16, "CNT_MATCHES");

    // Check that a DOC_LIMIT outside its range is refused even while drained
    env.drain();
    env.write_reg(GX_REG_DOC_LIMIT, 0, GX_RESP_SLVERR, "DOC_LIMIT");
    env.check_reg(GX_REG_DOC_LIMIT, 16777216, "DOC_LIMIT");

    // Check that table accesses past the selects or a table's size are refused
    env.write_reg(GX_REG_TBL_SEL, 12, GX_RESP_OKAY, "TBL_SEL");
    env.write_reg(GX_REG_TBL_ADDR, 0, GX_RESP_OKAY, "TBL_ADDR");
    env.write_reg(GX_REG_TBL_CMD, 1, GX_RESP_SLVERR, "TBL_CMD");
    env.write_reg(GX_REG_TBL_SEL, GX_SEL_TRANS, GX_RESP_OKAY, "TBL_SEL");
    env.write_reg(GX_REG_TBL_ADDR, env.sizes.nfa_banks * env.sizes.trans_buckets, GX_RESP_OKAY,
                  "TBL_ADDR");
    env.write_reg(GX_REG_TBL_CMD, 2, GX_RESP_SLVERR, "TBL_CMD");

    // Check that the retired selects 7 and 9 are refused at address 0
    env.write_reg(GX_REG_TBL_ADDR, 0, GX_RESP_OKAY, "TBL_ADDR");
    env.write_reg(GX_REG_TBL_SEL, 7, GX_RESP_OKAY, "TBL_SEL");
    env.write_reg(GX_REG_TBL_CMD, 2, GX_RESP_SLVERR, "TBL_CMD");
    env.write_reg(GX_REG_TBL_SEL, 9, GX_RESP_OKAY, "TBL_SEL");
    env.write_reg(GX_REG_TBL_CMD, 1, GX_RESP_SLVERR, "TBL_CMD");
    env.axil.forget_stage();
    env.check_reg('h11C, 7, "CNT_REJECTED");

    // Check that the last bucket of the last bank and the last state header are taken. The
    // header is written as zero first, because a table holds unknown values until loaded.
    begin
      bit [511:0] data;
      gx_tbl_entry_t last_header;
      int resp;
      env.axil.read_entry(GX_SEL_TRANS, env.sizes.nfa_banks * env.sizes.trans_buckets - 1, data,
                          resp);
      if (resp != GX_RESP_OKAY)
        env.scoreboard.note_failure($sformatf("read of the last transition bucket got %0d", resp));
      last_header.sel  = GX_SEL_HDR;
      last_header.addr = env.sizes.states - 1;
      last_header.data = '0;
      env.axil.write_entry(last_header, resp);
      env.axil.written[(longint'(GX_SEL_HDR) << 32) | longint'(env.sizes.states - 1)] = '0;
      if (resp != GX_RESP_OKAY)
        env.scoreboard.note_failure($sformatf("write of the last state header got %0d", resp));
      env.axil.read_entry(GX_SEL_HDR, env.sizes.states - 1, data, resp);
      if (resp != GX_RESP_OKAY || data != 0)
        env.scoreboard.note_failure($sformatf("read of the last state header got %0d", resp));
      env.axil.forget_stage();
    end

    // Clear a counter by writing it
    env.write_reg(GX_REG_CNT_DOCS, 32'hFFFF_FFFF, GX_RESP_OKAY, "CNT_DOCS");
    env.check_reg(GX_REG_CNT_DOCS, 0, "CNT_DOCS");
    env.enable();
    void'(env.send(gx_unescape(docs[1]), "smoke after drain"));
    env.wait_results();

    // Clear ENABLE in the middle of a long document, then try a table write. The write stages
    // an entry's own contents, so the image stays intact even if the write were taken.
    begin
      string text = "<a>";
      int resp;
      longint unsigned sent_before = env.driver.bytes_sent;
      repeat (1000) text = {text, "<b/>"};
      text = {text, "</a>"};
      env.driver.set_stimulus(0, 60, 0, 0);
      void'(env.send(gx_string_bytes(text), "smoke long document"));
      while (env.driver.bytes_sent < sent_before + 64) @(posedge env.ctl.clk);
      env.write_reg(GX_REG_CTRL, 0, GX_RESP_OKAY, "CTRL");
      env.axil.write_entry(env.compiler.entries[0], resp);
      if (resp != GX_RESP_SLVERR)
        env.scoreboard.note_failure(
            $sformatf("table write with ENABLE clear inside a document got response %0d", resp));
      env.wait_results();
      env.driver.set_stimulus(0, 0, 0, 0);
      env.enable();
      void'(env.send(gx_unescape(docs[1]), "smoke after the long document"));
      env.wait_results();
    end
  endtask

  // Random documents against query sets drawn from them, reloaded between batches
  task random_sets(bit full);
    int sets = arg("GX_SETS", 4);
    int docs_per_set = arg("GX_DOCS", 200);
    int query_count = arg("GX_QUERIES", env.small_build ? 128 : 512);
    int desc = full ? 30 : 0;
    int pred = full ? 20 : 0;
    env.driver.set_stimulus(30, 10, 5, 20);
    env.monitor.backpressure_percent = 30;
    for (int set = 0; set < sets; set++) begin
      gx_bytes_t docs[$];
      gx_query queries[$];
      for (int i = 0; i < docs_per_set; i++) docs.push_back(env.docgen.random_doc(8, 40));
      if (set % 2 == 0) env.querygen.from_docs(docs, query_count, desc, pred, 20, queries);
      else env.querygen.random_set(query_count, 5, desc, pred, 20, queries);
      env.load_queries(queries);
      foreach (docs[i]) void'(env.send(docs[i], $sformatf("set %0d document %0d", set, i)));
      env.wait_results();
      $display("[%0d] set %0d: %0d documents, %0d passed, %0d failed so far", env.ctl.cycle, set,
               docs.size(), env.scoreboard.passed, env.scoreboard.failed);
    end
  endtask

  // Stream figures of one payment form, gathered every cycle while the source is valid
  bit sampling;
  longint unsigned valid_cycles;
  longint unsigned stall_cycles;
  longint unsigned stall_full_cycles;
  longint unsigned held_cycles[int];
  longint unsigned engine_cycles[int];
  int step_took[$];
  int step_parents[$];

  task sample_stream();
    virtual gx_axis_in_if in_vif = env.driver.vif;
    valid_cycles = 0;
    stall_cycles = 0;
    stall_full_cycles = 0;
    held_cycles.delete();
    engine_cycles.delete();
    step_took.delete();
    step_parents.delete();
    while (sampling) begin
      @(posedge env.ctl.clk);
      if (env.progress.connected === 1'b1 && env.progress.step_done === 1'b1) begin
        step_took.push_back(int'(env.progress.step_cycles));
        step_parents.push_back(int'(env.progress.step_states));
      end
      if (in_vif.tvalid === 1'b1) begin
        int held = 0;
        int engine = 0;
        if (env.progress.connected === 1'b1) begin
          held = int'(env.progress.credits_total) - int'(env.progress.credits_free);
          engine = int'(env.progress.engine_tags);
        end
        valid_cycles++;
        if (!held_cycles.exists(held)) held_cycles[held] = 0;
        held_cycles[held]++;
        if (!engine_cycles.exists(engine)) engine_cycles[engine] = 0;
        engine_cycles[engine]++;
        if (in_vif.tready !== 1'b1) begin
          stall_cycles++;
          if (env.progress.connected === 1'b1 && env.progress.credits_free == 0)
            stall_full_cycles++;
        end
      end
    end
  endtask

  // Share of a count in a total, in percent
  function real percent(longint unsigned part, longint unsigned whole);
    return whole > 0 ? 100.0 * real'(part) / real'(whole) : 0.0;
  endfunction

  // Measure both forms of the payment corpus, indented first
  task payment();
    payment_form("indented", 0);
    payment_form("compact", 1);
  endtask

  task payment_form(string form, bit compact);
    int doc_count = arg("GX_DOCS", 96);
    int query_count = arg("GX_QUERIES", env.sizes.queries);
    int bytes_per_cycle = env.small_build ? 1 : 4;
    real target_rate = env.small_build ? 0.9 : 2.5;
    real rate;
    real tag_bytes;
    int start_tags = 0;
    longint total = 0;
    longint unsigned cycles;
    int tag_gaps[$];
    gx_bytes_t docs[$];
    gx_doc_item items[$];
    gx_query queries[$];

    // Generate and describe the corpus
    $display("[%0d] %s corpus", env.ctl.cycle, form);
    begin
      int smallest = 1 << 30;
      int largest = 0;
      int deepest = 0;
      int attributes = 0;
      int with_attribute = 0;
      int comments = 0;
      int cdata = 0;
      int references = 0;
      int blank_runs = 0;
      int blank_bytes = 0;
      longint last_tag = 0;
      env.docgen.compact = compact;
      for (int i = 0; i < doc_count; i++) begin
        gx_bytes_t  doc = env.docgen.payment_doc(2048, 8192, 12);
        gx_doc_scan scan = new();
        scan.scan(doc);
        docs.push_back(doc);
        if (doc.size() < smallest) smallest = doc.size();
        if (doc.size() > largest) largest = doc.size();
        if (scan.max_level() > deepest) deepest = scan.max_level();
        start_tags += scan.elems.size();
        foreach (scan.elems[k]) begin
          attributes += scan.elems[k].attr_names.size();
          if (scan.elems[k].attr_names.size() > 0) with_attribute++;
          tag_gaps.push_back(int'(total + scan.elems[k].lt - last_tag));
          last_tag = total + scan.elems[k].lt;
        end
        total += longint'(doc.size());
        for (int k = 0; k + 3 < doc.size(); k++) begin
          if (doc[k] == "<" && doc[k+1] == "!" && doc[k+2] == "-") comments++;
          if (doc[k] == "<" && doc[k+1] == "!" && doc[k+2] == "[") cdata++;
          if (doc[k] == "&" && doc[k+1] != " ") references++;
        end

        // Count whitespace that stands alone between two tags
        for (int k = 0; k < doc.size(); k++) begin
          if (doc[k] == ">") begin
            int next = k + 1;
            while (next < doc.size() && gx_doc_scan::is_space(doc[next])) next++;
            if (next > k + 1 && next < doc.size() && doc[next] == "<") begin
              blank_runs++;
              blank_bytes += next - k - 1;
            end
          end
        end
      end
      env.docgen.compact = 0;
      tag_bytes = real'(total) / real'(start_tags);
      $display("corpus: %0d %s documents, %0d bytes, %0d to %0d bytes each, depth up to %0d",
               docs.size(), form, total, smallest, largest, deepest);
      $display(
          "corpus: %0d elements, %0d with attributes, %0d attributes, %0d comments, %0d CDATA sections, %0d references",
          start_tags, with_attribute, attributes, comments, cdata, references);
      $display("corpus: %.1f bytes per start tag, %0d whitespace runs between tags of %0d bytes",
               tag_bytes, blank_runs, blank_bytes);
      if (smallest < 2048 || largest > 8192 || deepest > 12)
        env.scoreboard.note_failure($sformatf(
                                    "%s corpus outside 2 to 8 KB or deeper than 12: %0d to %0d bytes, depth %0d",
                                    form,
                                    smallest,
                                    largest,
                                    deepest
                                    ));
      if (compact && blank_runs > 0)
        env.scoreboard.note_failure($sformatf(
                                    "compact corpus holds %0d whitespace runs between tags",
                                    blank_runs));
    end

    // Draw the set and check its shares of // and predicates
    env.querygen.from_docs(docs, query_count, 25, 20, 10, queries);
    begin
      int with_desc = 0;
      int with_pred = 0;
      int with_both = 0;
      int absent = 0;
      int want_desc = (query_count * 25 + 50) / 100;
      int want_pred = (query_count * 20 + 50) / 100;
      foreach (queries[i]) begin
        bit desc = 0;
        bit pred = 0;
        foreach (queries[i].steps[s]) begin
          desc |= queries[i].steps[s].desc;
          pred |= queries[i].steps[s].has_pred;
        end
        with_desc += desc;
        with_pred += pred;
        with_both += desc && pred;
        absent += env.querygen.source_doc[i] == -1;
      end
      print_shares(queries);
      $display("query set: %.2f%% with //, %.2f%% with a predicate, %0d with both",
               100.0 * with_desc / queries.size(), 100.0 * with_pred / queries.size(), with_both);
      $display("query set: %0d queries carry a name that no document holds", absent);
      if (with_desc != want_desc || with_pred != want_pred)
        env.scoreboard.note_failure($sformatf(
                                    "%s query shares %0d with // and %0d with a predicate, %0d and %0d asked",
                                    form,
                                    with_desc,
                                    with_pred,
                                    want_desc,
                                    want_pred
                                    ));
    end
    env.load_queries(queries);

    // Walk the corpus through the loaded image for the step figures
    begin
      int size_count[8];
      string size_label[$] = '{"1", "2-3", "4-7", "8-15", "16-31", "32-63", "64-127", "128+"};
      longint steps = 0;
      longint states = 0;
      int largest_set = 0;
      int banks = env.sizes.nfa_banks;
      int wide_steps = 0;
      real share_sum = 0.0;
      real worst_share = 0.0;
      env.image.probes = 0;
      env.image.probe_buckets = 0;
      env.image.clear_lane_figures();
      foreach (size_count[b]) size_count[b] = 0;
      foreach (docs[d]) begin
        gx_tag_event tags[$];
        gx_state_set open_sets[$];
        gx_state_set top = new();
        top.states.push_back(env.image.start_state);
        open_sets.push_back(top);
        env.image.reader.read(docs[d], tags);
        foreach (tags[i]) begin
          if (tags[i].is_end) begin
            if (open_sets.size() > 1) void'(open_sets.pop_back());
          end else begin
            gx_state_set next = new();
            bit satisfied[int];
            int parent_size = open_sets[$].states.size();
            int bucket = 0;
            foreach (tags[i].attr_names[a])
            env.image.lookup_pred(env.image.resolve(tags[i].attr_names[a]), tags[i].attr_values[a],
                                  satisfied);
            void'(env.image.step(
                open_sets[$].states, env.image.resolve(tags[i].name), satisfied, next.states
            ));
            // Share of the busiest lane in steps of at least one state a lane
            if (parent_size >= banks) begin
              int per_lane[];
              int busiest = 0;
              env.image.lane_counts(open_sets[$].states, per_lane);
              foreach (per_lane[b]) if (per_lane[b] > busiest) busiest = per_lane[b];
              wide_steps++;
              share_sum += real'(busiest) / real'(parent_size);
              if (real'(busiest) / real'(parent_size) > worst_share)
                worst_share = real'(busiest) / real'(parent_size);
            end
            while (bucket < 7 && parent_size >= (2 << bucket)) bucket++;
            size_count[bucket]++;
            steps++;
            states += longint'(parent_size);
            if (parent_size > largest_set) largest_set = parent_size;
            if (!tags[i].empty) open_sets.push_back(next);
          end
        end
      end
      $display("active set: %0d start tags, %.2f states per step on average, largest %0d", steps,
               steps > 0 ? real'(states) / real'(steps) : 0.0, largest_set);
      foreach (size_count[b])
      if (size_count[b] > 0)
        $display("  active set of %s states: %0d steps", size_label[b], size_count[b]);
      $display("lanes: largest step of %0d states holds %s in the %0d lanes",
               env.image.largest_step, env.image.lane_text(env.image.largest_step_lanes), banks);
      $display(
          "lanes: %0d steps of %0d states or more, busiest lane share %.3f on average and %.3f at worst (even split %.3f); busiest lane %.3f of an even split over all steps",
          wide_steps, banks, wide_steps > 0 ? share_sum / wide_steps : 0.0, worst_share,
          1.0 / banks, env.image.lane_even_sum > 0 ?
              real'(env.image.lane_busiest_sum) / real'(env.image.lane_even_sum) : 0.0);
      $display(
          "lookups: %0d probes and %0d buckets over %0d active states, %.3f probes and %.3f buckets per state",
          env.image.probes, env.image.probe_buckets, states,
          states > 0 ? real'(env.image.probes) / real'(states) : 0.0,
          states > 0 ? real'(env.image.probe_buckets) / real'(states) : 0.0);
    end

    // Stream the corpus with no backpressure, sampling the stream and the credits
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    env.driver.clear_figures();
    env.scoreboard.clear_figures();
    env.steps_seen = 0;
    env.steps_late = 0;
    env.worst_step_slack = 1 << 30;
    sampling = 1;
    fork
      sample_stream();
    join_none
    foreach (docs[i]) items.push_back(env.send(docs[i], $sformatf("%s %0d", form, i)));
    env.wait_results();
    sampling = 0;
    @(posedge env.ctl.clk);

    cycles = env.driver.last_cycle - env.driver.first_cycle + 1;
    rate = real'(env.driver.bytes_sent) / real'(cycles);
    $display(
        "throughput: %s corpus, %0d bytes in %0d cycles, %.3f bytes per cycle (target %.1f), %.1f bytes per start tag",
        form, env.driver.bytes_sent, cycles, rate, target_rate, tag_bytes);
    begin
      int dense = 0;
      foreach (items[i])
      if (items[i].expected.ids.size() > 2 * ((items[i].bytes.size() + bytes_per_cycle - 1) /
                                                bytes_per_cycle))
        dense++;
      $display("matches: %0d query IDs over %0d input bytes, %.4f per byte",
               env.scoreboard.match_count, env.scoreboard.match_bytes,
               real'(env.scoreboard.match_count) / real'(env.scoreboard.match_bytes));
      $display("matches: %0d documents with more IDs than two per input cycle", dense);
    end
    env.scoreboard.print_latency(48);
    if (rate < target_rate)
      env.scoreboard.note_miss("throughput", $sformatf(
                               "%s corpus at %.3f bytes per cycle, below %.1f (%.1f bytes per start tag)",
                               form, rate, target_rate, tag_bytes));
    if (env.scoreboard.worst_latency > 48)
      env.scoreboard.note_miss("latency", $sformatf(
                               "%s corpus, worst header %0d cycles after its last input beat, over 48",
                               form, env.scoreboard.worst_latency));
    if (env.progress.connected !== 1'b1) begin
      $display("progress: the design's step monitor is not connected, step figures not measured");
    end else begin
      $display("progress: %s corpus, %0d steps, %0d over their active-state count plus 16, worst slack %0d",
               form, env.steps_seen, env.steps_late, env.worst_step_slack);
      if (env.steps_late > 0)
        env.scoreboard.note_miss("progress", $sformatf(
                                 "%s corpus, %0d of %0d steps over their active-state count plus 16, worst by %0d cycles",
                                 form, env.steps_late, env.steps_seen, -env.worst_step_slack));
      print_cycles(form, cycles, start_tags, tag_bytes, target_rate, tag_gaps);
    end
  endtask

  // Where the cycles of the measured run went: input stalls, credits in use and step times
  function void print_cycles(string form, longint unsigned cycles, int start_tags, real tag_bytes,
                             real target_rate, int tag_gaps[$]);
    longint unsigned took_sum = 0;
    longint unsigned parent_sum = 0;
    int over_gap = 0;
    int over_lexer = 0;
    int lexer_rate = env.small_build ? 1 : 4;
    int total = int'(env.progress.credits_total);
    string held_text = "";
    string engine_text = "";
    longint unsigned lexer_cycles = (env.driver.bytes_sent + lexer_rate - 1) / lexer_rate;
    foreach (step_took[i]) begin
      took_sum += step_took[i];
      parent_sum += step_parents[i];
    end
    $display("cycles: %s corpus, source valid %0d cycles, tready low in %0d (%.1f%%), %0d of them with no free credit (%.1f%% of the stalls)",
             form, valid_cycles, stall_cycles, percent(stall_cycles, valid_cycles),
             stall_full_cycles, percent(stall_full_cycles, stall_cycles));
    $display("cycles: %0d cycles past the %0d that the lexer's %0d bytes a cycle take (%.1f%% of the run)",
             cycles - lexer_cycles, lexer_cycles, lexer_rate,
             percent(cycles - lexer_cycles, cycles));
    for (int held = 0; held <= total; held++)
      held_text = {held_text, $sformatf(" %0d: %.1f%%", held, percent(
                   held_cycles.exists(held) ? held_cycles[held] : 0, valid_cycles))};
    foreach (engine_cycles[count])
      engine_text = {engine_text, $sformatf(" %0d: %.1f%%", count, percent(
                     engine_cycles[count], valid_cycles))};
    $display("cycles: credits held of %0d, share of the valid cycles,%s", total, held_text);
    $display("cycles: start tags inside the step engine, share of the valid cycles,%s",
             engine_text);
    $display("cycles: %.2f cycles per start tag measured, %.2f allowed by the target, %.2f at the lexer's %0d bytes a cycle",
             real'(cycles) / real'(start_tags), tag_bytes / target_rate, tag_bytes / lexer_rate,
             lexer_rate);

    // Pair each step with the bytes since the start tag before it, both in stream order
    if (step_took.size() != tag_gaps.size()) begin
      $display("cycles: %0d steps against %0d start tags, step times not paired with their bytes",
               step_took.size(), tag_gaps.size());
      return;
    end
    foreach (step_took[i]) begin
      if (real'(step_took[i]) > real'(tag_gaps[i]) / target_rate) over_gap++;
      if (step_took[i] * lexer_rate > tag_gaps[i]) over_lexer++;
    end
    $display("cycles: %0d steps, %.1f cycles and %.1f parent states on average, step cycles summed %.2f times the run",
             step_took.size(), real'(took_sum) / step_took.size(),
             real'(parent_sum) / step_took.size(), real'(took_sum) / real'(cycles));
    $display("cycles: %0d steps (%.1f%%) take longer than their bytes since the previous start tag allow at the target, %0d (%.1f%%) longer than at the lexer's rate",
             over_gap, percent(over_gap, step_took.size()), over_lexer,
             percent(over_lexer, step_took.size()));
  endfunction

  // Report how many queries use // and predicates
  function void print_shares(gx_query queries[$]);
    int with_desc = 0;
    int with_pred = 0;
    foreach (queries[i]) begin
      bit desc = 0;
      bit pred = 0;
      foreach (queries[i].steps[s]) begin
        desc |= queries[i].steps[s].desc;
        pred |= queries[i].steps[s].has_pred;
      end
      with_desc += desc;
      with_pred += pred;
    end
    $display("query set: %0d queries, %0d with //, %0d with a predicate", queries.size(),
             with_desc, with_pred);
  endfunction

  // Each bad document is followed by a good one whose result is checked too
  task malformed();
    int pairs = arg("GX_DOCS", 500);
    int limited = arg("GX_LIMITED", 20);
    int status_seen[3][16];
    gx_bytes_t sample[$];
    gx_query queries[$];
    string missing = "";
    for (int i = 0; i < 20; i++) sample.push_back(env.docgen.random_doc(6, 30));
    env.querygen.from_docs(sample, env.small_build ? 64 : 256, 20, 20, 20, queries);
    env.load_queries(queries);
    env.driver.set_stimulus(20, 10, 5, 20);
    env.monitor.backpressure_percent = 20;

    for (int i = 0; i < pairs + limited; i++) begin
      string how;
      gx_bytes_t good = env.docgen.random_doc(6, 30);
      gx_bytes_t bad;
      gx_bytes_t empty;
      gx_doc_item item;

      // Run the last pairs with a short DOC_LIMIT
      if (i == pairs) begin
        env.wait_results();
        env.drain();
        env.set_doc_limit(256);
        env.enable();
      end
      if (i == 0) begin
        bad = empty;
        how = "empty document";
      end else begin
        bad = env.docgen.mutate(good, how);
      end
      item = env.send(bad, $sformatf("bad %0d (%s)", i, how));
      if (item.expected.status != GX_OK) status_seen[item.expected.status][item.expected.field] = 1;
      void'(env.send(env.docgen.random_doc(6, 30), $sformatf("good after bad %0d", i)));
      if (i % 50 == 49) begin
        env.wait_results();
        $display("[%0d] %0d pairs queued, %0d passed, %0d failed so far", env.ctl.cycle, i + 1,
                 env.scoreboard.passed, env.scoreboard.failed);
      end
    end
    env.wait_results();
    env.drain();
    env.set_doc_limit(16777216);
    env.enable();

    for (int code = 1; code <= 14; code++)
      if (!status_seen[GX_MALFORMED][code]) missing = {missing, $sformatf(" MALFORMED %0d", code)};
    for (int code = 1; code <= 6; code++)
      if (!status_seen[GX_OVERFLOW][code]) missing = {missing, $sformatf(" OVERFLOW %0d", code)};
    if (missing != "") $display("codes not reached by the campaign:%s", missing);
    else $display("every MALFORMED code and OVERFLOW limit reached");
  endtask

  // Replay every case file against the model and the design
  task cases();
    string dir = "dv/tests/cases";
    string work_dir = "build";
    string list_file;
    string files[$];
    string line;
    string loaded_text = "";
    bit have_set = 0;
    int skipped = 0;
    int fd;
    void'($value$plusargs("GX_CASES_DIR=%s", dir));
    void'($value$plusargs("GX_LATENCY_CASES=%s", latency_cases));
    if (latency_cases != "skip" && latency_cases != "only")
      $fatal(1, "GX_LATENCY_CASES must be skip or only, not %s", latency_cases);
    latency_skipped = 0;
    void'($value$plusargs("GX_WORK_DIR=%s", work_dir));
    list_file = $sformatf("%s/gx_case_files_%0d.txt", work_dir, seed);
    if ($system($sformatf("mkdir -p %s && ls -1 %s/*.case > %s", work_dir, dir, list_file)) != 0)
      $fatal(1, "no case files in %s", dir);
    fd = $fopen(list_file, "r");
    while ($fgets(
        line, fd
    )) begin
      line = chomp(line);
      if (line != "") files.push_back(line);
    end
    $fclose(fd);
    foreach (files[i]) begin
      bit ran;
      run_case(files[i], loaded_text, have_set, ran);
      if (!ran) skipped++;
      if (i % 25 == 24) begin
        env.wait_results();
        $display("[%0d] %0d of %0d case files, %0d passed, %0d failed so far", env.ctl.cycle,
                 i + 1, files.size(), env.scoreboard.passed, env.scoreboard.failed);
      end
    end
    env.wait_results();
    if (files.size() == skipped)
      env.scoreboard.note_failure($sformatf("none of the %0d case files ran", files.size()));
    $display("%0d case files replayed, %0d skipped: %0d written for the other build, %0d %s",
             files.size() - skipped, skipped, skipped - latency_skipped, latency_skipped,
             latency_cases == "skip" ? "with a latency limit, which the latency_cases test runs" :
                                       "without a latency limit");
    foreach (limit_cases[limit])
    $display("latency limit %0d: %0d cases, worst header %0d cycles after the last input beat, %s",
             limit, limit_cases[limit], limit_worst[limit], limit_worst_case[limit]);
  endtask

  function string chomp(string s);
    while (s.len() > 0 && (s[s.len()-1] == 8'h0A || s[s.len()-1] == 8'h0D))
    s = s.substr(0, s.len() - 2);
    return s;
  endfunction

  function void split(string s, output string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i <= s.len(); i++) begin
      if (i == s.len() || s[i] == " ") begin
        if (word != "") words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(s[i])};
      end
    end
  endfunction

  function int code_of(int status, string name);
    string malformed[$] = '{
        "",
        "UTF8",
        "CHAR",
        "EOF",
        "DOCTYPE",
        "XMLDECL",
        "SYNTAX",
        "ROOT",
        "CDEND",
        "REFSYNTAX",
        "REFNAME",
        "REFCHAR",
        "MISMATCH",
        "DUPATTR",
        "COMMENT"
    };
    string overflow[$] = '{"", "NAMELEN", "ATTRS", "DOCLEN", "DEPTH", "ACTIVE", "TABLE"};
    if (status == GX_MALFORMED) foreach (malformed[c]) if (c > 0 && malformed[c] == name) return c;
    if (status == GX_OVERFLOW) foreach (overflow[c]) if (c > 0 && overflow[c] == name) return c;
    return -1;
  endfunction

  // One document per file; returns 0 when the file is for the other build
  task run_case(string file, inout string loaded_text, inout bit have_set, output bit ran);
    gx_query queries[$];
    string set_text;
    int limit;
    gx_bytes_t doc;
    gx_result want;
    bit for_this_build;
    gx_doc_item item;
    int latency;
    parse_case(file, queries, set_text, limit, doc, want, for_this_build, latency);
    ran = for_this_build;
    if (!for_this_build) return;
    if ((latency >= 0) != (latency_cases == "only")) begin
      ran = 0;
      latency_skipped++;
      return;
    end

    // Reload only when the query set or the limit changes
    if (!have_set || set_text != loaded_text || limit != env.doc_limit) env.wait_results();
    if (!have_set || set_text != loaded_text) begin
      env.load_queries(queries);
      loaded_text = set_text;
      have_set = 1;
    end
    if (limit != env.doc_limit) begin
      env.drain();
      env.set_doc_limit(limit);
      env.enable();
    end
    // A latency case runs alone, with nothing queued ahead and no output backpressure
    if (latency >= 0) begin
      env.wait_results();
      env.monitor.backpressure_percent = 0;
    end
    item = env.send(doc, file);
    item.latency_limit = latency;
    if (latency >= 0) begin
      env.wait_results();
      if (!limit_cases.exists(latency)) begin
        limit_cases[latency] = 0;
        limit_worst[latency] = -1;
      end
      limit_cases[latency]++;
      if (item.latency > limit_worst[latency]) begin
        limit_worst[latency] = item.latency;
        limit_worst_case[latency] = file;
      end
    end
    if (!item.expected.same_as(want))
      env.scoreboard.note_failure(
          $sformatf(
          "model on %s: %s, the case expects %s", file, item.expected.to_string(), want.to_string()
          ));
  endtask

  function void parse_case(string file, output gx_query queries[$], output string set_text,
                           output int limit, output gx_bytes_t doc, output gx_result want,
                           output bit for_this_build, output int latency);
    int fd = $fopen(file, "r");
    string line;
    bit have_expect = 0;
    queries.delete();
    doc.delete();
    set_text = "";
    limit = 16777216;
    latency = -1;
    want = new();
    for_this_build = 1;
    if (fd == 0) $fatal(1, "cannot open %s", file);
    while ($fgets(
        line, fd
    )) begin
      string words[$];
      string rest = "";
      int space = 0;
      line = chomp(line);
      if (line.len() == 0 || line[0] == "#") continue;
      split(line, words);
      while (space < line.len() && line[space] != " ") space++;
      if (space + 1 < line.len()) rest = line.substr(space + 1, line.len() - 1);
      case (words[0])
        "build":
        for_this_build = words.size() > 1 && words[1] == (env.small_build ? "small" : "large");
        "limit": limit = words[1].atoi();
        "latency": latency = words[1].atoi();
        "query": begin
          gx_query q;
          string   err;
          string   path = words.size() > 2 ? rest.substr(words[1].len() + 1, rest.len() - 1) : "";
          if (!gx_parse_query(gx_bytes_string(gx_unescape(path)), words[1].atoi(), q, err))
            $fatal(1, "%s: %s in %s", file, err, line);
          queries.push_back(q);
          set_text = {set_text, "\n", words[1], " ", path};
        end
        "doc": begin
          gx_bytes_t bytes = gx_unescape(rest);
          foreach (bytes[k]) doc.push_back(bytes[k]);
        end
        "rep": begin
          string text = words.size() > 2 ? rest.substr(words[1].len() + 1, rest.len() - 1) : "";
          gx_bytes_t bytes = gx_unescape(text);
          repeat (words[1].atoi()) foreach (bytes[k]) doc.push_back(bytes[k]);
        end
        "expect": begin
          have_expect = 1;
          if (words.size() > 1 && words[1] == "OK") begin
            want.status = GX_OK;
            for (int k = 2; k < words.size(); k++) want.ids.push_back(words[k].atoi());
            want.field = want.ids.size();
          end else begin
            want.status = words.size() > 1 && words[1] == "MALFORMED" ? GX_MALFORMED : GX_OVERFLOW;
            want.field  = words.size() == 4 ? code_of(want.status, words[2]) : -1;
            if (want.field < 0) $fatal(1, "%s: bad expect line %s", file, line);
            want.offset = words[3].atoi();
          end
        end
        default: $fatal(1, "%s: unknown line %s", file, line);
      endcase
    end
    $fclose(fd);
    if (!have_expect) $fatal(1, "%s: no expect line", file);
  endfunction
endclass
