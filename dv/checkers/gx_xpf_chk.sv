// Interface checkers of the top
module gx_xpf_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [31:0] s_axis_tdata,
    input wire [ 3:0] s_axis_tkeep,
    input wire        s_axis_tlast,
    input wire        s_axis_tvalid,
    input wire        s_axis_tready,
    input wire [31:0] m_axis_tdata,
    input wire        m_axis_tlast,
    input wire        m_axis_tvalid,
    input wire        m_axis_tready,
    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [11:0] s_axil_araddr,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready
);

  // Document input
  gx_axis_chk #(
      .DATA_W(32),
      .KEEP_W(4)
  ) u_gx_axis_in_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tkeep (s_axis_tkeep),
      .tlast (s_axis_tlast)
  );

  // Result output, which has no tkeep
  gx_axis_chk #(
      .DATA_W(32),
      .KEEP_W(1)
  ) u_gx_axis_out_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tkeep (1'b1),
      .tlast (m_axis_tlast)
  );

  // Register interface
  gx_axil_chk #(
      .ADDR_W(12),
      .DATA_W(32)
  ) u_gx_axil_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (s_axil_awaddr),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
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

  // Keep every ready low during reset
  xpf_ready_low_in_reset :
  assert property (@(posedge clk)
      started && in_reset |-> !s_axis_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("gx_xpf_chk: ready high during reset");

endmodule

bind gx_xpf gx_xpf_chk u_gx_xpf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tkeep  (s_axis_tkeep),
    .s_axis_tlast  (s_axis_tlast),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready)
);
