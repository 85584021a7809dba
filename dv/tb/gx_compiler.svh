// Table compiler

typedef struct {
  int sel;
  int addr;
  bit [511:0] data;
} gx_tbl_entry_t;

// Table selects
localparam int GX_SEL_NAME_HASH0 = 0;
localparam int GX_SEL_NAME_STORE = 2;
localparam int GX_SEL_PRED_HASH0 = 3;
localparam int GX_SEL_PRED_VALUE = 5;
localparam int GX_SEL_HDR = 6;
localparam int GX_SEL_TRANS = 8;
localparam int GX_SEL_ACCEPT_MAP = 10;
localparam int GX_SEL_QUERY_LIST = 11;

// An image entry with this select is a register write: address and value in data[31:0]
localparam int GX_SEL_REGISTER = 16;
localparam int GX_REG_SPREAD_FIRST = 'h054;

// CRC-32C over a byte string
function automatic bit [31:0] gx_crc32c(gx_bytes_t bytes);
  bit [31:0] c = 32'hFFFF_FFFF;
  foreach (bytes[i]) begin
    c = c ^ {24'd0, bytes[i]};
    repeat (8) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
  end
  return ~c;
endfunction

function automatic gx_bytes_t gx_string_bytes(string s);
  gx_bytes_t b;
  for (int i = 0; i < s.len(); i++) b.push_back(s[i]);
  return b;
endfunction

// Key bytes of a predicate: attribute symbol, then the value
function automatic gx_bytes_t gx_pred_key_bytes(int attr_sym, string value);
  gx_bytes_t b;
  b.push_back(attr_sym[7:0]);
  b.push_back(attr_sym[15:8]);
  for (int i = 0; i < value.len(); i++) b.push_back(value[i]);
  return b;
endfunction

// Key bytes of a transition probe
function automatic gx_bytes_t gx_trans_key_bytes(int state, int sym);
  gx_bytes_t b;
  b.push_back(state[7:0]);
  b.push_back(state[15:8]);
  b.push_back(sym[7:0]);
  b.push_back(sym[15:8]);
  return b;
endfunction

// Sizes and field positions of one build
class gx_sizes;
  bit is_small;
  int queries, states, syms, preds, depth, active;
  int name_buckets, name_bucket_bits, name_store_words;
  int pred_buckets, pred_bucket_bits;
  int trans_buckets;
  int nfa_banks;
  int word_states;
  int state_w, nsym_w, sym_w, pred_w, pkey_w, qid_w, nstore_w, tgt_w;
  int sym_unknown, sym_wild, pkey_none;
  int name_entry_w, pred_entry_w, trans_entry_w, trans_overflow_bit;
  int hdr_wild_a, hdr_wild_b, hdr_desc;
  int te_state, te_sym, te_pkey, te_tgt_a, te_tgt_b;
  int am_items, am_count;
  int chain_limit = 64;

  function new(bit small_build);
    is_small = small_build;
    if (small_build) begin
      queries = 512;
      states = 2048;
      syms = 1024;
      preds = 256;
      depth = 64;
      active = 1024;
      name_buckets = 256;
      name_bucket_bits = 8;
      name_store_words = 2048;
      pred_buckets = 64;
      pred_bucket_bits = 6;
      trans_buckets = 1024;
      nfa_banks = 2;
      word_states = 2;
      state_w = 11;
      nsym_w = 10;
      pred_w = 8;
      qid_w = 9;
      nstore_w = 11;
    end else begin
`ifdef GX_BUILD_LARGE_PNR
      // Large build structure at the layout variant's reduced sizes
      queries = 512;
      states = 2048;
      syms = 1024;
      preds = 256;
      depth = 64;
      active = 1024;
      name_buckets = 256;
      name_bucket_bits = 8;
      name_store_words = 2048;
      pred_buckets = 64;
      pred_bucket_bits = 6;
      trans_buckets = 256;
      nfa_banks = 8;
      word_states = 8;
      state_w = 11;
      nsym_w = 10;
      pred_w = 8;
      qid_w = 9;
      nstore_w = 11;
`else
      queries = 4096;
      states = 16384;
      syms = 8192;
      preds = 2048;
      depth = 256;
      active = 8192;
      name_buckets = 2048;
      name_bucket_bits = 11;
      name_store_words = 16384;
      pred_buckets = 512;
      pred_bucket_bits = 9;
      trans_buckets = 2048;
      nfa_banks = 8;
      word_states = 8;
      state_w = 14;
      nsym_w = 13;
      pred_w = 11;
      qid_w = 12;
      nstore_w = 14;
`endif
    end
    sym_w = nsym_w + 1;
    pkey_w = pred_w + 1;
    tgt_w = state_w + 2;
    sym_unknown = syms;
    sym_wild = syms + 1;
    pkey_none = preds;
    name_entry_w = 19 + nsym_w + nstore_w;
    pred_entry_w = 17 + pred_w;
    hdr_wild_a = 3;
    hdr_wild_b = hdr_wild_a + tgt_w;
    hdr_desc = hdr_wild_b + tgt_w;
    te_state = 1;
    te_sym = te_state + state_w;
    te_pkey = te_sym + sym_w;
    te_tgt_a = te_pkey + pkey_w;
    te_tgt_b = te_tgt_a + tgt_w;
    trans_entry_w = te_tgt_b + tgt_w;
    trans_overflow_bit = 4 * trans_entry_w;
    am_items = qid_w;
    am_count = am_items + 7;
  endfunction

  // NFA bank of a state, and the select 8 address of a bucket of a bank
  function int bank_of(int state);
    return state % nfa_banks;
  endfunction

  function int trans_address(int bank, int bucket);
    return bank * trans_buckets + bucket;
  endfunction
endclass

// Set a field of an entry
function automatic bit [511:0] gx_set(bit [511:0] data, int lsb, int width, longint unsigned value);
  for (int i = 0; i < width; i++) data[lsb+i] = value[i];
  return data;
endfunction

function automatic longint unsigned gx_get(bit [511:0] data, int lsb, int width);
  longint unsigned v = 0;
  for (int i = 0; i < width; i++) v[i] = data[lsb+i];
  return v;
endfunction

// One prefix of the query trie
class gx_trie_node;
  int number = -1;
  bit is_desc;
  bit marked;
  string test;
  bit has_pred;
  string pred_attr;
  string pred_value;
  int depth;
  gx_trie_node parent;
  gx_trie_node desc_child;
  gx_trie_node children[string];
  string child_order[$];
  int query_ids[$];

  // Transition keys of this state, in insertion order
  longint trans_keys[$];
  int wild_a;
  int wild_b;
  int desc_target;

  // Position in the trie walk, chosen bank, spread flag and children by name test
  int index;
  int bank;
  bit spread;

  // Banks of the descendant states from the root down to this node
  int path_desc[];
  gx_trie_node named_children[string][$];
endclass

class gx_compiler extends gx_active_counter;
  gx_tbl_entry_t entries[$];
  int accept_count;
  gx_sizes sizes;

  // Start state, read as compiler.start_state
  int start_number;

  // Symbols and predicates of the compiled set
  int symbol_of[string];
  string symbol_names[$];
  int pred_of[string];
  int pred_symbol[$];
  string pred_value[$];

  // Trie and numbered states
  gx_trie_node root;
  gx_trie_node by_number[$];
  gx_query query_set[$];

  // Transitions: key (state, symbol, predicate key) to targets
  int target_a[longint];
  int target_b[longint];

  // How states are numbered: "spread" over the banks, "in_order" of the trie level by level,
  // or "one_lane", where every state sits in bank 0 and the numbers between stay unused
  string numbering = "spread";

  // Place the keys of states with wide fan-out across the banks (GX_SPREAD_KEYS=0 turns it off)
  bit spread_keys = 1;
  int bucket_entries = 4;

  // States spread whatever their keys, by the query prefix that reaches them (/r, //a/b, /r//)
  bit spread_prefixes[string];
  // Every state that accepts no query spread, whatever its keys
  bit spread_all;
  int spread_first;
  int spread_count;

  // Numbers given by query prefix (as prefix_of writes it, "" for the start state). When the
  // map is not empty it must name every state, and the states from given_spread_first up are
  // spread. A negative given_spread_first spreads none.
  int given_numbers[string];
  int given_spread_first = -1;

  // Symbols given by name. The other names take the lowest symbols left, and a symbol that no
  // name takes stays out of the name tables.
  int given_symbols[string];

  // Figures of the last compile
  int state_count;
  int transition_count;
  int longest_chain;
  int bank_states[];
  int bank_transitions[];

  function new(bit small_build);
    int value;
    sizes = new(small_build);
    if ($value$plusargs("GX_SPREAD_KEYS=%d", value)) spread_keys = value != 0;
  endfunction

  virtual function int start_state();
    return start_number;
  endfunction

  function longint trans_key(int state, int sym, int pkey);
    return (longint'(state) << 32) | (longint'(sym) << 16) | longint'(pkey);
  endfunction

  function int target_word(gx_trie_node n);
    return (n.number << 2) | (int'(n.marked) << 1) | 1;
  endfunction

  function string pred_name(int sym, string value);
    return $sformatf("%0d:%s", sym, value);
  endfunction

  function string child_name(gx_step_t step);
    if (step.has_pred)
      return $sformatf(
          "%0d %s %0d %s %s",
          step.name.len(),
          step.name,
          step.pred_attr.len(),
          step.pred_attr,
          step.pred_value
      );
    return $sformatf("%0d %s", step.name.len(), step.name);
  endfunction

  // Compile a query set into a table image
  function bit compile(gx_query queries[$], output string err);
    entries.delete();
    symbol_of.delete();
    symbol_names.delete();
    pred_of.delete();
    pred_symbol.delete();
    pred_value.delete();
    by_number.delete();
    target_a.delete();
    target_b.delete();
    query_set = queries;
    accept_count = 0;
    start_number = 0;
    spread_first = sizes.states;
    spread_count = 0;
    err = "";

    if (!check_queries(queries, err)) return 0;
    build_trie(queries);
    if (!assign_symbols(err)) return 0;
    if (!number_states(err)) return 0;
    build_transitions();
    if (!place_names(err)) return 0;
    if (!place_predicates(err)) return 0;
    if (!place_transitions(err)) return 0;
    write_headers();
    if (!write_accept_lists(err)) return 0;
    write_register(GX_REG_SPREAD_FIRST, spread_first);
    return 1;
  endfunction

  function void write_register(int address, int value);
    gx_tbl_entry_t e;
    e.sel  = GX_SEL_REGISTER;
    e.addr = address;
    e.data = '0;
    e.data[31:0] = value;
    entries.push_back(e);
  endfunction

  // Check IDs, names and values against the build
  function bit check_queries(gx_query queries[$], output string err);
    bit seen[int];
    err = "";
    if (queries.size() > sizes.queries) begin
      err = $sformatf("%0d queries, the build holds %0d", queries.size(), sizes.queries);
      return 0;
    end
    foreach (queries[i]) begin
      gx_query q = queries[i];
      if (q.id < 0 || q.id >= sizes.queries || seen.exists(q.id)) begin
        err = $sformatf("query ID %0d out of range or repeated", q.id);
        return 0;
      end
      seen[q.id] = 1;
      if (q.steps.size() == 0) begin
        err = $sformatf("query %0d has no step", q.id);
        return 0;
      end
      foreach (q.steps[s]) begin
        if (q.steps[s].name.len() == 0 || q.steps[s].name.len() > 255 ||
            (q.steps[s].has_pred && (q.steps[s].pred_attr.len() == 0 ||
             q.steps[s].pred_attr.len() > 255 || q.steps[s].pred_value.len() > 32))) begin
          err = $sformatf("query %0d step %0d has a name or value out of range", q.id, s);
          return 0;
        end
      end
    end
    return 1;
  endfunction

  // Build one trie node per distinct prefix
  function void build_trie(gx_query queries[$]);
    root = new();
    foreach (queries[i]) begin
      gx_trie_node cur = root;
      foreach (queries[i].steps[s]) begin
        gx_step_t step = queries[i].steps[s];
        gx_trie_node parent = cur;
        string key = child_name(step);
        if (step.desc) begin
          if (cur.desc_child == null) begin
            cur.desc_child = new();
            cur.desc_child.is_desc = 1;
            cur.desc_child.marked = 1;
            cur.desc_child.depth = cur.depth + 1;
            cur.desc_child.parent = cur;
          end
          parent = cur.desc_child;
        end
        if (!parent.children.exists(key)) begin
          gx_trie_node child = new();
          child.test = step.name;
          child.has_pred = step.has_pred;
          child.pred_attr = step.pred_attr;
          child.pred_value = step.pred_value;
          child.marked = parent.is_desc;
          child.depth = parent.depth + 1;
          child.parent = parent;
          parent.children[key] = child;
          parent.child_order.push_back(key);
        end
        cur = parent.children[key];
      end
      cur.query_ids.push_back(queries[i].id);
    end
  endfunction

  function bit add_symbol(string name, output string err);
    err = "";
    if (name == "*" || symbol_of.exists(name)) return 1;
    if (symbol_names.size() >= sizes.syms) begin
      err = $sformatf("more than %0d names", sizes.syms);
      return 0;
    end
    symbol_of[name] = symbol_names.size();
    symbol_names.push_back(name);
    return 1;
  endfunction

  // Give symbols to the names and IDs to the predicates
  function bit assign_symbols(output string err);
    err = "";
    foreach (query_set[i]) begin
      foreach (query_set[i].steps[s]) begin
        if (!add_symbol(query_set[i].steps[s].name, err)) return 0;
        if (query_set[i].steps[s].has_pred && !add_symbol(query_set[i].steps[s].pred_attr, err))
          return 0;
      end
    end
    if (given_symbols.size() > 0 && !renumber_symbols(err)) return 0;
    foreach (query_set[i]) begin
      foreach (query_set[i].steps[s]) begin
        gx_step_t step = query_set[i].steps[s];
        string key;
        if (!step.has_pred) continue;
        key = pred_name(symbol_of[step.pred_attr], step.pred_value);
        if (pred_of.exists(key)) continue;
        if (pred_symbol.size() >= sizes.preds) begin
          err = $sformatf("more than %0d predicates", sizes.preds);
          return 0;
        end
        pred_of[key] = pred_symbol.size();
        pred_symbol.push_back(symbol_of[step.pred_attr]);
        pred_value.push_back(step.pred_value);
      end
    end
    return 1;
  endfunction

  // Move the names of given_symbols to their symbols, and the others to the lowest free ones
  function bit renumber_symbols(output string err);
    string names[$];
    bit taken[int];
    int next = 0;
    err = "";
    foreach (given_symbols[name]) begin
      int sym = given_symbols[name];
      if (!symbol_of.exists(name)) begin
        err = $sformatf("symbol %0d given to '%s', which no query names", sym, name);
        return 0;
      end
      if (sym < 0 || sym >= sizes.syms || taken.exists(sym)) begin
        err = $sformatf("symbol %0d of '%s' out of range or given twice", sym, name);
        return 0;
      end
      taken[sym] = 1;
      while (names.size() <= sym) names.push_back("");
      names[sym] = name;
    end
    foreach (symbol_names[i]) begin
      string name = symbol_names[i];
      if (given_symbols.exists(name)) continue;
      while (taken.exists(next)) next++;
      if (next >= sizes.syms) begin
        err = $sformatf("more than %0d symbols with the given ones", sizes.syms);
        return 0;
      end
      taken[next] = 1;
      while (names.size() <= next) names.push_back("");
      names[next] = name;
    end
    symbol_names = names;
    symbol_of.delete();
    foreach (symbol_names[i]) if (symbol_names[i] != "") symbol_of[symbol_names[i]] = i;
    return 1;
  endfunction

  // Transitions a state will own: named and predicated children, own and copied
  function int own_transitions(gx_trie_node n);
    int count = 0;
    foreach (n.children[key]) count += !(n.children[key].test == "*" && !n.children[key].has_pred);
    if (n.desc_child != null)
      foreach (n.desc_child.children[key])
        count += !(n.desc_child.children[key].test == "*" && !n.desc_child.children[key].has_pred);
    return count;
  endfunction

  // Largest number of transition keys that one state holds on one symbol
  function int widest_key_group(gx_trie_node n);
    int per_test[string];
    int widest = 0;
    gx_trie_node owners[$];
    owners.push_back(n);
    if (n.desc_child != null) owners.push_back(n.desc_child);
    foreach (owners[o]) begin
      foreach (owners[o].children[key]) begin
        gx_trie_node c = owners[o].children[key];
        if (c.test == "*" && !c.has_pred) continue;
        if (!per_test.exists(c.test)) per_test[c.test] = 0;
        per_test[c.test]++;
        if (per_test[c.test] > widest) widest = per_test[c.test];
      end
    end
    return widest;
  endfunction

  // A state is spread when one symbol's keys pass one bucket or a test names its prefix.
  // Accepting states never are, because they must stay below ACCEPT_COUNT while spread states
  // are numbered last.
  function bit wants_spread(gx_trie_node n);
    if (n.query_ids.size() > 0) return 0;
    if (spread_all || spread_prefixes.exists(prefix_of(n))) return 1;
    if (!spread_keys) return 0;
    return widest_key_group(n) > bucket_entries;
  endfunction

  // Query prefix of a node, in the text of the queries
  function string prefix_of(gx_trie_node n);
    string text = "";
    while (n != null && n.parent != null) begin
      string step = n.test;
      if (n.has_pred) step = {step, "[@", n.pred_attr, "='", n.pred_value, "']"};
      text = n.is_desc ? {"/", text} : {"/", step, text};
      n = n.parent;
    end
    return text;
  endfunction

  // Name tests of a node and of its nearest element step above, which states reached on the
  // same element often share
  function string pair_name(gx_trie_node n);
    gx_trie_node up = n.parent;
    while (up != null && up.is_desc) up = up.parent;
    return {n.test, "/", up != null ? up.test : ""};
  endfunction

  // Count of a name in one bank, made on first use
  function int name_count(ref int counts[string][], input string name, input int bank);
    if (!counts.exists(name)) begin
      counts[name] = new[sizes.nfa_banks];
      foreach (counts[name][b]) counts[name][b] = 0;
    end
    return counts[name][bank];
  endfunction

  // The state whose step reaches this node: the parent, or the owner of a descendant parent
  function gx_trie_node step_owner(gx_trie_node n);
    if (n.parent == null) return null;
    if (n.parent.is_desc && n.parent.parent != null) return n.parent.parent;
    return n.parent;
  endfunction

  // Children of a node by name test
  function void index_children(gx_trie_node n);
    n.named_children.delete();
    foreach (n.children[key]) begin
      gx_trie_node child = n.children[key];
      gx_trie_node group[$];
      if (n.named_children.exists(child.test)) group = n.named_children[child.test];
      group.push_back(child);
      n.named_children[child.test] = group;
    end
  endfunction

  function void add_coactive(gx_trie_node n, ref bit seen[int], ref gx_trie_node next[$]);
    if (seen.exists(n.index)) return;
    seen[n.index] = 1;
    next.push_back(n);
  endfunction

  // Children of owner that an element named like target, with target's predicate, enters
  function void match_children(gx_trie_node owner, gx_trie_node target, ref bit seen[int],
                               ref gx_trie_node next[$]);
    string tests[2];
    tests[0] = target.test;
    tests[1] = "*";
    for (int i = 0; i < 2; i++) begin
      if (i == 0 && target.test == "*") continue;
      if (!owner.named_children.exists(tests[i])) continue;
      foreach (owner.named_children[tests[i]][k]) begin
        gx_trie_node c = owner.named_children[tests[i]][k];
        if (!c.has_pred || (target.has_pred && c.pred_attr == target.pred_attr &&
                            c.pred_value == target.pred_value))
          add_coactive(c, seen, next);
      end
    end
  endfunction

  // States active at the element that a node's own path names, from the set of its owner's
  // element. A wildcard step stands for a name that no query holds, and a // step for a child.
  function void coactive_step(gx_trie_node parent[$], gx_trie_node target,
                              output gx_trie_node next[$]);
    bit seen[int];
    next.delete();
    foreach (parent[i]) begin
      gx_trie_node t = parent[i];
      if (t.is_desc) add_coactive(t, seen, next);
      match_children(t, target, seen, next);
      if (t.desc_child != null) begin
        add_coactive(t.desc_child, seen, next);
        match_children(t.desc_child, target, seen, next);
      end
    end
  endfunction

  // Sets of states that are active together at the elements that the queries' own paths name.
  // Each state's list holds the sets it belongs to.
  function void coactive_sets(gx_trie_node order[$], output int set_size[$],
                              output int sets_of[][$]);
    gx_trie_node active_at[int][$];
    gx_trie_node start[$];
    set_size.delete();
    sets_of = new[order.size()];
    foreach (order[i]) index_children(order[i]);
    start.push_back(root);
    active_at[root.index] = start;
    foreach (order[i]) begin
      gx_trie_node n = order[i];
      gx_trie_node owner = step_owner(n);
      gx_trie_node next[$];
      if (n.is_desc || owner == null || !active_at.exists(owner.index)) continue;
      coactive_step(active_at[owner.index], n, next);
      if (n.children.size() > 0 || n.desc_child != null) active_at[n.index] = next;
      foreach (next[k]) sets_of[next[k].index].push_back(set_size.size());
      set_size.push_back(next.size());
    end
  endfunction

  // Number the states: accepting ones first, then the others, then the spread states. Each
  // state takes the bank that holds the fewest of the states it is active with at the
  // elements of the queries' own paths, of the states reached by the same step, of the
  // descendant states of its path and of the states with the same name test. Documents nest
  // elements between the steps of a // query, which the query paths do not show, so the last
  // three terms stay beside the first.
  function bit number_states(output string err);
    gx_trie_node order[$];
    gx_trie_node pending[$];
    int accepting = 0;
    int banks = sizes.nfa_banks;
    int pool_count[3];
    int pool_cap[3];
    int pool_used[3][];
    int set_size[$];
    int sets_of[][$];
    int set_bank[];
    int load_states[];
    int load_trans[];
    int by_owner[string][];
    int by_test[string][];
    int by_pair[string][];
    int room;
    int base;
    err = "";

    pending.push_back(root);
    while (pending.size() > 0) begin
      gx_trie_node n = pending.pop_front();
      n.index = order.size();
      order.push_back(n);
      if (n.query_ids.size() > 0) accepting++;
      foreach (n.child_order[k]) pending.push_back(n.children[n.child_order[k]]);
      if (n.desc_child != null) pending.push_back(n.desc_child);
    end
    state_count = order.size();
    if (order.size() > sizes.states) begin
      err = $sformatf("%0d states, the build holds %0d", order.size(), sizes.states);
      return 0;
    end
    if (given_numbers.size() > 0) return number_given(order, err);
    spread_count = 0;
    foreach (order[i]) begin
      order[i].spread = wants_spread(order[i]);
      spread_count += order[i].spread;
    end
    if (numbering != "spread") return number_fixed(order, accepting, err);

    // Pool 0 holds the accepting states, pool 1 the others and pool 2 the spread states. A
    // bank may take a few more than its even share of a pool while the numbers last.
    foreach (pool_count[p]) pool_count[p] = 0;
    foreach (order[i]) pool_count[pool_of(order[i])]++;
    room = sizes.states / banks;
    foreach (pool_cap[p]) begin
      pool_cap[p] = (pool_count[p] + banks - 1) / banks;
      room -= pool_cap[p];
    end

    // Number a set that fills the state numbers densely in trie order, because whole rows of
    // banks per pool would not fit
    if (room < 0) return number_fixed(order, accepting, err);
    foreach (pool_cap[p]) begin
      int slack = pool_cap[p] / 4 + 2;
      if (pool_count[p] == 0) continue;
      if (slack > room) slack = room;
      pool_cap[p] += slack;
      room -= slack;
    end
    foreach (pool_used[p]) begin
      pool_used[p] = new[banks];
      foreach (pool_used[p][b]) pool_used[p][b] = 0;
    end

    coactive_sets(order, set_size, sets_of);
    set_bank = new[set_size.size() * banks];
    foreach (set_bank[i]) set_bank[i] = 0;
    load_states = new[banks];
    load_trans  = new[banks];
    foreach (load_states[b]) begin
      load_states[b] = 0;
      load_trans[b]  = 0;
    end

    // Choose each state's bank and its index in that bank's share of the pool
    foreach (order[i]) begin
      gx_trie_node n = order[i];
      gx_trie_node owner = step_owner(n);
      string group = owner != null ? $sformatf("%0d", owner.index) : "none";
      int pool = pool_of(n);
      int best = -1;
      longint best_score = 0;
      n.path_desc = new[banks];
      foreach (n.path_desc[b]) n.path_desc[b] = n.parent != null ? n.parent.path_desc[b] : 0;
      for (int b = 0; b < banks; b++) begin
        longint score = 0;
        if (pool_used[pool][b] >= pool_cap[pool]) continue;
        foreach (sets_of[n.index][k]) score += set_bank[sets_of[n.index][k]*banks+b];
        score += name_count(by_owner, group, b) + (n.is_desc ? n.path_desc[b] : 0) +
            name_count(by_pair, pair_name(n), b) + name_count(by_test, n.test, b);
        score = score * 65536 + load_trans[b] + load_states[b];
        if (best < 0 || score < best_score) begin
          best = b;
          best_score = score;
        end
      end
      n.bank = best;
      n.number = pool_used[pool][best];
      pool_used[pool][best]++;
      foreach (sets_of[n.index][k]) set_bank[sets_of[n.index][k]*banks+best]++;
      by_owner[group][best]++;
      by_test[n.test][best]++;
      by_pair[pair_name(n)][best]++;
      if (n.is_desc) n.path_desc[best]++;
      load_states[best]++;
      load_trans[best] += own_transitions(n);
    end

    // Turn (pool, bank, index) into numbers, each pool starting on a whole row of banks
    base = 0;
    accept_count = 0;
    spread_first = sizes.states;
    by_number.delete();
    for (int pool = 0; pool < 3; pool++) begin
      int top = base;
      if (pool == 2 && pool_count[2] > 0) spread_first = base;
      foreach (order[i]) begin
        if (pool_of(order[i]) != pool) continue;
        order[i].number = base + order[i].number * banks + order[i].bank;
        if (order[i].number + 1 > top) top = order[i].number + 1;
      end
      if (pool == 0) accept_count = top;
      base = (top + banks - 1) / banks * banks;
    end
    repeat (base) by_number.push_back(null);
    foreach (order[i]) by_number[order[i].number] = order[i];
    start_number = root.number;

    bank_states = new[banks];
    foreach (bank_states[b]) bank_states[b] = 0;
    foreach (order[i]) bank_states[sizes.bank_of(order[i].number)]++;
    return 1;
  endfunction

  function int pool_of(gx_trie_node n);
    if (n.query_ids.size() > 0) return 0;
    return n.spread ? 2 : 1;
  endfunction

  function void add_target(gx_trie_node from, int sym, int pkey, gx_trie_node to);
    longint key = trans_key(from.number, sym, pkey);
    if (!target_a.exists(key)) begin
      target_a[key] = target_word(to);
      target_b[key] = 0;
      from.trans_keys.push_back(key);
    end else begin
      target_b[key] = target_word(to);
    end
  endfunction

  function void add_step(gx_trie_node from, gx_trie_node to, bit copied);
    int sym = to.test == "*" ? sizes.sym_wild : symbol_of[to.test];
    int pkey = to.has_pred ? pred_of[pred_name(
        symbol_of[to.pred_attr], to.pred_value
    )] : sizes.pkey_none;
    if (to.test == "*" && !to.has_pred) begin
      if (copied) from.wild_b = target_word(to);
      else from.wild_a = target_word(to);
    end else begin
      add_target(from, sym, pkey, to);
    end
  endfunction

  // Own transitions first, then the ones copied from the descendant state
  function void build_transitions();
    transition_count = 0;
    foreach (by_number[s]) begin
      gx_trie_node n = by_number[s];
      if (n == null) continue;
      n.trans_keys.delete();
      n.wild_a = 0;
      n.wild_b = 0;
      n.desc_target = 0;
    end
    foreach (by_number[s]) begin
      gx_trie_node n = by_number[s];
      if (n == null) continue;
      foreach (n.child_order[k]) add_step(n, n.children[n.child_order[k]], 0);
      if (n.desc_child != null) begin
        gx_trie_node d = n.desc_child;
        n.desc_target = target_word(d);
        foreach (d.child_order[k]) add_step(n, d.children[d.child_order[k]], 1);
      end
      transition_count += n.trans_keys.size();
    end
  endfunction

  // Two-choice hash with bounded cuckoo moves; slots hold item indices
  function bit cuckoo_insert(ref int slots[], input int buckets, input int item,
                             ref int home_of[$][2]);
    int cur = item;
    int bank = 0;
    for (int move = 0; move < 500; move++) begin
      for (int b = 0; b < 2; b++) begin
        int base = ((b * buckets) + home_of[cur][b]) * 4;
        for (int k = 0; k < 4; k++) begin
          if (slots[base+k] < 0) begin
            slots[base+k] = cur;
            return 1;
          end
        end
      end
      begin
        int base = ((bank * buckets) + home_of[cur][bank]) * 4;
        int k = $urandom_range(3);
        int evicted = slots[base+k];
        slots[base+k] = cur;
        cur = evicted;
        bank = 1 - bank;
      end
    end
    return 0;
  endfunction

  // Name hash and name store
  function bit place_names(output string err);
    int slots[];
    int home_of[$][2];
    int first_word[$];
    int words = 0;
    err = "";
    foreach (symbol_names[i]) begin
      bit [31:0] c = gx_crc32c(gx_string_bytes(symbol_names[i]));
      int h[2];
      h[0] = c & (sizes.name_buckets - 1);
      h[1] = (c >> sizes.name_bucket_bits) & (sizes.name_buckets - 1);
      home_of.push_back(h);
      first_word.push_back(words);
      words += (symbol_names[i].len() + 7) / 8;
    end
    if (words > sizes.name_store_words) begin
      err = $sformatf("names need %0d name store words, the budget is %0d", words,
                      sizes.name_store_words);
      return 0;
    end
    slots = new[2 * sizes.name_buckets * 4];
    foreach (slots[i]) slots[i] = -1;
    foreach (symbol_names[i]) begin
      if (symbol_names[i] == "") continue;
      if (!cuckoo_insert(slots, sizes.name_buckets, i, home_of)) begin
        err = $sformatf("name hash placement failed at name %0d of %0d", i, symbol_names.size());
        return 0;
      end
    end

    // Write every bucket, zero ones included
    for (int b = 0; b < 2; b++) begin
      for (int bucket = 0; bucket < sizes.name_buckets; bucket++) begin
        gx_tbl_entry_t e;
        e.sel  = GX_SEL_NAME_HASH0 + b;
        e.addr = bucket;
        e.data = '0;
        for (int k = 0; k < 4; k++) begin
          int s = slots[((b*sizes.name_buckets)+bucket)*4+k];
          if (s >= 0) begin
            bit [31:0] c = gx_crc32c(gx_string_bytes(symbol_names[s]));
            int lsb = k * sizes.name_entry_w;
            e.data = gx_set(e.data, lsb, 1, 1);
            e.data = gx_set(e.data, lsb + 1, 10, c[31:22]);
            e.data = gx_set(e.data, lsb + 11, 8, symbol_names[s].len());
            e.data = gx_set(e.data, lsb + 19, sizes.nsym_w, s);
            e.data = gx_set(e.data, lsb + 19 + sizes.nsym_w, sizes.nstore_w, first_word[s]);
          end
        end
        entries.push_back(e);
      end
    end

    // Write the name store words
    foreach (symbol_names[i]) begin
      string name = symbol_names[i];
      for (int w = 0; w < (name.len() + 7) / 8; w++) begin
        gx_tbl_entry_t e;
        e.sel  = GX_SEL_NAME_STORE;
        e.addr = first_word[i] + w;
        e.data = '0;
        for (int k = 0; k < 8 && 8 * w + k < name.len(); k++)
        e.data = gx_set(e.data, 8 * k, 8, name[8*w+k]);
        entries.push_back(e);
      end
    end
    return 1;
  endfunction

  // Predicate hash and predicate values
  function bit place_predicates(output string err);
    int slots[];
    int home_of[$][2];
    bit [31:0] crc[$];
    err = "";
    foreach (pred_symbol[p]) begin
      bit [31:0] c = gx_crc32c(gx_pred_key_bytes(pred_symbol[p], pred_value[p]));
      int h[2];
      h[0] = c & (sizes.pred_buckets - 1);
      h[1] = (c >> sizes.pred_bucket_bits) & (sizes.pred_buckets - 1);
      home_of.push_back(h);
      crc.push_back(c);
    end
    slots = new[2 * sizes.pred_buckets * 4];
    foreach (slots[i]) slots[i] = -1;
    foreach (pred_symbol[p]) begin
      if (!cuckoo_insert(slots, sizes.pred_buckets, p, home_of)) begin
        err = $sformatf("predicate hash placement failed at predicate %0d of %0d", p,
                        pred_symbol.size());
        return 0;
      end
    end

    for (int b = 0; b < 2; b++) begin
      for (int bucket = 0; bucket < sizes.pred_buckets; bucket++) begin
        gx_tbl_entry_t e;
        e.sel  = GX_SEL_PRED_HASH0 + b;
        e.addr = bucket;
        e.data = '0;
        for (int k = 0; k < 4; k++) begin
          int p = slots[((b*sizes.pred_buckets)+bucket)*4+k];
          if (p >= 0) begin
            int lsb = k * sizes.pred_entry_w;
            bit [31:0] c = crc[p];
            e.data = gx_set(e.data, lsb, 1, 1);
            e.data = gx_set(e.data, lsb + 1, 10, c[31:22]);
            e.data = gx_set(e.data, lsb + 11, 6, pred_value[p].len());
            e.data = gx_set(e.data, lsb + 17, sizes.pred_w, p);
          end
        end
        entries.push_back(e);
      end
    end

    foreach (pred_symbol[p]) begin
      gx_tbl_entry_t e;
      e.sel  = GX_SEL_PRED_VALUE;
      e.addr = p;
      e.data = '0;
      for (int k = 0; k < pred_value[p].len(); k++)
      e.data = gx_set(e.data, 8 * k, 8, pred_value[p][k]);
      e.data = gx_set(e.data, 256, 6, pred_value[p].len());
      e.data = gx_set(e.data, 262, sizes.nsym_w, pred_symbol[p]);
      entries.push_back(e);
    end
    return 1;
  endfunction

  // Bank of one key: the state's own bank, or for a spread state the bank that holds the
  // fewest of the same symbol's keys, preferring one whose home bucket still has room
  function int key_bank(int state, int sym, int h, ref int used[], ref int group_bank[longint]);
    int best = sizes.bank_of(state);
    longint best_score = 0;
    if (state < spread_first) return best;
    best = -1;
    for (int b = 0; b < sizes.nfa_banks; b++) begin
      longint group = (longint'(state) << 20) | (longint'(sym) << 4) | b;
      longint score = group_bank.exists(group) ? group_bank[group] : 0;
      score = score * 4 + (used[sizes.trans_address(b, h)] == bucket_entries ? 2 : 0) +
          (b != sizes.bank_of(state) ? 1 : 0);
      score = score * 65536 + bank_transitions[b];
      if (best < 0 || score < best_score) begin
        best = b;
        best_score = score;
      end
    end
    group_bank[(longint'(state) << 20) | (longint'(sym) << 4) | best]++;
    return best;
  endfunction

  // Linear probing from the CRC bucket, wrapping inside the key's bank
  function bit place_transitions(output string err);
    int banks = sizes.nfa_banks;
    int n = sizes.trans_buckets;
    int used[];
    bit overflow[];
    bit [511:0] bucket_data[];
    int group_bank[longint];
    err = "";
    longest_chain = 0;
    used = new[banks * n];
    overflow = new[banks * n];
    bucket_data = new[banks * n];
    foreach (used[i]) begin
      used[i] = 0;
      overflow[i] = 0;
      bucket_data[i] = '0;
    end
    bank_transitions = new[banks];
    foreach (bank_transitions[b]) bank_transitions[b] = 0;

    foreach (by_number[s]) begin
      gx_trie_node node = by_number[s];
      if (node == null) continue;
      foreach (node.trans_keys[t]) begin
        longint key = node.trans_keys[t];
        int sym = (key >> 16) & 16'hFFFF;
        int pkey = key & 16'hFFFF;
        bit [31:0] c = gx_crc32c(gx_trans_key_bytes(s, sym));
        int h = c & (n - 1);
        int bank = key_bank(s, sym, h, used, group_bank);
        int hop = 0;
        int at;
        int lsb;
        while (used[sizes.trans_address(bank, (h+hop)%n)] == bucket_entries) begin
          hop++;
          if (hop >= sizes.chain_limit) begin
            err = $sformatf(
                "placement failed: a transition of state %0d (bank %0d, home bucket %0d) needs more than the chain limit of %0d buckets",
                s, bank, h, sizes.chain_limit);
            return 0;
          end
        end
        for (int k = 0; k < hop; k++) overflow[sizes.trans_address(bank, (h+k)%n)] = 1;
        if (hop + 1 > longest_chain) longest_chain = hop + 1;
        at = sizes.trans_address(bank, (h + hop) % n);
        lsb = used[at] * sizes.trans_entry_w;
        used[at]++;
        bank_transitions[bank]++;
        bucket_data[at] = gx_set(bucket_data[at], lsb, 1, 1);
        bucket_data[at] = gx_set(bucket_data[at], lsb + sizes.te_state, sizes.state_w, s);
        bucket_data[at] = gx_set(bucket_data[at], lsb + sizes.te_sym, sizes.sym_w, sym);
        bucket_data[at] = gx_set(bucket_data[at], lsb + sizes.te_pkey, sizes.pkey_w, pkey);
        bucket_data[at] = gx_set(bucket_data[at], lsb + sizes.te_tgt_a, sizes.tgt_w, target_a[key]);
        bucket_data[at] = gx_set(bucket_data[at], lsb + sizes.te_tgt_b, sizes.tgt_w, target_b[key]);
      end
    end

    // Refuse a run of overflow bits as long as the chain limit, which faults any probe in it
    for (int b = 0; b < banks; b++) begin
      int run = 0;
      for (int i = 0; i < 2 * n; i++) begin
        run = overflow[sizes.trans_address(b, i%n)] ? run + 1 : 0;
        if (run >= sizes.chain_limit) begin
          err = $sformatf("placement failed: bank %0d has %0d overflowing buckets in a row at bucket %0d",
                          b, run, (i - run + 1) % n);
          return 0;
        end
      end
    end

    foreach (used[i]) begin
      gx_tbl_entry_t e;
      e.sel = GX_SEL_TRANS;
      e.addr = i;
      e.data = bucket_data[i];
      e.data[sizes.trans_overflow_bit] = overflow[i];
      entries.push_back(e);
    end
    return 1;
  endfunction

  // State headers of every numbered state
  function void write_headers();
    foreach (by_number[s]) begin
      gx_trie_node node = by_number[s];
      gx_tbl_entry_t e;
      bit named = 0;
      bit pwild = 0;
      if (node == null) continue;
      foreach (node.trans_keys[t]) begin
        if (((node.trans_keys[t] >> 16) & 16'hFFFF) == sizes.sym_wild) pwild = 1;
        else named = 1;
      end
      e.sel = GX_SEL_HDR;
      e.addr = s;
      e.data = '0;
      e.data[0] = named;
      e.data[1] = pwild;
      e.data[2] = node.is_desc;
      e.data = gx_set(e.data, sizes.hdr_wild_a, sizes.tgt_w, node.wild_a);
      e.data = gx_set(e.data, sizes.hdr_wild_b, sizes.tgt_w, node.wild_b);
      e.data = gx_set(e.data, sizes.hdr_desc, sizes.tgt_w, node.desc_target);
      entries.push_back(e);
    end
  endfunction

  // Numbers in trie order, dense or every state in bank 0, accepting states first
  function bit number_fixed(gx_trie_node order[$], int accepting, output string err);
    int stride = numbering == "one_lane" ? sizes.nfa_banks : 1;
    int next_accepting = 0;
    int next_other;
    gx_trie_node others[$];
    err = "";
    accept_count = accepting > 0 ? (accepting - 1) * stride + 1 : 0;
    next_other = ((accept_count + stride - 1) / stride) * stride;
    if (next_other + (order.size() - accepting - 1) * stride >= sizes.states) begin
      err = $sformatf("%0d states numbered %0d apart pass the %0d state numbers", order.size(),
                      stride, sizes.states);
      return 0;
    end
    by_number.delete();
    repeat (next_other + (order.size() - accepting) * stride) by_number.push_back(null);

    // Spread states go after every other state
    foreach (order[i]) if (order[i].query_ids.size() == 0 && !order[i].spread) others.push_back(order[i]);
    foreach (order[i]) if (order[i].query_ids.size() == 0 && order[i].spread) others.push_back(order[i]);
    spread_first = sizes.states;
    foreach (order[i]) begin
      if (order[i].query_ids.size() == 0) continue;
      order[i].number = next_accepting;
      next_accepting += stride;
      by_number[order[i].number] = order[i];
    end
    foreach (others[i]) begin
      if (others[i].spread && spread_first == sizes.states) spread_first = next_other;
      others[i].number = next_other;
      next_other += stride;
      by_number[others[i].number] = others[i];
    end
    start_number = root.number;
    bank_states = new[sizes.nfa_banks];
    foreach (bank_states[b]) bank_states[b] = 0;
    foreach (order[i]) bank_states[sizes.bank_of(order[i].number)]++;
    return 1;
  endfunction

  // Numbers from given_numbers. Refuse a map that misses a state, names a prefix the set does
  // not hold, gives one number twice, puts a state past the build's numbers, or breaks the
  // order of accepting, other and spread states.
  function bit number_given(gx_trie_node order[$], output string err);
    gx_trie_node owner[int];
    bit named[string];
    int top = 0;
    int lowest_other = sizes.states;
    err = "";
    accept_count = 0;
    spread_count = 0;
    spread_first = given_spread_first >= 0 ? given_spread_first : sizes.states;
    if (spread_first > sizes.states) begin
      err = $sformatf("SPREAD_FIRST %0d is past the %0d state numbers", spread_first, sizes.states);
      return 0;
    end

    // Take each state's number
    foreach (order[i]) begin
      gx_trie_node n = order[i];
      string prefix = prefix_of(n);
      int number;
      if (!given_numbers.exists(prefix)) begin
        err = $sformatf("no number given for the state of prefix '%s'", prefix);
        return 0;
      end
      number = given_numbers[prefix];
      named[prefix] = 1;
      if (number < 0 || number >= sizes.states) begin
        err = $sformatf("state '%s' numbered %0d, outside 0 to %0d", prefix, number,
                        sizes.states - 1);
        return 0;
      end
      if (owner.exists(number)) begin
        err = $sformatf("states '%s' and '%s' both numbered %0d", prefix_of(owner[number]), prefix,
                        number);
        return 0;
      end
      owner[number] = n;
      n.number = number;
      n.bank = sizes.bank_of(number);
      n.spread = number >= spread_first;
      spread_count += n.spread;
      if (number + 1 > top) top = number + 1;
      if (n.query_ids.size() > 0) begin
        if (n.spread) begin
          err = $sformatf("accepting state '%s' numbered %0d, at or above SPREAD_FIRST %0d",
                          prefix, number, spread_first);
          return 0;
        end
        if (number + 1 > accept_count) accept_count = number + 1;
      end else if (number < lowest_other) begin
        lowest_other = number;
      end
    end
    foreach (given_numbers[prefix]) begin
      if (!named.exists(prefix)) begin
        err = $sformatf("number %0d given to prefix '%s', which no query holds",
                        given_numbers[prefix], prefix);
        return 0;
      end
    end
    if (lowest_other < accept_count) begin
      err = $sformatf("state '%s' accepts no query but is numbered %0d, below ACCEPT_COUNT %0d",
                      prefix_of(owner[lowest_other]), lowest_other, accept_count);
      return 0;
    end

    // Fill the table of states by number
    by_number.delete();
    repeat (top) by_number.push_back(null);
    foreach (order[i]) by_number[order[i].number] = order[i];
    start_number = root.number;
    bank_states = new[sizes.nfa_banks];
    foreach (bank_states[b]) bank_states[b] = 0;
    foreach (order[i]) bank_states[sizes.bank_of(order[i].number)]++;
    return 1;
  endfunction

  // Accept map and query list items
  function bit write_accept_lists(output string err);
    int item = 0;
    err = "";
    for (int s = 0; s < accept_count; s++) begin
      gx_trie_node node = by_number[s];
      longint unsigned mask[int];
      int ids[$];
      gx_tbl_entry_t e;
      int first = item;
      if (node == null) continue;
      ids = node.query_ids;
      ids.sort();
      foreach (ids[i]) begin
        if (!mask.exists(ids[i] / 64)) mask[ids[i]/64] = 0;
        mask[ids[i]/64][ids[i]%64] = 1;
      end
      foreach (mask[w]) begin
        gx_tbl_entry_t q;
        q.sel  = GX_SEL_QUERY_LIST;
        q.addr = item;
        q.data = '0;
        q.data = gx_set(q.data, 0, 64, mask[w]);
        q.data = gx_set(q.data, 64, 6, w);
        entries.push_back(q);
        item++;
      end
      if (item > sizes.queries) begin
        err = "query list overflows its table";
        return 0;
      end
      e.sel  = GX_SEL_ACCEPT_MAP;
      e.addr = s;
      e.data = '0;
      e.data = gx_set(e.data, 0, sizes.am_items, first);
      e.data = gx_set(e.data, sizes.am_items, 7, item - first);
      e.data = gx_set(e.data, sizes.am_count, 13, ids.size());
      entries.push_back(e);
    end
    return 1;
  endfunction

  // States and transitions per bank, as text
  function string bank_summary();
    string text = $sformatf("%0d spread states from %0d, states per bank", spread_count,
                            spread_first);
    foreach (bank_states[b]) text = {text, $sformatf(" %0d", bank_states[b])};
    text = {text, ", transitions per bank"};
    foreach (bank_transitions[b]) text = {text, $sformatf(" %0d", bank_transitions[b])};
    return text;
  endfunction

  // Satisfied predicates of an attribute list
  function void satisfied_preds(string attr_names[$], string attr_values[$], output int preds[$]);
    bit seen[int];
    preds.delete();
    foreach (attr_names[i]) begin
      string key;
      if (!symbol_of.exists(attr_names[i]) || i >= attr_values.size() || attr_values[i].len() > 32)
        continue;
      key = pred_name(symbol_of[attr_names[i]], attr_values[i]);
      if (pred_of.exists(key) && !seen.exists(pred_of[key])) begin
        seen[pred_of[key]] = 1;
        preds.push_back(pred_of[key]);
      end
    end
  endfunction

  // NFA step from the trie, for the model's active-set accounting
  virtual function void next_set(int parent[$], string elem, string attr_names[$],
                                 string attr_values[$], bit empty, output int next[$]);
    bit in_set[int];
    int preds[$];
    int sym = symbol_of.exists(elem) ? symbol_of[elem] : -1;
    satisfied_preds(attr_names, attr_values, preds);
    next.delete();
    foreach (parent[i]) begin
      gx_trie_node node;
      int t = parent[i];
      int targets[$];
      if (t < 0 || t >= by_number.size() || by_number[t] == null) continue;
      node = by_number[t];
      if (node.is_desc) in_set[t] = 1;
      targets.push_back(node.desc_target);
      targets.push_back(node.wild_a);
      targets.push_back(node.wild_b);
      if (sym >= 0) begin
        longint key = trans_key(t, sym, sizes.pkey_none);
        if (target_a.exists(key)) begin
          targets.push_back(target_a[key]);
          targets.push_back(target_b[key]);
        end
        foreach (preds[p]) begin
          key = trans_key(t, sym, preds[p]);
          if (target_a.exists(key)) begin
            targets.push_back(target_a[key]);
            targets.push_back(target_b[key]);
          end
        end
      end
      foreach (preds[p]) begin
        longint key = trans_key(t, sizes.sym_wild, preds[p]);
        if (target_a.exists(key)) begin
          targets.push_back(target_a[key]);
          targets.push_back(target_b[key]);
        end
      end
      foreach (targets[k]) if (targets[k] & 1) in_set[targets[k]>>2] = 1;
    end
    foreach (in_set[s]) next.push_back(s);
  endfunction
endclass
