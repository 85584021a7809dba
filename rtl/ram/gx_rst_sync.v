// Reset synchronizer
module gx_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_sync
);

  reg gx_rst_first_q;
  reg gx_rst_second_q;

  // Assert at once, release after two edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_rst_first_q  <= 1'b0;
      gx_rst_second_q <= 1'b0;
    end else begin
      gx_rst_first_q  <= 1'b1;
      gx_rst_second_q <= gx_rst_first_q;
    end
  end

  assign rst_n_sync = gx_rst_second_q;

endmodule
