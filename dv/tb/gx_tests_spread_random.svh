// Random spread-state tests

class gx_spread_random_tests;
  gx_env env;
  gx_loop_stress_gen gen;
  int unsigned seed;

  // Query shapes: a, b and c stand for names of the round, P for a predicate
  string shapes[$] = '{"//a//b", "//a/b", "//*//b", "/a//a//b", "//a//a", "//aP//b", "//a//b/c",
                       "//a/*//b", "//*/a", "/a/*", "//a//*", "//a//a//a", "/a//bP", "//aP/b",
                       "//*P//a", "//a//b//c", "//a/b//a", "/*//a/b", "//a//a/b", "//a/a"};
  string predicates[$] = '{"[@k='1']", "[@k='2']", "[@p='A&B']", "[@p='1']"};

  // Figures of the whole run
  int rounds;
  int queries_loaded;
  int spread_loaded;
  int docs_sent;
  int docs_ok;
  int other_results;
  int steps_counted;
  int spread_meetings;
  int streamed_meetings;
  int deepest;
  int mode_rounds[string];
  int numbering_rounds[string];
  int quiet_rounds;

  function new(gx_env env);
    this.env = env;
  endfunction

  static task start(gx_env env, string name);
    gx_spread_random_tests tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "spread_random": stress();
      default: env.scoreboard.note_failure($sformatf("no spread test named %s", name));
    endcase
  endtask

  function void fail(string text);
    env.scoreboard.note_failure(text);
  endfunction

  function int arg(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  // Fill one shape with the round's names and predicates
  function string fill(string shape);
    string slot[3];
    string path = "";
    slot[0] = gen.rng.pick(gen.names);
    slot[1] = gen.rng.chance(40) ? slot[0] : gen.rng.pick(gen.names);
    slot[2] = gen.rng.chance(30) ? slot[1] : gen.rng.pick(gen.names);
    for (int i = 0; i < shape.len(); i++) begin
      case (shape[i])
        "a": path = {path, slot[0]};
        "b": path = {path, slot[1]};
        "c": path = {path, slot[2]};
        "P": path = {path, gen.rng.pick(predicates)};
        default: path = {path, string'(shape[i])};
      endcase
    end
    return path;
  endfunction

  // Two to four names, and a set over them with many // and * steps
  function void draw_paths(output string paths[$]);
    string pool[$] = '{"x", "y", "z", "w"};
    int count = gen.rng.between(2, 4);
    gen.names.delete();
    for (int i = 0; i < count; i++) gen.names.push_back(pool[i]);
    gen.attr_names = '{"k", "p"};
    paths.delete();
    repeat (gen.rng.between(2, 10)) paths.push_back(fill(shapes[gen.rng.below(shapes.size())]));
    repeat (gen.rng.between(0, 8)) paths.push_back(gen.random_path(4, 70, 35, 20));
  endfunction

  // Query IDs in order, or spread over the whole ID range
  function void parse_paths(string paths[$], output gx_query queries[$]);
    bit taken[int];
    bit sparse = gen.rng.chance(50);
    queries.delete();
    foreach (paths[i]) begin
      gx_query q;
      string err;
      int id = i;
      if (sparse) begin
        do id = gen.rng.below(env.sizes.queries); while (taken.exists(id));
        taken[id] = 1;
      end
      if (!gx_parse_query(paths[i], id, q, err)) $fatal(1, "query %s: %s", paths[i], err);
      queries.push_back(q);
    end
  endfunction

  // Prefixes of the states that accept no query, from a compile of the set
  function void state_prefixes(gx_query queries[$], output string descendant[$],
                               output string others[$]);
    gx_trie_node pending[$];
    string err;
    descendant.delete();
    others.delete();
    if (!env.compiler.compile(queries, err)) return;
    pending.push_back(env.compiler.root);
    while (pending.size() > 0) begin
      gx_trie_node n = pending.pop_front();
      if (n.query_ids.size() == 0) begin
        if (n.is_desc) descendant.push_back(env.compiler.prefix_of(n));
        else others.push_back(env.compiler.prefix_of(n));
      end
      foreach (n.children[key]) pending.push_back(n.children[key]);
      if (n.desc_child != null) pending.push_back(n.desc_child);
    end
  endfunction

  // Compile with one numbering and spreading; 0 when the set is refused
  function bit fits(gx_query queries[$], string numbering);
    string err;
    string previous = env.compiler.numbering;
    bit ok;
    env.compiler.numbering = numbering;
    ok = env.compiler.compile(queries, err);
    env.compiler.numbering = previous;
    if (!ok) $display("[%0d] round %0d: set of %0d queries refused (%s)", env.ctl.cycle, rounds,
                      queries.size(), err);
    return ok;
  endfunction

  // Load with every state, a random part of the prefixes or the keys alone spread, then
  // put the compiler's options back
  task load(gx_query queries[$], string mode, string numbering, output string chosen);
    string descendant[$];
    string others[$];
    string previous = env.compiler.numbering;
    chosen = "";
    if (mode == "prefixes") begin
      state_prefixes(queries, descendant, others);
      foreach (descendant[i])
        if (gen.rng.chance(70)) env.compiler.spread_prefixes[descendant[i]] = 1;
      foreach (others[i]) if (gen.rng.chance(35)) env.compiler.spread_prefixes[others[i]] = 1;
      foreach (env.compiler.spread_prefixes[p]) chosen = {chosen, " '", p, "'"};
    end
    env.compiler.spread_all = mode == "all";
    env.compiler.numbering = numbering;
    env.load_queries(queries);
    env.compiler.spread_prefixes.delete();
    env.compiler.spread_all = 0;
    env.compiler.numbering = previous;
    env.check_reg(GX_REG_SPREAD_FIRST, env.compiler.spread_first, "SPREAD_FIRST");
  endtask

  // Input holes and idle cycles, and output backpressure, or none of them in every fourth round
  function void random_stimulus();
    if (rounds % 4 == 1) begin
      env.driver.set_stimulus(0, 0, 0, 0);
      env.monitor.backpressure_percent = 0;
      quiet_rounds++;
    end else begin
      env.driver.set_stimulus(gen.rng.between(0, 60), gen.rng.between(0, 30),
                              gen.rng.between(0, 10), gen.rng.between(0, 40));
      env.monitor.backpressure_percent = gen.rng.between(0, 60);
    end
  endfunction

  function string open_tag(string name);
    string attrs = gen.rng.chance(gen.attr_percent) ? gen.attributes(gen.rng.between(1, 2)) : "";
    return {"<", name, attrs, ">"};
  endfunction

  function string empty_tag(string name);
    string attrs = gen.rng.chance(gen.attr_percent) ? gen.attributes(gen.rng.between(1, 2)) : "";
    return {"<", name, attrs, "/>"};
  endfunction

  // Runs of one name nested in each other, a closed sibling now and then ahead of the next
  // level, and first children with siblings at the bottom
  function string nested_runs(int levels);
    string head = "";
    string tail = "";
    string bottom = "";
    int level = 0;
    while (level < levels) begin
      string name = gen.rng.pick(gen.names);
      int run = gen.rng.between(1, 6);
      for (int i = 0; i < run && level < levels; i++) begin
        if (level > 0 && gen.rng.chance(25)) head = {head, empty_tag(gen.rng.pick(gen.names))};
        head = {head, open_tag(name)};
        tail = {"</", name, ">", tail};
        level++;
      end
    end
    repeat (gen.rng.between(1, 3)) begin
      string name = gen.rng.pick(gen.names);
      if (gen.rng.chance(60)) bottom = {bottom, empty_tag(name)};
      else bottom = {bottom, open_tag(name), empty_tag(gen.rng.pick(gen.names)), "</", name, ">"};
    end
    return {head, bottom, tail};
  endfunction

  // A document of the round: nested runs, or the stress generator's tree with long runs
  function gx_bytes_t draw_doc();
    int depth = env.sizes.depth;
    gen.run_percent = gen.rng.between(50, 95);
    gen.unknown_percent = 5;
    gen.empty_percent = gen.rng.between(10, 30);
    gen.attr_percent = gen.rng.between(15, 50);
    gen.most_attrs = 2;
    gen.match_percent = gen.rng.between(50, 90);
    gen.text_percent = 10;
    if (gen.rng.chance(40)) begin
      int levels = gen.rng.chance(15) ? gen.rng.between(depth - 6, depth - 2) :
                                        gen.rng.between(2, 24);
      return gx_string_bytes(nested_runs(levels));
    end else begin
      int spine = gen.rng.chance(15) ? gen.rng.between(depth - 4, depth) : gen.rng.between(3, 20);
      gen.fanout = gen.rng.between(1, 4);
      gen.depth_limit = depth;
      gen.budget = gen.rng.between(20, 80) + spine;
      return gx_string_bytes(gen.document(gen.rng.chance(20) ? gen.rng.pick(gen.names) : "",
                                          spine));
    end
  endfunction

  // Steps whose next set receives a spread state twice, and first children whose streamed
  // parent set still holds that duplicate
  function void tally(gx_bytes_t doc);
    gx_compiler c = env.compiler;
    gx_tag_event tags[$];
    int sets[$][$];
    bit doubled[$];
    int root_set[$];
    bit after_open = 0;
    root_set.push_back(c.start_state());
    sets.push_back(root_set);
    doubled.push_back(0);
    env.image.reader.read(doc, tags);
    foreach (tags[i]) begin
      if (tags[i].is_end) begin
        if (sets.size() > 1) begin
          void'(sets.pop_back());
          void'(doubled.pop_back());
        end
        after_open = 0;
      end else begin
        int next[$];
        bit twice = step_counts(sets[$], tags[i], next);
        steps_counted++;
        spread_meetings += twice;
        if (after_open && doubled[$]) streamed_meetings++;
        after_open = !tags[i].empty;
        if (!tags[i].empty) begin
          sets.push_back(next);
          doubled.push_back(twice);
          if (sets.size() - 1 > deepest) deepest = sets.size() - 1;
        end
      end
    end
  endfunction

  // Next set of one start tag; 1 when a spread state is received more than once
  function bit step_counts(int parent[$], gx_tag_event tag, output int next[$]);
    gx_compiler c = env.compiler;
    int seen[int];
    int preds[$];
    int sym = c.symbol_of.exists(tag.name) ? c.symbol_of[tag.name] : -1;
    bit twice = 0;
    c.satisfied_preds(tag.attr_names, tag.attr_values, preds);
    next.delete();
    foreach (parent[i]) begin
      gx_trie_node node;
      int t = parent[i];
      int targets[$];
      if (t < 0 || t >= c.by_number.size() || c.by_number[t] == null) continue;
      node = c.by_number[t];
      if (node.is_desc) targets.push_back((t << 2) | 1);
      targets.push_back(node.desc_target);
      targets.push_back(node.wild_a);
      targets.push_back(node.wild_b);
      if (sym >= 0) begin
        longint key = c.trans_key(t, sym, c.sizes.pkey_none);
        if (c.target_a.exists(key)) begin
          targets.push_back(c.target_a[key]);
          targets.push_back(c.target_b[key]);
        end
        foreach (preds[p]) begin
          key = c.trans_key(t, sym, preds[p]);
          if (c.target_a.exists(key)) begin
            targets.push_back(c.target_a[key]);
            targets.push_back(c.target_b[key]);
          end
        end
      end
      foreach (preds[p]) begin
        longint key = c.trans_key(t, c.sizes.sym_wild, preds[p]);
        if (c.target_a.exists(key)) begin
          targets.push_back(c.target_a[key]);
          targets.push_back(c.target_b[key]);
        end
      end
      foreach (targets[k]) begin
        int s = targets[k] >> 2;
        if (!(targets[k] & 1)) continue;
        if (!seen.exists(s)) seen[s] = 0;
        seen[s]++;
        if (seen[s] > 1 && s >= c.spread_first) twice = 1;
      end
    end
    foreach (seen[s]) next.push_back(s);
    return twice;
  endfunction

  task round();
    string paths[$];
    gx_query queries[$];
    string modes[5] = '{"all", "prefixes", "keys", "all", "prefixes"};
    string numberings[4] = '{"spread", "spread", "in_order", "one_lane"};
    string mode = modes[rounds % 5];
    string numbering = numberings[gen.rng.below(4)];
    string chosen;
    int count = arg("GX_DOCS", env.small_build ? 12 : 6);
    int meetings_before = spread_meetings;
    int streamed_before = streamed_meetings;
    for (int attempt = 0; attempt < 4; attempt++) begin
      draw_paths(paths);
      parse_paths(paths, queries);
      if (fits(queries, numbering)) break;
      queries.delete();
    end
    if (queries.size() == 0) begin
      fail($sformatf("round %0d: no set fits the build", rounds));
      return;
    end
    load(queries, mode, numbering, chosen);
    queries_loaded += queries.size();
    spread_loaded += env.compiler.spread_count;
    mode_rounds[mode] = mode_rounds.exists(mode) ? mode_rounds[mode] + 1 : 1;
    numbering_rounds[numbering] = numbering_rounds.exists(numbering) ?
        numbering_rounds[numbering] + 1 : 1;
    random_stimulus();
    $display("[%0d] round %0d: %0d queries over %0d names, spread %s%s, numbering %s, %0d spread states from %0d, holes %0d%% idles %0d%% backpressure %0d%%",
             env.ctl.cycle, rounds, queries.size(), gen.names.size(), mode, chosen, numbering,
             env.compiler.spread_count, env.compiler.spread_first, env.driver.hole_percent,
             env.driver.idle_percent, env.monitor.backpressure_percent);
    foreach (queries[i])
      $display("[%0d] round %0d: query %0d %s", env.ctl.cycle, rounds, queries[i].id,
               queries[i].to_string());

    // Send the documents, the model and the image simulator giving each expected result
    for (int i = 0; i < count; i++) begin
      gx_bytes_t doc = draw_doc();
      gx_doc_item item = env.send(doc, $sformatf("round %0d document %0d", rounds, i));
      docs_sent++;
      if (item.expected.status == GX_OK) begin
        docs_ok++;
        tally(doc);
      end else begin
        other_results++;
      end
    end
    env.wait_results();
    $display("[%0d] round %0d: %0d documents, %0d steps met a spread duplicate and %0d first children streamed one; %0d passed, %0d failed so far",
             env.ctl.cycle, rounds, count, spread_meetings - meetings_before,
             streamed_meetings - streamed_before, env.scoreboard.passed, env.scoreboard.failed);
  endtask

  task stress();
    int round_count = arg("GX_SETS", env.small_build ? 70 : 10);
    if (!$value$plusargs("GX_SEED=%d", seed)) seed = 1;
    gen = new(seed * 104729 + 31, env.sizes);

    // Values of the predicates, so that attributes often satisfy them
    gen.value_text = '{"1", "A&B", "2"};
    gen.value_forms = '{'{"1", "&#49;", "&#x31;"}, '{"A&amp;B", "A&#38;B"}, '{"2", "&#50;"}};
    for (rounds = 0; rounds < round_count; rounds++) round();
    summary();
  endtask

  function void summary();
    string text = "";
    foreach (mode_rounds[m]) text = {text, $sformatf(" %s %0d", m, mode_rounds[m])};
    $display("spread_random: %0d rounds, spread by%s; %0d without holes, idles or backpressure",
             rounds, text, quiet_rounds);
    text = "";
    foreach (numbering_rounds[n]) text = {text, $sformatf(" %s %0d", n, numbering_rounds[n])};
    $display("spread_random: numbering%s", text);
    $display("spread_random: %0d queries and %0d spread states loaded, %0d documents, %0d OK and %0d other",
             queries_loaded, spread_loaded, docs_sent, docs_ok, other_results);
    $display("spread_random: %0d steps of OK documents, %0d met a spread duplicate, %0d first children streamed one, deepest %0d levels",
             steps_counted, spread_meetings, streamed_meetings, deepest);
    if (streamed_meetings == 0)
      fail("no first child took a parent set with a spread duplicate");
  endfunction
endclass
