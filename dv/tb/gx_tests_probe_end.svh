// End path stress test

// One drawn document with the places of its end tags and of the constructs it can end after
class gx_end_doc;
  gx_bytes_t bytes;
  int etag_lt[$];
  int name_lo[$];
  int name_hi[$];
  int etag_gt[$];
  int etag_level[$];
  string etag_name[$];
  int cut_at[$];
  string cut_kind[$];
  int root_end;
  int depth;

  // First byte of the run of end tags that closes the document
  function int tail_start();
    int k = etag_lt.size() - 1;
    if (k < 0) return root_end > 2 ? root_end - 2 : 0;
    while (k > 0) begin
      bit blank = 1;
      for (int i = etag_gt[k-1] + 1; i < etag_lt[k]; i++)
        if (!gx_doc_scan::is_space(bytes[i])) blank = 0;
      if (!blank) break;
      k--;
    end
    return etag_lt[k];
  endfunction
endclass

class gx_end_names;
  string names[$];
endclass

class gx_probe_end_tests;
  gx_env env;
  gx_rng rng;
  int unsigned seed;

  // Names of the query set, their near neighbours in it, and names that it never holds
  string known_names[$];
  string unknown_names[$];
  string short_names[$];
  string near_last[string];
  string near_middle[string];
  string near_longer[string];
  string near_shorter[string];
  string twin[string];
  gx_end_names neighbours[string];
  string neighbour_names[$];
  bit [31:0] bucket_masks[2];
  bit name_used[string];
  gx_query queries[$];
  gx_query named_queries[$];

  // Document being drawn
  gx_end_doc cur;
  int elems_left;

  // Figures
  int drawn[string];
  int reached[string];
  int sent;
  int dump_file;
  int resets;
  int resets_before_result;
  int drains;
  int drains_before_result;

  string start_chars = "ABCDEFGHIJKLMNOPQRSTUVWXYZabcdefghijklmnopqrstuvwxyz_:";
  string rest_chars = "ABCDEFGHIJKLMNOPQRSTUVWXYZabcdefghijklmnopqrstuvwxyz_:0123456789.-";
  int name_lengths[10] = '{1, 8, 9, 16, 17, 32, 33, 64, 254, 255};
  string long_value = "ABCDEFGHIJKLMNOPQRSTUVWXYZ012345";

  function new(gx_env env, int unsigned seed);
    this.env = env;
    this.seed = seed;
    rng = new(seed ^ 32'h5EED_E7D0);

    // CRC bits of the tag and the bucket in each bank of the name hash
    if (env.sizes.name_bucket_bits == 8) bucket_masks = '{32'hFFC0_00FF, 32'hFFC0_FF00};
    else bucket_masks = '{32'hFFC0_07FF, 32'hFFFF_F800};
  endfunction

  static task start(gx_env env, string name);
    int unsigned seed = 1;
    gx_probe_end_tests tests;
    void'($value$plusargs("GX_SEED=%d", seed));
    tests = new(env, seed);
    tests.run(name);
  endtask

  function int arg(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function void fail(string text);
    env.scoreboard.note_failure(text);
  endfunction

  function void count(string key);
    if (!drawn.exists(key)) drawn[key] = 0;
    drawn[key]++;
  endfunction

  task run(string name);
    int pairs = arg("GX_DOCS", env.small_build ? 400 : 300);
    int sweeps = arg("GX_SWEEPS", 20);
    int reset_count = arg("GX_RESETS", 12);
    int drain_count = arg("GX_DRAINS", 12);
    string dump_name;
    if (name != "stress_end") begin
      fail($sformatf("no end path test named %s", name));
      return;
    end
    if ($value$plusargs("GX_END_DUMP=%s", dump_name)) begin
      dump_file = $fopen(dump_name, "w");
      if (dump_file == 0) $fatal(1, "cannot write %s", dump_name);
    end
    make_names();
    make_queries(1, queries);
    make_queries(0, named_queries);
    load(queries);

    // Send pairs with holes, empty beats, pauses and output backpressure
    env.driver.set_stimulus(35, 10, 8, 20);
    env.monitor.backpressure_percent = 25;
    random_pairs(pairs, "holes");

    // Send pairs back to back, with no idle cycle and no backpressure, on named steps alone
    load(named_queries);
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;
    random_pairs(pairs, "back to back");

    // Hold the output back most of the time, so that document ends queue behind results
    env.monitor.backpressure_percent = 85;
    random_pairs(pairs / 4, "output held");

    // Put DOC_LIMIT inside the closing tags
    doc_limit_pairs(pairs / 4, 384);

    // Cut short documents at every byte of their closing tags
    tlast_sweeps(sweeps);

    // Set DRAIN while closing tags and document ends are in flight
    load(queries);
    for (int i = 0; i < drain_count; i++) drain_in_end(i);

    // Reset while closing tags and document ends are in flight
    for (int i = 0; i < reset_count; i++) reset_in_end(i);

    report();
    if (dump_file != 0) $fclose(dump_file);
  endtask

  // Shuffle with the test's own generator, so that every simulator draws the same documents
  function void shuffle(ref int items[$]);
    for (int k = items.size() - 1; k > 0; k--) begin
      int j = rng.below(k + 1);
      int swap = items[k];
      items[k] = items[j];
      items[j] = swap;
    end
  endfunction

  // Name pools

  function string random_name(int length, bit multibyte);
    string s;
    do begin
      s = string'(start_chars[rng.below(start_chars.len())]);
      while (s.len() < length) begin
        if (multibyte && length - s.len() >= 2 && rng.chance(20)) s = {s, "\303\251"};
        else s = {s, string'(rest_chars[rng.below(rest_chars.len())])};
      end
    end while (name_used.exists(s));
    name_used[s] = 1;
    return s;
  endfunction

  // A copy of s with byte i replaced by a different name byte. A byte of a two-byte character
  // is replaced by another lead or continuation byte, so that the name stays valid UTF-8.
  function string change_byte(string s, int i);
    string chars = i == 0 ? start_chars : rest_chars;
    byte unsigned b;
    string t = "";
    if (s[i] >= 8'hC0) do b = 8'(rng.between('hC2, 'hDF)); while (b == s[i]);
    else if (s[i] >= 8'h80) do b = 8'(rng.between('h80, 'hBF)); while (b == s[i]);
    else do b = chars[rng.below(chars.len())]; while (b == s[i]);
    for (int k = 0; k < s.len(); k++) t = {t, k == i ? string'(b) : string'(s[k])};
    return t;
  endfunction

  // A different name of the same length whose CRC-32C agrees with that of s on the bits of
  // mask and, unless mask is all ones, differs elsewhere. It changes the case of letters. The
  // CRC of names of one length is affine in their bits, so the letters are eliminated in random
  // order until the CRC change of one is, on the mask, the sum of those of earlier ones, and that
  // set is flipped. Returns "" when the name holds too few letters.
  function string crc_neighbour(string s, bit [31:0] mask);
    int letters[$];
    bit [31:0] basis[32];
    bit [255:0] combination[32];
    bit [31:0] base = name_crc(s);
    bit [31:0] change_at[];
    bit [31:0] change = 32'h20;

    // Find the CRC change of a case flip at every byte, from the last byte back
    change_at = new[s.len()];
    repeat (8) change = change[0] ? ((change >> 1) ^ 32'h82F6_3B78) : (change >> 1);
    for (int i = s.len() - 1; i >= 0; i--) begin
      change_at[i] = change;
      repeat (8) change = change[0] ? ((change >> 1) ^ 32'h82F6_3B78) : (change >> 1);
    end

    for (int i = 0; i < s.len(); i++)
      if ((s[i] | 8'h20) >= "a" && (s[i] | 8'h20) <= "z") letters.push_back(i);
    if (letters.size() < $countones(mask) + 8) return "";
    shuffle(letters);
    foreach (basis[b]) begin
      basis[b] = '0;
      combination[b] = '0;
    end
    foreach (letters[k]) begin
      bit [31:0] column = change_at[letters[k]] & mask;
      bit [255:0] used = '0;
      used[k] = 1'b1;
      for (int b = 31; b >= 0; b--) begin
        if (!column[b]) continue;
        if (basis[b] == 0) begin
          basis[b] = column;
          combination[b] = used;
          break;
        end
        column ^= basis[b];
        used ^= combination[b];
      end

      // Flip the dependent set, and keep looking when it gives the CRC of s on every bit
      if (column == 0) begin
        string t = "";
        bit [31:0] change;
        for (int i = 0; i < s.len(); i++) begin
          bit flip = 0;
          foreach (letters[j]) if (letters[j] == i && used[j]) flip = 1;
          t = {t, flip ? string'(s[i] ^ 8'h20) : string'(s[i])};
        end
        change = name_crc(t) ^ base;
        if ((change & mask) != 0 || t == s) $fatal(1, "no CRC-32C neighbour of %s", s);
        if (mask == '1 || change != 0) return t;
      end
    end
    return "";
  endfunction

  // CRC-32C of a name's bytes
  function bit [31:0] name_crc(string s);
    return gx_crc32c(gx_string_bytes(s));
  endfunction

  // Whether a name ends on a whole character
  function bit whole_characters(string s);
    return s.len() > 0 && s[s.len()-1] < 8'hC0;
  endfunction

  // A middle byte, often at either side of an eight-byte word boundary
  function int middle_index(int length);
    if (length <= 2) return 0;
    if (length > 9 && rng.chance(50)) begin
      int word = rng.between(1, (length - 2) / 8);
      int i = 8 * word - 1 + rng.below(2);
      if (i >= 1 && i <= length - 2) return i;
    end
    return rng.between(1, length - 2);
  endfunction

  function void add_known(string s);
    name_used[s] = 1;
    if (!is_known(s)) known_names.push_back(s);
  endfunction

  function void make_names();
    foreach (name_lengths[l]) begin
      int length = name_lengths[l];
      for (int copy = 0; copy < 2; copy++) begin
        string base = random_name(length, copy == 1 && length >= 4);
        string last = change_byte(base, length - 1);
        add_known(base);
        if (!name_used.exists(last)) begin
          add_known(last);
          near_last[base] = last;
          near_last[last] = base;
        end
        if (length > 2) begin
          string middle = change_byte(base, middle_index(length));
          if (!name_used.exists(middle)) begin
            add_known(middle);
            near_middle[base] = middle;
            near_middle[middle] = base;
          end
        end
        if (length < 255) begin
          string longer = {base, string'(rest_chars[rng.below(rest_chars.len())])};
          if (!name_used.exists(longer)) begin
            add_known(longer);
            near_longer[base] = longer;
            near_shorter[longer] = base;
          end
        end
        if (length > 1) begin
          string shorter = base.substr(0, length - 2);
          if (!name_used.exists(shorter) && whole_characters(shorter)) begin
            add_known(shorter);
            near_shorter[base] = shorter;
            near_longer[shorter] = base;
          end
        end
        unknown_names.push_back(random_name(length, copy == 0 && length >= 4));
      end
    end
    foreach (known_names[k]) if (known_names[k].len() <= 9) short_names.push_back(known_names[k]);

    // Give the long names an unknown twin of equal length and CRC-32C
    begin
      string long_names[$];
      foreach (known_names[k]) if (known_names[k].len() >= 40) long_names.push_back(known_names[k]);
      foreach (unknown_names[k])
      if (unknown_names[k].len() >= 40) long_names.push_back(unknown_names[k]);
      foreach (long_names[k]) begin
        string t = crc_neighbour(long_names[k], '1);
        if (t != "" && !name_used.exists(t)) begin
          name_used[t] = 1;
          twin[long_names[k]] = t;
          twin[t] = long_names[k];
          unknown_names.push_back(t);
        end
      end
    end

    // Give the known names of 32 bytes or more unknown neighbours that share their tag and one
    // of their buckets, so that a name with such a neighbour is ambiguous in one bank
    foreach (known_names[k]) begin
      if (known_names[k].len() < 32) continue;
      foreach (bucket_masks[bank]) begin
        string t = crc_neighbour(known_names[k], bucket_masks[bank]);
        if (t != "" && !name_used.exists(t)) begin
          name_used[t] = 1;
          if (!neighbours.exists(known_names[k])) neighbours[known_names[k]] = new();
          neighbours[known_names[k]].names.push_back(t);
          if (!neighbours.exists(t)) neighbours[t] = new();
          neighbours[t].names.push_back(known_names[k]);
          neighbour_names.push_back(t);
        end
      end
    end
    for (int length = 2; length <= 7; length++) unknown_names.push_back(random_name(length, 0));
    $display("[%0d] names: %0d known (%0d of 9 bytes or fewer), %0d unknown, %0d CRC-32C twins, %0d bucket neighbours",
             env.ctl.cycle, known_names.size(), short_names.size(), unknown_names.size(),
             twin.size() / 2, neighbour_names.size());
  endfunction

  // Queries on every known name, with wildcards, or with named steps alone so that many
  // documents match nothing
  function void make_queries(bit wildcards, output gx_query set[$]);
    string paths[$];
    foreach (known_names[i]) begin
      string n = known_names[i];
      if (!wildcards) begin
        if (i % 3 == 0) paths.push_back({"//", n});
        else if (i % 3 == 1) paths.push_back($sformatf("//%s[@p%0d='v%0d']", n, i % 8, i % 4));
        else paths.push_back({"/", n});
        continue;
      end
      case (i % 4)
        0: paths.push_back({"//", n});
        1: paths.push_back({"/*//", n});
        2: paths.push_back($sformatf("//%s[@p%0d='v%0d']", n, i % 8, i % 4));
        default: paths.push_back({"//*/", n});
      endcase
      if (i % 3 == 0) paths.push_back({"//", n, "/*"});
      if (i % 5 == 0) paths.push_back({"/", n});
    end
    if (wildcards) begin
      paths.push_back("/*");
      paths.push_back("//*[@p0='v0']");
      paths.push_back("/*/*[@p1='v1']");
      paths.push_back({"//*[@p3='", long_value, "']"});

      // Give two accepting states long query lists
      repeat (40) paths.push_back("//*[@p2='v2']");
      repeat (24) paths.push_back({"//", short_names[0]});
    end
    set.delete();
    foreach (paths[i]) begin
      gx_query q;
      string err;
      if (!gx_parse_query(paths[i], i, q, err)) $fatal(1, "query %s: %s", paths[i], err);
      set.push_back(q);
    end
    $display("[%0d] query set %s wildcards: %0d queries over %0d known names", env.ctl.cycle,
             wildcards ? "with" : "without", set.size(), known_names.size());
  endfunction

  // Attribute names of the predicates are known element names too
  function string pick_name(bit short_only);
    if (short_only && rng.chance(10)) return $sformatf("p%0d", rng.below(10));
    if (short_only) return short_names[rng.below(short_names.size())];
    case (rng.below(12))
      0, 1, 2, 3, 4: return known_names[rng.below(known_names.size())];
      5, 6, 7: return unknown_names[rng.below(unknown_names.size())];
      8: return $sformatf("p%0d", rng.below(10));
      9:
      if (neighbour_names.size() > 0) return neighbour_names[rng.below(neighbour_names.size())];
      else return short_names[0];
      default: return short_names[rng.below(short_names.size())];
    endcase
  endfunction

  // Document drawing

  function void put(string s);
    for (int k = 0; k < s.len(); k++) cur.bytes.push_back(s[k]);
  endfunction

  function void mark(string kind);
    cur.cut_at.push_back(cur.bytes.size());
    cur.cut_kind.push_back(kind);
  endfunction

  function void put_space();
    case (rng.below(5))
      0: put("\t");
      1: put("\n");
      2: put("\015\n");
      default: put(" ");
    endcase
  endfunction

  function void put_attributes(int count);
    int order[$];
    for (int k = 0; k < 40; k++) order.push_back(k);
    shuffle(order);
    for (int k = 0; k < count && k < order.size(); k++) begin
      int value = rng.below(6);
      put_space();
      put($sformatf("p%0d", order[k]));
      put("=");
      if (order[k] == 3 && rng.chance(60)) put_long_value();
      else if (value == 4) put("'&#x76;0'");
      else if (value == 5) put("\"w&amp;\"");
      else put($sformatf("'v%0d'", value));
    end
  endfunction

  // The 32-byte value of a predicate, literal or as character references, or one byte off
  function void put_long_value();
    string text = "'";
    int form = rng.below(4);
    for (int k = 0; k < long_value.len(); k++) begin
      if (form == 3 && k == long_value.len() - 1) break;
      if (form == 1 || (form != 0 && rng.chance(50)))
        text = {text, rng.chance(50) ? $sformatf("&#%0d;", long_value[k]) :
                                       $sformatf("&#x%0h;", long_value[k])};
      else text = {text, string'(long_value[k])};
    end
    if (form == 2) text = {text, "Z"};
    put({text, "'"});
  endfunction

  function void put_comment();
    put(rng.chance(50) ? "<!-- c -->" : "<!---->");
    mark("comment");
  endfunction

  function void put_pi();
    put(rng.chance(50) ? "<?pi data?>" : "<?app:x?>");
    mark("PI");
  endfunction

  function void put_cdata();
    put(rng.chance(50) ? "<![CDATA[</x>]]>" : "<![CDATA[]]>");
    mark("CDATA");
  endfunction

  function void put_reference();
    case (rng.below(3))
      0: put("&amp;");
      1: put("&#60;");
      default: put("&#x2F;");
    endcase
    mark("reference");
  endfunction

  function void put_text();
    put(rng.chance(50) ? "text" : " ");
    mark("text");
  endfunction

  function void start_tag(string name, int attributes);
    put("<");
    put(name);
    put_attributes(attributes);
    if (rng.chance(15)) put_space();
  endfunction

  function void end_tag(string name, int level);
    cur.etag_lt.push_back(cur.bytes.size());
    put("</");
    cur.name_lo.push_back(cur.bytes.size());
    put(name);
    cur.name_hi.push_back(cur.bytes.size());
    if (rng.chance(10)) repeat (rng.between(1, 3)) put_space();
    cur.etag_gt.push_back(cur.bytes.size());
    put(">");
    cur.etag_level.push_back(level);
    cur.etag_name.push_back(name);
    mark(level == 1 ? "root end tag" : "end tag");
  endfunction

  function int attribute_count();
    return rng.chance(8) ? rng.between(16, 32) : rng.between(0, 2);
  endfunction

  // A random tree, with content pieces between the children
  function void element(int level, int max_depth, bit short_only);
    string name = pick_name(short_only);
    elems_left--;
    if (level > cur.depth) cur.depth = level;
    start_tag(name, attribute_count());
    if (level > 1 && rng.chance(20)) begin
      put("/>");
      mark("empty tag");
      return;
    end
    put(">");
    mark("start tag");
    if (level < max_depth && elems_left > 0) begin
      int pieces = rng.between(0, 4);
      for (int k = 0; k < pieces; k++) begin
        case (rng.below(10))
          0: put_comment();
          1: put_pi();
          2: put_cdata();
          3: put_reference();
          4: put_text();
          5: siblings(level + 1, short_only);
          default: if (elems_left > 0) element(level + 1, max_depth, short_only);
        endcase
      end
    end
    end_tag(name, level);
  endfunction

  // Short elements with no byte between them, so that end tags and the next start tags meet
  function void siblings(int level, bit short_only);
    int count = rng.between(1, 12);
    if (level > cur.depth) cur.depth = level;
    for (int k = 0; k < count; k++) begin
      string name = pick_name(short_only);
      elems_left--;
      case (rng.below(5))
        0: begin
          start_tag(name, 0);
          put("/>");
          mark("empty tag");
        end
        1: begin
          start_tag(name, rng.between(1, 3));
          put(">");
          mark("start tag");
          end_tag(name, level);
        end
        2: begin
          string inner = pick_name(short_only);
          if (level + 1 > cur.depth) cur.depth = level + 1;
          start_tag(name, 0);
          put(">");
          mark("start tag");
          start_tag(inner, 0);
          put(">");
          mark("start tag");
          end_tag(inner, level + 1);
          end_tag(name, level);
        end
        default: begin
          start_tag(name, 0);
          put(">");
          mark("start tag");
          end_tag(name, level);
        end
      endcase
    end
  endfunction

  // A known name and one that differs from it by a byte or in length by one, or the name itself
  function void near_pair(output string first, output string second);
    string candidates[$];
    first = known_names[rng.below(known_names.size())];
    if (near_last.exists(first)) candidates.push_back(near_last[first]);
    if (near_middle.exists(first)) candidates.push_back(near_middle[first]);
    if (near_longer.exists(first)) candidates.push_back(near_longer[first]);
    if (near_shorter.exists(first)) candidates.push_back(near_shorter[first]);
    candidates.push_back(first);
    second = candidates[rng.below(candidates.size())];
  endfunction

  // A chain of nested elements that closes all at once, its deepest element with a long
  // attribute list now and then
  function void chain(int depth, bit short_only, bit wide_bottom);
    string names[$];
    string pair[2];
    bit alternate = rng.chance(30);
    near_pair(pair[0], pair[1]);
    if (depth > 16 && (pair[0].len() > 17 || pair[1].len() > 17)) alternate = 0;
    for (int level = 1; level <= depth; level++) begin
      string name = alternate ? pair[level % 2] : pick_name(short_only || depth > 16);
      names.push_back(name);
      start_tag(name, level == depth && wide_bottom ? rng.between(24, 32) :
                     (rng.chance(10) ? rng.between(1, 3) : 0));
      put(">");
      mark("start tag");
      if (rng.chance(10)) put_space();
    end
    level_content();
    cur.depth = depth;
    for (int level = depth; level >= 1; level--) begin
      end_tag(names[level-1], level);
      if (rng.chance(5)) put_space();
    end
  endfunction

  // Put one piece at the bottom of a chain
  function void level_content();
    case (rng.below(8))
      0: put_comment();
      1: put_pi();
      2: put_cdata();
      3: put_reference();
      4: put_text();
      5: begin
        string name = pick_name(1);
        start_tag(name, rng.between(0, 2));
        put("/>");
        mark("empty tag");
      end
      default: ;
    endcase
  endfunction

  function void prolog();
    if (rng.chance(30)) put("<?xml version='1.0'?>");
    if (rng.chance(20)) put_comment();
    if (rng.chance(10)) put_pi();
    if (rng.chance(30)) put("\n");
  endfunction

  // A document that ends within a few bytes of its last start tag, which carries predicates
  function void short_end();
    string outer = pick_name(0);
    string middle = pick_name(1);
    string name = pick_name(0);
    int attributes = rng.chance(30) ? rng.between(24, 32) : rng.between(1, 4);
    int form = rng.below(5);
    cur.depth = form < 2 ? 1 : (form == 4 ? 3 : 2);
    if (form >= 2) begin
      start_tag(outer, 0);
      put(">");
      mark("start tag");
    end
    if (form == 4) begin
      start_tag(middle, 0);
      put(">");
      mark("start tag");
    end
    start_tag(name, attributes);
    if (form % 2 == 0) begin
      put("/>");
      mark(form == 0 ? "root end tag" : "empty tag");
    end else begin
      put(">");
      mark("start tag");
      end_tag(name, form == 1 ? 1 : 2);
    end
    if (form == 4) end_tag(middle, 2);
    if (form >= 2) end_tag(outer, 1);
  endfunction

  // Draw a well-formed document: a tree, a chain or a short ending
  function gx_end_doc draw_good(bit small_doc);
    cur = new();
    cur.depth = 0;
    prolog();
    if (!small_doc && rng.chance(20)) begin
      short_end();
    end else if (small_doc) begin
      elems_left = rng.between(1, 6);
      element(1, 3, 1);
    end else if (rng.chance(35)) begin
      int limit = env.sizes.depth;
      int depth;
      case (rng.below(6))
        0: depth = limit;
        1: depth = limit + 1;
        2: depth = rng.between(limit - 4, limit);
        default: depth = rng.between(2, 24);
      endcase
      chain(depth, 0, rng.chance(30));
    end else begin
      elems_left = rng.between(2, 40);
      element(1, rng.between(2, 12), 0);
    end
    cur.root_end = cur.bytes.size();
    return cur;
  endfunction

  function gx_bytes_t splice(gx_bytes_t doc, int position, int remove, string insert);
    gx_bytes_t result;
    for (int k = 0; k < position; k++) result.push_back(doc[k]);
    for (int k = 0; k < insert.len(); k++) result.push_back(insert[k]);
    for (int k = position + remove; k < doc.size(); k++) result.push_back(doc[k]);
    return result;
  endfunction

  // Pick an end tag: the root's, the deepest one or any other
  function int pick_end_tag(gx_end_doc d);
    int n = d.etag_lt.size();
    int deepest = 0;
    if (n == 0) return -1;
    foreach (d.etag_level[k]) if (d.etag_level[k] > d.etag_level[deepest]) deepest = k;
    case (rng.below(4))
      0: return n - 1;
      1: return deepest;
      default: return rng.below(n);
    endcase
  endfunction

  // Change the name of one end tag
  function gx_bytes_t mismatch(gx_end_doc d, output string how);
    int k = pick_end_tag(d);
    string name;
    string other;
    string mode;
    int length;
    if (k < 0) begin
      how = "no end tag";
      return d.bytes;
    end
    name = d.etag_name[k];
    length = name.len();
    case (twin.exists(name) && rng.chance(30) ? 9 :
          (neighbours.exists(name) && rng.chance(30) ? 10 : rng.below(9)))
      9: begin
        mode = "CRC-32C twin";
        other = twin[name];
      end
      10: begin
        mode = "bucket neighbour";
        other = neighbours[name].names[rng.below(neighbours[name].names.size())];
      end
      0, 1: begin
        mode = "last byte";
        other = near_last.exists(name) && rng.chance(50) ? near_last[name] :
                                                          change_byte(name, length - 1);
      end
      2, 3: begin
        if (near_middle.exists(name) && rng.chance(50)) other = near_middle[name];
        else other = change_byte(name, middle_index(length));
        mode = "middle byte";
      end
      4: begin
        mode = "first byte";
        other = change_byte(name, 0);
      end
      5: begin
        mode = "one byte longer";
        other = near_longer.exists(name) && rng.chance(50) ? near_longer[name] :
                                                            {name, string'(rest_chars[rng.below(rest_chars.len())])};
      end
      6: begin
        mode = "one byte shorter";
        other = near_shorter.exists(name) && rng.chance(50) ? near_shorter[name] :
                                                             name.substr(0, length - 2);
      end
      7: begin
        if (length > 8 && rng.chance(50)) begin
          mode = "cut at a word boundary";
          other = name.substr(0, 8 * ((length - 1) / 8) - 1);
        end else if (length < 248 && rng.chance(50)) begin
          mode = "extended past a word boundary";
          other = name;
          while (other.len() <= 8 * (length / 8 + 1))
            other = {other, string'(rest_chars[rng.below(rest_chars.len())])};
        end else begin
          mode = "another name";
          other = pick_name(0);
        end
      end
      default: begin
        mode = "the enclosing name";
        other = name;
        for (int j = k + 1; j < d.etag_lt.size(); j++)
          if (d.etag_level[j] == d.etag_level[k] - 1) begin
            other = d.etag_name[j];
            break;
          end
        if (other == name) other = pick_name(0);
      end
    endcase
    how = $sformatf("%s of the %0d-byte %s name at level %0d of %0d", mode, length,
                    is_known(name) ? "known" : "unknown", d.etag_level[k], d.depth);
    count({"mismatch, ", mode});
    count(d.etag_level[k] == 1 ? "mismatch at the root" : "mismatch below the root");
    return splice(d.bytes, d.name_lo[k], length, other);
  endfunction

  function bit is_known(string name);
    foreach (known_names[k]) if (known_names[k] == name) return 1;
    return 0;
  endfunction

  // Break the syntax of one end tag
  function gx_bytes_t bad_end_tag(gx_end_doc d, output string how);
    int k = pick_end_tag(d);
    string long_name;
    if (k < 0) begin
      how = "no end tag";
      return d.bytes;
    end
    case (rng.below(8))
      0: begin
        how = "space before the end-tag name";
        return splice(d.bytes, d.name_lo[k], 0, " ");
      end
      1: begin
        string bytes[$] = '{"/", "=", "<", "\"", "'", "!"};
        how = "bad byte after the end-tag name";
        return splice(d.bytes, d.name_hi[k], 0, bytes[rng.below(bytes.size())]);
      end
      2: begin
        how = "empty end-tag name";
        return splice(d.bytes, d.name_lo[k], d.name_hi[k] - d.name_lo[k], "");
      end
      3: begin
        long_name = d.etag_name[k];
        while (long_name.len() < 256 + rng.below(3))
          long_name = {long_name, string'(rest_chars[rng.below(rest_chars.len())])};
        how = $sformatf("end-tag name of %0d bytes", long_name.len());
        return splice(d.bytes, d.name_lo[k], d.name_hi[k] - d.name_lo[k], long_name);
      end
      4: begin
        how = "attribute in an end tag";
        return splice(d.bytes, d.name_hi[k], 0, " x='1'");
      end
      5: begin
        how = "control byte in the end-tag name";
        return splice(d.bytes, d.name_hi[k] - 1 - rng.below(d.name_hi[k] - d.name_lo[k]), 0,
                      string'(8'(rng.between(1, 8))));
      end
      6: begin
        how = "cut multi-byte character at the end of the end-tag name";
        return splice(d.bytes, d.name_hi[k], 0, "\303");
      end
      default: begin
        how = "extra end tag before this one";
        return splice(d.bytes, d.etag_lt[k], 0, {"</", d.etag_name[k], ">"});
      end
    endcase
  endfunction

  // Put an element with a bad start tag right after a start tag
  function gx_bytes_t bad_start_tag(gx_end_doc d, output string how);
    int places[$];
    string name = pick_name(1);
    string text;
    foreach (d.cut_kind[k]) if (d.cut_kind[k] == "start tag") places.push_back(d.cut_at[k]);
    if (places.size() == 0) places.push_back(d.root_end);
    case (rng.below(5))
      0: begin
        how = "repeated attribute";
        text = {"<", name, " p1='v1' p2='x' p1='v1'>"};
      end
      1: begin
        how = "33 attributes";
        text = {"<", name};
        for (int k = 0; k < 33; k++) text = {text, $sformatf(" p%0d='v%0d'", k, k % 4)};
        text = {text, ">"};
      end
      2: begin
        how = "start-tag name of 256 bytes";
        text = {"<", name};
        while (text.len() < 257) text = {text, "n"};
        text = {text, ">"};
      end
      3: begin
        how = "unquoted attribute value";
        text = {"<", name, " p0=v0>"};
      end
      default: begin
        how = "< in an attribute value";
        text = {"<", name, " p0='v<'>"};
      end
    endcase
    count({"bad start tag, ", how});
    return splice(d.bytes, places[rng.below(places.size())], 0, text);
  endfunction

  // Cut the document right after a construct, or inside its closing tags
  function gx_bytes_t cut(gx_end_doc d, output string how);
    gx_bytes_t result;
    int at;
    int tail = d.tail_start();
    if (rng.chance(10)) begin
      at = rng.between(1, d.root_end - 1);
      how = $sformatf("cut at byte %0d", at);
      count("cut anywhere");
    end else if (rng.chance(50) || d.cut_at.size() == 0) begin
      at = rng.between(tail, d.root_end - 1);
      how = $sformatf("cut at byte %0d of the closing tags", at - tail);
      count("cut inside the closing tags");
    end else begin
      int k = rng.below(d.cut_at.size());
      at = d.cut_at[k];
      how = $sformatf("cut right after a %s", d.cut_kind[k]);
      count(how);
    end
    for (int i = 0; i < at; i++) result.push_back(d.bytes[i]);
    return result;
  endfunction

  // Add a construct after the root element
  function gx_bytes_t trail(gx_end_doc d, output string how);
    string pieces[$] = '{
        "<!--after-->",
        "<?pi after?>",
        "\n",
        "<![CDATA[x]]>",
        "&amp;",
        "x",
        "</r>",
        "<r/>",
        "<!-- a -->\n<?b?>"
    };
    int k = rng.below(pieces.size());
    how = {"after the root: ", gx_excerpt(gx_string_bytes(pieces[k]), 40)};
    count({"after the root, ", gx_excerpt(gx_string_bytes(pieces[k]), 40)});
    return splice(d.bytes, d.root_end, 0, pieces[k]);
  endfunction

  function void note_result(gx_doc_item item);
    string names[15] = '{"", "UTF8", "CHAR", "EOF", "DOCTYPE", "XMLDECL", "SYNTAX", "ROOT",
                         "CDEND", "REFSYNTAX", "REFNAME", "REFCHAR", "MISMATCH", "DUPATTR",
                         "COMMENT"};
    string limits[7] = '{"", "NAMELEN", "ATTRS", "DOCLEN", "DEPTH", "ACTIVE", "TABLE"};
    string key;
    case (item.expected.status)
      GX_OK: key = "OK";
      GX_MALFORMED: key = {"MALFORMED ", item.expected.field inside {[1:14]} ?
                                               names[item.expected.field] : "?"};
      default: key = {"OVERFLOW ", item.expected.field inside {[1:6]} ?
                                               limits[item.expected.field] : "?"};
    endcase
    if (!reached.exists(key)) reached[key] = 0;
    reached[key]++;
  endfunction

  function gx_doc_item send(gx_bytes_t doc, string label);
    gx_doc_item item = env.send(doc, label);
    sent++;
    note_result(item);
    if (dump_file != 0)
      $fdisplay(dump_file, "# document %0d, %s, model %s\ndoc %s", item.index, label,
                item.expected.to_string(), gx_excerpt(doc, doc.size()));
    return item;
  endfunction

  // Write the query set to the dump, in the lines of a case file
  function void dump_set(gx_query set[$]);
    if (dump_file == 0) return;
    $fdisplay(dump_file, "# query set of %0d", set.size());
    foreach (set[i]) $fdisplay(dump_file, "query %0d %s", set[i].id, set[i].to_string());
  endfunction

  task load(gx_query set[$]);
    env.load_queries(set);
    dump_set(set);
    count_ambiguous();
  endtask

  // Count the bucket neighbours that an entry of the loaded image makes ambiguous, by its tag
  // and length in one of their two buckets
  function void count_ambiguous();
    int width = env.sizes.name_entry_w;
    int bits = env.sizes.name_bucket_bits;
    int found = 0;
    bit [511:0] bucket[2][int];
    foreach (env.compiler.entries[i])
    if (env.compiler.entries[i].sel inside {GX_SEL_NAME_HASH0, GX_SEL_NAME_HASH0 + 1})
      bucket[env.compiler.entries[i].sel][env.compiler.entries[i].addr] = env.compiler.entries[i].data;
    foreach (neighbour_names[n]) begin
      bit [31:0] c = name_crc(neighbour_names[n]);
      int address[2];
      bit hit = 0;
      address[0] = c & ((1 << bits) - 1);
      address[1] = (c >> bits) & ((1 << bits) - 1);
      for (int bank = 0; bank < 2; bank++) begin
        if (!bucket[bank].exists(address[bank])) continue;
        for (int k = 0; k < 4; k++) begin
          bit [511:0] entry = bucket[bank][address[bank]] >> (k * width);
          if (entry[0] && entry[10:1] == c[31:22] && entry[18:11] == neighbour_names[n].len())
            hit = 1;
        end
      end
      found += hit;
    end
    $display("[%0d] %0d of %0d bucket neighbours are ambiguous in the loaded image", env.ctl.cycle,
             found, neighbour_names.size());
    if (neighbour_names.size() > 0 && found == 0)
      fail("no bucket neighbour is ambiguous in the loaded image");
  endfunction

  // Draw one bad or good document
  function gx_bytes_t draw_doc(output string how);
    gx_end_doc d = draw_good(0);
    case (rng.below(11))
      0, 1: begin
        how = $sformatf("well-formed, depth %0d", d.depth);
        count("well-formed");
        return d.bytes;
      end
      2, 3, 4: return mismatch(d, how);
      5, 6: return cut(d, how);
      7: begin
        gx_bytes_t b = bad_end_tag(d, how);
        count(how);
        return b;
      end
      8: return bad_start_tag(d, how);
      default: return trail(d, how);
    endcase
  endfunction

  task random_pairs(int pairs, string phase);
    for (int i = 0; i < pairs; i++) begin
      string how;
      gx_bytes_t bad = draw_doc(how);
      void'(send(bad, $sformatf("%s %0d: %s", phase, i, how)));
      void'(send(draw_good(1).bytes, $sformatf("%s %0d: good after it", phase, i)));
      if (i % 50 == 49) begin
        env.wait_results();
        $display("[%0d] %s: %0d pairs, %0d passed, %0d failed so far", env.ctl.cycle, phase,
                 i + 1, env.scoreboard.passed, env.scoreboard.failed);
      end
    end
    env.wait_results();
  endtask

  // Pad each drawn document so that the limit falls on a byte of its closing tags or just past
  // them, then change an end tag or cut it now and then
  task doc_limit_pairs(int pairs, int limit);
    env.wait_results();
    env.drain();
    env.set_doc_limit(limit);
    env.enable();
    env.driver.set_stimulus(20, 5, 5, 0);
    env.monitor.backpressure_percent = 10;
    for (int i = 0; i < pairs; i++) begin
      gx_end_doc d;
      gx_bytes_t doc;
      string how = "well-formed";
      int tail;
      int at;
      int pad;
      int place = 0;
      do begin
        d = draw_good(0);
        tail = d.tail_start();
      end while (tail >= limit || d.root_end - tail > limit);
      at = tail + rng.below(d.root_end - tail + 3);
      pad = limit - at;
      if (pad < 0) pad = 0;
      if (tail + pad >= limit) pad = limit - tail - 1;
      if (d.bytes.size() > 5 && d.bytes[1] == "?" && d.bytes[2] == "x")
        place = gx_doc_scan::skip_past(d.bytes, 0, "?>");
      doc = d.bytes;
      for (int k = 0; k < pad; k++) doc.insert(place, 8'h20);
      d.bytes = doc;
      foreach (d.etag_lt[k]) begin
        d.etag_lt[k] += pad;
        d.name_lo[k] += pad;
        d.name_hi[k] += pad;
        d.etag_gt[k] += pad;
      end
      foreach (d.cut_at[k]) d.cut_at[k] += pad;
      d.root_end += pad;
      case (rng.below(4))
        0: doc = mismatch(d, how);
        1: doc = cut(d, how);
        default: ;
      endcase
      void'(send(doc, $sformatf("limit %0d, closing tags from byte %0d: %s", limit, tail + pad,
                                how)));
      void'(send(draw_good(1).bytes, $sformatf("limit %0d: good after it", limit)));
      count("DOC_LIMIT in the closing tags");
    end
    env.wait_results();
    $display("[%0d] DOC_LIMIT %0d in the closing tags: %0d pairs, %0d passed, %0d failed so far",
             env.ctl.cycle, limit, pairs, env.scoreboard.passed, env.scoreboard.failed);
    env.drain();
    env.set_doc_limit(16777216);
    env.enable();
  endtask

  // tlast at every byte of a short document's closing tags, for a known and an unknown name of
  // every length
  task tlast_sweeps(int sweeps);
    env.monitor.backpressure_percent = 10;
    for (int s = 0; s < sweeps && s < 20; s++) begin
      int length = name_lengths[s / 2];
      bit known = s % 2 == 0;
      string name = "";
      string inner = pick_name(1);
      int tail;
      gx_bytes_t doc;
      if (known) begin
        foreach (known_names[k]) if (name == "" && known_names[k].len() == length) name = known_names[k];
      end else begin
        foreach (unknown_names[k])
        if (name == "" && unknown_names[k].len() == length) name = unknown_names[k];
      end
      cur = new();
      put("<");
      put(inner);
      put("><");
      put(name);
      put_attributes(rng.below(3));
      put("><e p1='v1'/>");
      tail = cur.bytes.size();
      end_tag(name, 2);
      end_tag(inner, 1);
      doc = cur.bytes;
      if (s % 4 < 2) env.driver.set_stimulus(50, 5, 10, 0);
      else env.driver.set_stimulus(0, 0, 0, 0);
      for (int at = tail; at <= doc.size(); at++) begin
        gx_bytes_t prefix;
        for (int i = 0; i < at; i++) prefix.push_back(doc[i]);
        void'(send(prefix, $sformatf("sweep %0d, %0d-byte %s name, tlast after byte %0d of %0d",
                                     s, length, known ? "known" : "unknown", at - 1, doc.size())));
        void'(send(draw_good(1).bytes, $sformatf("sweep %0d, good after byte %0d", s, at - 1)));
      end
      count("tlast sweep");
      env.wait_results();
      $display("[%0d] tlast sweep %0d, %0d-byte %s name, %0d cuts: %0d passed, %0d failed so far",
               env.ctl.cycle, s, length, known ? "known" : "unknown", doc.size() - tail + 1,
               env.scoreboard.passed, env.scoreboard.failed);
    end
  endtask

  // Pulse rst_n at a falling edge, as the checkers' reset properties need
  task reset_pulse(int cycles);
    @(negedge env.ctl.clk);
    env.ctl.rst_n <= 1'b0;
    env.driver.idle_bus();
    env.axil.idle_bus();
    @(posedge env.ctl.clk);
    env.scoreboard.restart();
    repeat (cycles - 1) @(posedge env.ctl.clk);
    env.ctl.rst_n <= 1'b1;
    @(posedge env.ctl.clk);
    env.axil.forget_stage();
    env.doc_limit = 16777216;
    env.model.doc_limit = 16777216;
  endtask

  // A chain, well-formed, with one end tag changed or cut in its last end tag
  function gx_bytes_t draw_chain(output string how, output int tail);
    gx_end_doc d;
    cur = new();
    cur.depth = 0;
    chain(rng.between(4, env.small_build ? 24 : 48), 0, rng.chance(50));
    cur.root_end = cur.bytes.size();
    d = cur;
    tail = d.tail_start();
    case (rng.below(3))
      0: begin
        how = "well-formed";
        return d.bytes;
      end
      1: return mismatch(d, how);
      default: begin
        gx_bytes_t doc = d.bytes;
        int drop = 1 + rng.below(6);
        repeat (drop) void'(doc.pop_back());
        how = $sformatf("cut %0d bytes before the end of its last end tag", drop);
        return doc;
      end
    endcase
  endfunction

  // Wait until the source has sent the given bytes of the document just queued, then a delay
  task wait_sent(longint unsigned sent_before, int bytes, int delay);
    int guard = 0;
    while (env.driver.bytes_sent < sent_before + bytes && guard++ < 1000000)
      @(posedge env.ctl.clk);
    repeat (delay) @(posedge env.ctl.clk);
  endtask

  // Set DRAIN a random number of cycles after a document's closing tags start. DRAINED must not
  // be read set before the document's result has left.
  task drain_in_end(int index);
    string how;
    int tail;
    gx_bytes_t doc;
    int delay;
    longint unsigned sent_before;
    int bytes_per_cycle = env.small_build ? 1 : 4;
    env.wait_results();
    doc = draw_chain(how, tail);
    if (index % 2 == 0) env.driver.set_stimulus(0, 0, 0, 0);
    else env.driver.set_stimulus(30, 10, 5, 0);
    env.monitor.backpressure_percent = index % 3 == 0 ? 60 : 0;
    delay = rng.below((doc.size() - tail) / bytes_per_cycle + 40);
    sent_before = env.driver.bytes_sent;
    void'(send(doc, $sformatf("drain %0d: %s, DRAIN set %0d cycles into its closing tags", index,
                              how, delay)));
    wait_sent(sent_before, tail, delay);
    if (env.scoreboard.outstanding() > 0) drains_before_result++;
    env.drain();
    if (env.scoreboard.outstanding() != 0 || !env.driver.idle())
      fail($sformatf("drain %0d: DRAINED read set with %0d results owed", index,
                     env.scoreboard.outstanding()));
    env.enable();
    void'(send(draw_good(1).bytes, $sformatf("drain %0d: good after it", index)));
    drains++;
  endtask

  // Reset a random number of cycles after a document's closing tags start, then check the same
  // document and a bad and a good one after it
  task reset_in_end(int index);
    gx_bytes_t doc;
    string how;
    int tail;
    int span;
    int delay;
    int hold;
    int bytes_per_cycle = env.small_build ? 1 : 4;
    longint unsigned sent_before;
    bit owed;
    env.wait_results();
    doc = draw_chain(how, tail);
    if (index % 2 == 0) env.driver.set_stimulus(0, 0, 0, 0);
    else env.driver.set_stimulus(30, 10, 5, 0);
    env.monitor.backpressure_percent = index % 3 == 0 ? 50 : 0;
    span = (doc.size() - tail) / bytes_per_cycle;
    delay = rng.chance(50) ? rng.below(span + 1) : span + rng.below(48);
    sent_before = env.driver.bytes_sent;
    void'(send(doc, $sformatf("reset %0d: %s, cut by reset %0d cycles into its closing tags",
                              index, how, delay)));
    if (index % 2 == 0)
      void'(send(draw_good(1).bytes, $sformatf("reset %0d: queued behind it", index)));
    wait_sent(sent_before, tail, delay);
    owed = env.scoreboard.outstanding() > 0;
    if (owed) resets_before_result++;
    // Hold rst_n low for 1 to 10 cycles
    hold = rng.between(1, 10);
    $display("[%0d] reset %0d: %0d of %0d bytes taken, closing tags from byte %0d, result %s, rst_n low for %0d cycles",
             env.ctl.cycle, index, env.driver.bytes_sent - sent_before, doc.size(), tail,
             owed ? "still owed" : "already out", hold);
    reset_pulse(hold);
    resets++;
    while (env.driver.busy) @(posedge env.ctl.clk);
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;

    // Offer the same document in the first cycle after the release every other time, so that
    // it waits for ENABLE, and otherwise after the image registers are written again
    if (index % 2 == 1)
      void'(send(doc, $sformatf("reset %0d: the same document, offered at the release", index)));
    env.wait_ready();
    env.load_queries(queries);
    if (index % 2 == 0)
      void'(send(doc, $sformatf("reset %0d: the same document after the reset", index)));
    begin
      string bad_how;
      gx_bytes_t bad = draw_doc(bad_how);
      void'(send(bad, $sformatf("reset %0d: then %s", index, bad_how)));
    end
    void'(send(draw_good(1).bytes, $sformatf("reset %0d: good after them", index)));
    env.wait_results();
    $display("[%0d] reset %0d: %0d passed, %0d failed so far", env.ctl.cycle, index,
             env.scoreboard.passed, env.scoreboard.failed);
  endtask

  function void report();
    string needed[$] = '{"MALFORMED MISMATCH", "MALFORMED EOF", "MALFORMED SYNTAX",
                         "MALFORMED ROOT", "OVERFLOW NAMELEN", "OVERFLOW DEPTH", "OK"};
    string missing = "";
    $display("stress_end: %0d documents sent, %0d results agreed with the model, %0d resets (%0d with the result still owed)",
             sent, env.scoreboard.passed, resets, resets_before_result);
    $display("stress_end: DRAIN set %0d times in closing tags, %0d of them with the result still owed",
             drains, drains_before_result);
    foreach (reached[key]) $display("  result %s: %0d", key, reached[key]);
    foreach (drawn[key]) $display("  drawn %s: %0d", key, drawn[key]);

    // Check that the constructions reached the violations the test is for
    foreach (needed[k]) if (!reached.exists(needed[k])) missing = {missing, " ", needed[k]};
    if (missing != "") fail({"the drawn documents never reached:", missing});
  endfunction
endclass
