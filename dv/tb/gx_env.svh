// Testbench environment

// Parse an XPath of the subset: /a, //a, *, [@k='v'] or [@k="v"]
function automatic bit gx_parse_query(string text, int id, output gx_query q, output string err);
  int i = 0;
  q = new();
  q.id = id;
  err = "";
  if (text.len() == 0) begin
    err = "empty query";
    return 0;
  end
  while (i < text.len()) begin
    gx_step_t step;
    step.desc = 0;
    step.name = "";
    step.has_pred = 0;
    step.pred_attr = "";
    step.pred_value = "";
    if (text[i] != "/") begin
      err = $sformatf("expected / at %0d", i);
      return 0;
    end
    i++;
    if (i < text.len() && text[i] == "/") begin
      step.desc = 1;
      i++;
    end
    while (i < text.len() && text[i] != "/" && text[i] != "[") begin
      step.name = {step.name, string'(text[i])};
      i++;
    end
    if (step.name.len() == 0) begin
      err = $sformatf("missing name test at %0d", i);
      return 0;
    end
    if (i < text.len() && text[i] == "[") begin
      byte unsigned quote;
      if (i + 2 >= text.len() || text[i+1] != "@") begin
        err = $sformatf("expected [@ at %0d", i);
        return 0;
      end
      i += 2;
      while (i < text.len() && text[i] != "=") begin
        step.pred_attr = {step.pred_attr, string'(text[i])};
        i++;
      end
      i++;
      if (i >= text.len() || (text[i] != "'" && text[i] != "\"")) begin
        err = $sformatf("expected a quote at %0d", i);
        return 0;
      end
      quote = text[i];
      i++;
      while (i < text.len() && text[i] != quote) begin
        step.pred_value = {step.pred_value, string'(text[i])};
        i++;
      end
      if (i + 1 >= text.len() || text[i+1] != "]") begin
        err = $sformatf("expected ] at %0d", i + 1);
        return 0;
      end
      i += 2;
      step.has_pred = 1;
    end
    q.steps.push_back(step);
  end
  return 1;
endfunction

// Bytes of a text with the escapes \n \r \t \\ and \xHH
function automatic gx_bytes_t gx_unescape(string text);
  gx_bytes_t b;
  int i = 0;
  while (i < text.len()) begin
    if (text[i] == "\\" && i + 1 < text.len()) begin
      case (text[i+1])
        "n": b.push_back(8'h0A);
        "r": b.push_back(8'h0D);
        "t": b.push_back(8'h09);
        "x": begin
          int v = 0;
          for (int k = 2; k < 4; k++) begin
            byte unsigned h = text[i+k];
            v = v * 16 + (h <= "9" ? h - "0" : ((h | 8'h20) - "a" + 10));
          end
          b.push_back(v);
          i += 2;
        end
        default: b.push_back(text[i+1]);
      endcase
      i += 2;
    end else begin
      b.push_back(text[i]);
      i++;
    end
  end
  return b;
endfunction

class gx_env;
  virtual gx_ctl_if ctl;
  virtual gx_axil_if axil_vif;
  virtual gx_progress_if progress;
  bit small_build;
  gx_sizes sizes;

  gx_axis_driver driver;
  gx_result_monitor monitor;
  gx_axil_agent axil;
  gx_scoreboard scoreboard;
  gx_model model;
  gx_compiler compiler;
  gx_image_sim image;
  gx_docgen docgen;
  gx_querygen querygen;
  gx_coverage coverage;

  int doc_count;
  int doc_limit = 16777216;
  int status_count[3];
  int image_checked;
  int largest_set;
  int largest_entries;
  longint unsigned probes;
  longint unsigned probe_buckets;
  gx_query loaded[$];

  // Step progress seen on the hook
  int steps_seen;
  int steps_late;
  int worst_step_slack;
  int late_print_limit = 5;

  function new(virtual gx_ctl_if ctl, virtual gx_axis_in_if in_vif, virtual gx_axis_out_if out_vif,
               virtual gx_axil_if axil_vif, virtual gx_progress_if progress, bit small_build,
               int unsigned seed);
    this.ctl = ctl;
    this.axil_vif = axil_vif;
    this.progress = progress;
    this.small_build = small_build;
    sizes = new(small_build);
    scoreboard = new();
    driver = new(in_vif, ctl);
    monitor = new(out_vif, ctl, scoreboard, sizes.queries);
    axil = new(axil_vif);
    model = new(small_build);
    compiler = new(small_build);
    image = new(small_build);
    docgen = new(seed);
    querygen = new(seed + 1);
    coverage = new(ctl, in_vif, out_vif, axil_vif);
    if ($test$plusargs("GX_FULL_RELOAD")) axil.skip_unchanged = 0;
    void'($value$plusargs("GX_NUMBERING=%s", compiler.numbering));
  endfunction

  task start();
    fork
      driver.run();
      monitor.run();
      watch_progress();
      watch_reset();
      coverage.run();
    join_none
  endtask

  // Outputs stay low while rst_n is low
  task watch_reset();
    bit reported = 0;
    // Skip the power-up edge, which samples state that no reset edge has cleared yet
    @(posedge ctl.clk);
    forever begin
      @(posedge ctl.clk);
      if (ctl.rst_n !== 1'b0) begin
        reported = 0;
      end else if (!reported && (driver.vif.tready === 1'b1 || monitor.vif.tvalid === 1'b1 ||
                                 axil_vif.awready === 1'b1 || axil_vif.wready === 1'b1 ||
                                 axil_vif.arready === 1'b1 || axil_vif.bvalid === 1'b1 ||
                                 axil_vif.rvalid === 1'b1)) begin
        scoreboard.note_failure("a ready or valid output is high during reset");
        reported = 1;
      end
    end
  endtask

  // Count steps that miss their active-state count plus 16 cycles
  task watch_progress();
    worst_step_slack = 1 << 30;
    forever begin
      @(posedge ctl.clk);
      if (progress.connected === 1'b1 && progress.step_done === 1'b1) begin
        int slack = int'(progress.step_states) + 16 - int'(progress.step_cycles);
        steps_seen++;
        if (slack < 0) steps_late++;

        // Name the first late steps by the oldest document still owed a result
        if (slack < 0 && steps_late <= late_print_limit)
          $display("[%0d] late step: parent set %0d, %0d cycles against a bound of %0d, in %s",
                   ctl.cycle, progress.step_states, progress.step_cycles,
                   progress.step_states + 16, scoreboard.expected.size() > 0 ?
                       scoreboard.expected[0].label : "no document owed");
        if (slack < worst_step_slack) worst_step_slack = slack;
      end
    end
  endtask

  task reset_dut();
    ctl.rst_n <= 1'b0;
    driver.idle_bus();
    axil.idle_bus();
    repeat (10) @(posedge ctl.clk);
    ctl.rst_n <= 1'b1;
    // Masters may raise valid only from the first edge that samples the release
    @(posedge ctl.clk);
    scoreboard.restart();
    axil.forget_stage();
    doc_limit = 16777216;
    model.doc_limit = doc_limit;
  endtask

  task check_reg(int addr, bit [31:0] want, string name);
    bit [31:0] value;
    int resp;
    axil.read(addr, value, resp);
    if (resp != GX_RESP_OKAY || value !== want)
      scoreboard.note_failure(
          $sformatf(
          "register %s reads 0x%08h response %0d, expected 0x%08h", name, value, resp, want));
  endtask

  task write_reg(int addr, bit [31:0] value, int want_resp, string name);
    int resp;
    axil.write(addr, value, resp);
    if (resp != want_resp)
      scoreboard.note_failure(
          $sformatf(
          "write of 0x%08h to %s got response %0d, expected %0d", value, name, resp, want_resp));
  endtask

  // Wait for the post-reset sweep; AXI4-Lite stalls until it is done
  task wait_ready();
    bit [31:0] status;
    int resp;
    int polls = 0;
    do begin
      axil.read(GX_REG_STATUS, status, resp);
      if (++polls > 1000) $fatal(1, "STATUS.READY never set");
    end while (!status[1]);
  endtask

  task check_identity();
    check_reg(GX_REG_ID, 32'h4758_5046, "ID");
    check_reg(GX_REG_VERSION, 32'h0001_0000, "VERSION");
    check_reg(GX_REG_BUILD, small_build ? 32'h0001_0101 : 32'h0000_0804, "BUILD");
    check_reg('h010, sizes.queries, "CAP_QUERIES");
    check_reg('h014, sizes.states, "CAP_STATES");
    check_reg('h018, sizes.trans_buckets, "CAP_TRANS_BUCKETS");
    check_reg('h01C, sizes.syms, "CAP_SYMS");
    check_reg('h020, sizes.name_buckets, "CAP_NAME_BUCKETS");
    check_reg('h024, sizes.name_store_words, "NAME_STORE_WORDS");
    check_reg('h028, sizes.preds, "CAP_PREDS");
    check_reg('h02C, sizes.pred_buckets, "CAP_PRED_BUCKETS");
    check_reg('h030, sizes.depth, "CAP_DEPTH");
    check_reg('h034, sizes.active, "CAP_ACTIVE");
    check_reg(GX_REG_CHAIN_LIMIT, 64, "CHAIN_LIMIT");
    check_reg(GX_REG_CAP_NFA_BANKS, sizes.nfa_banks, "CAP_NFA_BANKS");
    check_reg(GX_REG_CTRL, 0, "CTRL");
    check_reg(GX_REG_DOC_LIMIT, 16777216, "DOC_LIMIT");
  endtask

  task power_up();
    reset_dut();
    wait_ready();
    check_identity();
  endtask

  // Set DRAIN and wait for DRAINED
  task drain();
    bit [31:0] status;
    int resp;
    int polls = 0;
    write_reg(GX_REG_CTRL, 3, GX_RESP_OKAY, "CTRL");
    do begin
      axil.read(GX_REG_STATUS, status, resp);
      if (++polls > 100000) $fatal(1, "STATUS.DRAINED never set");
    end while (!status[0]);
  endtask

  task enable();
    write_reg(GX_REG_CTRL, 1, GX_RESP_OKAY, "CTRL");
  endtask

  task set_doc_limit(int limit);
    write_reg(GX_REG_DOC_LIMIT, limit, GX_RESP_OKAY, "DOC_LIMIT");
    doc_limit = limit;
    model.doc_limit = limit;
  endtask

  // Compare a sample of entries read back with the image
  task verify_tables(int sample);
    for (int i = 0; i < sample; i++) begin
      gx_tbl_entry_t e = compiler.entries[$urandom_range(compiler.entries.size()-1)];
      bit [511:0] data;
      int resp;
      axil.read_entry(e.sel, e.addr, data, resp);
      if (resp != GX_RESP_OKAY || data !== e.data)
        scoreboard.note_failure(
            $sformatf(
            "table %0d entry %0d reads back differently (response %0d)", e.sel, e.addr, resp));
    end
  endtask

  // Compile and load a query set while drained, then enable
  task load_queries(gx_query queries[$], int verify_sample = 0);
    string err;
    int rejected;
    longint unsigned began = ctl.cycle;
    if (!compiler.compile(queries, err)) begin
      scoreboard.note_failure($sformatf(
                              "query set of %0d refused by the compiler: %s", queries.size(), err));
      return;
    end
    drain();
    axil.load_image(compiler.entries, rejected);
    if (rejected > 0)
      scoreboard.note_failure($sformatf("%0d table entries not answered OKAY", rejected));
    write_reg(GX_REG_START_STATE, compiler.start_state, GX_RESP_OKAY, "START_STATE");
    write_reg(GX_REG_ACCEPT_COUNT, compiler.accept_count, GX_RESP_OKAY, "ACCEPT_COUNT");
    if (verify_sample > 0) verify_tables(verify_sample);
    enable();
    image.load(compiler.entries, compiler.start_state, compiler.accept_count);
    if (image.errors.size() > 0)
      scoreboard.note_failure($sformatf("image check: %s", image.errors[0]));
    loaded = queries;
    model.set_queries(queries);
    coverage.sample_queries(queries);
    model.counter = compiler;
    scoreboard.set_queries(queries);
    $display(
        "[%0d] loaded %0d queries: %0d states, %0d transitions, longest chain %0d, %0d entries in %0d cycles",
        ctl.cycle, queries.size(), compiler.state_count, compiler.transition_count,
        compiler.longest_chain, compiler.entries.size(), ctl.cycle - began);
    $display("[%0d] %s", ctl.cycle, compiler.bank_summary());
  endtask

  function gx_doc_item send(gx_bytes_t doc, string label);
    gx_doc_item item = new();
    item.index = doc_count++;
    item.label = label;
    item.bytes = doc;
    item.expected = model.evaluate(doc);
    status_count[item.expected.status]++;

    // Ask the image simulator too where the tables decide the result
    if (item.expected.status == GX_OK ||
        (item.expected.status == GX_OVERFLOW && item.expected.field inside {5, 6})) begin
      gx_result again = image.run(doc);
      image_checked++;
      if (image.largest_set > largest_set) largest_set = image.largest_set;
      if (image.largest_entries > largest_entries) largest_entries = image.largest_entries;
      probes += image.probes;
      probe_buckets += image.probe_buckets;
      if (!item.expected.same_as(again) || image.errors.size() > 0)
        scoreboard.note_failure($sformatf(
                                "document %0d %s: model %s, image simulator %s%s\n  document: %s",
                                item.index,
                                label,
                                item.expected.to_string(),
                                again.to_string(),
                                image.errors.size() > 0 ? {", ", image.errors[0]} : "",
                                gx_excerpt(
                                    doc, 200
                                )
                                ));
    end
    scoreboard.expect_doc(item);
    driver.queue_doc(item);
    return item;
  endfunction

  // Wait until every queued document has its result
  task wait_results();
    while (scoreboard.outstanding() > 0 || !driver.idle()) @(posedge ctl.clk);
  endtask

  // Final line of every test
  function void finish();
    $display(
        "expected results: %0d OK, %0d MALFORMED, %0d OVERFLOW; %0d checked against the image simulator",
        status_count[GX_OK], status_count[GX_MALFORMED], status_count[GX_OVERFLOW], image_checked);
    if (image_checked > 0)
      $display(
          "tables: largest active set %0d, most active-state entries %0d, %.2f buckets per probe",
          largest_set,
          largest_entries,
          probes > 0 ? real'(probe_buckets) / real'(probes) : 0.0
      );
    $display("%0d result packets, %0d table entries written", monitor.packets,
             axil.entries_written);
    if (scoreboard.outstanding() > 0)
      scoreboard.note_failure($sformatf("%0d documents without a result", scoreboard.outstanding()
                              ));
    // Exit non-zero on a miss too, with a message of its own that the runner tells apart
    if (scoreboard.failed > 0) $error("%0d checks failed", scoreboard.failed);
    else if (scoreboard.miss_total > 0)
      $error("customer targets missed, no check failed (%0d misses)", scoreboard.miss_total);
    scoreboard.summary();
  endfunction
endclass
