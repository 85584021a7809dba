// AXI4-Lite register agent

// Register addresses
localparam int GX_REG_ID = 'h000;
localparam int GX_REG_VERSION = 'h004;
localparam int GX_REG_BUILD = 'h008;
localparam int GX_REG_CAP_QUERIES = 'h010;
localparam int GX_REG_CHAIN_LIMIT = 'h038;
localparam int GX_REG_CAP_NFA_BANKS = 'h03C;
localparam int GX_REG_CTRL = 'h040;
localparam int GX_REG_STATUS = 'h044;
localparam int GX_REG_START_STATE = 'h048;
localparam int GX_REG_ACCEPT_COUNT = 'h04C;
localparam int GX_REG_DOC_LIMIT = 'h050;
// SPREAD_FIRST at 0x054 is GX_REG_SPREAD_FIRST in the compiler, which writes it with the image
localparam int GX_REG_TBL_SEL = 'h080;
localparam int GX_REG_TBL_ADDR = 'h084;
localparam int GX_REG_TBL_CMD = 'h088;
localparam int GX_REG_TBL_DATA = 'h0C0;
localparam int GX_REG_CNT_DOCS = 'h100;
localparam int GX_REG_CNT_MAL = 'h140;
localparam int GX_REG_CNT_OVF = 'h180;

localparam int GX_RESP_OKAY = 0;
localparam int GX_RESP_SLVERR = 2;

