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

  // Steps along the path from the root to one element
  protected function gx_query along_path(gx_doc_scan scan, int target, int desc_percent,
                                         int pred_percent, int wild_percent);
    gx_query query = new();
    gx_doc_elem path[$];
    bit skipped = 0;
    for (int k = target; k >= 0; k = scan.elems[k].parent) path.push_front(scan.elems[k]);
    foreach (path[level]) begin
      gx_doc_elem e = path[level];
      gx_step_t s;
      bit last = (level == path.size() - 1);
      if (!last && rng.chance(desc_percent)) begin
        skipped = 1;
        continue;
      end
      s.desc = skipped || rng.chance(desc_percent / 4);
      skipped = 0;
      s.name = rng.chance(wild_percent) ? "*" : e.name;
      s.has_pred = 0;
      s.pred_attr = "";
      s.pred_value = "";
      if (e.attr_names.size() > 0 && rng.chance(pred_percent)) begin
        int a = rng.below(e.attr_names.size());
        if (usable_value(e.attr_values[a])) begin
          s.has_pred   = 1;
          s.pred_attr  = e.attr_names[a];
          s.pred_value = e.attr_values[a];
        end
      end
      query.steps.push_back(s);
    end
    return query;
  endfunction

  function void from_docs(gx_bytes_t docs[$], int count, int desc_percent, int pred_percent,
                          int wild_percent, output gx_query queries[$]);
    gx_doc_scan scans[$];
    queries.delete();
    source_doc.delete();
    foreach (docs[d]) begin
      gx_doc_scan scan = new();
      scan.scan(docs[d]);
      scans.push_back(scan);
    end

    for (int id = 0; id < count; id++) begin
      gx_query query;
      int d = rng.below(docs.size());
      if (docs.size() == 0 || scans[d].elems.size() == 0) begin
        random_query(4, desc_percent, pred_percent, wild_percent, query);
        source_doc.push_back(-2);
      end else begin
        query = along_path(scans[d], rng.below(scans[d].elems.size()), desc_percent, pred_percent,
                           wild_percent);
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
