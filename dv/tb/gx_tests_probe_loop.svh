// Step loop stress test

typedef class gx_tests;

function automatic bit gx_has_text(string text, string part);
  for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return 1;
  return 0;
endfunction

// Documents and query sets that load the step loop
class gx_loop_stress_gen;
  gx_rng rng;
  gx_sizes sizes;

  // Vocabulary of the round
  string names[$];
  string attr_names[$];

  // Predicate values as queries carry them, and the ways a document can write each one
  string value_text[$];
  string value_forms[$][$];

  // Shape of the documents of the round, percentages per element
  int run_percent;
  int unknown_percent;
  int empty_percent;
  int attr_percent;
  int most_attrs;
  int match_percent;
  int text_percent;
  int fanout;
  int budget;
  int depth_limit;

  protected string out;

  function new(int unsigned seed, gx_sizes sizes);
    rng = new(seed);
    this.sizes = sizes;
    add_value("1", '{"1", "&#49;", "&#x31;"});
    add_value("A&B", '{"A&amp;B", "A&#38;B", "A&#x26;B"});
    add_value("x<y", '{"x&lt;y", "x&#60;y", "x&#x3C;y"});
    add_value("a>b", '{"a>b", "a&gt;b", "a&#62;b"});
    add_value("a b", '{"a b", "a\tb", "a\nb", "a\r\nb", "a&#32;b", "a\rb"});
    add_value("\342\202\254", '{"\342\202\254", "&#x20AC;", "&#8364;"});
    add_value("EUR", '{"EUR", "&#69;UR", "E&#x55;R"});
    add_value("", '{""});
    add_value("0123456789abcdef0123456789ABCDEF", '{"0123456789abcdef0123456789ABCDEF",
                                                   "&#48;123456789abcdef0123456789ABCDEF"});
    add_value("M\303\274ller", '{"M\303\274ller", "M&#xFC;ller", "M&#252;ller"});
    add_value("2", '{"2", "&#50;"});
  endfunction

  protected function void add_value(string text, string forms[$]);
    value_text.push_back(text);
    value_forms.push_back(forms);
  endfunction

  // A value that satisfies no predicate of the pool: too long, or one byte off
  function string other_value();
    case (rng.below(4))
      0: return "0123456789abcdef0123456789ABCDEF!";
      1: return "EURO";
      2: return "a  b";
      default: return "3";
    endcase
  endfunction

  function string form_of(int value);
    return value_forms[value][rng.below(value_forms[value].size())];
  endfunction

  // Path of the subset over the round's names
  function string random_path(int most_steps, int desc_percent, int wild_percent,
                              int pred_percent);
    string path = "";
    repeat (rng.between(1, most_steps)) begin
      path = {path, rng.chance(desc_percent) ? "//" : "/"};
      path = {path, rng.chance(wild_percent) ? "*" : rng.pick(names)};
      if (rng.chance(pred_percent))
        path = {path, "[@", rng.pick(attr_names), "='", value_text[rng.below(value_text.size())],
                "']"};
    end
    return path;
  endfunction

  // Attributes of one start tag, at most count of them with distinct names
  function string attributes(int count);
    string text = "";
    string pool[$] = attr_names;
    for (int k = pool.size() - 1; k > 0; k--) begin
      int j = rng.below(k + 1);
      string t = pool[k];
      pool[k] = pool[j];
      pool[j] = t;
    end
    for (int k = 0; k < count && k < pool.size(); k++) begin
      string quote = rng.chance(50) ? "'" : "\"";
      string value = rng.chance(match_percent) ? form_of(rng.below(value_text.size())) :
                                                 other_value();
      text = {text, rng.chance(80) ? " " : "\n ", pool[k], rng.chance(10) ? " = " : "=", quote,
              value, quote};
    end
    return text;
  endfunction

  function string text_piece();
    case (rng.below(8))
      0: return "<!-- c -->";
      1: return "&amp;&#x41;";
      2: return "\n  ";
      3: return "<![CDATA[<x/>]]>";
      4: return "<?p d?>";
      default: return "t";
    endcase
  endfunction

  // One element and its subtree. Each element of the spine has one child that carries the
  // spine on until spine_left levels are open below it.
  protected function void element(int level, string parent_name, int spine_left);
    string name;
    string attrs = "";
    int children;
    int spine_child = -1;
    if (parent_name != "" && rng.chance(run_percent)) name = parent_name;
    else if (rng.chance(unknown_percent)) name = "zz";
    else name = rng.pick(names);
    if (rng.chance(attr_percent)) attrs = attributes(rng.between(1, most_attrs));
    budget--;

    // Leave an element empty now and then
    if (spine_left == 0 && (rng.chance(empty_percent) || level >= depth_limit)) begin
      out = {out, "<", name, attrs, rng.chance(20) ? " />" : "/>"};
      return;
    end
    out = {out, "<", name, attrs, rng.chance(10) ? " >" : ">"};
    children = (level < depth_limit && budget > 0) ? rng.between(0, fanout) : 0;
    if (spine_left > 0) begin
      if (children == 0) children = 1;
      spine_child = rng.below(children);
    end
    for (int i = 0; i < children; i++) begin
      if (rng.chance(text_percent)) out = {out, text_piece()};
      if (i == spine_child) element(level + 1, name, spine_left - 1);
      else if (budget > 0) element(level + 1, name, 0);
    end
    if (rng.chance(text_percent)) out = {out, text_piece()};
    out = {out, "</", name, rng.chance(10) ? " >" : ">"};
  endfunction

  // A document whose first child chain reaches spine_depth levels
  function string document(string root, int spine_depth);
    out = rng.chance(30) ? "<?xml version=\"1.0\"?>\n" : "";
    if (root == "") begin
      element(1, "", spine_depth > 1 ? spine_depth - 1 : 0);
    end else begin
      out = {out, "<", root, ">"};
      budget--;
      while (budget > 0) begin
        if (rng.chance(text_percent)) out = {out, text_piece()};
        element(2, root, spine_depth > 2 ? spine_depth - 2 : 0);
        spine_depth = 0;
      end
      out = {out, "</", root, ">"};
    end
    if (rng.chance(30)) out = {out, "\n"};
    return out;
  endfunction
endclass

class gx_probe_loop_tests extends gx_loop_tests;
  gx_loop_stress_gen gen;
  int unsigned seed;
  string theme;

  // Figures of the whole run
  int rounds;
  int docs_sent;
  int docs_ok;
  int docs_watched;
  int queries_loaded;
  int status_seen[3][16];
  int steps_counted;
  int largest_parent;
  int largest_next;
  int largest_entries;
  int most_duplicates;
  longint duplicate_total;
  longint raw_total;
  int deepest;
  int active_exact;
  int active_passed;
  int depth_exact;
  int depth_passed;
  int attrs_full;
  int attrs_passed;
  int spread_states;
  int theme_rounds[string];

  // Folder for a case file of every document sent (GX_DUMP_DIR), for reducing a failure
  string dump_dir;
  string numbering_used;

  function new(gx_env env);
    super.new(env);
    if (!$value$plusargs("GX_DUMP_DIR=%s", dump_dir)) dump_dir = "";
  endfunction

  // Text of a case-file line, with the escapes the case reader takes
  function string case_text(gx_bytes_t bytes);
    string s = "";
    foreach (bytes[i]) begin
      byte unsigned b = bytes[i];
      if (b == "\\") s = {s, "\\\\"};
      else if (b >= 8'h20 && b < 8'h7F) s = {s, string'(b)};
      else s = {s, $sformatf("\\x%02h", b)};
    end
    return s;
  endfunction

  function string expect_text(gx_result r);
    string malformed[15] = '{"", "UTF8", "CHAR", "EOF", "DOCTYPE", "XMLDECL", "SYNTAX", "ROOT",
                             "CDEND", "REFSYNTAX", "REFNAME", "REFCHAR", "MISMATCH", "DUPATTR",
                             "COMMENT"};
    string overflow[7] = '{"", "NAMELEN", "ATTRS", "DOCLEN", "DEPTH", "ACTIVE", "TABLE"};
    string s;
    if (r.status == GX_OK) begin
      s = "OK";
      foreach (r.ids[i]) s = {s, $sformatf(" %0d", r.ids[i])};
      return s;
    end
    if (r.status == GX_MALFORMED) return $sformatf("MALFORMED %s %0d", malformed[r.field], r.offset);
    return $sformatf("OVERFLOW %s %0d", overflow[r.field], r.offset);
  endfunction

  // Write one document with the loaded set as a case file
  function void dump(gx_doc_item item);
    string file = $sformatf("%s/d%05d.case", dump_dir, item.index);
    int fd = $fopen(file, "w");
    if (fd == 0) $fatal(1, "cannot write %s", file);
    $fdisplay(fd, "# %s, numbering %s", item.label, numbering_used);
    $fdisplay(fd, "build %s", env.small_build ? "small" : "large");
    foreach (env.loaded[i])
      $fdisplay(fd, "query %0d %s", env.loaded[i].id,
                case_text(gx_string_bytes(env.loaded[i].to_string())));
    for (int at = 0; at < item.bytes.size(); at += 64) begin
      gx_bytes_t part;
      for (int k = at; k < at + 64 && k < item.bytes.size(); k++) part.push_back(item.bytes[k]);
      $fdisplay(fd, "doc %s", case_text(part));
    end
    $fdisplay(fd, "expect %s", expect_text(item.expected));
    $fclose(fd);
  endfunction

  static task start(gx_env env, string name);
    gx_probe_loop_tests tests = new(env);
    tests.stress(name);
  endtask

  function int arg(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  // Next set of one start tag, with the targets counted before dedup
  function int raw_step(int parent[$], string elem, string attr_names[$], string attr_values[$],
                        output int next[$]);
    gx_compiler c = env.compiler;
    bit in_set[int];
    int preds[$];
    int raw = 0;
    int sym = c.symbol_of.exists(elem) ? c.symbol_of[elem] : -1;
    c.satisfied_preds(attr_names, attr_values, preds);
    next.delete();
    foreach (parent[i]) begin
      gx_trie_node node;
      int t = parent[i];
      int targets[$];
      if (t < 0 || t >= c.by_number.size() || c.by_number[t] == null) continue;
      node = c.by_number[t];
      if (node.is_desc) begin
        in_set[t] = 1;
        raw++;
      end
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
        if (targets[k] & 1) begin
          in_set[targets[k]>>2] = 1;
          raw++;
        end
      end
    end
    foreach (in_set[s]) next.push_back(s);
    return raw;
  endfunction

  // Step figures of a well-formed document whose result is OK
  function void tally(gx_bytes_t doc);
    gx_tag_event tags[$];
    int sets[$][$];
    int root_set[$];
    int used = 1;
    root_set.push_back(env.compiler.start_state());
    sets.push_back(root_set);
    env.image.reader.read(doc, tags);
    foreach (tags[i]) begin
      if (tags[i].is_end) begin
        if (sets.size() > 1) begin
          used -= sets[$].size();
          void'(sets.pop_back());
        end
      end else begin
        int next[$];
        int raw = raw_step(sets[$], tags[i].name, tags[i].attr_names, tags[i].attr_values, next);
        int duplicates = raw - next.size();
        steps_counted++;
        raw_total += raw;
        duplicate_total += duplicates;
        if (duplicates > most_duplicates) most_duplicates = duplicates;
        if (sets[$].size() > largest_parent) largest_parent = sets[$].size();
        if (next.size() > largest_next) largest_next = next.size();
        if (!tags[i].empty) begin
          sets.push_back(next);
          used += next.size();
          if (used > largest_entries) largest_entries = used;
          if (sets.size() - 1 > deepest) deepest = sets.size() - 1;
        end
      end
    end
  endfunction

  // Compile with one numbering, keeping the loaded image; 0 when the set is refused
  function bit fits(gx_query queries[$], string numbering);
    string err;
    string previous = env.compiler.numbering;
    bit ok;
    env.compiler.numbering = numbering;
    ok = env.compiler.compile(queries, err);
    env.compiler.numbering = previous;
    if (!ok) $display("[%0d] round %0d: set of %0d queries refused (%s), drawn again", env.ctl.cycle,
                      rounds, queries.size(), err);
    return ok;
  endfunction

  // Query IDs in order, or spread over the whole ID range
  function void parse_paths(string paths[$], output gx_query queries[$]);
    int ids[$];
    bit taken[int];
    bit sparse = gen.rng.chance(50);
    queries.delete();
    foreach (paths[i]) begin
      int id = i;
      if (sparse) begin
        do id = gen.rng.below(env.sizes.queries); while (taken.exists(id));
        taken[id] = 1;
      end
      ids.push_back(id);
    end
    foreach (paths[i]) begin
      gx_query q;
      string   err;
      if (!gx_parse_query(paths[i], ids[i], q, err)) $fatal(1, "query %s: %s", paths[i], err);
      queries.push_back(q);
    end
  endfunction

  // Runs of one name: //a//a, //a//b, //*//a and /a/*/* over deep runs of a
  function void runs_set(output string paths[$]);
    string fixed[$] = '{"//a//a", "//a//b", "//*//a", "/a/*/*", "//a", "//a/a", "//b",
                        "/a//a//b", "//a//*", "/*//a/b", "//a[@k='1']//a", "//*/a/*", "//a//a//a",
                        "/r//a//a//b", "//b//a", "/*/*"};
    gen.names = '{"a", "b", "c"};
    if (gen.rng.chance(50)) gen.names.push_back("d");
    gen.attr_names = '{"k", "p"};
    paths = fixed;
    repeat (gen.rng.between(4, env.small_build ? 30 : 80))
      paths.push_back(gen.random_path(5, 60, 30, 10));
  endfunction

  // Many // and * steps over few names, for large sets and many duplicates
  function void mix_set(output string paths[$]);
    string pool[$] = '{"a", "b", "c", "d", "e", "Nm", "Id", "Amt"};
    int count = env.small_build ? gen.rng.between(30, 120) : gen.rng.between(60, 400);
    gen.names.delete();
    repeat (gen.rng.between(3, 6)) begin
      string name = gen.rng.pick(pool);
      bit seen = 0;
      foreach (gen.names[i]) if (gen.names[i] == name) seen = 1;
      if (!seen) gen.names.push_back(name);
    end
    gen.attr_names = '{"k", "p", "q"};
    paths.delete();
    repeat (count) paths.push_back(gen.random_path(6, 50, 30, 15));
  endfunction

  // Many predicated keys on one (state, symbol), so that the state is spread over the banks
  function void spread_set(output string paths[$]);
    int p = gen.rng.between(8, 31);
    gen.names = '{"r", "x", "y", "s"};
    gen.attr_names.delete();
    for (int j = 0; j < p; j++) gen.attr_names.push_back($sformatf("p%0d", j));
    gen.attr_names.push_back("k");
    paths = '{"/r/s", "/r/x/y", "//y", "/r/x", "//s", "/r/x/s", "//x//y"};
    for (int j = 0; j < p; j++) begin
      string value = gen.value_text[gen.rng.below(gen.value_text.size())];
      string test = {"[@p", $sformatf("%0d", j), "='", value, "']"};
      paths.push_back({"/r/x", test});
      if (gen.rng.chance(70)) paths.push_back({"/r//x", test});
      if (gen.rng.chance(40)) paths.push_back({"//x", test, "/y"});
      if (gen.rng.chance(40)) paths.push_back({"/r/*", test});
      if (gen.rng.chance(30)) paths.push_back({"/*", test, "/x"});
    end
    foreach (gen.value_text[v])
      if (gen.rng.chance(60)) paths.push_back({"/r/x[@k='", gen.value_text[v], "']"});
  endfunction

  // Wide fan-out: many siblings and many children of one element
  function void fanout_set(output string paths[$]);
    gen.names = '{"c", "d", "e", "f"};
    gen.attr_names = '{"k", "p"};
    paths = '{"/r/*", "/r/c", "//c", "/r/*/*", "//*/d", "//c//d", "/r/c/d", "//*", "/*/*/*",
              "//e[@k='1']", "/r/*[@k='1']", "/r/*[@p='A&B']/d", "//f"};
    repeat (gen.rng.between(4, env.small_build ? 24 : 60))
      paths.push_back(gen.random_path(4, 40, 30, 10));
  endfunction

  // Chains of //t<i>//c, whose sets grow one state a level, for the active-state entries
  function void chain_paths(int k, output string paths[$]);
    gen.names.delete();
    for (int i = 0; i < k; i++) gen.names.push_back($sformatf("t%0d", i));
    gen.attr_names = '{"k"};
    paths.delete();
    for (int i = 0; i < k; i++) paths.push_back($sformatf("//t%0d//c", i));
    paths.push_back("//c");
    repeat (gen.rng.between(2, 10))
      paths.push_back($sformatf("//t%0d/t%0d", gen.rng.below(k), gen.rng.below(k)));
    paths.push_back("/r//t0/c");
  endfunction

  // Draw the shape of the round's documents
  function void shape(int run, int empty, int attr, int most, int fan, int depth, int elems);
    gen.run_percent = run;
    gen.unknown_percent = 5;
    gen.empty_percent = empty;
    gen.attr_percent = attr;
    gen.most_attrs = most;
    gen.match_percent = 60;
    gen.text_percent = 15;
    gen.fanout = fan;
    gen.depth_limit = depth;
    gen.budget = elems;
  endfunction

  function gx_bytes_t draw_doc(string root, int spine);
    return gx_string_bytes(gen.document(root, spine));
  endfunction

  // Documents of one round
  function void round_docs(output gx_bytes_t docs[$], output string labels[$]);
    int count = arg("GX_DOCS", 16);
    int depth = env.sizes.depth;
    docs.delete();
    labels.delete();
    for (int i = 0; i < count; i++) begin
      int spine = 0;
      string root = "";
      case (theme)
        "runs": begin
          int deep = gen.rng.chance(40) ? gen.rng.between(depth - 4, depth) :
                                          gen.rng.between(4, depth / 2);
          shape(gen.rng.between(60, 95), 15, 10, 2, gen.rng.between(1, 3), depth, deep + 40);
          spine = deep;
          if (gen.rng.chance(30)) root = "r";
        end
        "mix": begin
          int deep = gen.rng.chance(20) ? gen.rng.between(depth / 2, depth) :
                                          gen.rng.between(3, 24);
          shape(gen.rng.between(10, 60), 20, 15, 3, gen.rng.between(1, 6), depth, 60 + deep);
          spine = deep;
        end
        "spread": begin
          shape(20, 40, 90, env.small_build ? 32 : gen.rng.between(8, 32), gen.rng.between(1, 6),
                gen.rng.between(3, 8), gen.rng.between(10, 60));
          if (gen.rng.chance(30)) gen.most_attrs = 32;
          gen.match_percent = gen.rng.between(40, 95);
          root = "r";
        end
        "fanout": begin
          int wide = env.small_build ? gen.rng.between(20, 120) : gen.rng.between(40, 300);
          shape(10, gen.rng.between(30, 80), 15, 2, gen.rng.between(8, 40), gen.rng.between(2, 5),
                wide);
          root = "r";
        end
        default: ;
      endcase
      docs.push_back(draw_doc(root, spine));
      labels.push_back($sformatf("round %0d %s document %0d", rounds, theme, i));
    end
  endfunction

  // Send a round's documents: those whose result is OK with the step check, then the others
  task send_round(gx_bytes_t docs[$], string labels[$]);
    int later[$];
    int good[$];
    start_steps();
    foreach (docs[i]) begin
      gx_result r = env.model.evaluate(docs[i]);
      if (r.status != GX_OK) begin
        later.push_back(i);
        continue;
      end
      good.push_back(i);
      if (watching) begin
        count_steps(docs[i], labels[i]);
        docs_watched++;
      end
      note(env.send(docs[i], labels[i]));
    end
    stop_steps(labels.size() > 0 ? labels[0] : theme);

    // Follow each document past a limit with a good one of the round, which it must not change
    foreach (later[i]) begin
      note(env.send(docs[later[i]], labels[later[i]]));
      if (good.size() > 0) begin
        int pick = good[gen.rng.below(good.size())];
        note(env.send(docs[pick], {labels[pick], " again after ", labels[later[i]]}));
      end
    end
    env.wait_results();
  endtask

  function void note(gx_doc_item item);
    if (dump_dir != "") dump(item);
    docs_sent++;
    if (item.expected.status == GX_OK) begin
      docs_ok++;
      tally(item.bytes);
    end
    status_seen[item.expected.status][item.expected.field < 16 ? item.expected.field : 15]++;
  endfunction

  // Nest t elements along a path whose sets fill the active-state entries exactly, searching
  // the last levels among the names; the path is empty when no fit is found. Levels of an
  // unknown name below the root shift the total by the few states they keep, because the
  // sets of the large build leave gaps that four levels cannot close.
  function void exact_path(output string path[$], output int used_out);
    string none[$];
    string name_order[$];
    int capacity = env.sizes.active;
    repeat (env.sizes.depth) name_order.push_back(gen.rng.pick(gen.names));
    for (int shift = 0; shift < 48; shift++) begin
      int parent[$];
      int next[$];
      int used = 1;
      int widest = 0;
      path.delete();
      parent.push_back(env.compiler.start_state());
      env.compiler.next_set(parent, "r", none, none, 0, next);
      used += next.size();
      parent = next;
      path.push_back("r");
      repeat (shift) begin
        env.compiler.next_set(parent, "zz", none, none, 0, next);
        used += next.size();
        parent = next;
        path.push_back("zz");
      end

      // Fill until a few levels of the widest set are left
      foreach (name_order[i]) begin
        if (path.size() >= env.sizes.depth - 5) break;
        env.compiler.next_set(parent, name_order[i], none, none, 0, next);
        if (next.size() > widest) widest = next.size();
        if (used + 2 * widest + next.size() > capacity) break;
        used += next.size();
        parent = next;
        path.push_back(name_order[i]);
      end

      // Search up to four more levels for an exact fit
      used_out = used;
      if (used <= capacity && search(parent, capacity - used, 4, path)) begin
        used_out = capacity;
        return;
      end
    end
    path.delete();
  endfunction

  // One candidate name for each next-set size, so that the search stays small
  function bit search(int parent[$], int left, int levels, ref string path[$]);
    string none[$];
    string candidates[$] = gen.names;
    string by_size[int];
    int widest = 0;
    if (left == 0) return 1;
    if (levels == 0 || left < 0) return 0;
    candidates.push_back("c");
    candidates.push_back("zz");
    foreach (candidates[i]) begin
      int next[$];
      env.compiler.next_set(parent, candidates[i], none, none, 0, next);
      if (next.size() > widest) widest = next.size();
      if (next.size() > 0 && next.size() <= left && !by_size.exists(next.size()))
        by_size[next.size()] = candidates[i];
    end
    if (left > levels * widest) return 0;
    foreach (by_size[size]) begin
      int next[$];
      env.compiler.next_set(parent, by_size[size], none, none, 0, next);
      path.push_back(by_size[size]);
      if (search(next, left - size, levels - 1, path)) return 1;
      void'(path.pop_back());
    end
    return 0;
  endfunction

  // The full path again after an overflow, which must have left no entry behind
  function void refill(string text, string after);
    gx_doc_item item = env.send(gx_string_bytes(text), $sformatf("round %0d entries full again %s",
                                                                 rounds, after));
    note(item);
    if (item.expected.status != GX_OK)
      fail($sformatf("round %0d: the full path %s gives %s", rounds, after,
                     item.expected.to_string()));
  endfunction

  // ACTIVE reached exactly and passed, the depth limit reached and passed, and 32 and 33
  // attributes, each next to a good document
  task limit_round();
    int k = env.small_build ? gen.rng.between(20, 28) : gen.rng.between(40, 56);
    string paths[$];
    gx_query queries[$];
    string path[$];
    int used;
    string numbering = pick_numbering();
    chain_paths(k, paths);
    parse_paths(paths, queries);
    if (!fits(queries, numbering)) return;
    load(queries, numbering);
    numbering_used = numbering;
    queries_loaded += queries.size();
    random_stimulus();
    for (int attempt = 0; attempt < 3 && path.size() == 0; attempt++) exact_path(path, used);
    if (path.size() == 0) begin
      $display("[%0d] round %0d: no path of t elements fits the %0d entries exactly, last try %0d",
               env.ctl.cycle, rounds, env.sizes.active, used);
    end else begin
      string open_text = "";
      string close_text = "";
      string inner[$] = '{"<c/>", "<zz/>", "<c/><c/>", ""};
      string full_text;
      gx_doc_item item;
      gx_result from_image;
      foreach (path[i]) begin
        open_text = {open_text, "<", path[i], ">"};
        close_text = {"</", path[i], ">", close_text};
      end

      // Fill exactly, with empty elements at the bottom that take no entry
      full_text = {open_text, gen.rng.pick(inner), close_text};
      item = env.send(gx_string_bytes(full_text),
                      $sformatf("round %0d entries full, %0d levels", rounds, path.size()));
      note(item);
      from_image = env.image.run(item.bytes);
      if (item.expected.status != GX_OK || env.image.largest_entries != env.sizes.active)
        fail($sformatf("round %0d: the full path gives %s with %0d entries, the construction %0d",
                       rounds, item.expected.to_string(), env.image.largest_entries,
                       env.sizes.active));
      else active_exact++;

      // Pass by one non-empty element, then by a sibling after a closed one
      begin
        string last = path[$];
        string bottom = {"<", last, "></", last, ">"};
        string text = {open_text, "<c></c>", close_text};
        item = env.send(gx_string_bytes(text), $sformatf("round %0d entries passed by <c></c>",
                                                         rounds));
        note(item);
        if (item.expected.status == GX_OVERFLOW && item.expected.field == 5) active_passed++;
        else fail($sformatf("round %0d: <c></c> below the full path gives %s", rounds,
                            item.expected.to_string()));
        refill(full_text, "after <c></c>");

        // Pass by a parent whose first children already stream from it
        text = {open_text, "<c><", path[1], "><", path[1], "><c/></", path[1], "></", path[1],
                "><c/></c>", close_text};
        item = env.send(gx_string_bytes(text), $sformatf(
                        "round %0d entries passed by a parent with streaming children", rounds));
        note(item);
        if (item.expected.status == GX_OVERFLOW && item.expected.field == 5) active_passed++;
        else fail($sformatf("round %0d: a parent with children below the full path gives %s",
                            rounds, item.expected.to_string()));
        refill(full_text, "after a parent with streaming children");
        void'(path.pop_back());
        open_text = "";
        close_text = "";
        foreach (path[i]) begin
          open_text = {open_text, "<", path[i], ">"};
          close_text = {"</", path[i], ">", close_text};
        end
        item = env.send(gx_string_bytes({open_text, bottom, bottom, "<c/>", close_text}),
                        $sformatf("round %0d entries refilled by siblings", rounds));
        note(item);
        if (item.expected.status != GX_OK)
          fail($sformatf("round %0d: siblings at the full path give %s", rounds,
                         item.expected.to_string()));
      end
    end
    env.wait_results();

    // Depth limit exactly and one past, mostly through names no query holds
    begin
      string open_text = "";
      string close_text = "";
      gx_doc_item item;
      int depth = env.sizes.depth;
      for (int level = 1; level < depth; level++) begin
        string name = level == 1 ? "r" : (gen.rng.chance(95) ? "zz" : gen.rng.pick(gen.names));
        open_text = {open_text, "<", name, ">"};
        close_text = {"</", name, ">", close_text};
      end
      item = env.send(gx_string_bytes({open_text, "<c/><c></c>", close_text}),
                      $sformatf("round %0d depth limit", rounds));
      note(item);
      if (item.expected.status == GX_OK) depth_exact++;
      else fail($sformatf("round %0d: %0d levels give %s", rounds, depth, item.expected.to_string()));
      item = env.send(gx_string_bytes({open_text, "<c><c/></c>", close_text}),
                      $sformatf("round %0d depth limit passed", rounds));
      note(item);
      if (item.expected.status == GX_OVERFLOW && item.expected.field == 4) depth_passed++;
      else fail($sformatf("round %0d: %0d levels give %s", rounds, depth + 1,
                          item.expected.to_string()));
      note(env.send(gx_string_bytes("<r><t0><c/></t0></r>"),
                    $sformatf("round %0d good after the limits", rounds)));
    end

    // 32 attributes and 33
    begin
      string attrs = "";
      gx_doc_item item;
      for (int j = 0; j < 33; j++) begin
        attrs = {attrs, $sformatf(" k%0d='%0d'", j, j)};
        if (j == 31) begin
          item = env.send(gx_string_bytes({"<r><t0", attrs, "><c k='1'/></t0></r>"}),
                          $sformatf("round %0d 32 attributes", rounds));
          note(item);
          if (item.expected.status == GX_OK) attrs_full++;
        end
      end
      item = env.send(gx_string_bytes({"<r><t0", attrs, "><c/></t0></r>"}),
                      $sformatf("round %0d 33 attributes", rounds));
      note(item);
      if (item.expected.status == GX_OVERFLOW && item.expected.field == 2) attrs_passed++;
      note(env.send(gx_string_bytes("<r><t1><c/></t1></r>"),
                    $sformatf("round %0d good after 33 attributes", rounds)));
    end
    env.wait_results();
  endtask

  function string pick_numbering();
    string numberings[4] = '{"spread", "spread", "in_order", "one_lane"};
    return numberings[gen.rng.below(4)];
  endfunction

  // Input holes and idle cycles, and output backpressure, drawn per round
  function void random_stimulus();
    if (gen.rng.chance(25)) begin
      env.driver.set_stimulus(0, 0, 0, 0);
      env.monitor.backpressure_percent = 0;
    end else begin
      env.driver.set_stimulus(gen.rng.between(0, 50), gen.rng.between(0, 30),
                              gen.rng.between(0, 10), gen.rng.between(0, 40));
      env.monitor.backpressure_percent = gen.rng.between(0, 60);
    end
  endfunction

  task random_round();
    string paths[$];
    gx_query queries[$];
    gx_bytes_t docs[$];
    string labels[$];
    string numbering = pick_numbering();
    int spread_before;
    for (int attempt = 0; attempt < 4; attempt++) begin
      case (theme)
        "runs": runs_set(paths);
        "mix": mix_set(paths);
        "spread": spread_set(paths);
        default: fanout_set(paths);
      endcase
      parse_paths(paths, queries);
      if (fits(queries, numbering)) break;
      queries.delete();
    end
    if (queries.size() == 0) begin
      fail($sformatf("round %0d: no %s set fits the build", rounds, theme));
      return;
    end
    load(queries, numbering);
    numbering_used = numbering;
    queries_loaded += queries.size();
    spread_states += env.compiler.spread_count;
    random_stimulus();
    $display("[%0d] round %0d: %s, %0d queries, numbering %s, %0d spread states, holes %0d%% idles %0d%% backpressure %0d%%",
             env.ctl.cycle, rounds, theme, queries.size(), numbering, env.compiler.spread_count,
             env.driver.hole_percent, env.driver.idle_percent, env.monitor.backpressure_percent);
    round_docs(docs, labels);
    send_round(docs, labels);
  endtask

  // Replay the reduced failures of this test, one query set and document per file, in name
  // order, so that a file can follow the document it needs ahead of it. A file whose name
  // holds in_order or one_lane is loaded with that numbering of the states.
  task directed_cases();
    string dir = "dv/tests/cases/stress_loop";
    string list_file = $sformatf("build/gx_stress_loop_cases_%0d.txt", seed);
    string files[$];
    string line;
    string loaded_text = "";
    bit have_set = 0;
    int replayed = 0;
    int fd;
    gx_tests runner = new(env, seed);
    if ($system($sformatf("mkdir -p build && ls -1 %s/*.case > %s", dir, list_file)) != 0) begin
      fail($sformatf("no case files in %s", dir));
      return;
    end
    fd = $fopen(list_file, "r");
    while ($fgets(line, fd)) begin
      line = runner.chomp(line);
      if (line != "") files.push_back(line);
    end
    $fclose(fd);
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    foreach (files[i]) begin
      bit ran;
      string numbering = "spread";
      if (gx_has_text(files[i], "in_order")) numbering = "in_order";
      if (gx_has_text(files[i], "one_lane")) numbering = "one_lane";

      // Reload when the numbering named in the file differs from the loaded one
      if (numbering != env.compiler.numbering) have_set = 0;
      env.compiler.numbering = numbering;
      runner.run_case(files[i], loaded_text, have_set, ran);
      if (ran) replayed++;
    end
    env.compiler.numbering = "spread";
    env.wait_results();
    $display("[%0d] %0d of %0d reduced cases replayed, the others are for the other build: %0d passed, %0d failed so far",
             env.ctl.cycle, replayed, files.size(), env.scoreboard.passed, env.scoreboard.failed);
  endtask

  task stress(string name);
    int round_count = arg("GX_SETS", 16);
    string themes[5] = '{"runs", "mix", "spread", "fanout", "limits"};
    if (!$value$plusargs("GX_SEED=%d", seed)) seed = 1;
    gen = new(seed * 7919 + 17, env.sizes);
    if (arg("GX_DIRECTED", 1) != 0) directed_cases();
    for (rounds = 0; rounds < round_count; rounds++) begin
      theme = themes[rounds % 5];
      if (rounds >= 5 && gen.rng.chance(40)) theme = themes[gen.rng.below(4)];
      void'($value$plusargs("GX_THEME=%s", theme));
      if (!theme_rounds.exists(theme)) theme_rounds[theme] = 0;
      theme_rounds[theme]++;
      if (theme == "limits") limit_round();
      else random_round();
      $display("[%0d] round %0d %s: %0d documents, %0d passed, %0d failed so far; largest parent set %0d, next set %0d, most duplicates in a step %0d, %0d steps late",
               env.ctl.cycle, rounds, theme, docs_sent, env.scoreboard.passed,
               env.scoreboard.failed, largest_parent, largest_next, most_duplicates,
               env.steps_late);
    end
    summary();
  endtask

  function void summary();
    string text = "";
    foreach (theme_rounds[t]) text = {text, $sformatf(" %s %0d", t, theme_rounds[t])};
    $display("stress: %0d rounds (%s), %0d queries loaded, %0d documents, %0d OK, %0d with the step check",
             rounds, text.substr(1, text.len() - 1), queries_loaded, docs_sent, docs_ok,
             docs_watched);
    text = "";
    for (int s = 1; s < 3; s++)
      for (int f = 0; f < 16; f++)
        if (status_seen[s][f] > 0)
          text = {text, $sformatf(" %s %0d: %0d", s == GX_MALFORMED ? "MALFORMED" : "OVERFLOW", f,
                                  status_seen[s][f])};
    $display("stress: results other than OK:%s", text == "" ? " none" : text);
    $display("stress: %0d steps of OK documents, largest parent set %0d, largest next set %0d, most active-state entries %0d, deepest %0d levels",
             steps_counted, largest_parent, largest_next, largest_entries, deepest);
    $display("stress: %0d targets before dedup, %0d duplicates, at most %0d in one step, %0d spread states loaded",
             raw_total, duplicate_total, most_duplicates, spread_states);
    $display("stress: entries full %0d times and passed %0d, depth limit reached %0d and passed %0d, 32 attributes %0d and 33 %0d",
             active_exact, active_passed, depth_exact, depth_passed, attrs_full, attrs_passed);
    check_progress("stress_loop");
  endfunction
endclass
