// Random traffic against one single-port wrapper
module ram_1rw_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 16,
    parameter int AW     = 6,
    parameter int CYCLES = 4000
) (
    input logic clk
);

  logic             req;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  gx_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .AW   (AW)
  ) u_dut (
      .clk  (clk),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model      [DEPTH];
  bit               known      [DEPTH];
  int               passed;
  int               failed;
  bit               done;

  // Expected read data two cycles after each request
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
    // Favour a few addresses to repeat reads and writes of one word
    if ($urandom_range(3) == 0) return $urandom_range((DEPTH < 4 ? DEPTH : 4) - 1);
    return $urandom_range(DEPTH - 1);
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    done = 0;
    req = 0;
    we = 0;
    addr = '0;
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
                "ram_1rw %0dx%0d: cycle %0d rdata %h, expected %h",
                DEPTH,
                WIDTH,
                cycle,
                rdata,
                hold_data
            );
        end
      end

      // Shift the expectations
      exp_valid[2] = exp_valid[1];
      exp_known[2] = exp_known[1];
      exp_data[2]  = exp_data[1];
      exp_valid[1] = 0;

      // Drive the next request
      req   = cycle < CYCLES && $urandom_range(3) != 0;
      we    = $urandom_range(1);
      addr  = AW'(random_addr());
      wdata = random_word();
      if (req && we) begin
        model[addr] = wdata;
        known[addr] = 1;
      end else if (req) begin
        exp_valid[1] = 1;
        exp_known[1] = known[addr];
        exp_data[1]  = model[addr];
      end
    end
    done = 1;
  end

endmodule
