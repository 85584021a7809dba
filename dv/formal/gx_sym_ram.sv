// Single-port RAM wrapper for the resolver proofs
module gx_ram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter int AW    = 8
) (
    input  logic             clk,
    input  logic             req,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // Keep every size in flops with the wrapper's timing, a registered request and the array
  // access on the next edge. The macro path of the wrapper has the same timing, and its
  // macro model would put 128 rows of 64 bits into the proof for a 64-entry stack.
  logic [WIDTH-1:0] mem         [DEPTH];
  logic             req_q;
  logic             we_q;
  logic [   AW-1:0] addr_q;
  logic [WIDTH-1:0] wdata_q;

  // Register the request
  always_ff @(posedge clk) begin
    req_q   <= req;
    we_q    <= we;
    addr_q  <= addr;
    wdata_q <= wdata;
  end

  // Access the array
  always_ff @(posedge clk) begin
    if (req_q && we_q) mem[addr_q] <= wdata_q;
    if (req_q && !we_q) rdata <= mem[addr_q];
  end

endmodule
