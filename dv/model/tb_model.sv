// Reference model self-test

package gx_model_pkg;
  `include "gx_types.svh"
  `include "gx_docgen.svh"
  `include "gx_querygen.svh"
  `include "gx_model.svh"

  // Fixed-width active sets, recording what the model asks
  class gx_stub_counter extends gx_active_counter;
    int    width;
    int    calls;
    int    root_parent[$];
    string last_names[$];
    string last_values[$];
    int    next_state;

    function new(int set_width);
      width      = set_width;
      calls      = 0;
      next_state = 1;
    endfunction

    virtual function void next_set(int parent[$], string elem, string attr_names[$],
                                   string attr_values[$], bit empty, output int next[$]);
      if (calls == 0) root_parent = parent;
      calls++;
      last_names  = attr_names;
      last_values = attr_values;
      next.delete();
      repeat (width) next.push_back(next_state++);
    endfunction

    virtual function int start_state();
      return 0;
    endfunction
  endclass

  // One directed case file
  class gx_case;
    bit        for_large;
    bit        for_small;
    int        doc_limit;
    gx_query   queries   [$];
    gx_bytes_t doc;
    gx_result  expected;

    static function void split(string line, output string words[$]);
      string word = "";
      words.delete();
      for (int k = 0; k < line.len(); k++) begin
        if (line[k] == " ") begin
          if (word != "") words.push_back(word);
          word = "";
        end else word = {word, string'(line[k])};
      end
      if (word != "") words.push_back(word);
    endfunction

    static function int hex_digit(byte unsigned b);
      if (b >= "0" && b <= "9") return int'(b) - int'("0");
      if (b >= "a" && b <= "f") return int'(b) - int'("a") + 10;
      if (b >= "A" && b <= "F") return int'(b) - int'("A") + 10;
      return -1;
    endfunction

    // Expand \xHH, \n, \r, \t and \\ into bytes
    static function bit unescape(string text, output gx_bytes_t bytes);
      int k = 0;
      bytes.delete();
      while (k < text.len()) begin
        if (text[k] != "\\") begin
          bytes.push_back(text[k]);
          k++;
        end else if (k + 1 >= text.len()) return 0;
        else begin
          case (text[k+1])
            "n": bytes.push_back(8'h0A);
            "r": bytes.push_back(8'h0D);
            "t": bytes.push_back(8'h09);
            "\\": bytes.push_back("\\");
            "x": begin
              if (k + 3 >= text.len() || hex_digit(text[k+2]) < 0 || hex_digit(text[k+3]) < 0)
                return 0;
              bytes.push_back(8'(16 * hex_digit(text[k+2]) + hex_digit(text[k+3])));
              k += 2;
            end
            default: return 0;
          endcase
          k += 2;
        end
      end
      return 1;
    endfunction

    static function int code_of(string status, string code);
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
      if (status == "MALFORMED") foreach (malformed[c]) if (c > 0 && malformed[c] == code) return c;
      if (status == "OVERFLOW") foreach (overflow[c]) if (c > 0 && overflow[c] == code) return c;
      return -1;
    endfunction

    function bit load(string path, output string err);
      int fd = $fopen(path, "r");
      string line;
      bit have_expect = 0;
      for_large = 1;
      for_small = 1;
      doc_limit = 16777216;
      queries.delete();
      doc.delete();
      expected = new();
      err      = "";
      if (fd == 0) begin
        err = "cannot open";
        return 0;
      end
      while ($fgets(
          line, fd
      ) != 0) begin
        string words[$];
        string rest;
        int space;
        while (line.len() > 0 && (line[line.len()-1] == 8'h0A || line[line.len()-1] == 8'h0D))
        line = line.substr(0, line.len() - 2);
        if (line.len() == 0 || line[0] == "#") continue;
        split(line, words);
        space = 0;
        while (space < line.len() && line[space] != " ") space++;
        rest = (space + 1 < line.len()) ? line.substr(space + 1, line.len() - 1) : "";
        case (words[0])
          "build": begin
            for_large = (words[1] == "large");
            for_small = (words[1] == "small");
          end
          "limit": doc_limit = words[1].atoi();
          "latency": ;
          "query": begin
            gx_bytes_t bytes;
            string text = "";
            gx_query query;
            string xpath = (words.size() > 2) ? rest.substr(
                words[1].len() + 1, rest.len() - 1
            ) : "";
            if (words.size() < 3 || !unescape(xpath, bytes)) err = {"bad query line: ", line};
            foreach (bytes[k]) text = {text, string'(bytes[k])};
            if (!gx_querygen::parse(text, words[1].atoi(), query)) err = {"bad query: ", line};
            queries.push_back(query);
          end
          "doc": begin
            gx_bytes_t bytes;
            if (!unescape(rest, bytes)) err = {"bad escape: ", line};
            foreach (bytes[k]) doc.push_back(bytes[k]);
          end
          "rep": begin
            gx_bytes_t bytes;
            int count = words[1].atoi();
            string text = (words.size() > 2) ? rest.substr(words[1].len() + 1, rest.len() - 1) : "";
            if (!unescape(text, bytes)) err = {"bad escape: ", line};
            repeat (count) foreach (bytes[k]) doc.push_back(bytes[k]);
          end
          "expect": begin
            have_expect = 1;
            if (words[1] == "OK") begin
              expected.status = GX_OK;
              for (int k = 2; k < words.size(); k++) expected.ids.push_back(words[k].atoi());
              expected.field = expected.ids.size();
            end else begin
              expected.status = (words[1] == "MALFORMED") ? GX_MALFORMED : GX_OVERFLOW;
              expected.field  = (words.size() == 4) ? code_of(words[1], words[2]) : -1;
              if (expected.field < 0) err = {"bad expect: ", line};
              else expected.offset = words[3].atoi();
            end
          end
          default: err = {"unknown line: ", line};
        endcase
      end
      $fclose(fd);
      if (!have_expect && err == "") err = "no expect line";
      return err == "";
    endfunction
  endclass
endpackage

module tb_model;
  import gx_model_pkg::*;

  int passed = 0;
  int failed = 0;
  int outcomes[string];

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic gx_bytes_t prefix(gx_bytes_t doc, int length);
    gx_bytes_t r;
    for (int k = 0; k < length; k++) r.push_back(doc[k]);
    return r;
  endfunction

  function automatic gx_bytes_t from_string(string s);
    gx_bytes_t r;
    for (int k = 0; k < s.len(); k++) r.push_back(s[k]);
    return r;
  endfunction

  function automatic string show(gx_bytes_t doc);
    string s = "";
    foreach (doc[k]) begin
      if (k >= 160) begin
        s = {s, "..."};
        break;
      end
      if (doc[k] >= 8'h20 && doc[k] < 8'h7F) s = {s, string'(doc[k])};
      else s = {s, $sformatf("\\x%02x", doc[k])};
    end
    return s;
  endfunction

  // Name test and predicate of one step against one element
  function automatic bit step_fits(gx_step_t s, gx_doc_elem e);
    if (s.name != "*" && s.name != e.name) return 0;
    if (!s.has_pred) return 1;
    foreach (e.attr_names[k])
    if (e.attr_names[k] == s.pred_attr && e.attr_values[k].len() <= 32 && e.attr_values[k] == s.pred_value)
      return 1;
    return 0;
  endfunction

  // Steps from j on against the path from level i on, the last step on the last element
  function automatic bit path_fits(gx_query q, int j, gx_doc_elem path[$], int i);
    if (j == q.steps.size()) return i == path.size();
    if (i >= path.size()) return 0;
    if (!q.steps[j].desc) return step_fits(q.steps[j], path[i]) && path_fits(q, j + 1, path, i + 1);
    for (int k = i; k < path.size(); k++)
    if (step_fits(q.steps[j], path[k]) && path_fits(q, j + 1, path, k + 1)) return 1;
    return 0;
  endfunction

  // Query IDs by a plain search over every element's path
  function automatic void naive_ids(gx_doc_scan scan, gx_query queries[$], output int ids[$]);
    ids.delete();
    foreach (queries[q]) begin
      foreach (scan.elems[k]) begin
        gx_doc_elem path[$];
        for (int p = k; p >= 0; p = scan.elems[p].parent) path.push_front(scan.elems[p]);
        if (path_fits(queries[q], 0, path, 0)) begin
          ids.push_back(queries[q].id);
          break;
        end
      end
    end
    ids = ids.unique();
    ids.sort();
  endfunction

  function automatic bit same_ids(int a[$], int b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[k]) if (a[k] != b[k]) return 0;
    return 1;
  endfunction

  // Directed cases from the case directory
  task automatic run_cases(string dir, string work);
    string list_file = {work, "/case_files.txt"};
    int list;
    string line;
    int count = 0;
    int skipped = 0;
    int failed_at_start = failed;
    if ($system({"mkdir -p ", work, " && ls -1 ", dir, "/*.case > ", list_file}) != 0) begin
      check(0, {"no case files in ", dir});
      return;
    end
    list = $fopen(list_file, "r");
    while (list != 0 && $fgets(
        line, list
    ) != 0) begin
      gx_case c = new();
      string  err;
      while (line.len() > 0 && (line[line.len()-1] == 8'h0A || line[line.len()-1] == 8'h0D))
      line = line.substr(0, line.len() - 2);
      if (line.len() == 0) continue;
      count++;
      if (!c.load(line, err)) begin
        check(0, {line, ": ", err});
        continue;
      end

      // ACTIVE and TABLE results need the table compiler, which this test does not load
      if (c.expected.status == GX_OVERFLOW && c.expected.field inside {5, 6}) begin
        $display("[model] skipped %s: its ACTIVE or TABLE result needs the table compiler", line);
        skipped++;
        continue;
      end
      for (int build = 0; build < 2; build++) begin
        bit small_build = (build == 1);
        gx_model model;
        gx_result got;
        if (small_build ? !c.for_small : !c.for_large) continue;
        model = new(small_build);
        model.doc_limit = c.doc_limit;
        model.set_queries(c.queries);
        got = model.evaluate(c.doc);
        check(got.same_as(c.expected), $sformatf(
              "%s (%s): expected %s, got %s",
              line,
              small_build ? "small" : "large",
              c.expected.to_string(),
              got.to_string()
              ));
      end
    end
    if (list != 0) $fclose(list);
    check(count > 0, {"no case files read from ", list_file});
    $display("[model] directed: %0d case files, %0d skipped, %0d failures", count, skipped,
             failed - failed_at_start);
  endtask

  // Active-state accounting with a stub counter
  task automatic run_active();
    gx_model model;
    gx_stub_counter stub;
    gx_result got;
    gx_query none[$];
    string d10 = "<d><d><d><d><d><d><d><d><d><d>";
    string e10 = "</d></d></d></d></d></d></d></d></d></d>";
    int failed_at_start = failed;

    // Small build, 100 states a level: the eleventh open level passes 1,024
    model = new(1);
    stub = new(100);
    model.counter = stub;
    model.set_queries(none);
    got = model.evaluate(from_string({d10, "<d/><d>", "</d>", e10}));
    check(got.status == GX_OVERFLOW && got.field == 5 && got.offset == 36, $sformatf(
          "active small eleventh level: %s", got.to_string()));
    check(stub.root_parent.size() == 1 && stub.root_parent[0] == 0, "active root parent set");

    // An empty element takes no entries
    stub = new(100);
    model.counter = stub;
    got = model.evaluate(from_string({d10, "<d/><d/>", e10}));
    check(got.status == GX_OK, $sformatf("active empty elements: %s", got.to_string()));

    // Entries come back when an element closes
    stub = new(100);
    model.counter = stub;
    got = model.evaluate(from_string({d10, "</d><d>", e10}));
    check(got.status == GX_OK, $sformatf("active release: %s", got.to_string()));

    // A violation inside the tag comes first
    stub = new(100);
    model.counter = stub;
    got = model.evaluate(from_string({d10, "<d a='1' a='2'>"}));
    check(got.status == GX_MALFORMED && got.field == 13 && got.offset == 40, $sformatf(
          "active after duplicate attribute: %s", got.to_string()));

    // The start state takes one entry
    stub = new(1023);
    model.counter = stub;
    got = model.evaluate(from_string("<d><d/></d>"));
    check(got.status == GX_OK, $sformatf("active 1,023 at the root: %s", got.to_string()));
    stub = new(1023);
    model.counter = stub;
    got = model.evaluate(from_string("<d><d></d></d>"));
    check(got.status == GX_OVERFLOW && got.field == 5 && got.offset == 5, $sformatf(
          "active 1,023 then more: %s", got.to_string()));
    stub = new(1024);
    model.counter = stub;
    got = model.evaluate(from_string("<d></d>"));
    check(got.status == GX_OVERFLOW && got.field == 5 && got.offset == 2, $sformatf(
          "active 1,024 at the root: %s", got.to_string()));

    // Large build, 1,000 states a level: the ninth level passes 8,192
    model = new(0);
    stub = new(1000);
    model.counter = stub;
    model.set_queries(none);
    got = model.evaluate(from_string({d10, e10}));
    check(got.status == GX_OVERFLOW && got.field == 5 && got.offset == 26, $sformatf(
          "active large ninth level: %s", got.to_string()));

    // Normalized values reach the counter
    stub = new(1);
    model.counter = stub;
    got = model.evaluate(from_string("<d a='x&#9;y' b=\"p\tq\015\nr\"></d>"));
    check(
        got.status == GX_OK && stub.last_values.size() == 2 && stub.last_values[0] == "x\ty" &&
          stub.last_values[1] == "p q r" && stub.last_names[1] == "b",
        "active attribute values normalized");

    // Without a counter there is no ACTIVE
    model.counter = null;
    got = model.evaluate(from_string({d10, e10}));
    check(got.status == GX_OK, $sformatf("no counter: %s", got.to_string()));
    $display("[model] active accounting: %0d failures", failed - failed_at_start);
  endtask

  // Checks that hold for every mutant: first violation at or after the change, and a cut
  // after it keeps the result
  task automatic check_mutant(gx_model model, gx_bytes_t doc, string how, bit must_fail, int change,
                              gx_rng rng);
    gx_result got = model.evaluate(doc);
    gx_result again = model.evaluate(doc);
    string tag = $sformatf("mutant '%s' %s", how, show(doc));
    check(got.same_as(again), {tag, ": not repeatable"});
    if (got.status == GX_OK) outcomes["OK"]++;
    else
      outcomes[$sformatf("%s %0d", got.status==GX_MALFORMED?"MALFORMED" : "OVERFLOW", got.field)]++;
    if (must_fail) check(got.status != GX_OK, {tag, ": accepted"});
    if (got.status == GX_OK) return;
    check(got.offset >= change && got.offset <= doc.size(), {tag, ": offset ", got.to_string()});
    check(got.status != GX_MALFORMED || got.field != 3 || got.offset == doc.size(), {
          tag, ": EOF failed_at_start the end ", got.to_string()});
    if (got.offset < doc.size()) begin
      gx_result head = model.evaluate(prefix(doc, got.offset));
      int cut = rng.between(got.offset + 1, doc.size());
      gx_result tail = model.evaluate(prefix(doc, cut));
      check(
          head.status == GX_OK || (head.status == GX_MALFORMED && head.field == 3 && head.offset == got.offset),
          {
          tag,
          ": prefix failed_at_start the violation gives ",
          head.to_string(),
          " for ",
          got.to_string()
          });
      check(tail.same_as(got), {
            tag, $sformatf(": cut at %0d gives ", cut), tail.to_string(), " for ", got.to_string()
            });
    end
  endtask

  // Generated documents, queries and mutants
  task automatic run_random(int unsigned seed, int doc_count);
    gx_docgen gen = new(seed);
    gx_querygen qgen = new(seed + 1);
    gx_rng rng = new(seed + 2);
    gx_model large_model = new(0);
    gx_model small_model = new(1);
    gx_bytes_t docs[$];
    gx_doc_scan scans[$];
    gx_query queries[$];
    int failed_at_start = failed;
    int mutants = 0;

    // Well-formed documents of both shapes
    for (int k = 0; k < doc_count; k++) begin
      gx_doc_scan scan = new();
      gx_bytes_t  doc;
      if (k % 4 == 3) begin
        doc = gen.payment_doc(2048, 8192, 12);
        check(doc.size() >= 2048 && doc.size() <= 8192, $sformatf("payment size %0d", doc.size()));
      end else doc = gen.random_doc(rng.between(1, 12), rng.between(1, 60));
      scan.scan(doc);
      check(scan.max_level() <= 12, $sformatf("document depth %0d", scan.max_level()));
      docs.push_back(doc);
      scans.push_back(scan);
    end
    $display("[model] seed %0d: %0d documents generated", seed, docs.size());

    // Every generated document is OK, with the query IDs a plain search finds
    for (int round = 0; round < 2; round++) begin
      int ids[$];
      if (round == 0) qgen.from_docs(docs, 300, 30, 30, 20, queries);
      else qgen.random_set(300, 5, 30, 30, 20, queries);
      large_model.set_queries(queries);
      small_model.set_queries(queries);
      foreach (docs[d]) begin
        gx_result got = large_model.evaluate(docs[d]);
        gx_result got_small = small_model.evaluate(docs[d]);
        naive_ids(scans[d], queries, ids);
        check(got.status == GX_OK && same_ids(got.ids, ids), $sformatf(
              "document %0d round %0d: %s, plain search has %0d IDs: %s",
              d,
              round,
              got.to_string(),
              ids.size(),
              show(
                  docs[d]
              )
              ));
        check(got.same_as(got_small), $sformatf("document %0d: builds differ", d));
        if (round == 0) begin
          foreach (queries[q]) begin
            bit listed = 0;
            foreach (got.ids[k]) if (got.ids[k] == queries[q].id) listed = 1;
            if (qgen.source_doc[q] == d)
              check(listed, $sformatf("query %s from document %0d missed", queries[q].to_string(), d
                    ));
            if (qgen.source_doc[q] == -1)
              check(!listed, $sformatf("query %s should match nothing", queries[q].to_string()));
          end
        end
      end
      $display("[model] seed %0d: query round %0d checked", seed, round);
    end

    // Truncations and DOC_LIMIT edges
    foreach (docs[d]) begin
      int cut = rng.below(docs[d].size());
      gx_result got = large_model.evaluate(prefix(docs[d], cut));
      check(
          (got.status == GX_MALFORMED && got.field == 3 && got.offset == cut) ||
            (got.status == GX_OK && cut >= scans[d].root_end),
          $sformatf("document %0d cut at %0d: %s", d, cut, got.to_string()));
      large_model.doc_limit = docs[d].size();
      got = large_model.evaluate(docs[d]);
      check(got.status == GX_OK, $sformatf(
            "document %0d at its own length limit: %s", d, got.to_string()));
      large_model.doc_limit = docs[d].size() - 1;
      got = large_model.evaluate(docs[d]);
      check(got.status == GX_OVERFLOW && got.field == 3 && got.offset == docs[d].size() - 1,
            $sformatf("document %0d one byte over the limit: %s", d, got.to_string()));
      large_model.doc_limit = 16777216;
    end
    $display("[model] seed %0d: truncations and limits checked", seed);

    // Mutants in both builds
    foreach (docs[d]) begin
      repeat (4) begin
        string how;
        gx_bytes_t mutant = gen.mutate(docs[d], how);
        check_mutant(large_model, mutant, how, gen.must_fail, gen.first_change, rng);
        check_mutant(small_model, mutant, how, gen.must_fail, gen.first_change, rng);
        mutants++;
      end
    end
    $display("[model] seed %0d: %0d mutants checked, %0d failures in this seed", seed, mutants,
             failed - failed_at_start);
    foreach (outcomes[key]) $display("[model]   %s: %0d mutant results", key, outcomes[key]);
    outcomes.delete();
  endtask

  // One document of a few hundred kilobytes against a full query set
  task automatic run_long();
    gx_docgen gen = new(77);
    gx_querygen qgen = new(78);
    gx_model model = new(0);
    gx_bytes_t docs[$];
    gx_query queries[$];
    gx_result got;
    docs.push_back(gen.random_doc(10, 6000));
    qgen.from_docs(docs, 4096, 30, 20, 10, queries);
    model.set_queries(queries);
    got = model.evaluate(docs[0]);
    check(got.status == GX_OK && got.field > 0, $sformatf(
          "long document of %0d bytes: %s",
          docs[0].size(),
          got.status == GX_OK ? $sformatf(
              "OK with %0d IDs", got.field
          ) : got.to_string()
          ));
    $display("[model] long document: %0d bytes, 4,096 queries, %0d IDs", docs[0].size(), got.field);
  endtask

  // CRC-32C check value and the collision pair used by the directed cases
  task automatic run_crc();
    check(gx_model::crc32c("123456789") == 32'hE3069283, "CRC-32C check value");
    check(gx_model::crc32c("collisionnamewithmanylettersforflips") == gx_model::crc32c(
          "CollISIOnNAmEWIthmANyLETTeRsforfLips"), "CRC-32C collision pair");
    check(gx_model::crc32c($sformatf("a%c%cb", 8'hC3, 8'hA9)) == 32'hC5CE3C5B,
          "CRC-32C of bytes above 0x7F");
  endtask

  initial begin
    string dir;
    string work;
    int unsigned seed;
    int docs;
    seed = 1;
    docs = 120;
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    if (!$value$plusargs("work=%s", work)) work = "build/model";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("docs=%d", docs));
    run_crc();
    run_cases(dir, work);
    run_active();
    run_random(seed, docs);
    run_random(seed + 1000, docs);
    run_long();
    if (failed > 0) $error("model self-test failed");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
