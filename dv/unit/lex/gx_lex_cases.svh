// Directed cases, hand-checked token lists and random phases

// Compare the model's records with a hand-written list
function automatic void check_hand(string name, string text, string want[$]);
  byte unsigned doc[$];
  bit ok;
  foreach (text[i]) doc.push_back(text[i]);
  model.run(doc, DOC_MAX);
  ok = model.recs.size() == want.size();
  if (ok) foreach (want[k]) if (model.recs[k].to_string() != want[k]) ok = 0;
  if (ok) begin
    passed++;
  end else begin
    failed++;
    $error("FAIL hand list %s", name);
    foreach (model.recs[k]) $display("  model %s", model.recs[k].to_string());
    foreach (want[k]) $display("  hand  %s", want[k]);
  end
endfunction

function automatic string repeat_text(string s, int n);
  string r = "";
  for (int k = 0; k < n; k++) r = {r, s};
  return r;
endfunction

function automatic string attr_list(int n);
  string r = "";
  for (int k = 0; k < n; k++) r = {r, $sformatf(" b%02d='1'", k)};
  return r;
endfunction

// Hand-derived results: status, code and offset from the interface specification
function automatic void directed(ref gx_case_t cases[$]);
  // Well-formed documents
  cases.push_back(mk("empty root", "<a/>", 0));
  cases.push_back(mk(
                  "full mix",
                  {
                    "<?xml version=\"1.0\"?>\n<doc a=\"1\" b='x&amp;y' c = \"&#x41;\">text &lt; ",
                    "&#65;&#x42;<![CDATA[ <&> ]] ]]><!-- c - d --><?pi body?>",
                    "<e/><f  g='h'  /></doc >\n"
                  },
                  0
                  ));
  cases.push_back(mk("nested", "<a><b>x</b><c d=\"&#x10FFFF;\"/></a>  ", 0));
  cases.push_back(mk("prolog and epilog", "<!-- c --><a/><!-- d --><?p?>\n", 0));
  cases.push_back(mk("non-ASCII names", "<\303\251t\303\251 a=\"\342\202\254\"/>", 0));
  cases.push_back(mk("xml-stylesheet", "<?xml-stylesheet x?><a/>", 0));
  cases.push_back(mk("declaration", "<?xml?><a/>", 0));
  cases.push_back(mk("predefined entities", "<a>&apos;&quot;&amp;&gt;&lt;</a>", 0));
  cases.push_back(mk("char refs in range", "<a>&#9;&#10;&#13;&#32;&#x0000000041;&#1114111;</a>", 0
                  ));
  cases.push_back(mk("four-byte char", "<a>\364\217\277\277</a>", 0));
  cases.push_back(mk("name of 255", {"<", repeat_text("n", 255), "/>"}, 0));
  cases.push_back(mk("32 attributes", {"<a", attr_list(32), "/>"}, 0));
  cases.push_back(
      mk("deepest nesting", {repeat_text("<d>", GX_DEPTH), repeat_text("</d>", GX_DEPTH)}, 0));

  // UTF8
  cases.push_back(mk("stray continuation", "<a>\200</a>", 1, 1, 3));
  cases.push_back(mk("lead C0", "<a>\300\200</a>", 1, 1, 3));
  cases.push_back(mk("lead without continuation", "<a>\303A</a>", 1, 1, 4));
  cases.push_back(mk("overlong E0", "<a>\340\200\200</a>", 1, 1, 4));
  cases.push_back(mk("overlong F0", "<a>\360\200\200\200</a>", 1, 1, 4));
  cases.push_back(mk("surrogate", "<a>\355\240\200</a>", 1, 1, 4));
  cases.push_back(mk("above 10FFFF", "<a>\364\220\200\200</a>", 1, 1, 4));
  cases.push_back(mk("lead F5", "<a>\365</a>", 1, 1, 3));
  cases.push_back(mk("UTF8 in a name", "<a\200/>", 1, 1, 2));

  // CHAR
  cases.push_back(mk("control byte", "<a>\001</a>", 1, 2, 3));
  cases.push_back(mk("control in value", "<a b='\013'/>", 1, 2, 6));
  cases.push_back(mk("U+FFFE", "<a>\357\277\276</a>", 1, 2, 5));
  cases.push_back(mk("U+FFFF", "<a>\357\277\277</a>", 1, 2, 5));

  // EOF
  cases.push_back(mk("zero length", "", 1, 3, 0));
  cases.push_back(mk("open root", "<a>", 1, 3, 3));
  cases.push_back(mk("tlast in a name", "<abc", 1, 3, 4));
  cases.push_back(mk("tlast in a tag", "<a b", 1, 3, 4));
  cases.push_back(mk("tlast in a value", "<a b=\"x", 1, 3, 7));
  cases.push_back(mk("tlast in a reference", "<a>&am", 1, 3, 6));
  cases.push_back(mk("tlast in a character", "<a>\303", 1, 3, 4));
  cases.push_back(mk("tlast in an end tag", "<a></a", 1, 3, 6));
  cases.push_back(mk("white space only", "   ", 1, 3, 3));
  cases.push_back(mk("comment only", "<!-- x -->", 1, 3, 10));

  // DOCTYPE
  cases.push_back(mk("doctype", "<!DOCTYPE a><a/>", 1, 4, 2));
  cases.push_back(mk("doctype inside root", "<a><!D></a>", 1, 6, 5));

  // XMLDECL
  cases.push_back(mk("late declaration", "<a/><?xml?>", 1, 5, 9));
  cases.push_back(mk("upper-case declaration", "<?XML version='1.0'?><a/>", 1, 5, 5));
  cases.push_back(mk("declaration after space", " <?xml ?><a/>", 1, 5, 6));

  // SYNTAX
  cases.push_back(mk("attribute without value", "<a b></a>", 1, 6, 4));
  cases.push_back(mk("unquoted value", "<a b=1/>", 1, 6, 5));
  cases.push_back(mk("missing space", "<a b='1'c='2'/>", 1, 6, 8));
  cases.push_back(mk("lt in value", "<a b='<'/>", 1, 6, 6));
  cases.push_back(mk("bad byte after end name", "<a></a x>", 1, 6, 7));
  cases.push_back(mk("bang other", "<a><!x></a>", 1, 6, 5));
  cases.push_back(mk("PI target not a name", "<a><?1?></a>", 1, 6, 5));
  cases.push_back(mk("bad name start", "<1/>", 1, 6, 1));
  cases.push_back(mk("single dash", "<a><!-x--></a>", 1, 6, 6));
  cases.push_back(mk("CDATA keyword", "<a><![CDATX[x]]></a>", 1, 6, 10));
  cases.push_back(mk("space in empty close", "<a/ >", 1, 6, 3));

  // ROOT
  cases.push_back(mk("text before root", "x<a/>", 1, 7, 0));
  cases.push_back(mk("text after root", "<a/>x", 1, 7, 4));
  cases.push_back(mk("second element", "<a/><b/>", 1, 7, 5));
  cases.push_back(mk("end tag before root", "</a>", 1, 7, 1));
  cases.push_back(mk("end tag after root", "<a/></a>", 1, 7, 5));
  cases.push_back(mk("reference before root", "&amp;<a/>", 1, 7, 0));
  cases.push_back(mk("CDATA before root", "<![CDATA[x]]><a/>", 1, 7, 2));
  cases.push_back(mk("byte-order mark", "\357\273\277<a/>", 1, 7, 0));
  cases.push_back(mk("multi-byte after root", "<a/>\303", 1, 7, 4));

  // CDEND
  cases.push_back(mk("cdend", "<a>]]></a>", 1, 8, 5));
  cases.push_back(mk("cdend three", "<a>]]]></a>", 1, 8, 6));

  // REFSYNTAX
  cases.push_back(mk("amp space", "<a>& </a>", 1, 9, 4));
  cases.push_back(mk("hash semicolon", "<a>&#;</a>", 1, 9, 5));
  cases.push_back(mk("hex empty", "<a>&#x;</a>", 1, 9, 6));
  cases.push_back(mk("hex bad", "<a>&#xG;</a>", 1, 9, 6));
  cases.push_back(mk("entity without semicolon", "<a>&lt </a>", 1, 9, 6));
  cases.push_back(mk("decimal with letter", "<a b='&#12a;'/>", 1, 9, 10));
  cases.push_back(mk("quote inside reference", "<a b='&x'/>", 1, 9, 8));
  cases.push_back(mk("upper X", "<a>&#X41;</a>", 1, 9, 5));

  // REFNAME
  cases.push_back(mk("unknown entity", "<a>&foo;</a>", 1, 10, 7));
  cases.push_back(mk("longer entity", "<a>&ltx;</a>", 1, 10, 7));
  cases.push_back(mk("entity in value", "<a b=\"&quo;\"/>", 1, 10, 10));
  cases.push_back(mk("long entity", "<a>&amplifier;</a>", 1, 10, 13));

  // REFCHAR
  cases.push_back(mk("char zero", "<a>&#0;</a>", 1, 11, 6));
  cases.push_back(mk("char 110000", "<a>&#x110000;</a>", 1, 11, 12));
  cases.push_back(mk("char surrogate", "<a>&#xD800;</a>", 1, 11, 10));
  cases.push_back(mk("char FFFE", "<a>&#65534;</a>", 1, 11, 10));
  cases.push_back(mk("char saturated", "<a>&#99999999999;</a>", 1, 11, 16));
  cases.push_back(mk("char 1114112", "<a>&#1114112;</a>", 1, 11, 12));
  cases.push_back(mk("char 8", "<a>&#8;</a>", 1, 11, 6));
  cases.push_back(mk("char hex saturated", "<a b='&#x1000000000041;'/>", 1, 11, 22));

  // COMMENT
  cases.push_back(mk("double dash", "<a><!-- a -- b --></a>", 1, 14, 12));
  cases.push_back(mk("triple dash close", "<a><!-- a ---></a>", 1, 14, 12));

  // NAMELEN and ATTRS
  cases.push_back(mk("element name of 256", {"<", repeat_text("n", 256), "/>"}, 2, 1, 256));
  cases.push_back(mk("attribute name of 256", {"<a ", repeat_text("b", 256), "='1'/>"}, 2, 1, 258));
  cases.push_back(mk("end name of 256", {"<a></", repeat_text("e", 256), ">"}, 2, 1, 260));
  cases.push_back(mk("33 attributes", {"<a", attr_list(33), "/>"}, 2, 2, 259));
