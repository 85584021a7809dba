// End path of the result unit

// Send documents whose accepts have drained before the document end, with the output always
// ready, and check the header latency against the figure of the specification. The pause before
// the end covers six lists of 64 items.
task automatic run_end_path(int header_max);
  ready_pct = 100;
  gap_pct = 0;
  end_pause = 6 * 64 + 16;
  latency_max = 0;
  for (int d = 0; d < 20; d++) begin
    random_doc($urandom_range(6), 30, d % 2);
    wait_idle();
  end
  end_pause = 0;
  $display("tb_res: end path, header at most %0d cycles after a document end behind drained %s",
           latency_max, "accepts");
  check(latency_max <= header_max, $sformatf("end path header within %0d cycles", header_max));
endtask
