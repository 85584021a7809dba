// Random traffic against one one-read one-write wrapper
module ram_1r1w_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 16,
    parameter int AW     = 6,
    parameter int CYCLES = 4000
) (
    input logic clk
);

  logic             re;
  logic [   AW-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic             we;
  logic [   AW-1:0] waddr;
  logic [WIDTH-1:0] wdata;

  gx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .AW   (AW)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  logic [WIDTH-1:0] model      [DEPTH];
  bit               known      [DEPTH];
  int               passed;
  int               failed;
  int               collisions;
  bit               done;

  bit               exp_valid  [    3];
  bit               exp_known  [    3];
  logic [WIDTH-1:0] exp_data   [    3];
  bit               hold_known;
  logic [WIDTH-1:0] hold_data;

  // Fill a word 32 bits at a time. The last part-select must stay inside the vector: one
  // simulator leaves the bits written past the end in storage, where they spoil compares.
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  function automatic int random_addr();
    // Favour a few addresses to hit same-cycle reads and writes
    if ($urandom_range(1) == 0) return $urandom_range((DEPTH < 4 ? DEPTH : 4) - 1);
    return $urandom_range(DEPTH - 1);
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    collisions = 0;
    done = 0;
    re = 0;
    we = 0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    hold_known = 0;
    foreach (known[i]) known[i] = 0;
    foreach (exp_valid[i]) exp_valid[i] = 0;

    for (int cycle = 0; cycle < CYCLES + 2; cycle++) begin
      @(posedge clk);
      #1;

      // Check the read data returned this cycle, or the held value
      if (exp_valid[2]) begin
        hold_known = exp_known[2];
        hold_data  = exp_data[2];
      end
      if (hold_known) begin
        if (rdata === hold_data) passed++;
        else begin
          failed++;
          if (failed < 10)
            $display(
                "ram_1r1w %0dx%0d: cycle %0d rdata %h, expected %h",
                DEPTH,
                WIDTH,
                cycle,
                rdata,
                hold_data
            );
        end
      end

      exp_valid[2] = exp_valid[1];
      exp_known[2] = exp_known[1];
      exp_data[2]  = exp_data[1];
      exp_valid[1] = 0;

      // Drive the next requests; a read sees the contents before a same-cycle write
      re    = cycle < CYCLES && $urandom_range(2) != 0;
      we    = cycle < CYCLES && $urandom_range(2) != 0;
      raddr = AW'(random_addr());
      waddr = AW'(random_addr());
      wdata = random_word();
      if (re) begin
        exp_valid[1] = 1;
        exp_known[1] = known[raddr];
        exp_data[1]  = model[raddr];
        if (we && waddr == raddr && known[raddr]) collisions++;
      end
      if (we) begin
        model[waddr] = wdata;
        known[waddr] = 1;
      end
    end
    done = 1;
  end

endmodule
