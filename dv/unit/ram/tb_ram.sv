// Wrapper unit test
module tb_ram;

  logic clk = 0;
  always #5 clk = ~clk;

  // Flop arrays
  ram_1rw_check #(
      .DEPTH(40),
      .WIDTH(17),
      .AW(6)
  ) u_rw_flop_odd (
      .clk(clk)
  );
  ram_1rw_check #(
      .DEPTH(64),
      .WIDTH(64),
      .AW(6)
  ) u_rw_flop_full (
      .clk(clk)
  );
  ram_1r1w_check #(
      .DEPTH(13),
      .WIDTH(33),
      .AW(4)
  ) u_rf_flop_odd (
      .clk(clk)
  );
  ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(64),
      .AW(6)
  ) u_rf_flop_full (
      .clk(clk)
  );

  // Macro tiles: in depth, in width, and both, with odd sizes
  ram_1rw_check #(
      .DEPTH(700),
      .WIDTH(45),
      .AW(10)
  ) u_rw_depth (
      .clk(clk)
  );
  ram_1rw_check #(
      .DEPTH(300),
      .WIDTH(19),
      .AW(9)
  ) u_rw_width (
      .clk(clk)
  );
  ram_1rw_check #(
      .DEPTH(1000),
      .WIDTH(5),
      .AW(10)
  ) u_rw_narrow (
      .clk(clk)
  );
  ram_1rw_check #(
      .DEPTH(2100),
      .WIDTH(80),
      .AW(12)
  ) u_rw_both (
      .clk(clk)
  );
  ram_1r1w_check #(
      .DEPTH(200),
      .WIDTH(70),
      .AW(8)
  ) u_rf_both (
      .clk(clk)
  );
  ram_1r1w_check #(
      .DEPTH(300),
      .WIDTH(40),
      .AW(9)
  ) u_rf_depth (
      .clk(clk)
  );
  ram_1r1w_check #(
      .DEPTH(70),
      .WIDTH(100),
      .AW(7)
  ) u_rf_width (
      .clk(clk)
  );

  int passed;
  int failed;
  int cycle = 0;

  // Show progress, and end a run whose checks never finish
  localparam int WATCHDOG_CYCLES = 10000;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 1000 == 999) $display("tb_ram: cycle %0d", cycle + 1);
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: checks not done after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Report each shape and the total
  task automatic report(string name, int shape_passed, int shape_failed);
    $display("tb_ram: %s: %0d checks passed, %0d failed", name, shape_passed, shape_failed);
    passed += shape_passed;
    failed += shape_failed;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    wait (u_rw_flop_odd.done && u_rw_both.done && u_rf_both.done);
    @(posedge clk);
    report("1rw 40x17", u_rw_flop_odd.passed, u_rw_flop_odd.failed);
    report("1rw 64x64", u_rw_flop_full.passed, u_rw_flop_full.failed);
    report("1r1w 13x33", u_rf_flop_odd.passed, u_rf_flop_odd.failed);
    report("1r1w 64x64", u_rf_flop_full.passed, u_rf_flop_full.failed);
    report("1rw 700x45", u_rw_depth.passed, u_rw_depth.failed);
    report("1rw 300x19", u_rw_width.passed, u_rw_width.failed);
    report("1rw 1000x5", u_rw_narrow.passed, u_rw_narrow.failed);
    report("1rw 2100x80", u_rw_both.passed, u_rw_both.failed);
    report("1r1w 200x70", u_rf_both.passed, u_rf_both.failed);
    report("1r1w 300x40", u_rf_depth.passed, u_rf_depth.failed);
    report("1r1w 70x100", u_rf_width.passed, u_rf_width.failed);
    $display("tb_ram: %0d same-cycle read and write collisions on 200x70", u_rf_both.collisions);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_ram: read data mismatches");
    $finish;
  end

endmodule