endfunction

// Lowered document limit
function automatic void doclen(ref gx_case_t cases[$]);
  cases.push_back(mk("doclen", "<a>0123456789</a>", 2, 3, 10, 10));
  cases.push_back(mk("doclen exact", "<a>xx</a>", 0, 0, 0, 9));
  cases.push_back(mk("doclen one short", "<a>xx</a>", 2, 3, 8, 8));
  cases.push_back(mk("doclen one", "<a/>", 2, 3, 1, 1));
  cases.push_back(mk("doclen on bad byte", "<a>\200</a>", 2, 3, 3, 3));
  cases.push_back(mk("doclen after bad byte", "<a>\200</a>", 1, 1, 3, 4));
endfunction

// Random documents shaped like payment messages
function automatic string rand_name(int lo = 2, int hi = 20);
  string s = "";
  int n = $urandom_range(hi, lo);
  string first = "ABCDEFGHIJKLMNOPQRSTUVWXYZabcdefghijklmnopqrstuvwxyz_:";
  string rest = "ABCDEFGHIJKLMNOPQRSTUVWXYZabcdefghijklmnopqrstuvwxyz0123456789.-_";
  s = {s, string'(first[$urandom_range(first.len()-1)])};
  for (int k = 1; k < n; k++) s = {s, string'(rest[$urandom_range(rest.len()-1)])};
  return s;
endfunction

function automatic string rand_text(int n);
  string pool[] = '{
      "EUR",
      "100.00",
      " ",
      "\n  ",
      "&amp;",
      "&#x20AC;",
      "abc",
      "2024-01-01",
      "&lt;x&gt;",
      "&#65;",
      "\303\251",
      "]]",
      "x]y"
  };
  string s = "";
  for (int k = 0; k < n; k++) s = {s, pool[$urandom_range(pool.size()-1)]};
  return s;
endfunction

function automatic string rand_element(int depth);
  string name = rand_name();
  string s = {"<", name};
  int attrs = $urandom_range(2);
  for (int k = 0; k < attrs; k++) begin
    s = {
      s,
      " ",
      $urandom_range(1) ? "Ccy" : rand_name(1, 8),
      $urandom_range(3) == 0 ? " = " : "=",
      $urandom_range(1) ? "\"" : "'"
    };
    s = {s, $urandom_range(1) ? "EUR" : rand_text($urandom_range(2))};
    s = {s, s[s.len()-1] == "\"" ? "\"" : "'"};
  end
  if (depth > 3 || $urandom_range(4) == 0) return {s, $urandom_range(1) ? "/>" : " />"};
  s = {s, ">"};
  for (int k = $urandom_range(3); k > 0; k--) begin
    case ($urandom_range(
        9
    ))
      0: s = {s, "<!-- note - ", rand_text(1), " -->"};
      1: s = {s, "<?pi ", rand_name(), "?>"};
      2: s = {s, "<![CDATA[", rand_text(2), "]]>"};
      3, 4: s = {s, rand_text($urandom_range(3))};
      default: s = {s, rand_element(depth + 1)};
    endcase
  end
  return {s, "</", name, $urandom_range(3) == 0 ? " >" : ">"};
endfunction

function automatic string rand_doc();
  string s = "";
  if ($urandom_range(3) == 0) s = "<?xml version=\"1.0\" encoding=\"UTF-8\"?>\n";
  if ($urandom_range(5) == 0) s = {s, "<!-- head -->"};
  s = {s, rand_element(0)};
  if ($urandom_range(3) == 0) s = {s, "\n"};
  return s;
endfunction

// Change, insert or cut one byte
function automatic string mutate(string s);
  byte unsigned pool[] = '{
      "<",
      ">",
      "&",
      "\"",
      "'",
      "/",
      "=",
      "!",
      "?",
      "-",
      "]",
      ";",
      "#",
      "x",
      " ",
      8'h80,
      8'hC3,
      8'hEF,
      8'h01,
      "D",
      "[",
      "A"
  };
  int p;
  byte unsigned c;
  if (s.len() == 0) return s;
  p = $urandom_range(s.len() - 1);
  c = pool[$urandom_range(pool.size()-1)];
  case ($urandom_range(
      2
  ))
    0: s[p] = c;
    1: s = {s.substr(0, p - 1), string'(c), s.substr(p, s.len() - 1)};
    default: s = s.substr(0, p - 1);
  endcase
  return s;
endfunction

task automatic run_random(int count, int mutate_pct);
  gx_case_t cases[$];
  for (int k = 0; k < count; k++) begin
    string t = rand_doc();
    if ($urandom_range(99) < mutate_pct) t = mutate(t);
    cases.push_back(mk($sformatf("random %0d", k), t));
  end
  run_cases(cases);
endtask

// Measure bytes a cycle on long well-formed documents with the stream always ready
task automatic run_throughput(int count, real floor);
  gx_case_t cases[$];
  int start_cycle;
  int start_bytes;
  real rate;
  hole_pct = 0;
  idle_pct = 0;
  ready_pct = 100;
  credit_delay_max = 4;
  for (int k = 0; k < count; k++) begin
    string t = "<Document>";
    while (t.len() < 2000) t = {t, rand_element(1)};
    cases.push_back(mk($sformatf("throughput %0d", k), {t, "</Document>"}));
  end
  start_cycle = cycle;
  start_bytes = bytes_total;
  run_cases(cases);
  rate = real'(bytes_total - start_bytes) / real'(cycle - start_cycle);
  $display("throughput: %0d bytes in %0d cycles, %0.2f bytes a cycle", bytes_total - start_bytes,
           cycle - start_cycle, rate);
  if (rate < floor) fail($sformatf("throughput %0.2f below %0.2f", rate, floor));
  else passed++;
endtask

// Stop taking tokens during a long document of full beats and check the bytes held in the
// ingress once the input stands. The ingress reopens tready while the queue count plus the beat
// in flight is at most its fill limit (12 large, 5 small), so the large build's 16-byte queue
// fills and the group register holds one more group, and the small build holds at most nine
// queued bytes and its one-byte group. Bytes discarded after a mark in earlier phases never
// leave, so they are set aside.
task automatic run_stall_fill();
  gx_case_t one[$];
  string t = "<r>";
  int held = -1;
  int steady = 0;
  int dropped = ing_bytes_in - ing_bytes_out;
  while (t.len() < 600) t = {t, "<e a='v'/>"};
  one.push_back(mk("stall fill", {t, "</r>"}));
  hole_pct  = 0;
  idle_pct  = 0;
  ready_pct = 0;
  fork
    run_cases(one);
    begin
      while (steady < 100) begin
        @(posedge clk);
        if (!s_axis_tready && ing_bytes_in - ing_bytes_out - dropped == held) begin
          steady++;
        end else begin
          held   = ing_bytes_in - ing_bytes_out - dropped;
          steady = 0;
        end
      end
      $display("stall fill: %0d bytes held in the ingress with the token stream stopped", held);
      if (GX_W == 4 && held != 16 + GX_W) begin
        fail($sformatf("stall fill held %0d bytes, expected %0d", held, 16 + GX_W));
      end else if (GX_W == 1 && held > ING_FILL + 4 + GX_W) begin
        fail($sformatf(
             "stall fill held %0d bytes, expected at most %0d", held, ING_FILL + 4 + GX_W));
      end else begin
        passed++;
      end
      ready_pct = 100;
    end
  join
endtask

// Send documents back to back from a source that never pauses and always keeps every byte,
// and compare the input gap at each boundary (from the tlast beat to the next document's
// first beat) with the beat spacing inside the documents. The groups must reach the lexer
// without a gap between documents as well.
task automatic run_back_to_back(int count);
  gx_case_t cases[$];
  int start_cycle;
  int start_bytes;
  hole_pct = 0;
  idle_pct = 0;
  ready_pct = 100;
  credit_delay_max = 4;
  empty_last_pct = 0;
  for (int k = 0; k < count; k++) begin
    string t = "<Document>";
    int size = 40 + $urandom_range(300);
    while (t.len() < size) t = {t, rand_element(1)};
    cases.push_back(mk($sformatf("back to back %0d", k), {t, "</Document>"}));
  end
  boundary_gaps = 0;
  boundary_stalls = 0;
  boundary_gap_sum = 0;
  boundary_gap_max = 0;
  inner_gaps = 0;
  inner_gap_sum = 0;
  inner_gap_max = 0;
  group_gap_max = 0;
  last_beat_cycle = -1;
  last_tlast_cycle = -1;
  last_end_group_cycle = -1;
  start_cycle = cycle;
  start_bytes = bytes_total;
  measure = 1;
  run_cases(cases);
  measure = 0;
  empty_last_pct = 25;
  $display("back to back: %0d boundaries, gap from tlast to the next first beat %0.2f cycles",
           boundary_gaps, real'(boundary_gap_sum) / real'(boundary_gaps));
  $display("back to back: on average and %0d at most, beat spacing inside a document %0.2f",
           boundary_gap_max, real'(inner_gap_sum) / real'(inner_gaps));
  $display("back to back: on average and %0d at most, group gap at the lexer %0d at most",
           inner_gap_max, group_gap_max);
  $display("back to back: %0d cycles with the lexer ready and a queued next document held back",
           boundary_stalls);
  $display("back to back: %0d bytes in %0d cycles, %0.2f bytes a cycle", bytes_total - start_bytes,
           cycle - start_cycle, real'(bytes_total - start_bytes) / real'(cycle - start_cycle));
  if (boundary_gaps != count - 1) begin
    fail($sformatf("back to back: %0d boundaries measured of %0d", boundary_gaps, count - 1));
  end else if (boundary_gap_max > inner_gap_max) begin
    fail($sformatf("back to back: boundary gap %0d cycles, beat spacing %0d", boundary_gap_max,
                   inner_gap_max));
  end else if (boundary_stalls != 0) begin
    fail($sformatf("back to back: %0d cycles lost at document boundaries", boundary_stalls));
  end else begin
    passed++;
  end
endtask

// Send short documents back to back, every other one with a control byte or a stray
// continuation byte near its end that the ingress marks, so that the rest of a marked document
// is dropped while the next one is already queued. Each document is compared with the model,
// so a mark, offset or length that leaked from one document into the next fails it.
task automatic run_marked_back_to_back(int count);
  gx_case_t cases[$];
  int seen = drop_next_queued;
  hole_pct = 0;
  idle_pct = 0;
  ready_pct = 100;
  credit_delay_max = 4;
  empty_last_pct = 0;
  for (int k = 0; k < count; k++) begin
    string t = "<r>";
    int size = 8 + $urandom_range(40);
    while (t.len() < size) t = {t, "<e a='v'>x</e>"};
    t = {t, "</r>"};
    if (k % 2 == 0) begin
      int at = t.len() - 1 - $urandom_range(7);
      if (k % 4 == 0) t = {t.substr(0, at - 1), string'(8'h01), t.substr(at, t.len() - 1)};
      else t = {t.substr(0, at - 1), string'(8'h80), t.substr(at, t.len() - 1)};
    end
    cases.push_back(mk($sformatf("marked back to back %0d", k), t));
  end
  run_cases(cases);
  empty_last_pct = 25;
  $display("marked back to back: %0d cycles of dropping with the next document queued",
           drop_next_queued - seen);
  if (drop_next_queued == seen) begin
    fail("marked back to back: no drop met a queued next document");
  end else begin
    passed++;
  end
