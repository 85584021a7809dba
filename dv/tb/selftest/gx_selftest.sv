// Testbench self-test without the design

module gx_selftest;
  import gx_tb_pkg::*;

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic void parse_set(string paths[$], output gx_query queries[$]);
    queries.delete();
    foreach (paths[i]) begin
      gx_query q;
      string   err;
      if (!gx_parse_query(paths[i], i, q, err)) $fatal(1, "query %s: %s", paths[i], err);
      queries.push_back(q);
    end
  endfunction

  // Compile, then compare the model with the image simulator on each document
  function automatic void compare_set(bit small_build, string label, gx_query queries[$],
                                      gx_bytes_t docs[$], ref int compared, ref int skipped);
    gx_compiler compiler = new(small_build);
    gx_image_sim sim = new(small_build);
    gx_model model = new(small_build);
    string err;
    if (!compiler.compile(queries, err)) begin
      check(0, $sformatf("%s: compile of %0d queries refused: %s", label, queries.size(), err));
      return;
    end
    sim.load(compiler.entries, compiler.start_state, compiler.accept_count);
    check(sim.errors.size() == 0, $sformatf(
          "%s: image errors, first: %s", label, sim.errors.size() ? sim.errors[0] : ""));
    model.set_queries(queries);
    model.counter = compiler;
    foreach (docs[i]) begin
      gx_result want = model.evaluate(docs[i]);
      gx_result got;
      if (!(want.status == GX_OK || (want.status == GX_OVERFLOW && want.field inside {5, 6}))) begin
        skipped++;
        continue;
      end
      got = sim.run(docs[i]);
      compared++;
      if (!want.same_as(got) || sim.errors.size() > 0) begin
        string q = "";
        foreach (queries[k])
        if (k < 12) q = {q, $sformatf("\n    %0d %s", queries[k].id, queries[k].to_string())};
        check(0, $sformatf(
              "%s document %0d, %0d bytes: %s\n  queries (first 12 of %0d):%s\n  model: %s\n  image: %s%s",
              label,
              i,
              docs[i].size(),
              gx_excerpt(
                  docs[i], 200
              ),
              queries.size(),
              q,
              want.to_string(),
              got.to_string(),
              sim.errors.size() ? {"\n  image error: ", sim.errors[0]} : ""
              ));
      end else begin
        passed++;
      end
    end
  endfunction

  // Lane load of every step of a corpus through a compiled image
  function automatic void print_lanes(bit small_build, gx_compiler compiler, gx_bytes_t docs[$]);
    gx_image_sim sim = new(small_build);
    sim.load(compiler.entries, compiler.start_state, compiler.accept_count);
    sim.clear_lane_figures();
    foreach (docs[i]) void'(sim.run(docs[i]));
    $display(
        "lanes, %s build: largest step of %0d states holds %s per lane; busiest lane %.3f of an even split over %0d steps, worst %0d states above it",
        small_build ? "small" : "large", sim.largest_step, sim.lane_text(sim.largest_step_lanes),
        sim.lane_even_sum > 0 ? real'(sim.lane_busiest_sum) / real'(sim.lane_even_sum) : 0.0,
        sim.lane_steps, sim.lane_worst_excess);
  endfunction

  task automatic run_selftest();
    int unsigned seed = 1;
    int rounds = 20;
    int docs_per_round = 30;
    int compared = 0;
    int skipped = 0;
    bit accepted;
    gx_docgen docgen;
    gx_querygen querygen;
    void'($value$plusargs("GX_SEED=%d", seed));
    void'($value$plusargs("GX_ROUNDS=%d", rounds));
    void'($value$plusargs("GX_DOCS=%d", docs_per_round));
    void'($urandom(seed));
    docgen   = new(seed);
    querygen = new(seed + 1);

    // Check the CRC-32C check value
    check(gx_crc32c(gx_string_bytes("123456789")) == 32'hE306_9283, "CRC-32C of 123456789");

    // Compare directed sets: both wildcard children, copies onto one key, predicated wildcards
    begin
      string paths[$] = '{
          "/a/*",
          "/a//*",
          "/a/*[@k='v']",
          "/a//*[@k='v']",
          "/a/b",
          "/a//b",
          "//b",
          "//a//b",
          "/*/b[@k='v']",
          "//*[@k='w']",
          "/a/b/c",
          "/a//b//c"
      };
      string texts[$] = '{
          "<a><b/></a>",
          "<a><b k='v'/></a>",
          "<a><c><b k='v'/></c></a>",
          "<a><b><c/></b></a>",
          "<a><a><b/></a></a>",
          "<x k='w'><b/></x>",
          "<a><b k=\"w\"><b><c/></b></b></a>",
          "<b/>",
          "<a k='v'/>"
      };
      gx_query queries[$];
      gx_bytes_t docs[$];
      parse_set(paths, queries);
      foreach (texts[i]) docs.push_back(gx_string_bytes(texts[i]));
      compare_set(0, "directed large", queries, docs, compared, skipped);
      compare_set(1, "directed small", queries, docs, compared, skipped);
    end

    // Compare random sets and documents in both builds
    for (int round = 0; round < rounds; round++) begin
      bit small_build = round % 2;
      bit full = (round / 2) % 2;
      gx_bytes_t docs[$];
      gx_query queries[$];
      for (int i = 0; i < docs_per_round; i++) docs.push_back(docgen.random_doc(8, 40));
      if (round % 3 == 2)
        querygen.random_set(small_build ? 64 : 256, 5, full ? 30 : 0, full ? 20 : 0, 20, queries);
      else
        querygen.from_docs(docs, small_build ? 64 : 256, full ? 30 : 0, full ? 20 : 0, 20, queries);
      compare_set(small_build, $sformatf("round %0d", round), queries, docs, compared, skipped);
      $display("round %0d (%s, %s): %0d compared, %0d skipped so far, %0d failed", round,
               small_build ? "small" : "large", full ? "// and predicates" : "child steps",
               compared, skipped, failed);
    end

    // Compile full-size query sets on the payment corpus
    for (int b = 0; b < 2; b++) begin
      bit small_build = b;
      gx_bytes_t docs[$];
      gx_query queries[$];
      gx_compiler compiler = new(small_build);
      string err;
      int count = small_build ? 512 : 4096;
      for (int i = 0; i < 8; i++) docs.push_back(docgen.payment_doc(2048, 8192, 12));
      querygen.from_docs(docs, count, 25, 20, 10, queries);
      check(queries.size() == count, $sformatf(
            "%0d queries generated, %0d asked", queries.size(), count));
      accepted = compiler.compile(queries, err);
      check(accepted, $sformatf("full-size set, %s build: %s", small_build ? "small" : "large", err
            ));
      $display(
          "full-size %s build: %0d queries, %0d states, %0d symbols, %0d predicates, %0d transitions, longest chain %0d, %0d entries",
          small_build ? "small" : "large", queries.size(), compiler.state_count,
          compiler.symbol_names.size(), compiler.pred_symbol.size(), compiler.transition_count,
          compiler.longest_chain, compiler.entries.size());
      $display("full-size %s build: %s", small_build ? "small" : "large", compiler.bank_summary());
      compare_set(small_build, $sformatf("payment %s", small_build ? "small" : "large"), queries,
                  docs, compared, skipped);
      if (accepted) print_lanes(small_build, compiler, docs);
    end

    // Spread a chain of descendant states, which one step holds all at once, over the banks
    for (int b = 0; b < 2; b++) begin
      bit small_build = b;
      int k = small_build ? 40 : 120;
      gx_compiler compiler = new(small_build);
      gx_image_sim sim = new(small_build);
      gx_query queries[$];
      string paths[$];
      string text = "<r>";
      string err;
      int busiest = 0;
      int even;
      for (int i = 0; i < k; i++) begin
        paths.push_back($sformatf("//t%0d//c", i));
        text = {text, $sformatf("<t%0d>", i)};
      end
      text = {text, "<c/>"};
      for (int i = k - 1; i >= 0; i--) text = {text, $sformatf("</t%0d>", i)};
      text = {text, "</r>"};
      parse_set(paths, queries);
      accepted = compiler.compile(queries, err);
      check(accepted, $sformatf("chain set: %s", err));
      sim.load(compiler.entries, compiler.start_state, compiler.accept_count);
      sim.clear_lane_figures();
      void'(sim.run(gx_string_bytes(text)));
      foreach (sim.largest_step_lanes[l])
        if (sim.largest_step_lanes[l] > busiest) busiest = sim.largest_step_lanes[l];
      even = (sim.largest_step + sim.banks - 1) / sim.banks;
      $display("lanes, chain of %0d in the %s build: largest step of %0d states holds %s per lane",
               k, small_build ? "small" : "large", sim.largest_step,
               sim.lane_text(sim.largest_step_lanes));
      check(busiest <= even + 2, $sformatf(
            "chain of %0d: busiest lane %0d, an even split gives %0d", k, busiest, even));
    end

    // Compile sets that fill the state and symbol capacity: //n<i>//m<i> gives three states
    // and four transitions a query, and every name is a symbol of its own
    for (int b = 0; b < 2; b++) begin
      bit small_build = b;
      gx_compiler compiler = new(small_build);
      gx_sizes sizes = new(small_build);
      gx_query queries[$];
      gx_bytes_t docs[$];
      string err;
      for (int i = 0; i < sizes.queries; i++) begin
        gx_query q;
        void'(gx_parse_query($sformatf("//n%0d//m%0d", i, i), i, q, err));
        queries.push_back(q);
      end
      accepted = compiler.compile(queries, err);
      check(accepted, $sformatf("capacity set, %s build: %s", small_build ? "small" : "large", err));
      $display(
          "capacity %s build: %0d queries, %0d of %0d states, %0d of %0d symbols, %0d transitions, longest chain %0d",
          small_build ? "small" : "large", queries.size(), compiler.state_count, sizes.states,
          compiler.symbol_names.size(), sizes.syms, compiler.transition_count,
          compiler.longest_chain);
      $display("capacity %s build: %s", small_build ? "small" : "large", compiler.bank_summary());
      for (int i = 0; i < 6; i++) begin
        int k = (i * 997) % sizes.queries;
        docs.push_back(gx_string_bytes($sformatf("<r><n%0d><x><m%0d/></x></n%0d><m%0d/></r>", k, k,
                                                 k, (k + 1) % sizes.queries)));
      end
      compare_set(small_build, $sformatf("capacity %s", small_build ? "small" : "large"), queries,
                  docs, compared, skipped);
    end

    // Refuse a set past the name store budget
    for (int b = 0; b < 2; b++) begin
      bit small_build = b;
      gx_compiler compiler = new(small_build);
      gx_sizes sizes = new(small_build);
      gx_query queries[$];
      string err;
      int names = sizes.name_store_words / 32 + 1;
      for (int i = 0; i < names && i < sizes.queries; i++) begin
        gx_query  q = new();
        gx_step_t step;
        step.desc = 0;
        step.has_pred = 0;
        step.name = $sformatf("n%0d_", i);
        while (step.name.len() < 255) step.name = {step.name, "x"};
        q.id = i;
        q.steps.push_back(step);
        queries.push_back(q);
      end
      check(names <= sizes.queries, "budget set fits the query count");
      accepted = compiler.compile(queries, err);
      check(!accepted && err.len() > 0, $sformatf(
            "set of %0d names of 255 bytes accepted in the %s build",
            names,
            small_build ? "small" : "large"
            ));
      $display("budget refusal, %s build: %s", small_build ? "small" : "large", err);
    end

    // Refuse a key whose entries cannot fit within the chain limit
    // The owner of the keys is accepting, because an accepting state is never spread
    begin
      gx_compiler compiler = new(0);
      gx_query queries[$];
      string err;
      gx_query owner;
      void'(gx_parse_query("/a", 300, owner, err));
      queries.push_back(owner);
      for (int i = 0; i < 300; i++) begin
        gx_query q;
        void'(gx_parse_query($sformatf("/a/x[@k='C%03d']", i), i, q, err));
        queries.push_back(q);
      end
      accepted = compiler.compile(queries, err);
      check(!accepted && err.len() > 0, "300 predicated transitions on one key accepted");
      $display("chain refusal, large build: %s", err);
    end

    $display("model against image: %0d documents compared, %0d skipped as not OK", compared,
             skipped);
    if (failed > 0) $error("%0d checks failed", failed);
    $display("%0d passed, %0d failed", passed, failed);
  endtask

  initial begin
    run_selftest();
    $finish;
  end
endmodule
