// Register unit response and drain properties
module gx_csr_props_sva (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic gx_csr_accepting,
    input logic gx_csr_tbl_req,
    input logic gx_ing_idle,
    input logic gx_csr_drained_q
);

  // Count requests taken and responses given
  logic [1:0] aw_open;
  logic [1:0] w_open;
  logic [1:0] ar_open;
  wire b_take = s_axil_bvalid && s_axil_bready;
  wire r_take = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_open  <= '0;
      ar_open <= '0;
    end else begin
      aw_open <= aw_open + 2'(s_axil_awvalid && s_axil_awready) - 2'(b_take);
      w_open  <= w_open + 2'(s_axil_wvalid && s_axil_wready) - 2'(b_take);
      ar_open <= ar_open + 2'(s_axil_arvalid && s_axil_arready) - 2'(r_take);
    end
  end

  // Check that each response answers a request of its own and a channel holds one at most
  write_response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> aw_open == 2'd1 && w_open == 2'd1);

  read_response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open == 2'd1);

  one_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open <= 2'd1 && w_open <= 2'd1);

  one_read_open :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open <= 2'd1);

  one_response_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_rvalid);

  // Count the cycles a held request waits while the slave itself is free, that is while no
  // response waits for the master and no table request waits for a unit
  localparam int ANSWER_MAX = 4;
  wire slave_held = s_axil_bvalid || s_axil_rvalid || gx_csr_tbl_req;
  logic [3:0] write_wait;
  logic [3:0] read_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_wait <= '0;
      read_wait  <= '0;
    end else begin
      if (s_axil_bvalid) write_wait <= '0;
      else if (aw_open == 2'd1 && w_open == 2'd1 && !slave_held) write_wait <= write_wait + 4'd1;
      if (s_axil_rvalid) read_wait <= '0;
      else if (ar_open == 2'd1 && !slave_held) read_wait <= read_wait + 4'd1;
    end
  end

  write_answered :
  assert property (@(posedge clk) disable iff (!rst_n) write_wait < 4'(ANSWER_MAX));

  read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) read_wait < 4'(ANSWER_MAX));

  // Check that a table request is open only while drained and with the input closed
  table_request_drained :
  assert property (@(posedge clk) disable iff (!rst_n) gx_csr_tbl_req |-> gx_csr_drained_q);

  table_request_input_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_csr_tbl_req |-> !gx_csr_accepting && gx_ing_idle);

  table_request_owns_slave :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gx_csr_tbl_req |-> !s_axil_bvalid && !s_axil_rvalid && aw_open == 2'd1);

endmodule

bind gx_csr gx_csr_props_sva u_gx_csr_props_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .gx_csr_accepting(gx_csr_accepting),
    .gx_csr_tbl_req  (gx_csr_tbl_req),
    .gx_ing_idle     (gx_ing_idle),
    .gx_csr_drained_q(gx_csr_drained_q)
);
