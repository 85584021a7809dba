// Corner, limit and predicate tests

class gx_corner_tests;
  gx_env env;

  // Parent active-set size of every start tag sent, for the step monitor
  int want_step_states[$];
  int step_mismatches;

  function new(gx_env env);
    this.env = env;
  endfunction

  static task start(gx_env env, string name);
    gx_corner_tests tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "corner_split": split_layouts();
      "corner_deep": deep_runs();
      "limit_active": active_capacity();
      "doclimit_full": doclimit_full();
      "dedup_wrap": dedup_wrap();
      "pred_random": predicate_sets();
      "table_fault": table_fault();
      default: env.scoreboard.note_failure($sformatf("no corner test named %s", name));
    endcase
  endtask

  function void parse_set(string paths[$], output gx_query queries[$]);
    queries.delete();
    foreach (paths[i]) begin
      gx_query q;
      string   err;
      if (!gx_parse_query(paths[i], i, q, err)) $fatal(1, "query %s: %s", paths[i], err);
      queries.push_back(q);
    end
  endfunction

  // Result written as in a case file: OK 0 3, MALFORMED EOF 12, OVERFLOW DOCLEN 4
  function gx_result parse_want(string text);
    string words[$];
    string word = "";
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
    gx_result r = new();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == " ") begin
        if (word != "") words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(text[i])};
      end
    end
    if (words[0] == "OK") begin
      r.status = GX_OK;
      for (int k = 1; k < words.size(); k++) r.ids.push_back(words[k].atoi());
      r.field = r.ids.size();
      return r;
    end
    r.status = words[0] == "MALFORMED" ? GX_MALFORMED : GX_OVERFLOW;
    r.field  = -1;
    if (r.status == GX_MALFORMED) begin
      foreach (malformed[c]) if (c > 0 && malformed[c] == words[1]) r.field = c;
    end else begin
      foreach (overflow[c]) if (c > 0 && overflow[c] == words[1]) r.field = c;
    end
    if (r.field < 0 || words.size() != 3) $fatal(1, "bad expectation %s", text);
    r.offset = words[2].atoi();
    return r;
  endfunction

  // Send a document whose result is also written down from the specification
  function gx_doc_item send_want(gx_bytes_t doc, string label, string want);
    gx_doc_item item = env.send(doc, label);
    gx_result   written = parse_want(want);
    if (!item.expected.same_as(written))
      env.scoreboard.note_failure(
          $sformatf(
          "model on %s: %s, the specification gives %s", label, item.expected.to_string(), want));
    return item;
  endfunction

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

  function void progress_line(string what);
    $display("[%0d] %s: %0d passed, %0d failed so far", env.ctl.cycle, what, env.scoreboard.passed,
             env.scoreboard.failed);
  endfunction

  // Beats that start a new beat at every cut, filled in one of four styles:
  // 0 full beats, 1 holes in every beat, 2 an empty beat at every cut,
  // 3 holes and a separate empty beat carrying tlast
  function void split_layout(int n, int cuts[$], int style, output bit [3:0] layout[$]);
    bit [3:0] holes[4] = '{4'b1010, 4'b0001, 4'b0110, 4'b1101};
    int at = 0;
    int turn = 0;
    int bounds[$];
    layout.delete();
    foreach (cuts[i]) if (cuts[i] > 0 && cuts[i] < n) bounds.push_back(cuts[i]);
    bounds.sort();
    bounds.push_back(n);
    foreach (bounds[b]) begin
      while (at < bounds[b]) begin
        bit [3:0] keep = style == 1 || style == 3 ? holes[turn%4] : 4'hF;
        bit [3:0] fitted = 0;
        int room = bounds[b] - at;
        turn++;
        for (int lane = 0; lane < 4; lane++) begin
          if (keep[lane] && room > 0) begin
            fitted[lane] = 1'b1;
            room--;
            at++;
          end
        end
        layout.push_back(fitted);
      end
      if (style == 2 && b < bounds.size() - 1) layout.push_back(4'h0);
    end
    if (style == 3 || n == 0) layout.push_back(4'h0);
  endfunction

  // Every cut point of short documents, in four beat styles, each bad document followed by a
  // good one on random beats
  task split_layouts();
    string paths[$] = '{"/r/s", "/r[@a='x>y']", "/r[@b='p\"q']", "//s[@k=\"c'd\"]", "//t", "/r/*"};
    string docs[$] = '{
        "<r a=\"x>y\" b='p\"q'><s k=\"c'd\"/>z]]&gt;</r>",
        "<r>ab]]>c</r>",
        "<r><![CDATA[a]]b]]>c]></r>",
        "<r>a>b<t x='>'>]]</t></r>",
        "<r><![CDATA[]]]]><![CDATA[>]]></r>",
        "<r><abc",
        "<r a='1'",
        "<r><s></s",
        "<r>&am",
        "<r a='&#x4",
        "<r>\\xE2\\x82",
        "<r\\xC3",
        "<r><s k='\\xF0\\x9D\\x84",
        "<r>ok</r>\\xE2\\x82\\xAC"
    };
    string want[$] = '{
        "OK 0 1 2 3 5",
        "MALFORMED CDEND 7",
        "OK",
        "OK 4 5",
        "OK",
        "MALFORMED EOF 7",
        "MALFORMED EOF 8",
        "MALFORMED EOF 9",
        "MALFORMED EOF 6",
        "MALFORMED EOF 10",
        "MALFORMED EOF 5",
        "MALFORMED EOF 3",
        "MALFORMED EOF 12",
        "MALFORMED ROOT 9"
    };
    gx_query queries[$];
    gx_bytes_t good = gx_string_bytes("<r><s k=\"c'd\"><t/></s></r>");
    parse_set(paths, queries);
    env.load_queries(queries);
    env.driver.set_stimulus(30, 10, 10, 20);
    foreach (docs[d]) begin
      gx_bytes_t doc = gx_unescape(docs[d]);
      for (int style = 0; style < 4; style++) begin
        for (int cut = 1; cut < doc.size(); cut++) begin
          bit [3:0] layout[$];
          int cuts[$];
          gx_doc_item item;
          cuts.push_back(cut);
          if (style >= 2 && cut + 1 < doc.size()) cuts.push_back(cut + 1);
          split_layout(doc.size(), cuts, style, layout);
          item = send_want(doc, $sformatf("split %0d at %0d style %0d", d, cut, style), want[d]);
          item.layout = layout;
          if (item.expected.status != GX_OK)
            void'(send_want(good, "good after a cut", "OK 0 3 4 5"));
        end
      end
      env.wait_results();
      progress_line($sformatf("document %0d of %0d split every way", d + 1, docs.size()));
    end

    // End a document with tlast alone on a beat without bytes, and send a zero-length one
    begin
      bit [3:0] layout[$] = '{4'hF, 4'h0, 4'h1, 4'h0};
      gx_bytes_t empty;
      gx_doc_item item = send_want(gx_string_bytes("<r/> "), "tlast on an empty beat", "OK");
      item.layout = layout;
      item = send_want(empty, "tlast alone", "MALFORMED EOF 0");
      item.layout.push_back(4'h0);
      void'(send_want(good, "good after tlast alone", "OK 0 3 4 5"));
    end
    env.wait_results();
  endtask

  // Parent active-set sizes of every start tag, from the compiler's counter
  function void count_steps(gx_bytes_t doc);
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
        env.compiler.next_set(sets[$], tags[i].name, tags[i].attr_names, tags[i].attr_values,
                              tags[i].empty, next);
        if (!tags[i].empty) sets.push_back(next);
      end
    end
  endfunction

  // Compare the step monitor's parent set sizes with the counter's, in order
  task watch_steps();
    forever begin
      @(posedge env.ctl.clk);
      if (env.progress.connected === 1'b1 && env.progress.step_done === 1'b1) begin
        if (want_step_states.size() == 0) begin
          step_mismatches++;
          env.scoreboard.note_failure("step monitor reports a step with none expected");
        end else begin
          int want = want_step_states.pop_front();
          if (int'(env.progress.step_states) != want) begin
            step_mismatches++;
            env.scoreboard.note_failure($sformatf(
                                        "step monitor: parent set of %0d states, the counter gives %0d",
                                        env.progress.step_states,
                                        want
                                        ));
          end
        end
      end
    end
  endtask

  // //a//a and //a//b over runs of a up to the nesting limit
  task deep_runs();
    string paths[$] = '{"//a//a", "//a//b", "//a/b", "/a//a//b", "//a//a//a"};
    gx_query queries[$];
    bit connected = env.progress.connected === 1'b1;
    int limit = env.sizes.depth;
    parse_set(paths, queries);
    env.load_queries(queries);
    env.driver.set_stimulus(20, 10, 5, 20);
    env.monitor.backpressure_percent = 20;
    if (connected)
      fork
        watch_steps();
      join_none
    else $display("progress: the design's step monitor is not connected, results checked only");

    for (int d = 1; d <= limit; d++) begin
      string text = "";
      string want;
      gx_bytes_t doc;
      repeat (d) text = {text, "<a>"};
      if (d < limit) text = {text, "<b/>"};
      repeat (d) text = {text, "</a>"};
      doc = gx_string_bytes(text);
      if (d == limit) want = d >= 3 ? "OK 0 4" : "OK 0";
      else if (d == 1) want = "OK 1 2";
      else if (d == 2) want = "OK 0 1 2 3";
      else want = "OK 0 1 2 3 4";
      if (connected) count_steps(doc);
      void'(send_want(doc, $sformatf("run of %0d a", d), want));
      if (d % 32 == 0) begin
        env.wait_results();
        progress_line($sformatf("runs up to %0d", d));
      end
    end

    // One past the limit, then a run broken by other names
    begin
      string text = "";
      repeat (limit) text = {text, "<a>"};
      // Every a still steps, only the b past the limit is refused
      if (connected) count_steps(gx_string_bytes(text));
      text = {text, "<b/>"};
      repeat (limit) text = {text, "</a>"};
      void'(send_want(
          gx_string_bytes(
              text
          ),
          "b one past the limit",
          $sformatf(
              "OVERFLOW DEPTH %0d", 3 * limit + 2)
      ));
      text = "";
      repeat (limit / 2 - 1) text = {text, "<a><x>"};
      text = {text, "<b/>"};
      repeat (limit / 2 - 1) text = {text, "</x></a>"};
      if (connected) count_steps(gx_string_bytes(text));
      void'(send_want(gx_string_bytes(text), "a and x alternating", "OK 0 1 3 4"));
    end
    env.wait_results();
    if (connected) begin
      $display("progress: %0d steps compared with the counter, %0d differ, %0d not reported",
               env.steps_seen, step_mismatches, want_step_states.size());
      if (want_step_states.size() > 0)
        env.scoreboard.note_failure(
            $sformatf("%0d steps never reported by the step monitor", want_step_states.size()));
    end
  endtask

  // Queries //e<i>//z: an element e<i> adds one state to its parent's set and an unknown u
  // keeps the size, so levels e0 to e<g-1>, a levels of u, then e<g> and b - 1 levels of u can
  // end exactly at the active-state entries, with the last level a u
  task active_capacity();
    int capacity = env.sizes.active;
    int limit = env.sizes.depth;
    int grow = -1;
    int first_run = 0;
    int second_run = 0;
    gx_query queries[$];
    string paths[$];
    string names[$];
    string head = "";
    string tail = "";
    string matched = "OK";
    int used = 1;
    int parent[$];

    // Take the shallowest run that leaves a level for <z/>
    for (int g = 1; g < limit; g++) begin
      int rest = capacity - 1 - (g * (g + 3)) / 2;
      if (rest <= 0) break;
      for (int b = 0; b < limit && b * (g + 2) <= rest; b++) begin
        int a = (rest - b * (g + 2)) / (g + 1);
        if (b == 1 || (rest - b * (g + 2)) % (g + 1) != 0 || a + b == 0) continue;
        if (g + a + b < limit && (grow < 0 || g + a + b < grow + first_run + second_run)) begin
          grow = g;
          first_run = a;
          second_run = b;
        end
      end
    end
    if (grow < 0) begin
      env.scoreboard.note_failure("no run of levels fills the active-state entries exactly");
      return;
    end
    for (int i = 0; i < grow; i++) names.push_back($sformatf("e%0d", i));
    repeat (first_run) names.push_back("u");
    if (second_run > 0) names.push_back($sformatf("e%0d", grow));
    repeat (second_run - 1) names.push_back("u");
    for (int i = 0; i <= grow + 1; i++) paths.push_back($sformatf("//e%0d//z", i));
    parse_set(paths, queries);
    env.load_queries(queries);
    $display("active entries: %0d levels of e, %0d of u, then %0d more to fill %0d entries", grow,
             first_run, second_run, capacity);

    // Count the entries level by level with the compiler's counter
    parent.push_back(env.compiler.start_state());
    foreach (names[level]) begin
      string none[$];
      int next[$];
      env.compiler.next_set(parent, names[level], none, none, 0, next);
      used += next.size();
      parent = next;
      if (level < names.size() - 1) head = {head, "<", names[level], ">"};
      if (level < names.size() - 1) tail = {"</", names[level], ">", tail};
      if (names[level] != "u") matched = {matched, $sformatf(" %0d", level < grow ? level : grow)};
    end
    if (used != capacity) begin
      env.scoreboard.note_failure(
          $sformatf("the counter gives %0d entries for the run, expected %0d", used, capacity));
      return;
    end
    $display("active entries: the counter gives %0d after %0d levels, the last set holds %0d",
             used, names.size(), parent.size());

    // Reach the entries exactly, pass them by one with e<g+1> in place of the last u, and pass
    // them on an empty element
    begin
      string extra = $sformatf("e%0d", grow + 1);
      int over_at = head.len() + extra.len() + 1;
      void'(send_want(
          gx_string_bytes({head, "<u><z/></u>", tail}), "entries reached exactly", matched
      ));
      void'(send_want(
          gx_string_bytes(
              {head, "<", extra, "><z/></", extra, ">", tail}
          ),
          "entries passed by one",
          $sformatf(
              "OVERFLOW ACTIVE %0d", over_at)
      ));
      void'(send_want(
          gx_string_bytes(
              {head, "<", extra, "/><z/>", tail}
          ),
          "one past on an empty element",
          matched
      ));

      // A repeated attribute inside the tag that passes the entries comes first
      void'(send_want(
          gx_string_bytes(
              {head, "<", extra, " b='1' b='2'>"}
          ),
          "passed by one with a repeated attribute",
          $sformatf(
              "MALFORMED DUPATTR %0d", over_at + 8)
      ));
      void'(send_want(gx_string_bytes({head, "<u><z/></u>", tail}), "exactly again", matched));
    end
    env.wait_results();
    progress_line("active-state entries");
  endtask

  // One document of exactly 16 MiB and one a byte longer
  //
  // +GX_DOCLIMIT=exact or +GX_DOCLIMIT=over sends only one of the two, so that the halves can
  // run in parallel. Without it both are sent, one after the other.
  task doclimit_full();
    int full = 16777216;
    string part = "both";
    string paths[$] = '{"/a", "//b", "/a/c"};
    string line = "<b>0123456789abcdefghijklmnopqrstuvwxyzABCDEFGHIJKLMNOPQRSTU</b>\n";
    gx_query queries[$];
    gx_bytes_t doc;
    gx_bytes_t line_bytes = gx_string_bytes(line);
    gx_bytes_t end_tag = gx_string_bytes("</a>");
    longint unsigned began;
    if (env.small_build) begin
      $display("doclimit_full runs in the large build only");
      return;
    end
    void'($value$plusargs("GX_DOCLIMIT=%s", part));
    if (part != "both" && part != "exact" && part != "over") begin
      env.scoreboard.note_failure($sformatf("GX_DOCLIMIT=%s, need exact, over or both", part));
      return;
    end
    parse_set(paths, queries);
    env.load_queries(queries);

    // Fill to the limit with lines of text under one root
    doc = gx_string_bytes("<a>");
    while (doc.size() + line_bytes.size() + 4 <= full)
      foreach (line_bytes[i]) doc.push_back(line_bytes[i]);
    while (doc.size() + 4 < full) doc.push_back(" ");
    foreach (end_tag[i]) doc.push_back(end_tag[i]);

    // Send the document of exactly 16 MiB
    if (part != "over") begin
      $display("[%0d] document of %0d bytes built", env.ctl.cycle, doc.size());
      began = env.ctl.cycle;
      void'(send_want(doc, "16 MiB", "OK 0 1"));
      env.wait_results();
      progress_line($sformatf("16 MiB document in %0d cycles", env.ctl.cycle - began));
    end

    // Send it one byte longer, then a short document behind it
    if (part != "exact") begin
      doc.insert(doc.size() - 4, " ");
      $display("[%0d] document of %0d bytes built", env.ctl.cycle, doc.size());
      began = env.ctl.cycle;
      void'(send_want(doc, "16 MiB and one byte", $sformatf("OVERFLOW DOCLEN %0d", full)));
      void'(send_want(gx_string_bytes("<a><c/></a>"), "short after the long", "OK 0 2"));
      env.wait_results();
      progress_line($sformatf("16 MiB plus one in %0d cycles", env.ctl.cycle - began));
    end
  endtask

  // More start tags in one document than the dedup generation counter holds
  task dedup_wrap();
    string paths[$] = '{
        "//s",
        "//r//t",
        "//s/t",
        "//*/t",
        "//r//*//w",
        "//v//w",
        "/r/v/w",
        "//x",
        "/r/s/t"
    };
    gx_query queries[$];
    gx_bytes_t doc;
    gx_bytes_t common = gx_string_bytes("<s><t/></s>");
    gx_bytes_t rare = gx_string_bytes("<v><w/></v>");
    gx_bytes_t end_tag = gx_string_bytes("</r>");
    int tags = 1;
    int wrap = 1 << 16;
    parse_set(paths, queries);
    env.load_queries(queries);

    // Put the rare elements a few tags before and after the counter wraps
    doc = gx_string_bytes("<r>");
    while (tags < wrap + 4000) begin
      if (tags > wrap - 6 && tags < wrap + 6) foreach (rare[i]) doc.push_back(rare[i]);
      else foreach (common[i]) doc.push_back(common[i]);
      tags += 2;
    end
    foreach (end_tag[i]) doc.push_back(end_tag[i]);
    $display("[%0d] document with %0d start tags, %0d bytes", env.ctl.cycle, tags, doc.size());
    void'(send_want(doc, "start tags past the wrap", "OK 0 1 2 3 4 5 6 8"));

    // The same with the rare elements only after the wrap
    doc  = gx_string_bytes("<r>");
    tags = 1;
    while (tags < wrap + 10) begin
      foreach (common[i]) doc.push_back(common[i]);
      tags += 2;
    end
    foreach (rare[i]) doc.push_back(rare[i]);
    foreach (end_tag[i]) doc.push_back(end_tag[i]);
    void'(send_want(doc, "rare elements after the wrap", "OK 0 1 2 3 4 5 6 8"));
    void'(send_want(gx_string_bytes("<r><v><w/></v></r>"), "short after the wrap", "OK 4 5 6"));
    env.wait_results();
    progress_line("dedup generation wrap");
  endtask

  // Random sets where every fifth query carries a predicate, over documents whose values hold
  // references and multi-byte characters
  task predicate_sets();
    int sets = 3;
    int docs_per_set = 150;
    int query_count = env.small_build ? 100 : 400;
    env.driver.set_stimulus(30, 10, 5, 20);
    env.monitor.backpressure_percent = 20;
    for (int set = 0; set < sets; set++) begin
      gx_bytes_t docs[$];
      gx_query plain[$];
      gx_query with_pred[$];
      gx_query queries[$];
      int predicated = 0;
      int next_pred = 0;
      for (int i = 0; i < docs_per_set; i++) docs.push_back(env.docgen.random_doc(8, 30));
      env.querygen.from_docs(docs, query_count, 25, 0, 15, plain);
      env.querygen.from_docs(docs, 4 * query_count, 25, 100, 15, with_pred);

      // Take the next drawn query that got a predicate, since a step without a usable
      // attribute value gets none
      foreach (plain[i]) begin
        gx_query q = plain[i];
        if (i % 5 == 0) begin
          while (next_pred < with_pred.size() && q == plain[i]) begin
            foreach (with_pred[next_pred].steps[s])
            if (with_pred[next_pred].steps[s].has_pred) q = with_pred[next_pred];
            next_pred++;
          end
        end
        foreach (q.steps[s])
        if (q.steps[s].has_pred) begin
          predicated++;
          break;
        end
        q.id = i;
        queries.push_back(q);
      end
      $display("set %0d: %0d queries, %0d with a predicate", set, queries.size(), predicated);
      env.load_queries(queries);
      foreach (docs[i]) void'(env.send(docs[i], $sformatf("set %0d document %0d", set, i)));
      env.wait_results();
      progress_line($sformatf("predicate set %0d", set));
    end
    colliding_predicates();
  endtask

  // Two values of one attribute that share the bank 0 bucket, the tag and the length, so that
  // either lookup finds both predicates as candidates and compares their values in turn
  task colliding_predicates();
    string first_value = "";
    string second_value = "";
    string mixed;
    string value_of[int];
    string paths[$];
    gx_query queries[$];
    string err;
    int symbol;
    int tries = 0;
    parse_set('{"//p[@k='x']", "//p"}, queries);
    if (!env.compiler.compile(queries, err))
      $fatal(1, "trial set refused by the compiler: %s", err);
    symbol = env.compiler.symbol_of["k"];

    // Draw eight-letter values until two share the tag and the bank 0 bucket
    while (second_value == "" && tries < 1000000) begin
      string value = "";
      bit [31:0] c;
      int key;
      repeat (8) value = {value, string'(8'($urandom_range("z", "a")))};
      c   = gx_crc32c(gx_pred_key_bytes(symbol, value));
      key = int'(c[31:22]) * env.sizes.pred_buckets + int'(c & (env.sizes.pred_buckets - 1));
      if (value_of.exists(key) && value_of[key] != value) begin
        first_value  = value_of[key];
        second_value = value;
      end else begin
        value_of[key] = value;
      end
      tries++;
    end
    if (second_value == "") begin
      env.scoreboard.note_failure("no two predicate values share a bucket and a tag");
      return;
    end
    $display("[%0d] values %s and %s of k share a bucket and a tag after %0d draws", env.ctl.cycle,
             first_value, second_value, tries);

    paths = '{{"//p[@k='", first_value, "']"}, {"//p[@k='", second_value, "']"}, "//p"};
    parse_set(paths, queries);
    env.load_queries(queries);
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    void'(send_want(
        gx_string_bytes({"<p k='", first_value, "'/>"}), "first colliding value", "OK 0 2"
    ));
    void'(send_want(
        gx_string_bytes({"<p k='", second_value, "'/>"}), "second colliding value", "OK 1 2"
    ));
    mixed = {"<r><p k='", second_value, "'/><p k='", first_value, "'></p>"};
    mixed = {mixed, "<p k='", first_value, "x'/></r>"};
    void'(send_want(gx_string_bytes(mixed), "colliding values back to back", "OK 0 1 2"));
    void'(send_want(
        gx_string_bytes({"<p k='", first_value.substr(0, 6), "'/>"}), "shorter value", "OK 2"
    ));
    env.wait_results();
    progress_line("colliding predicate values");
  endtask

  // A bank whose every overflow bit is set loops the probe until the chain limit
  task table_fault();
    string paths[$] = '{"/a", "/a/b", "//c", "/a//b[@k='v']"};
    gx_query queries[$];
    gx_tbl_entry_t corrupted[$];
    int bank;
    int resp;
    int written = 0;
    int faults = 2;
    parse_set(paths, queries);
    env.load_queries(queries);
    void'(send_want(gx_string_bytes("<a><b/></a>"), "before the fault", "OK 0 1"));
    env.wait_results();

    // Set the overflow bit of every bucket in the start state's bank
    bank = env.sizes.bank_of(env.compiler.start_state());
    env.drain();
    foreach (env.compiler.entries[i]) begin
      gx_tbl_entry_t e = env.compiler.entries[i];
      if (e.sel == GX_SEL_TRANS && e.addr / env.sizes.trans_buckets == bank) begin
        e.data[env.sizes.trans_overflow_bit] = 1'b1;
        env.axil.write_entry(e, resp);
        env.axil.written[(longint'(e.sel)<<32)|longint'(e.addr)] = e.data;
        if (resp != GX_RESP_OKAY)
          env.scoreboard.note_failure($sformatf("corrupting write got response %0d", resp));
        written++;
      end
      corrupted.push_back(e);
    end
    $display("[%0d] overflow bits set in %0d buckets of bank %0d", env.ctl.cycle, written, bank);
    env.write_reg('h118, 0, GX_RESP_OKAY, "CNT_TABLE_FAULTS");
    env.enable();
    env.image.load(corrupted, env.compiler.start_state(), env.compiler.accept_count);

    // Expect the fault from the image simulator and from the specification
    begin
      string docs[$] = '{"<a><b/></a>", "<zz/>", "<a k='v'><b/></a>", "<zz><c/></zz>"};
      string want[$] = '{"OVERFLOW TABLE 2", "OK", "OVERFLOW TABLE 8", "OK 2"};

      // The descendant state of //c probes in its own bank
      if (env.sizes.bank_of(env.compiler.root.desc_child.number) == bank) begin
        want[3] = "OVERFLOW TABLE 7";
        faults++;
      end
      foreach (docs[i]) begin
        gx_bytes_t doc = gx_string_bytes(docs[i]);
        gx_result  from_image = env.image.run(doc);
        gx_result  written_want = parse_want(want[i]);
        if (!from_image.same_as(written_want))
          env.scoreboard.note_failure($sformatf(
                                      "image simulator on %s: %s, the specification gives %s",
                                      docs[i],
                                      from_image.to_string(),
                                      want[i]
                                      ));
        void'(send_expected(doc, $sformatf("corrupted image %0d", i), written_want));
      end
    end
    env.wait_results();
    progress_line("corrupted bank");
    env.check_reg('h118, faults, "CNT_TABLE_FAULTS");
    env.check_reg(GX_REG_CNT_OVF + 4 * 6, faults, "CNT_OVF[6]");

    // Reload the image and check that matching is back
    env.load_queries(queries);
    void'(send_want(gx_string_bytes("<a><b/></a>"), "after the reload", "OK 0 1"));
    void'(send_want(
        gx_string_bytes("<a><x><b k='v'/></x></a>"), "predicate after the reload", "OK 0 3"
    ));
    env.wait_results();
    progress_line("reloaded image");
  endtask
endclass
