// Control, drain, counter and reset tests

class gx_tests_ctl;
  gx_env env;
  int sweep_limit;

  // Port events since the last reset, kept by watch_ports
  bit in_reset;
  bit ready_seen;
  bit early_reported;
  longint unsigned release_cycle;
  longint unsigned ready_cycle;
  longint unsigned first_in_cycle;
  longint unsigned docs_started;
  longint unsigned docs_ended;
  longint unsigned bytes_in;
  longint unsigned packets_out;
  longint unsigned words_out;
  bit in_doc;
  bit in_packet;
  int packet_words;

  // AXI4-Lite cycles with the address offered ahead of the data or after it, or a response
  // held back
  bit address_taken;
  bit data_taken;
  longint unsigned address_alone;
  longint unsigned data_alone;
  longint unsigned response_held;

  // Document starts while DRAIN holds the input
  bit drain_watch;
  longint unsigned drain_from;
  int starts_in_drain;

  // Expected counter values, from the model's results of every document sent
  longint unsigned count_docs;
  longint unsigned count_status[3];
  longint unsigned count_code[3][16];
  longint unsigned count_bytes;
  longint unsigned count_matches;
  longint unsigned count_rejected;

  function new(gx_env env);
    this.env = env;
`ifdef GX_BUILD_LARGE_PNR
    sweep_limit = 2048;
`else
    sweep_limit = env.small_build ? 2048 : 16384;
