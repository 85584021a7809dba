// Exact work credits

byte unsigned doc_exact[$];

// Hold every credit return and check that exactly GX_CREDITS start tags leave, then that each
// credit given back lets exactly one more start tag through. Start tags come in runs that
// share a group with the '>' of the tag before them, as in "/><b", and alone.
task automatic run_exact_credits();
  gx_case_t one[$];
  string t = "<r>";
  int held_out;
  for (int k = 0; k < GX_CREDITS + 6; k++) begin
    t = {t, (k % 3 == 0) ? "<b/>" : (k % 3 == 1) ? "<cc/>" : "<d>x</d>"};
  end
  t = {t, "</r>"};
  hole_pct = 0;
  idle_pct = 0;
  ready_pct = 100;
  credit_delay_max = 0;
  credit_budget = 0;
  one.push_back(mk("exact credits", t));
  plan(one[0], doc_exact);
  fork
    begin
      send(doc_exact);
      s_axis_tvalid <= 0;
    end
  join_none
  repeat (200) @(posedge clk);
  if (outstanding != GX_CREDITS) begin
    fail($sformatf("exact credits: %0d start tags out with every return held, expected %0d",
                   outstanding, GX_CREDITS));
  end else begin
    passed++;
  end
  for (int k = 0; k < 4; k++) begin
    held_out = outstanding;
    credit_budget = 1;
    repeat (100) @(posedge clk);
    if (outstanding != held_out) begin
      fail($sformatf("exact credits: %0d start tags out after one return, expected %0d",
                     outstanding, held_out));
    end else begin
      passed++;
    end
  end
  $display("exact credits: %0d start tags out with every return held, one more per return",
           GX_CREDITS);
  credit_budget = -1;
  wait fork;
  wait_done();
  credit_delay_max = 20;
endtask
