// Table memory with free read data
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

  // Give a new value every cycle, so the proof holds for every table content and any read
  (* anyseq *) logic [WIDTH-1:0] free_data;
  assign rdata = free_data;

endmodule