`endif
    ready_seen = 1;
  endfunction

  static task dispatch(gx_env env, string name);
    gx_tests_ctl tests = new(env);
    tests.run(name);
  endtask

  function int arg(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  task run(string name);
    fork
      watch_ports();
    join_none
    case (name)
      "drain": drain_test();
      "reset": reset_test();
      "reset_table": reset_table_test();
      "random_init": random_init_test();
      "counters": counters_test();
      "seq_wrap": seq_wrap_test();
      "axil_bp": axil_bp_test();
      default: env.scoreboard.note_failure($sformatf("no test named %s", name));
    endcase
  endtask

  function void fail(string text);
    env.scoreboard.note_failure(text);
  endfunction

  // Track handshakes at the ports, and check that nothing but AXI4-Lite stalls before READY
  task watch_ports();
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n !== 1'b1) begin
        in_reset = 1;
        ready_seen = 0;
        address_taken = 0;
        data_taken = 0;
        early_reported = 0;
        first_in_cycle = 0;
        docs_started = 0;
        docs_ended = 0;
        bytes_in = 0;
        packets_out = 0;
        words_out = 0;
        in_doc = 0;
        in_packet = 0;
        packet_words = 0;
      end else begin
        if (in_reset) release_cycle = env.ctl.cycle;
        in_reset = 0;
        if (!ready_seen && (env.axil_vif.awready === 1'b1 || env.axil_vif.wready === 1'b1 ||
                            env.axil_vif.arready === 1'b1)) begin
          ready_seen  = 1;
          ready_cycle = env.ctl.cycle;
        end
        if (!ready_seen && !early_reported &&
            (env.driver.vif.tready === 1'b1 || env.monitor.vif.tvalid === 1'b1 ||
             env.axil_vif.bvalid === 1'b1 || env.axil_vif.rvalid === 1'b1)) begin
          fail($sformatf(
               "a stream ready or a valid is high %0d cycles after the release, before READY",
               env.ctl.cycle - release_cycle
               ));
          early_reported = 1;
        end
        if (env.axil_vif.awvalid === 1'b1 && env.axil_vif.wvalid !== 1'b1 && !data_taken)
          address_alone++;
        if (env.axil_vif.wvalid === 1'b1 && env.axil_vif.awvalid !== 1'b1 && !address_taken)
          data_alone++;
        if (env.axil_vif.awvalid === 1'b1 && env.axil_vif.awready === 1'b1) address_taken = 1;
        if (env.axil_vif.wvalid === 1'b1 && env.axil_vif.wready === 1'b1) data_taken = 1;
        if (env.axil_vif.bvalid === 1'b1 && env.axil_vif.bready === 1'b1) begin
          address_taken = 0;
          data_taken = 0;
        end
        if ((env.axil_vif.bvalid === 1'b1 && env.axil_vif.bready !== 1'b1) ||
            (env.axil_vif.rvalid === 1'b1 && env.axil_vif.rready !== 1'b1))
          response_held++;
        if (env.driver.vif.tvalid === 1'b1 && env.driver.vif.tready === 1'b1) begin
          if (first_in_cycle == 0) first_in_cycle = env.ctl.cycle;
          if (!in_doc) begin
            docs_started++;
            if (drain_watch && env.ctl.cycle > drain_from) starts_in_drain++;
          end
          bytes_in += $countones(env.driver.vif.tkeep);
          in_doc = env.driver.vif.tlast !== 1'b1;
          if (!in_doc) docs_ended++;
        end
        if (env.monitor.vif.tvalid === 1'b1 && env.monitor.vif.tready === 1'b1) begin
          words_out++;
          packet_words++;
          in_packet = env.monitor.vif.tlast !== 1'b1;
          if (!in_packet) begin
            packets_out++;
            packet_words = 0;
          end
        end
      end
    end
  endtask

  // Queue one document and count what the counters should see
  function gx_doc_item send(gx_bytes_t doc, string label);
    gx_doc_item item = env.send(doc, label);
    tally(item);
    return item;
  endfunction

  function void tally(gx_doc_item item);
    count_docs++;
    count_status[item.expected.status]++;
    if (item.expected.status != GX_OK) count_code[item.expected.status][item.expected.field]++;
    else count_matches += item.expected.ids.size();
    count_bytes += item.bytes.size();
  endfunction

  function void parse_set(string paths[$], int first_id, inout gx_query queries[$]);
    foreach (paths[i]) begin
      gx_query q;
      string   err;
      if (!gx_parse_query(paths[i], first_id + i, q, err)) $fatal(1, "query %s: %s", paths[i], err);
      queries.push_back(q);
    end
  endfunction

  // Queries //c0 to //c<n-1>, which a wide document matches all at once
  function void add_wide_queries(int n, inout gx_query queries[$]);
    string paths[$];
    for (int k = 0; k < n; k++) paths.push_back($sformatf("//c%0d", k));
    parse_set(paths, queries.size(), queries);
  endfunction

  function gx_bytes_t wide_doc(int n, int repeats);
    string text = "<w>";
    repeat (repeats) for (int k = 0; k < n; k++) text = {text, $sformatf("<c%0d t='%0d'/>", k, k)};
    text = {text, "</w>"};
    return gx_string_bytes(text);
  endfunction

  // Random documents and a query set drawn from them, wide queries added
  function void draw_set(int count, int wide, output gx_bytes_t docs[$],
                         output gx_query queries[$]);
    docs.delete();
    for (int i = 0; i < 30; i++) docs.push_back(env.docgen.random_doc(6, 30));
    env.querygen.from_docs(docs, count, 20, 20, 20, queries);
    add_wide_queries(wide, queries);
  endfunction

  task send_random(int count, string label);
    for (int i = 0; i < count; i++)
      void'(send(env.docgen.random_doc(6, 30), $sformatf("%s %0d", label, i)));
  endtask

  task check_random(int count, string label);
    send_random(count, label);
    env.wait_results();
    $display("[%0d] %s: %0d documents, %0d passed, %0d failed so far", env.ctl.cycle, label, count,
             env.scoreboard.passed, env.scoreboard.failed);
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge env.ctl.clk);
  endtask

  task read_status(output bit [31:0] status);
    int resp;
    env.axil.read(GX_REG_STATUS, status, resp);
    if (resp != GX_RESP_OKAY) fail($sformatf("STATUS read got response %0d", resp));
  endtask

  task wait_drained();
    bit [31:0] status;
    int polls = 0;
    do begin
      read_status(status);
      if (++polls > 100000) $fatal(1, "STATUS.DRAINED never set");
    end while (!status[0]);
  endtask

  // Set DRAIN in the middle of the stream and check DRAINED against the ports
  task drain_and_check(string label);
    bit [31:0] status;
    int polls = 0;
    int undrained = 0;
    longint unsigned docs_at_drain;
    env.write_reg(GX_REG_CTRL, 3, GX_RESP_OKAY, "CTRL");
    drain_from = env.ctl.cycle;
    docs_at_drain = docs_started;
    starts_in_drain = 0;
    drain_watch = 1;
    do begin
      read_status(status);
      if (status[2]) fail($sformatf("%s: STATUS.ACCEPTING set with DRAIN", label));
      if (!status[1]) fail($sformatf("%s: STATUS.READY clear", label));
      if (status[0]) begin
        if (in_doc || docs_started != docs_ended)
          fail($sformatf("%s: DRAINED while a document is partly accepted", label));
        if (in_packet || packets_out != docs_ended)
          fail($sformatf(
               "%s: DRAINED with %0d of %0d results out%s",
               label,
               packets_out,
               docs_ended,
               in_packet ? ", one packet part way" : ""
               ));
      end else begin
        undrained++;
      end
      if (++polls > 100000) $fatal(1, "STATUS.DRAINED never set");
    end while (!status[0]);

    // Hold DRAIN with the next document offered
    wait_cycles(500);
    read_status(status);
    if (!status[0]) fail($sformatf("%s: DRAINED fell while DRAIN held", label));
    if (!env.driver.busy) fail($sformatf("%s: no document was held at the input", label));
    $display(
        "[%0d] %s: DRAINED after %0d reads with it clear, %0d documents started before, %0d queued",
        env.ctl.cycle, label, undrained, docs_at_drain, env.scoreboard.outstanding());
  endtask

  // Load a new set while drained, then clear DRAIN; documents held at the input get the new set
  task update_tables(gx_query queries[$], string label);
    string err;
    int rejected;
    int changed = 0;
    if (!env.compiler.compile(queries, err))
      $fatal(1, "query set refused by the compiler: %s", err);
    env.axil.load_image(env.compiler.entries, rejected);
    if (rejected > 0) fail($sformatf("%s: %0d table entries not answered OKAY", label, rejected));
    env.write_reg(GX_REG_START_STATE, env.compiler.start_state, GX_RESP_OKAY, "START_STATE");
    env.write_reg(GX_REG_ACCEPT_COUNT, env.compiler.accept_count, GX_RESP_OKAY, "ACCEPT_COUNT");
    if (starts_in_drain > 0)
      fail($sformatf("%s: %0d documents started while DRAIN was set", label, starts_in_drain));
    drain_watch = 0;

    env.image.load(env.compiler.entries, env.compiler.start_state, env.compiler.accept_count);
    if (env.image.errors.size() > 0) fail($sformatf("image check: %s", env.image.errors[0]));
    env.loaded = queries;
    env.model.set_queries(queries);
    env.model.counter = env.compiler;
    env.scoreboard.set_queries(queries);

    // Expect the new set for the documents not yet started
    foreach (env.scoreboard.expected[i]) begin
      gx_doc_item item = env.scoreboard.expected[i];
      gx_result   now = env.model.evaluate(item.bytes);
      if (!now.same_as(item.expected)) changed++;
      count_status[item.expected.status]--;
      if (item.expected.status == GX_OK) count_matches -= item.expected.ids.size();
      else count_code[item.expected.status][item.expected.field]--;
      item.expected = now;
      count_status[now.status]++;
      if (now.status == GX_OK) count_matches += now.ids.size();
      else count_code[now.status][now.field]++;
    end
    env.write_reg(GX_REG_CTRL, 1, GX_RESP_OKAY, "CTRL");
    $display("[%0d] %s: %0d queries loaded, %0d held documents now expect a different result",
             env.ctl.cycle, label, queries.size(), changed);
  endtask

  task drain_test();
    gx_bytes_t docs[$];
    gx_query sets[2][$];
    int per_round = arg("GX_DOCS", 40);
    int rounds = arg("GX_ROUNDS", 3);
    int query_count = env.small_build ? 96 : 256;
    for (int s = 0; s < 2; s++) begin
      gx_query q[$];
      draw_set(query_count, s == 0 ? 16 : 0, docs, q);
      sets[s] = q;
    end
    env.load_queries(sets[0]);
    env.driver.set_stimulus(20, 20, 5, 10);
    env.monitor.backpressure_percent = 60;

    for (int round = 0; round < rounds; round++) begin
      longint unsigned base = docs_started;
      send_random(per_round, $sformatf("round %0d", round));
      while (docs_started < base + per_round / 3) @(posedge env.ctl.clk);
      drain_and_check($sformatf("round %0d", round));
      update_tables(sets[(round+1)%2], $sformatf("round %0d", round));
      env.wait_results();
      $display("[%0d] round %0d: %0d passed, %0d failed so far", env.ctl.cycle, round,
               env.scoreboard.passed, env.scoreboard.failed);
    end
    env.load_queries(sets[0]);
    check_random(per_round, "after the updates");
    enable_cleared_in_document();
    stop_with_result_owed(1, "DRAIN with a result owed");
    stop_with_result_owed(0, "ENABLE cleared with a result owed");
  endtask

  // Wait until every queued document is fully accepted and a result is offered and held
  task wait_result_offered(string label, output bit offered);
    offered = 0;
    repeat (100000) begin
      @(posedge env.ctl.clk);
      if (env.driver.idle() && !in_doc && env.monitor.vif.tvalid === 1'b1) begin
        offered = 1;
        break;
      end
    end
    if (!offered) fail($sformatf("%s: no result offered at the output", label));
  endtask

  // Set DRAIN or clear ENABLE between documents while the output holds a result back. The
  // document queued next must wait for ENABLE, and DRAINED must wait for the held result.
  task stop_with_result_owed(bit drain, string label);
    bit [31:0] status;
    bit offered;
    longint unsigned held_from;
    longint unsigned packets_before;
    env.wait_results();
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 100;
    packets_before = packets_out;
    void'(send(wide_doc(16, 1), {label, ", result held"}));
    wait_result_offered(label, offered);
    if (!offered) begin
      env.monitor.backpressure_percent = 0;
      return;
    end
    held_from = env.ctl.cycle;
    env.write_reg(GX_REG_CTRL, drain ? 3 : 0, GX_RESP_OKAY, "CTRL");
    drain_from = env.ctl.cycle;
    starts_in_drain = 0;
    drain_watch = 1;
    void'(send(wide_doc(16, 1), {label, ", queued behind"}));

    // Hold the result for more than 64 cycles and check that DRAINED stays clear
    while (env.ctl.cycle < held_from + 100) begin
      read_status(status);
      if (status[0]) fail($sformatf("%s: DRAINED set with a result held at the output", label));
      if (status[2]) fail($sformatf("%s: ACCEPTING set after the CTRL write", label));
    end
    if (packets_out != packets_before || in_packet)
      fail($sformatf("%s: result words taken while tready was low", label));

    // Release the output; DRAINED follows the last result, and the next document waits
    env.monitor.backpressure_percent = 0;
    while (packets_out == packets_before) @(posedge env.ctl.clk);
    wait_drained();
    if (in_packet || packets_out != docs_ended)
      fail($sformatf("%s: DRAINED with %0d of %0d results out", label, packets_out, docs_ended));
    wait_cycles(100);
    if (starts_in_drain > 0 || docs_started != docs_ended)
      fail($sformatf("%s: the queued document started before ENABLE", label));
    drain_watch = 0;
    $display("[%0d] %s: result held for %0d cycles, DRAINED after it left", env.ctl.cycle, label,
             env.ctl.cycle - held_from);
    env.enable();
    env.wait_results();
  endtask

  // Clear ENABLE inside a document and try table writes: they must be refused and change nothing
  task enable_cleared_in_document();
    gx_tbl_entry_t originals[$];
    gx_tbl_entry_t header;
    gx_tbl_entry_t bucket;
    bit have_bucket = 0;
    bit [511:0] data;
    bit [31:0] rejected_before;
    bit [31:0] rejected_after;
    int resp;
    bit still_inside;
    gx_query queries[$];
    gx_bytes_t docs[$];
    longint unsigned sent_before = env.driver.bytes_sent;

    // Pick the start state's header and the first used transition bucket of its bank
    draw_set(env.small_build ? 64 : 128, 32, docs, queries);
    env.load_queries(queries);
    foreach (env.compiler.entries[i]) begin
      gx_tbl_entry_t e = env.compiler.entries[i];
      int bank = env.sizes.bank_of(env.compiler.start_state);
      if (e.sel == GX_SEL_HDR && e.addr == env.compiler.start_state) header = e;
      else if (e.sel == GX_SEL_TRANS && e.addr / env.sizes.trans_buckets == bank && e.data != 0 &&
               !have_bucket) begin
        bucket = e;
        have_bucket = 1;
      end
    end
    originals = '{header, bucket};
    if (!have_bucket || header.data == 0) $fatal(1, "no header or transition bucket to overwrite");

    env.driver.set_stimulus(0, 60, 0, 0);
    env.monitor.backpressure_percent = 0;
    void'(send(wide_doc(32, 12), "wide document with ENABLE cleared"));
    while (env.driver.bytes_sent < sent_before + 64) @(posedge env.ctl.clk);
    env.write_reg(GX_REG_CTRL, 0, GX_RESP_OKAY, "CTRL");
    read_counter('h11C, rejected_before);
    foreach (originals[i]) begin
      gx_tbl_entry_t harmful = originals[i];
      harmful.data = '0;
      env.axil.write_entry(harmful, resp);
      count_rejected++;
      if (resp != GX_RESP_SLVERR)
        fail($sformatf(
             "write of table %0d with ENABLE cleared inside a document got response %0d",
             harmful.sel,
             resp
             ));
    end
    still_inside = in_doc;
    read_counter('h11C, rejected_after);
    if (rejected_after != rejected_before + 2)
      fail($sformatf(
           "CNT_REJECTED went from %0d to %0d on two refused table writes",
           rejected_before,
           rejected_after
           ));
    if (!still_inside) fail("the wide document ended before the table writes were answered");
    env.wait_results();
    env.driver.set_stimulus(0, 0, 0, 0);

    // Check that both entries read back unchanged once drained
    wait_drained();
    foreach (originals[i]) begin
      env.axil.read_entry(originals[i].sel, originals[i].addr, data, resp);
      if (resp != GX_RESP_OKAY || data !== originals[i].data)
        fail($sformatf(
             "table %0d entry %0d reads back changed after the refused write (response %0d)",
             originals[i].sel,
             originals[i].addr,
             resp
             ));
    end
    env.enable();
    void'(send(wide_doc(32, 1), "wide document after ENABLE"));
    check_random(20, "after ENABLE");
  endtask

  task read_counter(int addr, output bit [31:0] value);
    int resp;
    env.axil.read(addr, value, resp);
    if (resp != GX_RESP_OKAY) fail($sformatf("read of 0x%03h got response %0d", addr, resp));
  endtask

  // Pulse rst_n; the driver and the monitor drop their partial document and packet, and the
  // testbench forgets every expectation. Assert it at a falling edge, because the unit checkers'
  // reset properties sample the handshake of the same rising edge against the new rst_n.
  task reset_block(string label);
    @(negedge env.ctl.clk);
    $display("[%0d] %s: reset, %0d documents started, %0d results out, packet words %0d",
             env.ctl.cycle, label, docs_started, packets_out, packet_words);
    env.ctl.rst_n <= 1'b0;
    env.driver.idle_bus();
    env.axil.idle_bus();
    @(posedge env.ctl.clk);
    env.scoreboard.restart();
    wait_cycles(9);
    env.ctl.rst_n <= 1'b1;
    @(posedge env.ctl.clk);
    env.axil.forget_stage();
    env.doc_limit = 16777216;
    env.model.doc_limit = 16777216;
  endtask

  // Check the sweep time once an AXI4-Lite ready was seen
  function void check_sweep(string label);
    if (!ready_seen) begin
      fail($sformatf("%s: no AXI4-Lite ready after the release", label));
      return;
    end
    $display("[%0d] %s: READY %0d cycles after the release", env.ctl.cycle, label,
             ready_cycle - release_cycle);
    // Allow four cycles for the reset synchronizer ahead of the sweep
    if (ready_cycle - release_cycle > sweep_limit + 4)
      fail($sformatf(
           "%s: READY %0d cycles after the release, limit %0d",
           label,
           ready_cycle - release_cycle,
           sweep_limit
           ));
  endfunction

  // Write the image registers again after a reset. A refused START_STATE write is reported,
  // then repeated once DRAINED is set, so the documents that follow are still checked.
  task write_image_registers(int start_resp, string label);
    if (start_resp != GX_RESP_OKAY) begin
      fail($sformatf("%s: START_STATE write right after READY got response %0d", label, start_resp
           ));
      wait_drained();
      $display("[%0d] %s: DRAINED read set %0d cycles after READY", env.ctl.cycle, label,
               env.ctl.cycle - ready_cycle);
      env.write_reg(GX_REG_START_STATE, env.compiler.start_state, GX_RESP_OKAY, "START_STATE");
    end
    env.write_reg(GX_REG_ACCEPT_COUNT, env.compiler.accept_count, GX_RESP_OKAY, "ACCEPT_COUNT");
    env.write_reg(GX_REG_SPREAD_FIRST, env.compiler.spread_first, GX_RESP_OKAY, "SPREAD_FIRST");
  endtask

  // Offer a write and a read of TBL_ADDR and a document in the first cycle after the release
  task recover_at_release(gx_bytes_t doc, string label);
    bit [31:0] value;
    int write_resp;
    int read_resp;
    int resp;
    longint unsigned write_done;
    longint unsigned read_done;
    longint unsigned enable_offered;
    int address = $urandom_range(16'hFFFF, 1);
    void'(send(doc, {label, ", offered at the release"}));
    fork
      begin
        env.axil.write(GX_REG_TBL_ADDR, address, write_resp);
        write_done = env.ctl.cycle;
      end
      begin
        env.axil.read(GX_REG_TBL_ADDR, value, read_resp);
        read_done = env.ctl.cycle;
      end
    join
    check_sweep(label);
    if (write_resp != GX_RESP_OKAY || read_resp != GX_RESP_OKAY)
      fail($sformatf(
           "%s: TBL_ADDR write response %0d, read response %0d", label, write_resp, read_resp));
    if (value != address || write_done > read_done)
      fail($sformatf(
           "%s: the read waiting with the write was served first (read 0x%0h, written 0x%0h)",
           label,
           value,
           address
           ));
    env.axil.write(GX_REG_START_STATE, env.compiler.start_state, resp);
    write_image_registers(resp, label);
    enable_offered = env.ctl.cycle;
    env.enable();
    env.wait_results();
    if (first_in_cycle <= enable_offered)
      fail($sformatf(
           "%s: input beat taken at cycle %0d, before ENABLE was written at %0d",
           label,
           first_in_cycle,
           enable_offered
           ));
  endtask

  // Find READY with a read offered at the release, then offer a write and a document at once
  task recover_at_ready(gx_bytes_t doc, string label);
    bit [31:0] status;
    int resp;
    longint unsigned offered;
    longint unsigned taken;
    longint unsigned enable_offered;
    fork
      read_status(status);
      begin
        do
        @(posedge env.ctl.clk);
        while (!(env.axil_vif.arvalid === 1'b1 && env.axil_vif.arready === 1'b1));
        offered = env.ctl.cycle;
        void'(send(doc, {label, ", offered at READY"}));
        env.axil.write(GX_REG_START_STATE, env.compiler.start_state, resp);
        taken = env.ctl.cycle;
      end
    join
    check_sweep(label);
    if (status[2:0] != 3'b011)
      fail($sformatf("%s: STATUS 0x%0h at READY, expected READY and DRAINED", label, status));
    $display("[%0d] %s: write offered at READY answered after %0d cycles", env.ctl.cycle, label,
             taken - offered);
    if (taken - offered > 16)
      fail($sformatf("%s: write offered at READY took %0d cycles", label, taken - offered));
    write_image_registers(resp, label);
    enable_offered = env.ctl.cycle;
    env.enable();
    env.wait_results();
    if (first_in_cycle <= enable_offered)
      fail($sformatf(
           "%s: input beat taken at cycle %0d, before ENABLE was written at %0d",
           label,
           first_in_cycle,
           enable_offered
           ));
  endtask

  // Check that the results since the reset are exactly those of the documents sent since
  task check_since_reset(int docs, string label);
    if (packets_out != docs || in_packet)
      fail($sformatf(
           "%s: %0d result packets since the reset for %0d documents", label, packets_out, docs));
    env.check_reg(GX_REG_CNT_DOCS, docs, {"CNT_DOCS since the ", label});
    env.check_reg('h110, 32'(bytes_in), {"CNT_BYTES since the ", label});
  endtask

  // Hold the output back and reset once the header and two ID words are out
  task reset_in_packet(gx_bytes_t doc, string label);
    env.wait_results();
    env.monitor.backpressure_percent = 90;
    void'(send(doc, {label, ", cut by reset"}));
    repeat (100000) begin
      if (in_packet && packet_words >= 3) break;
      @(posedge env.ctl.clk);
    end
    if (!(in_packet && packet_words >= 3)) $fatal(1, "%s: no result packet to cut", label);
    reset_block(label);
    env.monitor.backpressure_percent = 20;
  endtask

  task reset_test();
    gx_bytes_t docs[$];
    gx_query set_a[$];
    gx_query set_b[$];
    gx_bytes_t long_doc = wide_doc(48, 20);
    int checked = arg("GX_DOCS", 30);
    draw_set(env.small_build ? 96 : 256, 48, docs, set_a);
    draw_set(env.small_build ? 96 : 256, 8, docs, set_b);
    env.load_queries(set_a);
    env.driver.set_stimulus(20, 10, 5, 10);
    env.monitor.backpressure_percent = 20;
    check_random(checked, "before the resets");

    // Reset in the middle of a document, with more queued behind it
    env.driver.set_stimulus(0, 50, 0, 0);
    void'(send(long_doc, "long document, cut by reset"));
    send_random(3, "queued behind the long document");
    while (!(env.driver.busy && env.driver.current_sent >= 100)) @(posedge env.ctl.clk);
    if (!in_doc) fail("document reset: no document partly accepted");
    reset_block("document reset");
    env.driver.set_stimulus(20, 10, 5, 10);
    recover_at_release(wide_doc(48, 1), "document reset");
    check_random(checked, "after the document reset");
    check_since_reset(checked + 1, "document reset");

    // Reset in the middle of a result packet
    reset_in_packet(wide_doc(48, 1), "packet reset");
    recover_at_ready(wide_doc(48, 1), "packet reset");
    check_random(checked, "after the packet reset");
    check_since_reset(checked + 1, "packet reset");

    // Reset in the middle of a table load, then load the whole image again
    reset_in_table_load(set_b, "table load reset");
    env.wait_ready();
    check_sweep("table load reset");
    wait_drained();
    env.check_reg(GX_REG_CTRL, 0, "CTRL after reset");
    env.check_reg(GX_REG_START_STATE, 0, "START_STATE after reset");
    env.check_reg(GX_REG_ACCEPT_COUNT, 0, "ACCEPT_COUNT after reset");
    env.check_reg(GX_REG_DOC_LIMIT, 16777216, "DOC_LIMIT after reset");
    env.check_reg(GX_REG_CNT_DOCS, 0, "CNT_DOCS after reset");
    env.check_reg('h110, 0, "CNT_BYTES after reset");
    env.axil.written.delete();
    env.load_queries(set_b, 64);
    wait_cycles(200);
    if (words_out != 0) fail("table load reset: result words out with no document sent");
    void'(send(wide_doc(48, 1), "wide document after the table load reset"));
    check_random(checked, "after the table load reset");
    check_since_reset(checked + 1, "table load reset");

    // Reset with the input idle and a result owed
    env.load_queries(set_a);
    reset_with_result_owed("owed result reset");
    recover_at_ready(wide_doc(48, 1), "owed result reset");
    check_random(checked, "after the owed result reset");
    check_since_reset(checked + 1, "owed result reset");

    // Reset with a document and a result packet both part way
    reset_in_both_streams(long_doc, "two-stream reset");
    recover_at_ready(wide_doc(48, 1), "two-stream reset");
    check_random(checked, "after the two-stream reset");
    check_since_reset(checked + 1, "two-stream reset");

    // Reset with a document part way and an earlier result owed
    reset_doc_with_result_owed(long_doc, "owed result and document reset");
    recover_at_ready(wide_doc(48, 1), "owed result and document reset");
    check_random(checked, "after the owed result and document reset");
    check_since_reset(checked + 1, "owed result and document reset");
  endtask

  // Hold a finished document's result back, then reset while the next document is partly in
  task reset_doc_with_result_owed(gx_bytes_t doc, string label);
    bit offered;
    env.wait_results();
    env.driver.set_stimulus(0, 50, 0, 0);
    env.monitor.backpressure_percent = 100;
    void'(send(wide_doc(48, 1), {label, ", result owed"}));
    wait_result_offered(label, offered);
    if (!offered) $fatal(1, "%s: no result to hold", label);
    void'(send(doc, {label, ", document cut"}));
    repeat (100000) begin
      if (env.driver.busy && env.driver.current_sent >= 100) break;
      @(posedge env.ctl.clk);
    end
    if (!in_doc || in_packet) $fatal(1, "%s: no document part way with the result held", label);
    reset_block(label);
    env.driver.set_stimulus(20, 10, 5, 10);
    env.monitor.backpressure_percent = 20;
  endtask

  // Hold the output back and reset once a document is fully in and its result is offered
  task reset_with_result_owed(string label);
    bit offered;
    longint unsigned packets_before;
    env.wait_results();
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 100;
    packets_before = packets_out;
    void'(send(wide_doc(48, 1), {label, ", result owed"}));
    wait_result_offered(label, offered);
    if (!offered) $fatal(1, "%s: no result to hold", label);
    wait_cycles(20);
    if (packets_out != packets_before || in_packet)
      fail($sformatf("%s: result words taken while tready was low", label));
    reset_block(label);
    env.driver.set_stimulus(20, 10, 5, 10);
    env.monitor.backpressure_percent = 20;
  endtask

  // Let two words of a result out, then reset while the next document is partly accepted
  task reset_in_both_streams(gx_bytes_t doc, string label);
    longint unsigned ended_before;
    env.wait_results();
    env.driver.set_stimulus(0, 50, 0, 0);
    env.monitor.backpressure_percent = 100;
    ended_before = docs_ended;
    void'(send(wide_doc(48, 1), {label, ", packet cut"}));
    void'(send(doc, {label, ", document cut"}));
    repeat (100000) begin
      if (env.monitor.vif.tvalid === 1'b1) break;
      @(posedge env.ctl.clk);
    end
    env.monitor.backpressure_percent = 0;
    repeat (100000) begin
      if (in_packet && packet_words >= 2) break;
      @(posedge env.ctl.clk);
    end
    env.monitor.backpressure_percent = 100;
    repeat (100000) begin
      if (in_packet && in_doc && docs_ended > ended_before) break;
      @(posedge env.ctl.clk);
    end
    if (!(in_packet && in_doc && docs_ended > ended_before))
      $fatal(1, "%s: no packet and document part way together", label);
    reset_block(label);
    env.driver.set_stimulus(20, 10, 5, 10);
    env.monitor.backpressure_percent = 20;
  endtask

  // Write half of an image, then reset while a table write waits for its response
  task reset_in_table_load(gx_query queries[$], string label);
    string err;
    int resp;
    int half;
    bit address_done = 0;
    bit data_done = 0;
    gx_tbl_entry_t cut;
    env.wait_results();
    env.drain();
    env.set_doc_limit(1000);
    if (!env.compiler.compile(queries, err))
      $fatal(1, "query set refused by the compiler: %s", err);
    half = env.compiler.entries.size() / 2;
    for (int i = 0; i < half; i++) begin
      env.axil.write_entry(env.compiler.entries[i], resp);
      if (resp != GX_RESP_OKAY) fail($sformatf("%s: table write got response %0d", label, resp));
    end

    // Stage the next entry and issue its command without taking the response
    cut = env.compiler.entries[half];
    for (int w = 0; w < 16; w++)
      env.write_reg(GX_REG_TBL_DATA + 4 * w, cut.data[32*w+:32], GX_RESP_OKAY, "TBL_DATA");
    env.write_reg(GX_REG_TBL_ADDR, cut.addr, GX_RESP_OKAY, "TBL_ADDR");
    env.write_reg(GX_REG_TBL_SEL, cut.sel, GX_RESP_OKAY, "TBL_SEL");
    env.axil_vif.awaddr  <= GX_REG_TBL_CMD;
    env.axil_vif.awvalid <= 1'b1;
    env.axil_vif.wdata   <= 32'd1;
    env.axil_vif.wstrb   <= 4'hF;
    env.axil_vif.wvalid  <= 1'b1;
    env.axil_vif.bready  <= 1'b0;
    while (!(address_done && data_done)) begin
      @(posedge env.ctl.clk);
      if (env.axil_vif.awvalid === 1'b1 && env.axil_vif.awready === 1'b1) begin
        address_done = 1;
        env.axil_vif.awvalid <= 1'b0;
      end
      if (env.axil_vif.wvalid === 1'b1 && env.axil_vif.wready === 1'b1) begin
        data_done = 1;
        env.axil_vif.wvalid <= 1'b0;
      end
    end
    $display("[%0d] %s: %0d of %0d entries written, command of entry %0d taken", env.ctl.cycle,
             label, half, env.compiler.entries.size(), half);
    reset_block(label);
  endtask

  // Image contents by select and address, for reading entries back after a reset
  bit [511:0] image_entry[longint];
  int image_addrs[int][$];
  int image_selects[$];
  int command_cycles[int];
  realtime clock_period;

  // Figures of the resets during table writes
  int resets_in_request;
  int resets_answered;
  int resets_at_offset[int];
  int entries_old;
  int entries_new;
  int entries_compared;

  function longint entry_key(int sel, int addr);
    return (longint'(sel) << 32) | longint'(addr);
  endfunction

  function void index_image();
    image_entry.delete();
    image_addrs.delete();
    image_selects.delete();
    foreach (env.compiler.entries[i]) begin
      gx_tbl_entry_t e = env.compiler.entries[i];
      longint key = entry_key(e.sel, e.addr);
      if (e.sel == GX_SEL_REGISTER) continue;
      if (!image_addrs.exists(e.sel)) image_selects.push_back(e.sel);
      if (!image_entry.exists(key)) image_addrs[e.sel].push_back(e.addr);
      image_entry[key] = e.data;
    end
    image_selects.sort();
  endfunction

  // A value of the same table that differs from want: another entry's, or want with its valid
  // bit flipped
  function bit [511:0] other_value(int sel, bit [511:0] want);
    repeat (20) begin
      int addr = image_addrs[sel][$urandom_range(image_addrs[sel].size() - 1)];
      if (image_entry[entry_key(sel, addr)] != want) return image_entry[entry_key(sel, addr)];
    end
    return want ^ 512'd1;
  endfunction

  // Cycles from the TBL_CMD handshake to the write response, rewriting an entry unchanged
  task time_command(int sel, int addr, output int cycles);
    gx_tbl_entry_t e;
    longint unsigned taken = 0;
    int resp;
    e.sel  = sel;
    e.addr = addr;
    e.data = image_entry[entry_key(sel, addr)];
    for (int w = 0; w < 16; w++)
      env.write_reg(GX_REG_TBL_DATA + 4 * w, e.data[32*w+:32], GX_RESP_OKAY, "TBL_DATA");
    env.write_reg(GX_REG_TBL_ADDR, addr, GX_RESP_OKAY, "TBL_ADDR");
    env.write_reg(GX_REG_TBL_SEL, sel, GX_RESP_OKAY, "TBL_SEL");
    env.axil.forget_stage();
    fork
      env.axil.write(GX_REG_TBL_CMD, 1, resp);
      begin
        do @(posedge env.ctl.clk);
        while (!(env.axil_vif.awvalid === 1'b1 && env.axil_vif.awready === 1'b1));
        taken = env.ctl.cycle;
      end
    join
    cycles = int'(env.ctl.cycle - taken);
    if (resp != GX_RESP_OKAY)
      fail($sformatf("write of table %0d entry %0d got response %0d", sel, addr, resp));
  endtask

  // Entries to read back after a reset that cut a write of (sel, addr): the same address in every
  // table, the address with some of its bits cleared, the neighbours and a few others
  function void pick_neighbours(int sel, int addr, output longint keys[$]);
    bit taken[longint];
    keys.delete();
    foreach (image_selects[i]) begin
      int s = image_selects[i];
      int candidates[$];
      candidates.push_back(addr);
      candidates.push_back(0);
      candidates.push_back(image_addrs[s][0]);
      repeat (2) candidates.push_back(addr & $urandom_range(16'hFFFF));
      repeat (2) candidates.push_back(image_addrs[s][$urandom_range(image_addrs[s].size() - 1)]);
      if (s == sel) begin
        candidates.push_back(addr - 1);
        candidates.push_back(addr + 1);
      end
      foreach (candidates[c]) begin
        longint key = entry_key(s, candidates[c]);
        if (candidates[c] < 0 || !image_entry.exists(key) || taken.exists(key)) continue;
        if (s == sel && candidates[c] == addr) continue;
        taken[key] = 1;
        keys.push_back(key);
      end
    end
  endfunction

  // Read an entry back and compare it with the image
  task compare_entry(longint key, string label);
    bit [511:0] data;
    int resp;
    int sel = int'(key >> 32);
    int addr = int'(key & 32'hFFFF_FFFF);
    env.axil.read_entry(sel, addr, data, resp);
    entries_compared++;
    if (resp != GX_RESP_OKAY || data !== image_entry[key])
      fail($sformatf("%s: table %0d entry %0d changed by the reset (response %0d)", label, sel, addr,
                     resp));
  endtask

  // A fraction of the clock period, in hundredths, that is on neither clock edge
  function real between_edges();
    int hundredths = $urandom_range(95, 5);
    if (hundredths == 50) hundredths = 49;
    return real'(hundredths) / 100.0;
  endfunction

  // Start a table write on a random select and drop rst_n asynchronously from its TBL_CMD
  // handshake to a few cycles after it, then recover, check the tables and send documents
  task reset_in_table_write(int round);
    string label = $sformatf("table write reset %0d", round);
    int sel = image_selects[$urandom_range(image_selects.size() - 1)];
    int addr = image_addrs[sel][$urandom_range(image_addrs[sel].size() - 1)];
    bit [511:0] want = image_entry[entry_key(sel, addr)];
    bit [511:0] previous = other_value(sel, want);
    int offset = $urandom_range(command_cycles[sel] + 2);
    int hold = $urandom_range(6, 1);
    real fall_fraction = between_edges();
    real rise_fraction = between_edges();
    longint unsigned taken = 0;
    bit answered = 0;
    bit requested = 0;
    int answer = -1;
    int resp;
    int write_resp;
    int read_resp;
    bit [31:0] status;
    bit [511:0] data;
    longint keys[$];
    gx_tbl_entry_t e;
    string held;

    // Write another value first, so that the old and the new value differ
    e.sel  = sel;
    e.addr = addr;
    e.data = previous;
    env.axil.write_entry(e, resp);
    if (resp != GX_RESP_OKAY) fail($sformatf("%s: write of the old value got response %0d", label,
                                             resp));

    // Stage the image value
    for (int w = 0; w < 16; w++)
      env.write_reg(GX_REG_TBL_DATA + 4 * w, want[32*w+:32], GX_RESP_OKAY, "TBL_DATA");
    env.write_reg(GX_REG_TBL_ADDR, addr, GX_RESP_OKAY, "TBL_ADDR");
    env.write_reg(GX_REG_TBL_SEL, sel, GX_RESP_OKAY, "TBL_SEL");
    env.axil.forget_stage();

    // Offer the command, and drop rst_n a fraction of a period before an edge
    fork
      begin
        bit address_done = 0;
        bit data_done = 0;
        env.axil_vif.awaddr  <= GX_REG_TBL_CMD;
        env.axil_vif.awvalid <= 1'b1;
        env.axil_vif.wdata   <= 32'd1;
        env.axil_vif.wstrb   <= 4'hF;
        env.axil_vif.wvalid  <= 1'b1;
        env.axil_vif.bready  <= 1'b1;
        while (!(address_done && data_done)) begin
          @(posedge env.ctl.clk);
          if (env.axil_vif.awvalid === 1'b1 && env.axil_vif.awready === 1'b1) begin
            address_done = 1;
            env.axil_vif.awvalid <= 1'b0;
          end
          if (env.axil_vif.wvalid === 1'b1 && env.axil_vif.wready === 1'b1) begin
            data_done = 1;
            env.axil_vif.wvalid <= 1'b0;
          end
        end
        taken = env.ctl.cycle;
        while (!answered && env.ctl.rst_n === 1'b1) begin
          @(posedge env.ctl.clk);
          if (env.ctl.rst_n === 1'b1 && env.axil_vif.bvalid === 1'b1) begin
            answered = 1;
            answer = env.axil_vif.bresp;
            env.axil_vif.bready <= 1'b0;
          end
        end
      end
      begin
        wait (taken != 0);
        repeat (offset) @(posedge env.ctl.clk);
        #(clock_period * (1.0 - fall_fraction));
        requested = env.ctl.table_request === 1'b1;
        env.ctl.rst_n = 1'b0;
        env.axil.idle_bus();
        env.driver.idle_bus();
      end
    join

    // Hold the reset, release it between edges and offer a write and a read in the first cycle
    if (requested) resets_in_request++;
    if (answered) resets_answered++;
    if (!resets_at_offset.exists(offset)) resets_at_offset[offset] = 0;
    resets_at_offset[offset]++;
    repeat (hold) @(posedge env.ctl.clk);
    #(clock_period * (1.0 - rise_fraction));
    env.ctl.rst_n = 1'b1;
    @(posedge env.ctl.clk);
    env.scoreboard.restart();
    env.axil.forget_stage();
    env.doc_limit = 16777216;
    env.model.doc_limit = 16777216;
    fork
      env.axil.write(GX_REG_TBL_ADDR, addr, write_resp);
      env.axil.read(GX_REG_STATUS, status, read_resp);
    join
    check_sweep(label);
    if (write_resp != GX_RESP_OKAY || read_resp != GX_RESP_OKAY)
      fail($sformatf("%s: TBL_ADDR write response %0d, STATUS read response %0d", label, write_resp,
                     read_resp));
    if (status[2:0] != 3'b011)
      fail($sformatf("%s: STATUS 0x%0h at the first access, expected READY and DRAINED", label,
                     status));

    // Read the interrupted entry, which holds the old or the new value, and the others
    env.axil.read_entry(sel, addr, data, resp);
    if (resp != GX_RESP_OKAY) fail($sformatf("%s: read of the cut entry got response %0d", label,
                                             resp));
    if (data === want) begin
      entries_new++;
      held = "the new value";
    end else if (data === previous) begin
      entries_old++;
      held = "the old value";
      if (answered && answer == GX_RESP_OKAY)
        fail($sformatf("%s: table %0d entry %0d lost a write answered before the reset", label,
                       sel, addr));
    end else begin
      held = "neither value";
      fail($sformatf("%s: table %0d entry %0d holds neither the old nor the new value", label, sel,
                     addr));
    end
    pick_neighbours(sel, addr, keys);
    foreach (keys[i]) compare_entry(keys[i], label);

    // Write the cut entry again, and the image registers
    e.data = want;
    env.axil.write_entry(e, resp);
    if (resp != GX_RESP_OKAY) fail($sformatf("%s: rewrite got response %0d", label, resp));
    env.write_reg(GX_REG_START_STATE, env.compiler.start_state, GX_RESP_OKAY, "START_STATE");
    write_image_registers(GX_RESP_OKAY, label);
    $display(
        "[%0d] %s: table %0d entry %0d, rst_n fell %0d cycles after the TBL_CMD handshake %.2f of a period before an edge, table request %s, write %s, rst_n low for %0d cycles; entry held %s, %0d other entries read",
        env.ctl.cycle, label, sel, addr, offset, fall_fraction, requested ? "high" : "low",
        answered ? $sformatf("answered %0d", answer) : "not answered", hold, held, keys.size());

    env.enable();
    check_random(3, $sformatf("after %s", label));
    env.drain();
  endtask

  task reset_table_test();
    gx_bytes_t docs[$];
    gx_query queries[$];
    int rounds = arg("GX_ROUNDS", 60);
    realtime began;
    string offsets = "";
    draw_set(env.small_build ? 96 : 256, 16, docs, queries);
    env.load_queries(queries);
    env.driver.set_stimulus(20, 10, 5, 10);
    env.monitor.backpressure_percent = 20;
    check_random(10, "before the resets");
    index_image();

    // Measure the clock period and each table's write response time
    @(posedge env.ctl.clk);
    began = $realtime;
    @(posedge env.ctl.clk);
    clock_period = $realtime - began;
    env.drain();
    foreach (image_selects[i]) begin
      int sel = image_selects[i];
      time_command(sel, image_addrs[sel][0], command_cycles[sel]);
      $display("[%0d] table %0d: %0d entries in the image, write answered %0d cycles after the TBL_CMD handshake",
               env.ctl.cycle, sel, image_addrs[sel].size(), command_cycles[sel]);
    end

    for (int round = 0; round < rounds; round++) reset_in_table_write(round);

    // Check a sample of the whole image and documents once more
    env.verify_tables(64);
    env.enable();
    check_random(20, "after the table write resets");
    foreach (resets_at_offset[k]) offsets = {offsets, $sformatf(" %0d:%0d", k, resets_at_offset[k])};
    $display("reset in table writes: %0d resets, %0d with the table request high, %0d after the write response; the cut entry held the old value %0d times and the new one %0d times; %0d other entries read back unchanged",
             rounds, resets_in_request, resets_answered, entries_old, entries_new, entries_compared);
    $display("reset in table writes: resets by cycles after the TBL_CMD handshake (cycles:resets)%s",
             offsets);
    if (resets_in_request == 0)
      fail("reset in table writes: no reset fell while the table request was high");
  endtask

  task random_init_test();
    gx_query queries[$];
    gx_bytes_t docs[$];
    string paths[$] = '{"/Doc"};
    gx_doc_item item;
    int checked = arg("GX_DOCS", 40);

    // Check the first document after power-up with a one-query set
    parse_set(paths, 0, queries);
    env.load_queries(queries);
    item = send(gx_string_bytes("<Doc/>"), "<Doc/> after power-up");
    if (item.expected.to_string() != "seq 0 OK count 1 ids 0")
      fail($sformatf("model on <Doc/>: %s", item.expected.to_string()));
    env.wait_results();

    // Check a full set and wide results, then reset in the middle of a result walk
    draw_set(env.small_build ? 128 : 512, 64, docs, queries);
    env.load_queries(queries);
    env.driver.set_stimulus(20, 10, 5, 10);
    env.monitor.backpressure_percent = 20;
    void'(send(wide_doc(64, 1), "wide document"));
    check_random(checked, "after power-up");
    reset_in_packet(wide_doc(64, 1), "result walk reset");
    recover_at_ready(wide_doc(64, 1), "result walk reset");
    check_random(checked, "after the result walk reset");
    check_since_reset(checked + 1, "result walk reset");

    // Check the one-query set again after the reset
    queries.delete();
    parse_set(paths, 0, queries);
    env.load_queries(queries);
    item = send(gx_string_bytes("<Doc/>"), "<Doc/> after the reset");
    void'(send(gx_string_bytes("<Doc><Doc/></Doc>"), "nested Doc after the reset"));
    env.wait_results();
  endtask

  // Write that must be refused, counted in CNT_REJECTED
  task refuse(int addr, bit [31:0] value, string name);
    env.write_reg(addr, value, GX_RESP_SLVERR, name);
    count_rejected++;
  endtask

  function gx_bytes_t overflow_doc(int limit);
    string text;
    case (limit)
      1: begin
        text = "<a><";
        repeat (256) text = {text, "n"};
        text = {text, "/></a>"};
      end
      2: begin
        text = "<a";
        for (int i = 0; i < 33; i++) text = {text, $sformatf(" k%0d='%0d'", i, i)};
        text = {text, "/>"};
      end
      default: begin
        text = "";
        repeat (env.sizes.depth + 1) text = {text, "<d>"};
        repeat (env.sizes.depth + 1) text = {text, "</d>"};
      end
    endcase
    return gx_string_bytes(text);
  endfunction

  task check_counter(int addr, longint unsigned want, string name);
    env.check_reg(addr, 32'(want), name);
  endtask

  task check_counters();
    check_counter(GX_REG_CNT_DOCS, count_docs, "CNT_DOCS");
    check_counter('h104, count_status[GX_OK], "CNT_OK");
    check_counter('h108, count_status[GX_MALFORMED], "CNT_MALFORMED");
    check_counter('h10C, count_status[GX_OVERFLOW], "CNT_OVERFLOW");
    check_counter('h110, count_bytes, "CNT_BYTES");
    check_counter('h114, count_matches, "CNT_MATCHES");
    check_counter('h118, count_code[GX_OVERFLOW][6], "CNT_TABLE_FAULTS");
    check_counter('h11C, count_rejected, "CNT_REJECTED");
    for (int c = 1; c <= 14; c++)
      check_counter(GX_REG_CNT_MAL + 4 * c, count_code[GX_MALFORMED][c], $sformatf("CNT_MAL[%0d]", c
                    ));
    for (int l = 1; l <= 6; l++)
      check_counter(GX_REG_CNT_OVF + 4 * l, count_code[GX_OVERFLOW][l], $sformatf("CNT_OVF[%0d]", l
                    ));
  endtask

  function void print_counts();
    string s = "";
    for (int c = 1; c <= 14; c++)
    if (count_code[GX_MALFORMED][c] > 0)
      s = {s, $sformatf(" M%0d:%0d", c, count_code[GX_MALFORMED][c])};
    for (int l = 1; l <= 6; l++)
    if (count_code[GX_OVERFLOW][l] > 0)
      s = {s, $sformatf(" O%0d:%0d", l, count_code[GX_OVERFLOW][l])};
    $display(
        "[%0d] expected counters: %0d documents, %0d OK, %0d MALFORMED, %0d OVERFLOW, %0d bytes, %0d matches, %0d rejected; codes%s",
        env.ctl.cycle, count_docs, count_status[GX_OK], count_status[GX_MALFORMED],
        count_status[GX_OVERFLOW], count_bytes, count_matches, count_rejected, s);
  endfunction

  task counters_test();
    gx_bytes_t docs[$];
    gx_query queries[$];
    int pairs = arg("GX_DOCS", 150);
    int counters[$];
    int unused[$] = '{
        'h00C,
        'h058,
        'h07C,
        'h08C,
        'h0BC,
        'h120,
        'h13C,
        'h140,
        'h17C,
        'h180,
        'h19C,
        'h1C0,
        'h200,
        'h400,
        'hFFC
    };
    for (int a = 'h100; a <= 'h11C; a += 4) counters.push_back(a);
    for (int c = 1; c <= 14; c++) counters.push_back(GX_REG_CNT_MAL + 4 * c);
    for (int l = 1; l <= 6; l++) counters.push_back(GX_REG_CNT_OVF + 4 * l);

    env.check_identity();
    draw_set(env.small_build ? 64 : 256, 16, docs, queries);
    env.load_queries(queries);
    env.driver.set_stimulus(20, 10, 5, 10);
    env.monitor.backpressure_percent = 20;

    // Run good, mutated and overflowing documents, with refused writes among them
    for (int i = 0; i < pairs; i++) begin
      string how;
      gx_bytes_t good = env.docgen.random_doc(6, 30);
      gx_bytes_t bad = env.docgen.mutate(good, how);
      void'(send(good, $sformatf("good %0d", i)));
      void'(send(bad, $sformatf("bad %0d (%s)", i, how)));
      if (i % 10 == 0) void'(send(overflow_doc(1 + (i / 10) % 3), $sformatf("overflow %0d", i)));
      if (i % 25 == 0) begin
        refuse(GX_REG_TBL_CMD, 1, "TBL_CMD");
        refuse(GX_REG_START_STATE, env.compiler.start_state, "START_STATE");
        refuse(GX_REG_ACCEPT_COUNT, env.compiler.accept_count, "ACCEPT_COUNT");
        refuse(GX_REG_DOC_LIMIT, 1000, "DOC_LIMIT");
      end
    end
    env.wait_results();

    // Refuse out-of-range accesses while drained, then run with a short DOC_LIMIT
    env.drain();
    refuse(GX_REG_DOC_LIMIT, 0, "DOC_LIMIT");
    refuse(GX_REG_DOC_LIMIT, 16777217, "DOC_LIMIT");
    env.write_reg(GX_REG_TBL_SEL, 12, GX_RESP_OKAY, "TBL_SEL");
    refuse(GX_REG_TBL_CMD, 1, "TBL_CMD");
    env.write_reg(GX_REG_TBL_SEL, GX_SEL_ACCEPT_MAP, GX_RESP_OKAY, "TBL_SEL");
    env.write_reg(GX_REG_TBL_ADDR, env.sizes.states, GX_RESP_OKAY, "TBL_ADDR");
    refuse(GX_REG_TBL_CMD, 2, "TBL_CMD");
    env.write_reg(GX_REG_TBL_SEL, GX_SEL_TRANS, GX_RESP_OKAY, "TBL_SEL");
    env.write_reg(GX_REG_TBL_ADDR, env.sizes.nfa_banks * env.sizes.trans_buckets, GX_RESP_OKAY,
                  "TBL_ADDR");
    refuse(GX_REG_TBL_CMD, 2, "TBL_CMD");

    // Refuse the selects 7 and 9, which hold no table
    env.write_reg(GX_REG_TBL_ADDR, 0, GX_RESP_OKAY, "TBL_ADDR");
    env.write_reg(GX_REG_TBL_SEL, 7, GX_RESP_OKAY, "TBL_SEL");
    refuse(GX_REG_TBL_CMD, 2, "TBL_CMD");
    env.write_reg(GX_REG_TBL_SEL, 9, GX_RESP_OKAY, "TBL_SEL");
    refuse(GX_REG_TBL_CMD, 1, "TBL_CMD");
    env.axil.forget_stage();
    env.set_doc_limit(300);
    env.enable();
    for (int i = 0; i < 40; i++) begin
      string how;
      gx_bytes_t good = env.docgen.random_doc(6, 30);
      gx_bytes_t bad = env.docgen.mutate(good, how);
      void'(send(good, $sformatf("limited good %0d", i)));
      void'(send(bad, $sformatf("limited bad %0d (%s)", i, how)));
    end
    env.wait_results();

    // Run a set whose descendant states fill the active-state entries
    begin
      string paths[$];
      string text = "";
      gx_query nested[$];
      for (int k = 1; k <= 130; k++) paths.push_back($sformatf("//e%0d//z", k));
      parse_set(paths, 0, nested);
      for (int k = 1; k <= 130; k++) text = {text, $sformatf("<e%0d>", k)};
      text = {text, "<z/>"};
      for (int k = 130; k >= 1; k--) text = {text, $sformatf("</e%0d>", k)};
      env.drain();
      env.set_doc_limit(16777216);
      env.load_queries(nested);
      for (int i = 0; i < 3; i++) void'(send(gx_string_bytes(text), $sformatf("nested %0d", i)));
      void'(send(gx_string_bytes("<e1><e2><z/></e2></e1>"), "short nested"));
      env.wait_results();
    end
    print_counts();
    check_counters();

    // Check that read-only registers ignore writes and that unused addresses read zero
    env.write_reg(GX_REG_ID, 32'h1234_5678, GX_RESP_OKAY, "ID");
    env.write_reg(GX_REG_BUILD, 32'h1234_5678, GX_RESP_OKAY, "BUILD");
    env.write_reg(GX_REG_CAP_QUERIES, 32'h1234_5678, GX_RESP_OKAY, "CAP_QUERIES");
    env.write_reg(GX_REG_CAP_NFA_BANKS, 32'h1234_5678, GX_RESP_OKAY, "CAP_NFA_BANKS");
    env.write_reg(GX_REG_STATUS, 32'hFFFF_FFFF, GX_RESP_OKAY, "STATUS");
    foreach (unused[i]) begin
      env.write_reg(unused[i], 32'h1234_5678, GX_RESP_OKAY, $sformatf("unused 0x%03h", unused[i]));
      env.check_reg(unused[i], 0, $sformatf("unused 0x%03h", unused[i]));
    end
    env.check_reg(GX_REG_STATUS, 32'h6, "STATUS");
    env.write_reg(GX_REG_CTRL, 0, GX_RESP_OKAY, "CTRL");
    wait_drained();
    env.set_doc_limit(16777216);
    env.check_identity();
    env.check_reg(GX_REG_STATUS, 32'h3, "STATUS");
    env.enable();

    // Clear every counter by writing it
    foreach (counters[i]) env.write_reg(counters[i], 32'hA5A5_A5A5, GX_RESP_OKAY, "counter");
    foreach (counters[i])
      env.check_reg(counters[i], 0, $sformatf("counter 0x%03h after clearing", counters[i]));
    check_random(10, "after clearing");
    env.check_reg(GX_REG_CNT_DOCS, 10, "CNT_DOCS after clearing");
  endtask

  task seq_wrap_test();
    string paths[$] = '{"/a", "/a/b", "//b", "/*"};
    string texts[$] = '{"<a/>", "<b/>", "<a><b/></a>", "<a>", "<c/>"};
    gx_query queries[$];
    gx_result want[$];
    int total = arg("GX_DOCS", 65536 + 1500);
    parse_set(paths, 0, queries);
    env.load_queries(queries);
    env.driver.set_stimulus(0, 0, 0, 0);
    env.monitor.backpressure_percent = 0;

    // Check each distinct document once, then reuse its expected result
    foreach (texts[i]) begin
      gx_doc_item item = send(gx_string_bytes(texts[i]), texts[i]);
      want.push_back(item.expected);
    end
    env.wait_results();
    for (int i = texts.size(); i < total; i++) begin
      gx_doc_item item = new();
      int pick = $urandom_range(texts.size() - 1);
      item.index = env.doc_count++;
      item.label = texts[pick];
      item.bytes = gx_string_bytes(texts[pick]);
      item.expected = want[pick];
      env.status_count[item.expected.status]++;
      tally(item);
      env.scoreboard.expect_doc(item);
      env.driver.queue_doc(item);
      while (env.scoreboard.outstanding() > 2048) @(posedge env.ctl.clk);
      if (i % 8192 == 0)
        $display(
            "[%0d] %0d documents queued, %0d passed, %0d failed so far",
            env.ctl.cycle,
            i,
            env.scoreboard.passed,
            env.scoreboard.failed
        );
    end
    env.wait_results();
    if (env.scoreboard.next_seq != total % 65536)
      fail($sformatf("next sequence number %0d after %0d documents", env.scoreboard.next_seq, total
           ));
    check_counter(GX_REG_CNT_DOCS, total, "CNT_DOCS");
    check_counter('h110, count_bytes, "CNT_BYTES");
    $display("[%0d] %0d documents, sequence numbers wrapped %0d times", env.ctl.cycle, total,
             total / 65536);
  endtask

  task axil_bp_test();
    gx_bytes_t docs[$];
    gx_query queries[$];
    int checked = arg("GX_DOCS", 60);
    env.axil.response_delay = 6;
    env.axil.split_percent  = 60;
    env.check_identity();
    draw_set(env.small_build ? 96 : 256, 16, docs, queries);
    env.load_queries(queries, 200);
    env.driver.set_stimulus(20, 10, 5, 10);
    env.monitor.backpressure_percent = 20;

    // Read registers while documents stream
    send_random(checked, "set 0");
    fork
      env.wait_results();
      repeat (25) begin
        bit [31:0] value;
        int resp;
        env.axil.read(GX_REG_STATUS, value, resp);
        if (resp != GX_RESP_OKAY || !value[1])
          fail($sformatf("STATUS read during the stream: 0x%0h response %0d", value, resp));
        env.axil.read(GX_REG_CNT_DOCS, value, resp);
        if (resp != GX_RESP_OKAY || value > env.doc_count)
          fail($sformatf("CNT_DOCS read during the stream: %0d response %0d", value, resp));
      end
    join
    $display("[%0d] set 0: %0d passed, %0d failed so far", env.ctl.cycle, env.scoreboard.passed,
             env.scoreboard.failed);

    // Reload another set and read a sample back with the delays
    draw_set(env.small_build ? 96 : 256, 0, docs, queries);
    env.load_queries(queries, 200);
    check_random(checked, "set 1");
    env.check_reg(GX_REG_CNT_DOCS, env.doc_count, "CNT_DOCS");
    env.axil.response_delay = 0;
    env.axil.split_percent  = 0;

    // Check that the variations took place
    $display(
        "[%0d] AXI4-Lite cycles: %0d with the address ahead of the data, %0d with the data ahead, %0d with a response held",
        env.ctl.cycle, address_alone, data_alone, response_held);
    if (address_alone == 0 || data_alone == 0 || response_held == 0)
      fail("the AXI4-Lite variations did not all occur");
  endtask
endclass
