// AXI4-Stream protocol checker
module gx_axis_chk #(
    parameter DATA_W = 32,
    parameter KEEP_W = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              tvalid,
    input wire              tready,
    input wire [DATA_W-1:0] tdata,
    input wire [KEEP_W-1:0] tkeep,
    input wire              tlast
);

  // Flag reset up to the first edge after its release
  // Skip the power-up edge, which samples state that no reset edge has cleared yet
  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  reg in_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_reset <= 1'b1;
    else in_reset <= 1'b0;
  end

  wire [DATA_W+KEEP_W:0] payload = {tdata, tkeep, tlast};
  wire payload_known = !$isunknown(payload);

  // Reset
  axis_no_valid_in_reset :
  assert property (@(posedge clk) started && in_reset |-> !tvalid)
  else $error("gx_axis_chk: tvalid high during reset");

  // Unknown values
  axis_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("gx_axis_chk: tvalid unknown");

  axis_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready))
  else $error("gx_axis_chk: tready unknown");

  axis_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> payload_known)
  else $error("gx_axis_chk: payload unknown while tvalid");

  // Handshake
  axis_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("gx_axis_chk: tvalid dropped before tready");

  axis_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(payload))
  else $error("gx_axis_chk: payload changed while waiting for tready");

endmodule
