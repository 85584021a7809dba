// Result scoreboard

// Printable form of a document's first bytes
function automatic string gx_excerpt(gx_bytes_t doc, int limit);
  string s = "";
  for (int i = 0; i < doc.size() && i < limit; i++) begin
    byte unsigned b = doc[i];
    if (b == "\\") s = {s, "\\\\"};
    else if (b >= 8'h20 && b < 8'h7F) s = {s, string'(b)};
    else if (b == 8'h0A) s = {s, "\\n"};
    else if (b == 8'h09) s = {s, "\\t"};
    else if (b == 8'h0D) s = {s, "\\r"};
    else s = {s, $sformatf("\\x%02h", b)};
  end
  if (doc.size() > limit) s = {s, " ..."};
  return s;
endfunction

class gx_scoreboard;
  gx_doc_item expected[$];
  gx_query query_by_id[int];
  int next_seq;
  int passed;
  int failed;
  int printed;
  int print_limit = 10;

  // Latency from the last input beat to the header, in cycles
  int latency_count[int];
  int worst_latency;
  gx_doc_item worst_item;
  int latency_checked;
  longint unsigned match_count;
  longint unsigned match_bytes;

  function void set_queries(gx_query queries[$]);
    query_by_id.delete();
    foreach (queries[i]) query_by_id[queries[i].id] = queries[i];
  endfunction

  function void expect_doc(gx_doc_item item);
    expected.push_back(item);
  endfunction

  function int outstanding();
    return expected.size();
  endfunction

  // The block restarts its sequence numbers at reset
  function void restart();
    expected.delete();
    next_seq = 0;
  endfunction

  function void clear_figures();
    latency_count.delete();
    worst_latency = -1;
    worst_item = null;
    match_count = 0;
    match_bytes = 0;
  endfunction

  function void note_failure(string text);
    failed++;
    if (printed < print_limit) $display("FAIL %s", text);
    printed++;
  endfunction

  // Missed customer targets by kind, counted apart from the failures
  int misses[string];
  int miss_total;
  int miss_printed;

  // Record a missed customer target on a line of its kind: throughput, latency, progress or gap
  function void note_miss(string kind, string text);
    case (kind)
      "throughput", "latency", "progress", "gap": ;
      default: begin
        note_failure($sformatf("missed target of unknown kind %s: %s", kind, text));
        return;
      end
    endcase
    if (!misses.exists(kind)) misses[kind] = 0;
    misses[kind]++;
    miss_total++;
    if (miss_printed < print_limit) $display("MISS %s: %s", kind, text);
    miss_printed++;
  endfunction

  function string queries_text(gx_result a, gx_result b);
    bit ids[int];
    string s = "";
    int shown = 0;
    foreach (a.ids[i]) ids[a.ids[i]] = 1;
    foreach (b.ids[i]) ids[b.ids[i]] = 1;
    foreach (ids[id]) begin
      if (a.status == GX_OK && b.status == GX_OK) begin
        bit in_a = 0;
        bit in_b = 0;
        foreach (a.ids[i]) if (a.ids[i] == id) in_a = 1;
        foreach (b.ids[i]) if (b.ids[i] == id) in_b = 1;
        if (in_a == in_b) continue;
      end
      if (shown == 8) begin
        s = {s, " ..."};
        break;
      end
      s = {
        s,
        $sformatf(
            "\n    %0d %s",
            id,
            query_by_id.exists(
                id
            ) ? query_by_id[id].to_string() : "(not loaded)"
        )
      };
      shown++;
    end
    return s == "" ? " none differ" : s;
  endfunction

  function void actual(gx_result r, longint unsigned header_cycle);
    gx_doc_item item;
    int latency;
    if (expected.size() == 0) begin
      note_failure($sformatf("result with no document outstanding: %s", r.to_string()));
      return;
    end
    item = expected.pop_front();
    if (r.seq != next_seq)
      note_failure($sformatf(
                   "document %0d: sequence number %0d, expected %0d", item.index, r.seq, next_seq));
    next_seq = (next_seq + 1) % 65536;
    item.expected.seq = r.seq;

    if (item.expected.same_as(r)) begin
      passed++;
    end else begin
      failed++;
      if (printed < print_limit) begin
        $display(
            "FAIL document %0d %s, %0d bytes\n  document: %s\n  queries:%s\n  expected: %s\n  actual:   %s",
            item.index, item.label, item.bytes.size(), gx_excerpt(item.bytes, 200), queries_text(
            item.expected, r), item.expected.to_string(), r.to_string());
      end
      printed++;
    end

    if (item.sent) begin
      latency = header_cycle - item.last_cycle;
      item.latency = latency;
      if (item.latency_limit >= 0) begin
        latency_checked++;
        if (latency > item.latency_limit)
          note_miss("latency", $sformatf(
                    "document %0d %s: header %0d cycles after its last input beat, limit %0d",
                    item.index, item.label, latency, item.latency_limit));
        else
          $display("latency: document %0d %s, header %0d cycles after its last input beat (limit %0d)",
                   item.index, item.label, latency, item.latency_limit);
      end
      if (!latency_count.exists(latency)) latency_count[latency] = 0;
      latency_count[latency]++;
      if (latency > worst_latency) begin
        worst_latency = latency;
        worst_item = item;
      end
    end
    if (r.status == GX_OK) match_count += r.ids.size();
    match_bytes += item.bytes.size();
  endfunction

  // Latency histogram in buckets of eight cycles
  function void print_latency(int target);
    int bucket_count[int];
    int over = 0;
    int total = 0;
    foreach (latency_count[l]) begin
      if (!bucket_count.exists(l / 8)) bucket_count[l/8] = 0;
      bucket_count[l/8] += latency_count[l];
      total += latency_count[l];
      if (l > target) over += latency_count[l];
    end
    $display("latency from last input beat to header, %0d documents:", total);
    foreach (bucket_count[b])
    $display("  %4d to %4d cycles: %0d", 8 * b, 8 * b + 7, bucket_count[b]);
    $display("  over the %0d-cycle target: %0d", target, over);
    if (worst_item != null)
      $display(
          "  worst %0d cycles, document %0d %s, %0d bytes: %s",
          worst_latency,
          worst_item.index,
          worst_item.label,
          worst_item.bytes.size(),
          gx_excerpt(
              worst_item.bytes, 200
          )
      );
  endfunction

  // Print the misses by kind, then the failures alone on the closing line
  function void summary();
    string text = "";
    foreach (misses[kind]) text = {text, $sformatf(" %s %0d", kind, misses[kind])};
    $display("misses:%s", text == "" ? " none" : text);
    if (failed == 0 && miss_total > 0) $display("misses only");
    $display("%0d passed, %0d failed", passed, failed);
  endfunction
endclass
