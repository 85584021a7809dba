// Reset synchronizer
module gx_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_sync
);

  reg [1:0] stage;

  // Assert at once, release after two edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage <= 2'b00;
    else stage <= {stage[0], 1'b1};
  end

  assign rst_n_sync = stage[1];

endmodule
