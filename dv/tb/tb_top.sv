// Top-level testbench

module tb;
  import gx_tb_pkg::*;

`ifdef GX_BUILD_LARGE
  localparam bit SmallBuild = 1'b0;
`elsif GX_BUILD_SMALL
  localparam bit SmallBuild = 1'b1;
`else
  tb_needs_GX_BUILD_LARGE_or_GX_BUILD_SMALL missing_build_define ();
`endif

  // Start the clock after the reset edge, so that a random start state is
  // cleared by that edge before any flop or checker samples it. The period is
  // 100 time units, so that a test can move rst_n between edges.
  logic clk;
  initial begin
    clk = 1'b0;
    #100;
    forever #50 clk = ~clk;
  end

  gx_ctl_if ctl (.clk(clk));
  gx_axis_in_if axis_in (.clk(clk));
  gx_axis_out_if axis_out (.clk(clk));
  gx_axil_if axil (.clk(clk));
  gx_progress_if progress (.clk(clk));

  initial begin
    ctl.rst_n = 1'b1;
    #50 ctl.rst_n = 1'b0;
  end

  gx_xpf dut (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .s_axis_tdata(axis_in.tdata),
      .s_axis_tkeep(axis_in.tkeep),
      .s_axis_tlast(axis_in.tlast),
      .s_axis_tvalid(axis_in.tvalid),
      .s_axis_tready(axis_in.tready),
      .m_axis_tdata(axis_out.tdata),
      .m_axis_tlast(axis_out.tlast),
      .m_axis_tvalid(axis_out.tvalid),
      .m_axis_tready(axis_out.tready),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_bresp(axil.bresp),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready)
  );

  // Connect the progress hook to the step timer of the step engine's checker
  assign progress.connected   = 1'b1;
  assign progress.step_done   = dut.u_gx_nfa.u_gx_nfa_chk.step_done_q;
  assign progress.step_cycles = 32'(dut.u_gx_nfa.u_gx_nfa_chk.step_cycles_q);
  assign progress.step_states = 32'(dut.u_gx_nfa.u_gx_nfa_chk.step_states_q);

  // Connect the table request of the register unit's checker, for the table write reset test
  assign ctl.table_request = dut.u_gx_csr.u_gx_csr_chk.gx_csr_tbl_req;

  // Connect the credit figures of the lexer's and the step engine's checkers
  assign progress.credits_total = 32'(dut.u_gx_lex.u_gx_lex_chk.CREDITS);
  assign progress.credits_free = 32'(dut.u_gx_lex.u_gx_lex_chk.gx_lex_credits_q);
  assign progress.engine_tags = 32'(dut.u_gx_nfa.u_gx_nfa_chk.credit_owed);

  gx_env env;
  gx_tests tests;

  // Stop the run when results are owed or a beat waits and neither stream moves
  int unsigned watchdog_limit;
  longint unsigned docs_in;
  longint unsigned results_out;
  longint unsigned quiet;

  initial begin
    watchdog_limit = 200000;
    void'($value$plusargs("GX_WATCHDOG=%d", watchdog_limit));
  end

  always @(posedge clk) begin : watchdog
    bit in_beat;
    bit out_beat;
    in_beat  = axis_in.tvalid === 1'b1 && axis_in.tready === 1'b1;
    out_beat = axis_out.tvalid === 1'b1 && axis_out.tready === 1'b1;
    if (ctl.rst_n !== 1'b1) begin
      docs_in <= 0;
      results_out <= 0;
      quiet <= 0;
    end else begin
      if (in_beat && axis_in.tlast === 1'b1) docs_in <= docs_in + 1;
      if (out_beat && axis_out.tlast === 1'b1) results_out <= results_out + 1;
      if (in_beat || out_beat) quiet <= 0;
      else if (docs_in > results_out || axis_in.tvalid === 1'b1) quiet <= quiet + 1;
      if (quiet > watchdog_limit) begin
        if (env != null) begin
          env.scoreboard.note_failure("watchdog fired");
          if (env.driver.busy)
            $display(
                "  document %0d %s in flight, %0d of %0d bytes taken: %s",
                env.driver.current.index,
                env.driver.current.label,
                env.driver.current_sent,
                env.driver.current.bytes.size(),
                gx_excerpt(
                    env.driver.current.bytes, 200
                )
            );
          env.finish();
        end
        $fatal(1, "watchdog: no stream progress for %0d cycles, %0d documents in, %0d results out",
               quiet, docs_in, results_out);
      end
    end
  end

  initial begin
    static string test_name = "smoke";
    static int unsigned seed = 1;
    void'($value$plusargs("GX_TEST=%s", test_name));
    void'($value$plusargs("GX_SEED=%d", seed));
    void'($urandom(seed));
    env   = new(ctl, axis_in, axis_out, axil, progress, SmallBuild, seed);
    tests = new(env, seed);
    tests.run(test_name);
    $finish;
  end
endmodule