endtask

// Send one long document of whole beats from a source that is otherwise always valid, and
// every eight beats let it miss the given number of cycles in which tready is high. Count the
// cycles in which the lexer could take a group of the document but none is offered.
task automatic send_paused(byte unsigned doc[$], int pause);
  int pos = 0;
  int beats = 0;
  sent_docs.push_back(doc);
  while (pos < doc.size()) begin
    logic [3:0] keep;
    logic [31:0] data;
    keep = 4'b0000;
    data = $urandom();
    for (int lane = 0; lane < 4; lane++) begin
      if (pos < doc.size()) begin
        keep[lane] = 1;
        data[8*lane+:8] = doc[pos];
        pos++;
      end
    end
    if (beats > 0 && beats % 8 == 0) begin
      s_axis_tvalid <= 0;
      @(posedge clk);
      while (!s_axis_tready) @(posedge clk);
      repeat (pause - 1) @(posedge clk);
    end
    s_axis_tdata  <= data;
    s_axis_tkeep  <= keep;
    s_axis_tlast  <= pos == doc.size();
    s_axis_tvalid <= 1;
    @(posedge clk);
    while (!s_axis_tready) @(posedge clk);
    beats++;
  end
  docs_sent++;
  bytes_total += doc.size();
endtask

task automatic run_paused(int pause, bit absorbed);
  gx_case_t c;
  byte unsigned doc[$];
  string t = "<Document>";
  int start_cycle;
  hole_pct = 0;
  idle_pct = 0;
  ready_pct = 100;
  credit_delay_max = 4;
  while (t.len() < 2000) t = {t, rand_element(1)};
  c = mk($sformatf("paused source %0d", pause), {t, "</Document>"});
  plan(c, doc);
  starved = 0;
  start_cycle = cycle;
  measure = 1;
  send_paused(doc, pause);
  s_axis_tvalid <= 0;
  wait_done();
  measure = 0;
  $display("paused source: pauses of %0d cycles every 8 beats, %0d bytes in %0d cycles", pause,
           doc.size(), cycle - start_cycle);
  $display("paused source: lexer starved %0d cycles", starved);
  if (absorbed && starved != 0) begin
    fail($sformatf("paused source: a pause of %0d cycles starved the lexer %0d cycles", pause,
                   starved));
  end else begin
    passed++;
  end
