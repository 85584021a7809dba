// End path of the predicate unit

// Time the end tag and the document end from their token taken to their tag event taken
int end_etag_cycles[$];
int end_etag_latency;
always @(posedge clk) begin
  if (rst_n && gx_sym_tok_valid && gx_prd_tok_ready && gx_sym_tok_event == GX_EV_ETAG)
    end_etag_cycles.push_back(cycle);
  if (rst_n && gx_prd_te_valid && gx_nfa_te_ready && gx_prd_te_kind == GX_TE_END &&
      end_etag_cycles.size() != 0)
    end_etag_latency = cycle - end_etag_cycles.pop_front();
end

// Send an end tag and a document end into an empty unit, once the start tag before them has
// left, and then behind a lookup, with the tag event stream always ready. Check the empty case against the figure of the specification.
task automatic run_end_path(int empty_max);
  int etag_empty;
  int end_empty;
  end_etag_cycles.delete();
  doc_end_cycles.delete();
  te_stall_pct = 0;
  tok_gap_pct  = 0;
  doc_stag_name(SYM_DOC);
  doc_close(0);
  repeat (20) @(posedge clk);
  doc_etag(SYM_DOC);
  doc_end();
  run_case("end_path_empty");
  etag_empty = end_etag_latency;
  end_empty  = doc_end_latency;
  doc_stag_name(SYM_DOC);
  doc_attr(SYM_CCY, str_bytes("EUR"));
  doc_close(1);
  doc_etag(SYM_DOC);
  doc_end();
  run_case("end_path_behind_lookup");
  $display("end path: END in %0d and DOC_END in %0d cycles into an empty unit",
           etag_empty, end_empty);
  $display("end path: DOC_END in %0d cycles behind a lookup", doc_end_latency);
  if (etag_empty > empty_max || end_empty > empty_max) begin
    $display("ERROR: end path over %0d cycles into an empty unit", empty_max);
    errors++;
    failed++;
  end else begin
    passed++;
  end
endtask