class gx_axil_agent;
  virtual gx_axil_if vif;
  int timeout_cycles = 100000;

  // Table stage as last written, for skipping unchanged words
  bit [31:0] stage[16];
  bit stage_known[16];
  int staged_sel = -1;
  int staged_addr = -1;

  // Entries as last written, by select and address
  bit [511:0] written[longint];
  bit skip_unchanged = 1;

  int entries_written;

  // Stimulus switches: most cycles before bready or rready, and the percentage of writes
  // that offer the address and the data up to max_split cycles apart, in either order
  int response_delay = 0;
  int split_percent = 0;
  int max_split = 3;

  function new(virtual gx_axil_if vif);
    this.vif = vif;
    forget_stage();
  endfunction

  task idle_bus();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awaddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
  endtask

  // After a reset the stage and the select and address registers are unknown
  function void forget_stage();
    foreach (stage_known[i]) stage_known[i] = 0;
    staged_sel  = -1;
    staged_addr = -1;
  endfunction

  task write(int addr, bit [31:0] data, output int resp);
    bit address_done = 0;
    bit data_done = 0;
    int waited = 0;
    int address_hold = 0;
    int data_hold = 0;
    if (split_percent > 0 && $urandom_range(99) < split_percent) begin
      if ($urandom_range(1)) address_hold = $urandom_range(max_split, 1);
      else data_hold = $urandom_range(max_split, 1);
    end
    vif.awaddr  <= addr[11:0];
    vif.awvalid <= address_hold == 0;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hF;
    vif.wvalid  <= data_hold == 0;
    vif.bready  <= response_delay == 0;
    while (!(address_done && data_done)) begin
      @(posedge vif.clk);
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        address_done = 1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        data_done = 1;
        vif.wvalid <= 1'b0;
      end
      if (address_hold > 0 && --address_hold == 0) vif.awvalid <= 1'b1;
      if (data_hold > 0 && --data_hold == 0) vif.wvalid <= 1'b1;
      if (++waited > timeout_cycles) $fatal(1, "AXI4-Lite write to 0x%03h not taken", addr);
    end
    while (vif.bvalid !== 1'b1) begin
      @(posedge vif.clk);
      if (++waited > timeout_cycles) $fatal(1, "AXI4-Lite write to 0x%03h got no response", addr);
    end
    if (response_delay > 0) begin
      repeat ($urandom_range(response_delay)) @(posedge vif.clk);
      vif.bready <= 1'b1;
      @(posedge vif.clk);
    end
    resp = vif.bresp;
    vif.bready <= 1'b0;
  endtask

  task read(int addr, output bit [31:0] data, output int resp);
    int waited = 0;
    vif.araddr  <= addr[11:0];
    vif.arvalid <= 1'b1;
    vif.rready  <= response_delay == 0;
    do begin
      @(posedge vif.clk);
      if (++waited > timeout_cycles) $fatal(1, "AXI4-Lite read of 0x%03h not taken", addr);
    end while (vif.arready !== 1'b1);
    vif.arvalid <= 1'b0;
    while (vif.rvalid !== 1'b1) begin
      @(posedge vif.clk);
      if (++waited > timeout_cycles) $fatal(1, "AXI4-Lite read of 0x%03h got no data", addr);
    end
    if (response_delay > 0) begin
      repeat ($urandom_range(response_delay)) @(posedge vif.clk);
      vif.rready <= 1'b1;
      @(posedge vif.clk);
    end
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
  endtask

  // Write one table entry, or the register of a register entry; returns the worst response
  task write_entry(gx_tbl_entry_t e, output int resp);
    int r;
    resp = GX_RESP_OKAY;
    if (e.sel == GX_SEL_REGISTER) begin
      write(e.addr, e.data[31:0], resp);
      return;
    end
    for (int w = 0; w < 16; w++) begin
      bit [31:0] word = e.data[32*w+:32];
      if (!stage_known[w] || stage[w] != word) begin
        write(GX_REG_TBL_DATA + 4 * w, word, r);
        if (r != GX_RESP_OKAY) resp = r;
        stage[w] = word;
        stage_known[w] = 1;
      end
    end
    if (staged_addr != e.addr) begin
      write(GX_REG_TBL_ADDR, e.addr, r);
      if (r != GX_RESP_OKAY) resp = r;
      staged_addr = e.addr;
    end
    if (staged_sel != e.sel) begin
      write(GX_REG_TBL_SEL, e.sel, r);
      if (r != GX_RESP_OKAY) resp = r;
      staged_sel = e.sel;
    end
    write(GX_REG_TBL_CMD, 1, r);
    if (r != GX_RESP_OKAY) resp = r;
    entries_written++;
  endtask

  // Read one table entry back through the stage
  task read_entry(int sel, int addr, output bit [511:0] data, output int resp);
    int r;
    bit [31:0] word;
    resp = GX_RESP_OKAY;
    data = '0;
    if (sel == GX_SEL_REGISTER) begin
      read(addr, word, resp);
      data[31:0] = word;
      return;
    end
    write(GX_REG_TBL_ADDR, addr, r);
    staged_addr = addr;
    write(GX_REG_TBL_SEL, sel, r);
    staged_sel = sel;
    write(GX_REG_TBL_CMD, 2, r);
    if (r != GX_RESP_OKAY) resp = r;
    for (int w = 0; w < 16; w++) begin
      read(GX_REG_TBL_DATA + 4 * w, word, r);
      if (r != GX_RESP_OKAY) resp = r;
      data[32*w+:32] = word;
      stage[w] = word;
      stage_known[w] = 1;
    end
  endtask

  // Load an image; returns the number of entries that did not get OKAY. Register entries
  // are always written, because reset returns the image registers to their reset values.
  task load_image(gx_tbl_entry_t entries[$], output int rejected);
    rejected = 0;
    foreach (entries[i]) begin
      longint key = (longint'(entries[i].sel) << 32) | entries[i].addr;
      int resp;
      bit is_register = entries[i].sel == GX_SEL_REGISTER;
      if (!is_register && skip_unchanged && written.exists(key) && written[key] == entries[i].data)
        continue;
      write_entry(entries[i], resp);
      if (resp != GX_RESP_OKAY) rejected++;
      if (!is_register) written[key] = entries[i].data;
    end
  endtask
endclass
