// Checker of the table RAM inputs between clock edges
module gx_ram_chk #(
    parameter AW    = 8,
    parameter WIDTH = 32
) (
    input wire             clk,
    input wire             req,
    input wire             we,
    input wire [   AW-1:0] addr,
    input wire [WIDTH-1:0] wdata
);

  // Memories that the table bus writes, whose contents must survive a reset. The other
  // memories are scratch space that every reset abandons.
  localparam int TABLES = 10;
  localparam string TABLE_RAMS[TABLES] = '{
      "u_gx_sym_hash0",
      "u_gx_sym_hash1",
      "u_gx_sym_store",
      "u_gx_prd_hash0",
      "u_gx_prd_hash1",
      "u_gx_prd_value",
      "u_hdr",
      "u_trans",
      "u_accept_map",
      "u_query_list"
  };

  // Find the wrapper's instance name in the checker's own path
  function automatic string ram_name(string path);
    int last = -1;
    int first = -1;
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == ".") begin
        first = last;
        last  = i;
      end
    end
    return path.substr(first + 1, last - 1);
  endfunction

  string path;
  bit table_ram = 1'b0;
  initial begin
    path = $sformatf("%m");
    foreach (TABLE_RAMS[i]) if (ram_name(path) == TABLE_RAMS[i]) table_ram = 1'b1;
  end

  // Time of the last rising edge, and the write set up for the next one
  realtime edge_time = -1.0;
  bit write_held = 1'b0;
  logic [AW-1:0] addr_held;
  logic [WIDTH-1:0] wdata_held;

  always @(posedge clk) edge_time = $realtime;

  // Flag a change of address or data while a write is set up, and a write that is set up,
  // away from an edge. A write may only be withdrawn there. An asynchronous reset that clears
  // an address, data or select register shows this way in zero-delay simulation.
  always @(req or we or addr or wdata) begin
    if (table_ram && write_held && (addr !== addr_held || wdata !== wdata_held))
      check_off_edge("address or data changed during a write");
    if (table_ram && !write_held && (req && we) === 1'b1) check_off_edge("write set up");
    write_held = (req && we) === 1'b1;
    addr_held  = addr;
    wdata_held = wdata;
  end

  // Decide at the end of the time step, after the edge of this step was seen
  task automatic check_off_edge(string what);
    fork
      begin
        #0;
        if ($realtime != edge_time) $error("gx_ram_chk: %s: %s between clock edges", path, what);
      end
    join_none
  endtask

endmodule

bind gx_ram_1rw gx_ram_chk #(
    .AW   (AW),
    .WIDTH(WIDTH)
) u_gx_ram_chk (
    .clk  (clk),
    .req  (req),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);

bind gx_ram_1r1w gx_ram_chk #(
    .AW   (AW),
    .WIDTH(WIDTH)
) u_gx_ram_chk (
    .clk  (clk),
    .req  (we),
    .we   (we),
    .addr (waddr),
    .wdata(wdata)
);