endtask

task automatic run_all();
  gx_case_t cases[$];
  string s[$];

  $display("phase: hand-checked token lists");
  s = '{
      "ev 1 off 2 name 'a'",
      "ev 3 off 4 name 'b'",
      "ev 4 off 7 value '1' ref 0",
      "ev 5 off 8",
      "ev 7 off 13 name 'a'",
      "ev 8 off 14"
  };
  check_hand("attribute", "<a b=\"1\">x</a>", s);
  s = '{
      "ev 2 off 2 name 'r'",
      "ev 1 off 5 name 's'",
      "ev 3 off 7 name 't'",
      "ev 4 off 13 value '&lt;' ref 1111",
      "ev 6 off 15",
      "ev 7 off 19 name 'r'",
      "ev 8 off 20"
  };
  check_hand("reference value", "<r><s t='&lt;'/></r>", s);
  s = '{"ev 2 off 2 name 'a'", "ev 9 off 3 status 1 code 3", "ev 8 off 3"};
  check_hand("open root", "<a>", s);

  $display("phase: directed cases with holes");
  directed(cases);
  run_cases(cases);
  $display("  %0d passed, %0d failed so far", passed, failed);

  $display("phase: directed cases without holes, tokens drained slowly");
  hole_pct  = 0;
  idle_pct  = 0;
  ready_pct = 30;
  run_cases(cases);
  $display("  %0d passed, %0d failed so far", passed, failed);

  $display("phase: lowered DOC_LIMIT");
  cases.delete();
  doclen(cases);
  hole_pct  = 30;
  idle_pct  = 20;
  ready_pct = 80;
  foreach (cases[k]) begin
    gx_case_t one[$];
    one.push_back(cases[k]);
    set_limit(cases[k].limit);
    run_cases(one);
  end
  set_limit(DOC_MAX);
  $display("  %0d passed, %0d failed so far", passed, failed);

  $display("phase: random documents, half mutated");
  run_random(300, 50);
  $display("  %0d passed, %0d failed so far", passed, failed);

  $display("phase: credit stall, slow returns");
  credit_delay_max = 400;
  ready_pct = 100;
  run_random(40, 0);
  credit_delay_max = 20;
  $display("  %0d passed, %0d failed so far", passed, failed);

  $display("phase: accepting toggles");
  accept_low_pct = 40;
  run_random(40, 20);
  accept_low_pct = 0;
  $display("  %0d passed, %0d failed so far", passed, failed);

  $display("phase: ingress fill with the token stream stopped");
  run_stall_fill();
  $display("  %0d passed, %0d failed so far", passed, failed);

  $display("phase: throughput");
  run_throughput(8, (GX_W == 4) ? 3.0 : 0.9);
  $display("  %0d passed, %0d failed so far", passed, failed);

  $display("phase: documents back to back");
  run_back_to_back(40);
  $display("  %0d passed, %0d failed so far", passed, failed);

  $display("phase: marked documents back to back");
  run_marked_back_to_back(60);
  $display("  %0d passed, %0d failed so far", passed, failed);

  // The large build's input cannot run ahead of a lexer at four bytes a cycle, so only the
  // small build can make up a pause
  $display("phase: paused source");
  if (GX_W == 1) begin
    for (int pause = 1; pause <= ING_PAUSE + 1; pause++) run_paused(pause, pause <= ING_PAUSE);
  end else begin
    $display("paused source: not run in the large build, whose input cannot outrun its lexer");
  end
  $display("  %0d passed, %0d failed so far", passed, failed);

  $display("phase: exact credits");
  run_exact_credits();
  $display("  %0d passed, %0d failed so far", passed, failed);

  $display("phase: end path");
  run_end_path(END_ING_MAX, END_LEX_MAX);
  $display("  %0d passed, %0d failed so far", passed, failed);
endtask
