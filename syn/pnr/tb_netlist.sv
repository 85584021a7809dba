// Synthesized netlist testbench

module gx_netlist_tb;
  import gx_tb_pkg::*;

`ifdef GX_BUILD_LARGE
  localparam bit SmallBuild = 1'b0;
`elsif GX_BUILD_SMALL
  localparam bit SmallBuild = 1'b1;
`else
  tb_needs_GX_BUILD_LARGE_or_GX_BUILD_SMALL missing_build_define ();
`endif
  localparam int WatchdogCycles = 200000;

  // Start the clock after the reset edge, so that every flop is still
  // unknown until that edge clears it
  logic clk;
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  gx_ctl_if ctl (.clk(clk));
  gx_axis_in_if axis_in (.clk(clk));
  gx_axis_out_if axis_out (.clk(clk));
  gx_axil_if axil (.clk(clk));
  gx_progress_if progress (.clk(clk));

  initial begin
    ctl.rst_n = 1'b1;
    #1 ctl.rst_n = 1'b0;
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

  // The flat netlist has no step monitor to observe
  assign progress.connected   = 1'b0;
  assign progress.step_done   = 1'b0;
  assign progress.step_cycles = '0;
  assign progress.step_states = '0;

  gx_env env;
  gx_tests tests;

  // Check the ready and valid outputs on every edge once reset is released
  wire [6:0] control_outputs = {
    axis_in.tready,
    axis_out.tvalid,
    axil.awready,
    axil.wready,
    axil.bvalid,
    axil.arready,
    axil.rvalid
  };
  bit released;
  longint unsigned known_edges;
  longint unsigned unknown_edges;

  always @(posedge clk) begin : control_known
    if (ctl.rst_n !== 1'b1) begin
      released <= 1'b0;
    end else begin
      released <= 1'b1;
      if (released) begin
        if ($isunknown(control_outputs)) begin
          unknown_edges <= unknown_edges + 1;
          if (unknown_edges < 4) $error("netlist: control outputs %b unknown after reset", control_outputs);
          if (env != null && unknown_edges == 0)
            env.scoreboard.note_failure("a control output is unknown after reset");
        end else begin
          known_edges <= known_edges + 1;
        end
      end
    end
  end

  // Stop the run when neither stream moves for too long
  longint unsigned quiet;
  always @(posedge clk) begin : watchdog
    if (ctl.rst_n !== 1'b1 || (axis_in.tvalid === 1'b1 && axis_in.tready === 1'b1) ||
        (axis_out.tvalid === 1'b1 && axis_out.tready === 1'b1) ||
        axil.bvalid === 1'b1 || axil.rvalid === 1'b1) begin
      quiet <= 0;
    end else begin
      quiet <= quiet + 1;
      if (quiet > WatchdogCycles) begin
        if (env != null) begin
          env.scoreboard.note_failure("watchdog fired");
          env.finish();
        end
        $fatal(1, "watchdog: no bus or stream progress for %0d cycles", quiet);
      end
    end
  end

  // Run the test named on the command line
  initial begin
    static string test_name = "smoke";
    static int unsigned seed = 1;
    void'($value$plusargs("GX_TEST=%s", test_name));
    void'($value$plusargs("GX_SEED=%d", seed));
    void'($urandom(seed));
    known_edges = 0;
    unknown_edges = 0;
    env = new(ctl, axis_in, axis_out, axil, progress, SmallBuild, seed);
    tests = new(env, seed);
    tests.run(test_name);
    $display("netlist: control outputs known on %0d edges after reset, unknown on %0d",
             known_edges, unknown_edges);
    if (known_edges == 0) $error("netlist: no edge after reset was checked");
    $finish;
  end
endmodule
