// Ingress and lexer unit testbench

module tb_lex;

  `include "gx_params.vh"
  `include "gx_lex_model.svh"

  localparam int DOC_MAX = 16777216;

  // Fill limit of the ingress queue and the source pause it absorbs, from the unit document
  localparam int ING_FILL = (GX_W == 4) ? 12 : 4;
  localparam int ING_PAUSE = 2;

  // Most cycles of the document end through the ingress and the lexer, from the specification
  localparam int END_ING_MAX = (GX_W == 4) ? 3 : 8;
  localparam int END_LEX_MAX = (GX_W == 4) ? 12 : 7;

  // Document under test with its hand-derived result (status -1: take the model's)
  typedef struct {
    string name;
    string text;
    int    limit;
    int    status;
    int    code;
    int    off;
  } gx_case_t;

  // Reset falls before the first clock edge, so the asynchronous reset takes effect at once
  logic clk = 0;
  logic rst_n = 1;
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  // Stream input
  logic [31:0] s_axis_tdata;
  logic [3:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic s_axis_tvalid;
  wire s_axis_tready;
  logic gx_csr_accepting;
  logic [24:0] gx_csr_doc_limit;

  // Groups
  wire gx_ing_grp_valid;
  wire gx_lex_grp_ready;
  wire [8*GX_W-1:0] gx_ing_grp_data;
  wire [2:0] gx_ing_grp_count;
  wire [24:0] gx_ing_grp_off;
  wire gx_ing_grp_end;
  wire gx_ing_grp_mark;
  wire [1:0] gx_ing_grp_mark_idx;
  wire [1:0] gx_ing_grp_mark_status;
  wire [3:0] gx_ing_grp_mark_code;
  wire [2:0] gx_ing_bytes;
  wire gx_ing_idle;

  // Tokens and credits
  wire gx_lex_tok_valid;
  logic gx_sym_tok_ready;
  wire [8*GX_W-1:0] gx_lex_tok_data;
  wire [2:0] gx_lex_tok_nbytes;
  wire gx_lex_tok_isval;
  wire [GX_W-1:0] gx_lex_tok_refmask;
  wire [3:0] gx_lex_tok_event;
  wire [24:0] gx_lex_tok_off;
  wire [1:0] gx_lex_tok_status;
  wire [3:0] gx_lex_tok_code;
  logic gx_sym_credit_ret;
  logic gx_prd_credit_ret;
  logic gx_nfa_credit_ret;
  wire gx_lex_idle;

  gx_ing u_ing (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axis_tdata          (s_axis_tdata),
      .s_axis_tkeep          (s_axis_tkeep),
      .s_axis_tlast          (s_axis_tlast),
      .s_axis_tvalid         (s_axis_tvalid),
      .s_axis_tready         (s_axis_tready),
      .gx_csr_accepting      (gx_csr_accepting),
      .gx_csr_doc_limit      (gx_csr_doc_limit),
      .gx_lex_grp_ready      (gx_lex_grp_ready),
      .gx_ing_grp_valid      (gx_ing_grp_valid),
      .gx_ing_grp_data       (gx_ing_grp_data),
      .gx_ing_grp_count      (gx_ing_grp_count),
      .gx_ing_grp_off        (gx_ing_grp_off),
      .gx_ing_grp_end        (gx_ing_grp_end),
      .gx_ing_grp_mark       (gx_ing_grp_mark),
      .gx_ing_grp_mark_idx   (gx_ing_grp_mark_idx),
      .gx_ing_grp_mark_status(gx_ing_grp_mark_status),
      .gx_ing_grp_mark_code  (gx_ing_grp_mark_code),
      .gx_ing_bytes          (gx_ing_bytes),
      .gx_ing_idle           (gx_ing_idle)
  );

  gx_lex u_lex (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .gx_ing_grp_valid      (gx_ing_grp_valid),
      .gx_lex_grp_ready      (gx_lex_grp_ready),
      .gx_ing_grp_data       (gx_ing_grp_data),
      .gx_ing_grp_count      (gx_ing_grp_count),
      .gx_ing_grp_off        (gx_ing_grp_off),
      .gx_ing_grp_end        (gx_ing_grp_end),
      .gx_ing_grp_mark       (gx_ing_grp_mark),
      .gx_ing_grp_mark_idx   (gx_ing_grp_mark_idx),
      .gx_ing_grp_mark_status(gx_ing_grp_mark_status),
      .gx_ing_grp_mark_code  (gx_ing_grp_mark_code),
      .gx_lex_tok_valid      (gx_lex_tok_valid),
      .gx_sym_tok_ready      (gx_sym_tok_ready),
      .gx_lex_tok_data       (gx_lex_tok_data),
      .gx_lex_tok_nbytes     (gx_lex_tok_nbytes),
      .gx_lex_tok_isval      (gx_lex_tok_isval),
      .gx_lex_tok_refmask    (gx_lex_tok_refmask),
      .gx_lex_tok_event      (gx_lex_tok_event),
      .gx_lex_tok_off        (gx_lex_tok_off),
      .gx_lex_tok_status     (gx_lex_tok_status),
      .gx_lex_tok_code       (gx_lex_tok_code),
      .gx_sym_credit_ret     (gx_sym_credit_ret),
      .gx_prd_credit_ret     (gx_prd_credit_ret),
      .gx_nfa_credit_ret     (gx_nfa_credit_ret),
      .gx_lex_idle           (gx_lex_idle)
  );

  // Knobs of the current phase
  int hole_pct = 30;
  int idle_pct = 20;
  int ready_pct = 80;
  int credit_delay_max = 20;
  int accept_low_pct = 0;
  int empty_last_pct = 25;

  int passed = 0;
  int failed = 0;
  int docs_sent = 0;
  int docs_done = 0;
  int bytes_total = 0;

  // Documents sent, for the group monitor
  byte unsigned sent_docs[$][$];

  // Expected results in document order
  gx_lex_rec expected[$][$];
  string expected_name[$];
  gx_lex_model model = new();

  // Observed records of the current document
  gx_lex_rec observed[$];
  byte unsigned acc_bytes[$];
  bit acc_refm[$];
  bit acc_isval;

  function automatic void fail(string msg);
    failed++;
    $error("FAIL %s", msg);
  endfunction

  // Check that the unit holds nothing, as it must in reset and before the first beat
  task automatic check_idle(string when);
    if (gx_lex_idle !== 1'b1) begin
      fail($sformatf("gx_lex_idle is %b %s", gx_lex_idle, when));
    end else begin
      passed++;
    end
  endtask

  // Queue a document: the model gives the full record list; a hand result overrides nothing
  // and is compared with the model's exception
  function automatic void plan(gx_case_t c, ref byte unsigned doc[$]);
    gx_lex_rec last;
    doc.delete();
    foreach (c.text[i]) doc.push_back(c.text[i]);
    model.run(doc, c.limit);
    if (c.status >= 0) begin
      last = model.recs[model.recs.size()-2>=0?model.recs.size()-2 : 0];
      if (c.status == 0) begin
        if (last.ev == 9) begin
          failed++;
          $error("FAIL model %s: hand result OK, model %s", c.name, last.to_string());
        end
      end else if (!(last.ev == 9 && last.status == c.status && last.code == c.code &&
                     last.off == c.off)) begin
        failed++;
        $error("FAIL model %s: hand result status %0d code %0d off %0d, model %s", c.name,
               c.status, c.code, c.off, last.to_string());
      end
    end
    expected.push_back(model.recs);
    expected_name.push_back(c.name);
  endfunction

  // Drive one document as beats with holes, idle cycles and an optional empty last beat. The
  // valid is left high after the last beat and dropped by the caller, so that no time step
  // holds two assignments to it: the simulators disagree on which of two such writes wins.
  task automatic send(byte unsigned doc[$]);
    int pos = 0;
    bit done = 0;
    sent_docs.push_back(doc);
    while (!done) begin
      logic [3:0] keep;
      logic [31:0] data;
      bit last;
      if ($urandom_range(99) < idle_pct) begin
        s_axis_tvalid <= 0;
        @(posedge clk);
        continue;
      end
      keep = 4'b0000;
      data = $urandom();
      for (int lane = 0; lane < 4; lane++) begin
        if (pos < doc.size() && $urandom_range(99) >= hole_pct) begin
          keep[lane] = 1;
          data[8*lane+:8] = doc[pos];
          pos++;
        end
      end
      last = (pos == doc.size()) && ($urandom_range(99) >= empty_last_pct || keep == 0);
      s_axis_tdata  <= data;
      s_axis_tkeep  <= keep;
      s_axis_tlast  <= last;
      s_axis_tvalid <= 1;
      @(posedge clk);
      while (!s_axis_tready) @(posedge clk);
      if (last) done = 1;
    end
    docs_sent++;
    bytes_total += doc.size();
  endtask

  // Count the bytes taken into the ingress and the bytes it hands on in groups
  int ing_bytes_in = 0;
  int ing_bytes_out = 0;
  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      ing_bytes_in <= ing_bytes_in + $countones(s_axis_tkeep);
    end
    if (rst_n && gx_ing_grp_valid && gx_lex_grp_ready) begin
      ing_bytes_out <= ing_bytes_out + int'(gx_ing_grp_count);
    end
  end

  // Compare the group stream with the bytes sent, up to a mark
  int grp_doc = 0;
  int grp_pos = 0;
  bit grp_dropping = 0;
  always @(posedge clk) begin
    if (rst_n && gx_ing_grp_valid && gx_lex_grp_ready) begin
      if (sent_docs.size() == 0) begin
        fail("group with no document sent");
      end else begin
        if (gx_ing_grp_off != grp_pos && !grp_dropping) begin
          fail($sformatf("group offset %0d, expected %0d", gx_ing_grp_off, grp_pos));
        end
        if (gx_ing_grp_count == 0 && !gx_ing_grp_end) fail("empty group without end");
        for (int k = 0; k < gx_ing_grp_count; k++) begin
          if (grp_pos + k >= sent_docs[0].size() ||
              gx_ing_grp_data[8*k+:8] != sent_docs[0][grp_pos+k]) begin
            fail($sformatf(
                 "group byte %0d of document %0d is %02x",
                 grp_pos + k,
                 grp_doc,
                 gx_ing_grp_data[8*k+:8]
                 ));
          end
        end
        grp_pos += gx_ing_grp_count;
        if (gx_ing_grp_mark) grp_dropping = 1;
        if (gx_ing_grp_end) begin
          if (!grp_dropping && grp_pos != sent_docs[0].size()) begin
            fail($sformatf(
                 "document %0d ended at %0d of %0d bytes", grp_doc, grp_pos, sent_docs[0].size()));
          end
          void'(sent_docs.pop_front());
          grp_doc++;
          grp_pos = 0;
          grp_dropping = 0;
        end
      end
    end
  end

  // Check the first beat of a document against the admission rule
  bit in_doc_tb = 0;
  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      if (!in_doc_tb && !gx_csr_accepting) fail("first beat admitted while not accepting");
      in_doc_tb <= !s_axis_tlast;
    end
  end

  // Random accepting changes; the driver waits through them
  always @(posedge clk) begin
    gx_csr_accepting <= ($urandom_range(99) >= accept_low_pct);
  end

  // Token sink with random ready
  always @(posedge clk) begin
    gx_sym_tok_ready <= ($urandom_range(99) < ready_pct);
  end

  // Return each start tag's credit after a random delay on one of the three lines
  int credit_due[$];
  int credit_budget = -1;
  int outstanding = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    bit [2:0] used;
    used = 0;
    gx_sym_credit_ret <= 0;
    gx_prd_credit_ret <= 0;
    gx_nfa_credit_ret <= 0;
    for (int k = 0; k < credit_due.size() && used != 3'b111; k++) begin
      if (credit_due[k] <= cycle && credit_budget != 0) begin
        int line;
        if (credit_budget > 0) credit_budget--;
        line = $urandom_range(2);
        while (used[line]) line = (line + 1) % 3;
        used[line] = 1;
        case (line)
          0: gx_sym_credit_ret <= 1;
          1: gx_prd_credit_ret <= 1;
          default: gx_nfa_credit_ret <= 1;
        endcase
        credit_due.delete(k);
        outstanding--;
        k--;
      end
    end
    if (rst_n && gx_lex_tok_valid && gx_sym_tok_ready &&
        (gx_lex_tok_event == GX_EV_STAG_NAME || gx_lex_tok_event == GX_EV_STAG)) begin
      credit_due.push_back(cycle + 1 + $urandom_range(credit_delay_max));
      outstanding++;
      if (outstanding > GX_CREDITS) fail($sformatf("%0d start tags outstanding", outstanding));
    end
  end

  // Measure the input gap at each document boundary and the beat spacing inside documents,
  // the group gap at the lexer between documents, and the cycles in which the lexer could
  // take a group of an unfinished document but none is offered
  bit measure = 0;
  int last_beat_cycle = -1;
  int last_tlast_cycle = -1;
  int boundary_gap_max = 0;
  int boundary_gaps = 0;
  int boundary_gap_sum = 0;
  int inner_gap_max = 0;
  int inner_gaps = 0;
  int inner_gap_sum = 0;
  int last_end_group_cycle = -1;
  int group_gap_max = 0;
  int starved = 0;
  int boundary_stalls = 0;
  int first_beat_cycles[$];
  bit grp_open = 0;
  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready && !in_doc_tb) begin
      first_beat_cycles.push_back(cycle);
    end
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      if (measure && !in_doc_tb && last_tlast_cycle >= 0) begin
        boundary_gaps++;
        boundary_gap_sum += cycle - last_tlast_cycle;
        if (cycle - last_tlast_cycle > boundary_gap_max) begin
          boundary_gap_max = cycle - last_tlast_cycle;
        end
      end else if (measure && in_doc_tb && last_beat_cycle >= 0) begin
        inner_gaps++;
        inner_gap_sum += cycle - last_beat_cycle;
        if (cycle - last_beat_cycle > inner_gap_max) inner_gap_max = cycle - last_beat_cycle;
      end
      last_beat_cycle = cycle;
      if (s_axis_tlast) last_tlast_cycle = cycle;
    end
    if (rst_n && gx_ing_grp_valid && gx_lex_grp_ready) begin
      if (measure && !grp_open && last_end_group_cycle >= 0 &&
          cycle - last_end_group_cycle > group_gap_max) begin
        group_gap_max = cycle - last_end_group_cycle;
      end
      if (!grp_open && first_beat_cycles.size() > 0) void'(first_beat_cycles.pop_front());
      grp_open = !gx_ing_grp_end;
      if (gx_ing_grp_end) last_end_group_cycle = cycle;
    end else if (rst_n && measure && grp_open && gx_lex_grp_ready && !gx_ing_grp_valid) begin
      starved++;
    end else if (rst_n && measure && !grp_open && gx_lex_grp_ready && !gx_ing_grp_valid &&
                 first_beat_cycles.size() > 0 && cycle - first_beat_cycles[0] >= 3) begin
      // A beat reaches the group register three cycles after it is taken at the earliest
      boundary_stalls++;
    end
  end

  // Count the cycles in which a marked document is dropped while the next document already
  // waits behind its end in the ingress queue
  int drop_next_queued = 0;
  always @(posedge clk) begin
    if (rst_n && u_ing.gx_ing_drop_q && u_ing.gx_ing_ends_cnt_q != 0 &&
        u_ing.gx_ing_wr_ptr_q != u_ing.gx_ing_head_pos) begin
      drop_next_queued <= drop_next_queued + 1;
    end
  end

  // End a run that stops making progress: no beat, group or token taken for a long time
  localparam int WATCHDOG_CYCLES = 20000;
  int stalled = 0;
  always @(posedge clk) begin
    if (!rst_n || (s_axis_tvalid && s_axis_tready) || (gx_ing_grp_valid && gx_lex_grp_ready) ||
        (gx_lex_tok_valid && gx_sym_tok_ready)) begin
      stalled <= 0;
    end else if (stalled >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no beat, group or token taken in %0d cycles, %0d passed, %0d failed",
             WATCHDOG_CYCLES, passed, failed);
    end else begin
      stalled <= stalled + 1;
    end
  end

  // Collect tokens into records and compare each document at its end
  always @(posedge clk) begin
    if (rst_n && gx_lex_tok_valid && gx_sym_tok_ready) begin
      gx_lex_rec r;
      if (gx_lex_tok_nbytes > GX_W) fail($sformatf("token of %0d bytes", gx_lex_tok_nbytes));
      if (gx_lex_tok_nbytes > 0) begin
        if (acc_bytes.size() > 0 && acc_isval != gx_lex_tok_isval) fail("isval changed in a run");
        acc_isval = gx_lex_tok_isval;
        for (int k = 0; k < gx_lex_tok_nbytes; k++) begin
          acc_bytes.push_back(gx_lex_tok_data[8*k+:8]);
          acc_refm.push_back(gx_lex_tok_refmask[k]);
        end
        if (!(gx_lex_tok_event inside {GX_EV_NONE, GX_EV_STAG_NAME, GX_EV_STAG,
                                       GX_EV_ATTR_NAME, GX_EV_ATTR_VALUE, GX_EV_ETAG})) begin
          fail($sformatf("bytes with event %0d", gx_lex_tok_event));
        end
      end
      if (gx_lex_tok_event != GX_EV_NONE) begin
        r = new();
        r.ev = gx_lex_tok_event;
        r.off = gx_lex_tok_off;
        r.status = gx_lex_tok_status;
        r.code = gx_lex_tok_code;
        if (r.ev != GX_EV_EXC) begin
          r.bytes = acc_bytes;
          r.refm  = acc_refm;
          r.isval = acc_isval;
        end
        acc_bytes.delete();
        acc_refm.delete();
        observed.push_back(r);
        if (r.ev == GX_EV_DOC_END) check_doc();
      end
    end
  end

  function automatic void check_doc();
    gx_lex_rec exp[$];
    string name;
    bit ok = 1;
    if (expected.size() == 0) begin
      fail("document end with nothing expected");
      observed.delete();
      return;
    end
    exp  = expected.pop_front();
    name = expected_name.pop_front();
    if (exp.size() != observed.size()) ok = 0;
    else foreach (exp[k]) if (!exp[k].same_as(observed[k])) ok = 0;
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", name);
      foreach (exp[k]) $display("  expected %s", exp[k].to_string());
      foreach (observed[k]) $display("  observed %s", observed[k].to_string());
    end
    docs_done++;
    observed.delete();
  endfunction

  // Run a list of cases, wait for all results
  task automatic run_cases(gx_case_t cases[$]);
    byte unsigned doc[$];
    foreach (cases[k]) begin
      plan(cases[k], doc);
      send(doc);
    end
    s_axis_tvalid <= 0;
    wait_done();
  endtask

  task automatic wait_done();
    int guard = 0;
    while (docs_done < docs_sent && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    if (docs_done < docs_sent) begin
      fail($sformatf("time-out, %0d of %0d documents done", docs_done, docs_sent));
    end
    repeat (4) @(posedge clk);
    if (!gx_lex_idle || !gx_ing_idle) begin
      fail($sformatf(
           "not idle after the last document: lexer %0b ingress %0b", gx_lex_idle, gx_ing_idle));
    end
  endtask

  // Change the document limit between documents
  task automatic set_limit(int limit);
    wait_done();
    repeat (4) @(posedge clk);
    gx_csr_doc_limit <= limit;
    @(posedge clk);
  endtask

  function automatic gx_case_t mk(string name, string text, int status = -1, int code = 0,
                                  int off = 0, int limit = DOC_MAX);
    gx_case_t c;
    c.name = name;
    c.text = text;
    c.limit = limit;
    c.status = status;
    c.code = code;
    c.off = off;
    return c;
  endfunction

  `include "gx_lex_cases.svh"
  `include "gx_lex_end_path.svh"
  `include "gx_lex_credits.svh"

  initial begin
    s_axis_tvalid = 0;
    s_axis_tdata = 0;
    s_axis_tkeep = 0;
    s_axis_tlast = 0;
    gx_csr_doc_limit = DOC_MAX;
    gx_csr_accepting = 0;
    gx_sym_tok_ready = 0;
    gx_sym_credit_ret = 0;
    gx_prd_credit_ret = 0;
    gx_nfa_credit_ret = 0;
    #1 rst_n = 0;
    repeat (5) @(posedge clk);
    if (s_axis_tready !== 1'b0) fail("tready high during reset");
    check_idle("in reset");
    rst_n <= 1;
    repeat (3) begin
      @(posedge clk);
      check_idle("after reset");
    end
    run_all();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
