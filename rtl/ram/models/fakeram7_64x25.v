// Model of the fakeram7_64x25 macro
module fakeram7_64x25 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [24:0] wd_in,
    output reg  [24:0] rd_out
);

  reg [24:0] mem[0:63];

  // Write, or read into the output register
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {25{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
