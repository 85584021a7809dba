// AXI4-Lite slave protocol checker
module gx_axil_chk #(
    parameter ADDR_W = 12,
    parameter DATA_W = 32,
    parameter OUTSTANDING_W = 8
) (
    input wire                clk,
    input wire                rst_n,
    input wire [  ADDR_W-1:0] awaddr,
    input wire                awvalid,
    input wire                awready,
    input wire [  DATA_W-1:0] wdata,
    input wire [DATA_W/8-1:0] wstrb,
    input wire                wvalid,
    input wire                wready,
    input wire [         1:0] bresp,
    input wire                bvalid,
    input wire                bready,
    input wire [  ADDR_W-1:0] araddr,
    input wire                arvalid,
    input wire                arready,
    input wire [  DATA_W-1:0] rdata,
    input wire [         1:0] rresp,
    input wire                rvalid,
    input wire                rready
);

  // Count requests not yet answered
  reg [OUTSTANDING_W-1:0] aw_open;
  reg [OUTSTANDING_W-1:0] w_open;
  reg [OUTSTANDING_W-1:0] ar_open;
  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;
  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_open  <= '0;
      ar_open <= '0;
    end else begin
      aw_open <= aw_open + OUTSTANDING_W'(aw_fire) - OUTSTANDING_W'(b_fire);
      w_open  <= w_open + OUTSTANDING_W'(w_fire) - OUTSTANDING_W'(b_fire);
      ar_open <= ar_open + OUTSTANDING_W'(ar_fire) - OUTSTANDING_W'(r_fire);
    end
  end

  // Skip the power-up edge, which samples state that no reset edge has cleared yet
  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Flag reset up to the first edge after its release
  reg in_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_reset <= 1'b1;
    else in_reset <= 1'b0;
  end

  wire [9:0] handshakes = {
    awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready
  };
  wire [DATA_W+DATA_W/8-1:0] w_payload = {wdata, wstrb};
  wire [DATA_W+1:0] r_payload = {rdata, rresp};
  wire any_valid = awvalid || wvalid || bvalid || arvalid || rvalid;

  // Reset
  axil_no_valid_in_reset :
  assert property (@(posedge clk) started && in_reset |-> !any_valid)
  else $error("gx_axil_chk: valid high during reset");

  // Unknown values
  axil_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(handshakes))
  else $error("gx_axil_chk: valid or ready unknown");

  axil_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !$isunknown(awaddr))
  else $error("gx_axil_chk: awaddr unknown while awvalid");

  axil_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown(w_payload))
  else $error("gx_axil_chk: wdata unknown while wvalid");

  axil_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !$isunknown(bresp))
  else $error("gx_axil_chk: bresp unknown while bvalid");

  axil_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !$isunknown(araddr))
  else $error("gx_axil_chk: araddr unknown while arvalid");

  axil_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown(r_payload))
  else $error("gx_axil_chk: rdata unknown while rvalid");

  // Valid held until ready
  axil_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
  else $error("gx_axil_chk: awvalid dropped before awready");

  axil_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid)
  else $error("gx_axil_chk: wvalid dropped before wready");

  axil_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid)
  else $error("gx_axil_chk: bvalid dropped before bready");

  axil_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid)
  else $error("gx_axil_chk: arvalid dropped before arready");

  axil_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid)
  else $error("gx_axil_chk: rvalid dropped before rready");

  // Payload stable while waiting
  axil_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(awaddr))
  else $error("gx_axil_chk: awaddr changed while waiting");

  axil_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(w_payload))
  else $error("gx_axil_chk: wdata changed while waiting");

  axil_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> $stable(bresp))
  else $error("gx_axil_chk: bresp changed while waiting");

  axil_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(araddr))
  else $error("gx_axil_chk: araddr changed while waiting");

  axil_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> $stable(r_payload))
  else $error("gx_axil_chk: rdata changed while waiting");

  // One response per request
  axil_b_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> aw_open != 0 && w_open != 0)
  else $error("gx_axil_chk: write response without a write");

  axil_r_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_open != 0)
  else $error("gx_axil_chk: read response without a read");

endmodule
