// Table image simulator

function automatic string gx_bytes_string(gx_bytes_t b);
  string s = "";
  foreach (b[i]) s = {s, string'(b[i])};
  return s;
endfunction

// Append the UTF-8 form of a code point
function automatic void gx_utf8_append(ref gx_bytes_t b, input int cp);
  if (cp < 'h80) begin
    b.push_back(cp);
  end else if (cp < 'h800) begin
    b.push_back(8'hC0 | (cp >> 6));
    b.push_back(8'h80 | (cp & 'h3F));
  end else if (cp < 'h10000) begin
    b.push_back(8'hE0 | (cp >> 12));
    b.push_back(8'h80 | ((cp >> 6) & 'h3F));
    b.push_back(8'h80 | (cp & 'h3F));
  end else begin
    b.push_back(8'hF0 | (cp >> 18));
    b.push_back(8'h80 | ((cp >> 12) & 'h3F));
    b.push_back(8'h80 | ((cp >> 6) & 'h3F));
    b.push_back(8'h80 | (cp & 'h3F));
  end
endfunction

// One start or end tag of a document
class gx_tag_event;
  bit is_end;
  string name;
  string attr_names[$];
  string attr_values[$];
  bit empty;
  int offset;
endclass

// Tags of a well-formed document, attribute values normalized
class gx_tag_reader;
  gx_bytes_t doc;

  static function bit is_space(byte unsigned b);
    return b == 8'h20 || b == 8'h09 || b == 8'h0A || b == 8'h0D;
  endfunction

  static function bit name_end(byte unsigned b);
    return is_space(b) || b == "/" || b == ">" || b == "=";
  endfunction

  function bit starts_with(int at, string text);
    if (at + text.len() > doc.size()) return 0;
    for (int i = 0; i < text.len(); i++) if (doc[at+i] != text[i]) return 0;
    return 1;
  endfunction

  // Index just past the next occurrence of text, or the document length
  function int skip_past(int at, string text);
    for (int i = at; i + text.len() <= doc.size(); i++)
    if (starts_with(i, text)) return i + text.len();
    return doc.size();
  endfunction

  static function string normalize(gx_bytes_t raw);
    gx_bytes_t out;
    int i = 0;
    while (i < raw.size()) begin
      byte unsigned b = raw[i];
      if (b == "&") begin
        int j = i + 1;
        string ref_name = "";
        while (j < raw.size() && raw[j] != ";") begin
          ref_name = {ref_name, string'(raw[j])};
          j++;
        end
        if (ref_name == "lt") out.push_back("<");
        else if (ref_name == "gt") out.push_back(">");
        else if (ref_name == "amp") out.push_back("&");
        else if (ref_name == "apos") out.push_back("'");
        else if (ref_name == "quot") out.push_back("\"");
        else if (ref_name.len() > 1 && ref_name[0] == "#") begin
          int cp = 0;
          if (ref_name[1] == "x") begin
            for (int k = 2; k < ref_name.len(); k++) begin
              byte unsigned h = ref_name[k];
              cp = cp * 16 + (h <= "9" ? h - "0" : ((h | 8'h20) - "a" + 10));
            end
          end else begin
            for (int k = 1; k < ref_name.len(); k++) cp = cp * 10 + (ref_name[k] - "0");
          end
          gx_utf8_append(out, cp);
        end
        i = j + 1;
      end else if (b == 8'h0D) begin
        out.push_back(" ");
        i += (i + 1 < raw.size() && raw[i+1] == 8'h0A) ? 2 : 1;
      end else begin
        out.push_back((b == 8'h09 || b == 8'h0A) ? 8'h20 : b);
        i++;
      end
    end
    return gx_bytes_string(out);
  endfunction

  function void read(gx_bytes_t text, output gx_tag_event tags[$]);
    int n = text.size();
    int i = 0;
    doc = text;
    tags.delete();
    while (i < n) begin
      if (doc[i] != "<") begin
        i++;
      end else if (starts_with(i, "<?")) begin
        i = skip_past(i + 2, "?>");
      end else if (starts_with(i, "<!--")) begin
        i = skip_past(i + 4, "-->");
      end else if (starts_with(i, "<![CDATA[")) begin
        i = skip_past(i + 9, "]]>");
      end else if (starts_with(i, "<!")) begin
        i = skip_past(i + 2, ">");
      end else if (starts_with(i, "</")) begin
        gx_tag_event t = new();
        gx_bytes_t   name;
        t.is_end = 1;
        i += 2;
        while (i < n && !name_end(
            doc[i]
        )) begin
          name.push_back(doc[i]);
          i++;
        end
        t.name = gx_bytes_string(name);
        while (i < n && doc[i] != ">") i++;
        t.offset = i;
        i++;
        tags.push_back(t);
      end else begin
        gx_tag_event t = new();
        gx_bytes_t   name;
        i++;
        while (i < n && !name_end(
            doc[i]
        )) begin
          name.push_back(doc[i]);
          i++;
        end
        t.name = gx_bytes_string(name);
        while (i < n) begin
          while (i < n && is_space(doc[i])) i++;
          if (i >= n) break;
          if (doc[i] == "/") begin
            t.empty = 1;
            i++;
          end else if (doc[i] == ">") begin
            break;
          end else begin
            gx_bytes_t attr;
            gx_bytes_t raw;
            byte unsigned quote;
            while (i < n && !name_end(
                doc[i]
            )) begin
              attr.push_back(doc[i]);
              i++;
            end
            while (i < n && (is_space(doc[i]) || doc[i] == "=")) i++;
            if (i >= n) break;
            quote = doc[i];
            i++;
            while (i < n && doc[i] != quote) begin
              raw.push_back(doc[i]);
              i++;
            end
            i++;
            t.attr_names.push_back(gx_bytes_string(attr));
            t.attr_values.push_back(normalize(raw));
          end
        end
        t.offset = i;
        i++;
        tags.push_back(t);
      end
    end
  endfunction
endclass

// Set of active states of one open element
class gx_state_set;
  int states[$];
endclass

class gx_image_sim;
  gx_sizes sizes;
  gx_tag_reader reader;
  int start_state;
  int accept_count;
  int spread_first;
  string errors[$];

  // Image contents by select and address
  bit [511:0] memory[longint];

  // NFA banking as the specification states it: bank s mod B, home bucket from the low CRC bits
  int banks;
  int home_bits;
  int bank_buckets;

  // Figures of the last run
  int largest_set;
  int largest_entries;
  int probes;
  int probe_buckets;

  // Buckets of the longest walk of each probe, which the banks of a spread state read in
  // parallel
  int probe_depth;

  // Lane load of the parent sets stepped since the last clear: the largest step and its share
  // per lane, and the sums of the busiest lane and of an even split over the lanes
  longint lane_steps;
  longint lane_busiest_sum;
  longint lane_even_sum;
  int lane_worst_excess;
  int largest_step;
  int largest_step_lanes[];

  function void clear_lane_figures();
    lane_steps = 0;
    lane_busiest_sum = 0;
    lane_even_sum = 0;
    lane_worst_excess = 0;
    largest_step = 0;
    largest_step_lanes = new[banks];
    foreach (largest_step_lanes[b]) largest_step_lanes[b] = 0;
  endfunction

  // States of a set in each lane
  function void lane_counts(int states[$], output int per_lane[]);
    per_lane = new[banks];
    foreach (per_lane[b]) per_lane[b] = 0;
    foreach (states[i]) per_lane[bank(states[i])]++;
  endfunction

  function void note_lanes(int parent[$]);
    int per_lane[];
    int busiest = 0;
    int even = (parent.size() + banks - 1) / banks;
    lane_counts(parent, per_lane);
    foreach (per_lane[b]) if (per_lane[b] > busiest) busiest = per_lane[b];
    lane_steps++;
    lane_busiest_sum += busiest;
    lane_even_sum += even;
    if (busiest - even > lane_worst_excess) lane_worst_excess = busiest - even;
    if (parent.size() > largest_step) begin
      largest_step = parent.size();
      largest_step_lanes = per_lane;
    end
  endfunction

  function string lane_text(int per_lane[]);
    string text = "";
    foreach (per_lane[b]) text = {text, $sformatf("%s%0d", b ? " " : "", per_lane[b])};
    return text;
  endfunction

  function new(bit small_build);
    sizes  = new(small_build);
    reader = new();
    banks = small_build ? 2 : 8;
`ifdef GX_BUILD_LARGE_PNR
    home_bits = 8;
`else
    home_bits = small_build ? 10 : 11;
`endif
    bank_buckets = 1 << home_bits;
    clear_lane_figures();
  endfunction

  function int bank(int state);
    return state % banks;
  endfunction

  function longint slot(int sel, int addr);
    return (longint'(sel) << 32) | longint'(addr);
  endfunction

  function void error(string text);
    if (errors.size() < 20) errors.push_back(text);
  endfunction

  // Take an image; report a repeated transition key or a bad field
  function void load(gx_tbl_entry_t entries[$], int start, int accepting);
    bit key_seen[longint];
    memory.delete();
    errors.delete();
    start_state  = start;
    accept_count = accepting;
    spread_first = sizes.states;
    foreach (entries[i]) begin
      int sel = entries[i].sel;
      if (sel == GX_SEL_REGISTER) begin
        if (entries[i].addr == GX_REG_SPREAD_FIRST) spread_first = entries[i].data[31:0];
        else error($sformatf("image writes register 0x%03h", entries[i].addr));
        continue;
      end
      if (sel == 7 || sel == 9 || sel > 11)
        error($sformatf("entry at select %0d, which the tables do not have", sel));
      else if (sel == GX_SEL_TRANS && entries[i].addr >= banks * bank_buckets)
        error($sformatf("transition bucket at address %0d, past %0d banks of %0d", entries[i].addr,
                        banks, bank_buckets));
      else if (sel == GX_SEL_HDR && entries[i].addr >= sizes.states)
        error($sformatf("state header at address %0d, past %0d states", entries[i].addr,
                        sizes.states));
      memory[slot(sel, entries[i].addr)] = entries[i].data;
    end
    for (int address = 0; address < banks * bank_buckets; address++) begin
      bit [511:0] data;
      if (!memory.exists(slot(GX_SEL_TRANS, address))) begin
        error($sformatf("transition bucket %0d of bank %0d not written", address % bank_buckets,
                        address / bank_buckets));
        continue;
      end
      data = memory[slot(GX_SEL_TRANS, address)];
      for (int k = 0; k < 4; k++) begin
        int lsb = k * sizes.trans_entry_w;
        longint key;
        int state;
        if (!data[lsb]) continue;
        state = gx_get(data, lsb + sizes.te_state, sizes.state_w);
        key = (longint'(state) << 32) |
            (longint'(gx_get(data, lsb + sizes.te_sym, sizes.sym_w)) << 16) |
            longint'(gx_get(data, lsb + sizes.te_pkey, sizes.pkey_w));
        if (key_seen.exists(key)) error($sformatf("transition key of state %0d repeated", state));
        key_seen[key] = 1;
        if (state < spread_first && bank(state) != address / bank_buckets)
          error($sformatf("state %0d placed in bank %0d", state, address / bank_buckets));
        add_reference(state, gx_get(data, lsb + sizes.te_tgt_a, sizes.tgt_w));
        add_reference(state, gx_get(data, lsb + sizes.te_tgt_b, sizes.tgt_w));
      end
    end
    if (spread_first < accept_count)
      error($sformatf("spread states from %0d, below ACCEPT_COUNT %0d", spread_first, accept_count));
    check_marks();
  endfunction

  // References as (source, target word), for the dedup mark check
  int reference_source[$];
  int reference_target[$];

  function void add_reference(int source, int target);
    if (!(target & 1)) return;
    reference_source.push_back(source);
    reference_target.push_back(target);
  endfunction

  function bit self_loop(int state);
    longint key = slot(GX_SEL_HDR, state);
    return memory.exists(key) && memory[key][2];
  endfunction

  // A mark sits on every reference to a descendant state or to a descendant state's child
  function void check_marks();
    bit needs_mark[int];
    for (int state = 0; state < sizes.states; state++) begin
      longint key = slot(GX_SEL_HDR, state);
      if (!memory.exists(key)) continue;
      add_reference(state, gx_get(memory[key], sizes.hdr_wild_a, sizes.tgt_w));
      add_reference(state, gx_get(memory[key], sizes.hdr_wild_b, sizes.tgt_w));
      add_reference(state, gx_get(memory[key], sizes.hdr_desc, sizes.tgt_w));
    end
    foreach (reference_target[i]) begin
      int target = reference_target[i] >> 2;
      if (self_loop(target) || self_loop(reference_source[i])) needs_mark[target] = 1;
    end
    foreach (reference_target[i]) begin
      int target = reference_target[i] >> 2;
      if (reference_target[i][1] != needs_mark.exists(target))
        error($sformatf(
              "reference from state %0d to state %0d has mark %0d",
              reference_source[i],
              target,
              reference_target[i][1]
              ));
    end
    reference_source.delete();
    reference_target.delete();
  endfunction

  function bit [511:0] entry(int sel, int addr);
    if (!memory.exists(slot(sel, addr))) begin
      error($sformatf("select %0d address %0d read but never written", sel, addr));
      return '0;
    end
    return memory[slot(sel, addr)];
  endfunction

  // Name resolution: CRC buckets, tag, length and store compare
  function int resolve(string name);
    gx_bytes_t bytes = gx_string_bytes(name);
    bit [31:0] c = gx_crc32c(bytes);
    int bucket[2];
    if (bytes.size() == 0 || bytes.size() > 255) return sizes.sym_unknown;
    bucket[0] = c & (sizes.name_buckets - 1);
    bucket[1] = (c >> sizes.name_bucket_bits) & (sizes.name_buckets - 1);
    for (int bank = 0; bank < 2; bank++) begin
      bit [511:0] data = entry(GX_SEL_NAME_HASH0 + bank, bucket[bank]);
      for (int k = 0; k < 4; k++) begin
        int lsb = k * sizes.name_entry_w;
        int first;
        bit same = 1;
        if (!data[lsb] || gx_get(
                data, lsb + 1, 10
            ) != c[31:22] || gx_get(
                data, lsb + 11, 8
            ) != bytes.size())
          continue;
        first = gx_get(data, lsb + 19 + sizes.nsym_w, sizes.nstore_w);
        foreach (bytes[i]) begin
          bit [511:0] word = entry(GX_SEL_NAME_STORE, first + i / 8);
          if (gx_get(word, 8 * (i % 8), 8) != bytes[i]) same = 0;
        end
        if (same) return gx_get(data, lsb + 19, sizes.nsym_w);
      end
    end
    return sizes.sym_unknown;
  endfunction

  // Predicates satisfied by one attribute
  function void lookup_pred(int attr_sym, string value, ref bit satisfied[int]);
    gx_bytes_t key = gx_pred_key_bytes(attr_sym, value);
    bit [31:0] c = gx_crc32c(key);
    int bucket[2];
    if (attr_sym == sizes.sym_unknown || value.len() > 32) return;
    bucket[0] = c & (sizes.pred_buckets - 1);
    bucket[1] = (c >> sizes.pred_bucket_bits) & (sizes.pred_buckets - 1);
    for (int bank = 0; bank < 2; bank++) begin
      bit [511:0] data = entry(GX_SEL_PRED_HASH0 + bank, bucket[bank]);
      for (int k = 0; k < 4; k++) begin
        int lsb = k * sizes.pred_entry_w;
        int p;
        bit [511:0] val;
        bit same;
        if (!data[lsb] || gx_get(
                data, lsb + 1, 10
            ) != c[31:22] || gx_get(
                data, lsb + 11, 6
            ) != value.len())
          continue;
        p = gx_get(data, lsb + 17, sizes.pred_w);
        val = entry(GX_SEL_PRED_VALUE, p);
        same = gx_get(val, 262, sizes.nsym_w) == attr_sym && gx_get(val, 256, 6) == value.len();
        for (int i = 0; i < value.len(); i++) if (gx_get(val, 8 * i, 8) != value[i]) same = 0;
        if (same) satisfied[p] = 1;
      end
    end
  endfunction

  // Bucket walk for (state, symbol) in the state's bank, or in every bank for a spread
  // state; returns 0 when a walk reaches the chain limit
  function bit probe(int state, int sym, bit satisfied[int], ref bit next[int]);
    bit [31:0] c = gx_crc32c(gx_trans_key_bytes(state, sym));
    int h = c & ((1 << home_bits) - 1);
    int deepest = 0;
    bit ok = 1;
    probes++;
    for (int b = 0; b < banks; b++) begin
      int depth;
      if (state < spread_first && b != bank(state)) continue;
      ok &= walk(state, sym, b * bank_buckets, h, satisfied, next, depth);
      if (depth > deepest) deepest = depth;
    end
    probe_depth += deepest;
    return ok;
  endfunction

  // Chain of one bank from the home bucket
  function bit walk(int state, int sym, int bank_base, int h, bit satisfied[int], ref bit next[int],
                    output int depth);
    depth = 0;
    for (int hop = 0; hop < sizes.chain_limit; hop++) begin
      bit [511:0] data = entry(GX_SEL_TRANS, bank_base + (h + hop) % bank_buckets);
      probe_buckets++;
      depth++;
      for (int k = 0; k < 4; k++) begin
        int lsb = k * sizes.trans_entry_w;
        int pkey;
        if (!data[lsb] || gx_get(
                data, lsb + sizes.te_state, sizes.state_w
            ) != state || gx_get(
                data, lsb + sizes.te_sym, sizes.sym_w
            ) != sym)
          continue;
        pkey = gx_get(data, lsb + sizes.te_pkey, sizes.pkey_w);
        if (pkey != sizes.pkey_none && !satisfied.exists(pkey)) continue;
        add_target(gx_get(data, lsb + sizes.te_tgt_a, sizes.tgt_w), next);
        add_target(gx_get(data, lsb + sizes.te_tgt_b, sizes.tgt_w), next);
      end
      if (!data[sizes.trans_overflow_bit]) return 1;
    end
    return 0;
  endfunction

  function void add_target(int target, ref bit next[int]);
    if (target & 1) next[target>>2] = 1;
  endfunction

  // One NFA step; returns 0 on a chain-limit fault
  function bit step(int parent[$], int sym, bit satisfied[int], output int next_states[$]);
    bit next[int];
    bit ok = 1;
    next_states.delete();
    note_lanes(parent);
    foreach (parent[i]) begin
      int t = parent[i];
      bit [511:0] hdr = entry(GX_SEL_HDR, t);
      if (hdr[2]) next[t] = 1;
      add_target(gx_get(hdr, sizes.hdr_wild_a, sizes.tgt_w), next);
      add_target(gx_get(hdr, sizes.hdr_wild_b, sizes.tgt_w), next);
      add_target(gx_get(hdr, sizes.hdr_desc, sizes.tgt_w), next);
      if (hdr[0] && sym != sizes.sym_unknown) ok &= probe(t, sym, satisfied, next);
      if (hdr[1] && satisfied.size() > 0) ok &= probe(t, sizes.sym_wild, satisfied, next);
    end
    foreach (next[s]) next_states.push_back(s);
    return ok;
  endfunction

  // Query IDs of an accepting state from the accept map and query list
  function void accept(int state, ref bit ids[int]);
    bit [511:0] am = entry(GX_SEL_ACCEPT_MAP, state);
    int first = gx_get(am, 0, sizes.am_items);
    int items = gx_get(am, sizes.am_items, 7);
    int count = gx_get(am, sizes.am_count, 13);
    int found = 0;
    for (int i = 0; i < items; i++) begin
      bit [511:0] item = entry(GX_SEL_QUERY_LIST, first + i);
      longint unsigned mask = gx_get(item, 0, 64);
      int word = gx_get(item, 64, 6);
      for (int b = 0; b < 64; b++) begin
        if (mask[b]) begin
          ids[64*word+b] = 1;
          found++;
        end
      end
    end
    if (found != count)
      error($sformatf("accept map of state %0d counts %0d IDs, list holds %0d", state, count, found
            ));
  endfunction

  // Run a well-formed document's tags through the tables
  function gx_result run(gx_bytes_t doc);
    gx_tag_event tags[$];
    gx_state_set open_sets[$];
    gx_state_set top;
    bit ids[int];
    int entries_used = 1;
    gx_result r = new();
    r.status = GX_OK;
    largest_set = 0;
    largest_entries = 1;
    probes = 0;
    probe_buckets = 0;
    probe_depth = 0;
    reader.read(doc, tags);
    top = new();
    top.states.push_back(start_state);
    open_sets.push_back(top);
    foreach (tags[i]) begin
      gx_tag_event t = tags[i];
      if (t.is_end) begin
        if (open_sets.size() > 1) begin
          entries_used -= open_sets[$].states.size();
          void'(open_sets.pop_back());
        end
      end else begin
        gx_state_set next = new();
        bit satisfied[int];
        int sym = resolve(t.name);
        bit ok;
        foreach (t.attr_names[a])
        lookup_pred(resolve(t.attr_names[a]), t.attr_values[a], satisfied);
        ok = step(open_sets[$].states, sym, satisfied, next.states);
        if (next.states.size() > largest_set) largest_set = next.states.size();
        if (!ok) begin
          r.status = GX_OVERFLOW;
          r.field  = 6;
          r.offset = t.offset;
          return r;
        end
        if (!t.empty && entries_used + next.states.size() > sizes.active) begin
          r.status = GX_OVERFLOW;
          r.field  = 5;
          r.offset = t.offset;
          return r;
        end
        foreach (next.states[k]) if (next.states[k] < accept_count) accept(next.states[k], ids);
        if (!t.empty) begin
          entries_used += next.states.size();
          if (entries_used > largest_entries) largest_entries = entries_used;
          open_sets.push_back(next);
        end
      end
    end
    foreach (ids[id]) r.ids.push_back(id);
    r.field = r.ids.size();
    return r;
  endfunction
endclass
