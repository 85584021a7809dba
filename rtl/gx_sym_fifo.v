// Resolver flop FIFO
module gx_sym_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter AW    = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             gx_sym_fifo_push,
    input  wire [WIDTH-1:0] gx_sym_fifo_wdata,
    input  wire             gx_sym_fifo_pop,
    output wire [WIDTH-1:0] gx_sym_fifo_rdata,
    output reg  [     AW:0] gx_sym_fifo_count,
    output wire             gx_sym_fifo_empty
);

  reg [DEPTH*WIDTH-1:0] gx_sym_fifo_slots_q;
  reg [         AW-1:0] gx_sym_fifo_wptr_q;
  reg [         AW-1:0] gx_sym_fifo_rptr_q;

  assign gx_sym_fifo_empty = (gx_sym_fifo_count == {(AW + 1) {1'b0}});
  assign gx_sym_fifo_rdata = gx_sym_fifo_slots_q[gx_sym_fifo_rptr_q*WIDTH+:WIDTH];

  // Move the pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_fifo_wptr_q <= {AW{1'b0}};
      gx_sym_fifo_rptr_q <= {AW{1'b0}};
      gx_sym_fifo_count  <= {(AW + 1) {1'b0}};
    end else begin
      if (gx_sym_fifo_push) gx_sym_fifo_wptr_q <= gx_sym_fifo_wptr_q + 1'b1;
      if (gx_sym_fifo_pop) gx_sym_fifo_rptr_q <= gx_sym_fifo_rptr_q + 1'b1;
      // Add one on a push alone and all ones on a pop alone
      gx_sym_fifo_count <= gx_sym_fifo_count +
          {{AW{gx_sym_fifo_pop & ~gx_sym_fifo_push}}, gx_sym_fifo_pop ^ gx_sym_fifo_push};
    end
  end

  // Store the entry
  always @(posedge clk) begin
    if (gx_sym_fifo_push) gx_sym_fifo_slots_q[gx_sym_fifo_wptr_q*WIDTH+:WIDTH] <= gx_sym_fifo_wdata;
  end

endmodule
