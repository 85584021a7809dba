// Query generator

class gx_querygen;
  // Set by from_docs: the document each query was drawn from, -1 for one that matches no
  // document and -2 for a random one
  int                 source_doc   [$];

  protected gx_rng    rng;
  protected gx_docgen names;
  protected int       absent_count;

  function new(int unsigned seed);
    rng = new(seed);
    names = new(seed);
    absent_count = 0;
  endfunction

  // Parse XPath text of the supported form; 0 when it does not fit the form
  static function bit parse(string text, int id, output gx_query query);
    int i = 0;
    int n = text.len();
    query = new();
    query.id = id;
    if (n == 0) return 0;
    while (i < n) begin
      gx_step_t s;
      if (text[i] != "/") return 0;
      s.desc = (i + 1 < n && text[i+1] == "/");
      i += s.desc ? 2 : 1;
      s.name = "";
      if (i < n && text[i] == "*") begin
        s.name = "*";
        i++;
      end else begin
        while (i < n && gx_doc_scan::is_name_char(text[i])) s.name = {s.name, string'(text[i++])};
      end
      if (s.name == "") return 0;
      s.has_pred   = 0;
      s.pred_attr  = "";
      s.pred_value = "";
      if (i < n && text[i] == "[") begin
        byte unsigned quote;
        if (i + 1 >= n || text[i+1] != "@") return 0;
        i += 2;
        while (i < n && gx_doc_scan::is_name_char(
            text[i]
        ))
        s.pred_attr = {s.pred_attr, string'(text[i++])};
        if (s.pred_attr == "" || i + 1 >= n || text[i] != "=") return 0;
        quote = text[i+1];
        if (quote != "'" && quote != "\"") return 0;
        i += 2;
        while (i < n && text[i] != quote) s.pred_value = {s.pred_value, string'(text[i++])};
        if (i + 1 >= n || text[i+1] != "]") return 0;
        i += 2;
        s.has_pred = 1;
      end
      query.steps.push_back(s);
    end
    return 1;
  endfunction

  // A predicate value that the query text can carry
  protected static function bit usable_value(string v);
    if (v.len() > 32) return 0;
    for (int k = 0; k < v.len(); k++) if (v[k] == "'" || v[k] == "\"") return 0;
    return 1;
  endfunction

  // Whether an element carries an attribute that a predicate can test
  protected static function bit has_usable_attr(gx_doc_elem e);
    foreach (e.attr_values[a]) if (usable_value(e.attr_values[a])) return 1;
    return 0;
  endfunction

  // Pick exactly wanted of count flags
  protected function void choose(int count, int wanted, output bit flags[$]);
    int order[$];
    flags.delete();
    for (int k = 0; k < count; k++) begin
      flags.push_back(0);
      order.push_back(k);
    end
    for (int k = count - 1; k > 0; k--) begin
      int j = rng.below(k + 1);
      int t = order[k];
      order[k] = order[j];
      order[j] = t;
    end
    for (int k = 0; k < wanted && k < count; k++) flags[order[k]] = 1;
  endfunction

  // Steps along the path from the root to one element, with // only when with_desc is set
  // and a predicate only when with_pred is set
  protected function gx_query along_path(gx_doc_scan scan, int target, bit with_desc, bit with_pred,
                                         int wild_percent);
    gx_query query = new();
    gx_doc_elem path[$];
    int pred_levels[$];
    int pred_level = -1;
    int anchor = -1;
    int skip_from = 0;
    for (int k = target; k >= 0; k = scan.elems[k].parent) path.push_front(scan.elems[k]);

    // Place the predicate on one level that has a usable attribute
    if (with_pred) begin
      foreach (path[level]) if (has_usable_attr(path[level])) pred_levels.push_back(level);
      if (pred_levels.size() > 0) pred_level = pred_levels[rng.below(pred_levels.size())];
    end

    // Mark one step //, sometimes skipping the levels just above it
    if (with_desc) begin
      anchor = rng.below(path.size());
      skip_from = anchor;
      if (anchor > 0 && rng.chance(50)) skip_from = rng.between(1, anchor);
      if (pred_level >= skip_from && pred_level < anchor) skip_from = pred_level + 1;
    end

    foreach (path[level]) begin
      gx_doc_elem e = path[level];
      gx_step_t   s;
      if (with_desc && level >= skip_from && level < anchor) continue;
      s.desc = (level == anchor) || (with_desc && level > anchor && rng.chance(10));
      s.name = rng.chance(wild_percent) ? "*" : e.name;
      s.has_pred = 0;
      s.pred_attr = "";
      s.pred_value = "";
      if (level == pred_level) begin
        int usable[$];
        int a;
        foreach (e.attr_values[k]) if (usable_value(e.attr_values[k])) usable.push_back(k);
        a = usable[rng.below(usable.size())];
        s.has_pred = 1;
        s.pred_attr = e.attr_names[a];
        s.pred_value = e.attr_values[a];
      end
      query.steps.push_back(s);
    end
    return query;
  endfunction

  // Exactly round(count * desc_percent / 100) queries get at least one // and exactly
  // round(count * pred_percent / 100) get a predicate, as far as the documents have attributes
  // to test. Wildcards are drawn per step.
  function void from_docs(gx_bytes_t docs[$], int count, int desc_percent, int pred_percent,
                          int wild_percent, output gx_query queries[$]);
    gx_doc_scan scans[$];
    int any_doc[$];
    int any_elem[$];
    int attr_doc[$];
    int attr_elem[$];
    bit want_desc[$];
    bit want_pred[$];
    queries.delete();
    source_doc.delete();

    // List every element, and those with a testable attribute on their path
    foreach (docs[d]) begin
      gx_doc_scan scan = new();
      bit attr_on_path[$];
      scan.scan(docs[d]);
      scans.push_back(scan);
      foreach (scan.elems[k]) begin
        gx_doc_elem e = scan.elems[k];
        attr_on_path.push_back(has_usable_attr(e) || (e.parent >= 0 && attr_on_path[e.parent]));
        any_doc.push_back(d);
        any_elem.push_back(k);
        if (attr_on_path[k]) begin
          attr_doc.push_back(d);
          attr_elem.push_back(k);
        end
      end
    end
    choose(count, (count * desc_percent + 50) / 100, want_desc);
    choose(count, (count * pred_percent + 50) / 100, want_pred);

    for (int id = 0; id < count; id++) begin
      gx_query query;
      if (any_elem.size() == 0) begin
        random_query(4, 0, 0, wild_percent, query);
        if (want_desc[id]) query.steps[rng.below(query.steps.size())].desc = 1;
        if (want_pred[id]) begin
          int k = rng.below(query.steps.size());
          query.steps[k].has_pred  = 1;
          query.steps[k].pred_attr = rng.pick(names.attribute_names);
          do
          query.steps[k].pred_value = rng.pick(names.values);
          while (!usable_value(
              query.steps[k].pred_value
          ));
        end
        source_doc.push_back(-2);
      end else begin
        int pick;
        int d;
        if (want_pred[id] && attr_elem.size() > 0) begin
          pick = rng.below(attr_elem.size());
          d = attr_doc[pick];
          query = along_path(scans[d], attr_elem[pick], want_desc[id], 1, wild_percent);
        end else begin
          pick = rng.below(any_elem.size());
          d = any_doc[pick];
          query = along_path(scans[d], any_elem[pick], want_desc[id], 0, wild_percent);
        end
        source_doc.push_back(d);

        // Some queries get a name that no document holds
        if (rng.chance(15)) begin
          int k = rng.below(query.steps.size());
          query.steps[k].name = $sformatf("Absent%0d", absent_count++);
          source_doc[id] = -1;
        end
      end
      query.id = id;
      queries.push_back(query);
    end
  endfunction

  protected function void random_query(int max_steps, int desc_percent, int pred_percent,
                                       int wild_percent, output gx_query query);
    query = new();
    repeat (rng.between(
        1, max_steps < 1 ? 1 : max_steps
    )) begin
      gx_step_t s;
      s.desc = rng.chance(desc_percent);
      s.name = rng.chance(wild_percent) ? "*" : rng.pick(names.element_names);
      s.has_pred = rng.chance(pred_percent);
      s.pred_attr = s.has_pred ? rng.pick(names.attribute_names) : "";
      s.pred_value = "";
      if (s.has_pred) begin
        do s.pred_value = rng.pick(names.values); while (!usable_value(s.pred_value));
      end
      query.steps.push_back(s);
    end
  endfunction

  function void random_set(int count, int max_steps, int desc_percent, int pred_percent,
                           int wild_percent, output gx_query queries[$]);
    queries.delete();
    for (int id = 0; id < count; id++) begin
      gx_query query;
      random_query(max_steps, desc_percent, pred_percent, wild_percent, query);
      query.id = id;
      queries.push_back(query);
    end
  endfunction
endclass
