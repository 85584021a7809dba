// Testbench interfaces

interface gx_ctl_if (
    input logic clk
);
  logic rst_n;
  longint unsigned cycle;

  int unsigned resets;

  // Table request of the CSR unit, from its checker
  logic table_request;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Count resets, so that a source can see one that began and ended while it paused
  initial resets = 0;
  always @(negedge rst_n) resets <= resets + 1;
endinterface

interface gx_axis_in_if (
    input logic clk
);
  logic [31:0] tdata;
  logic [3:0] tkeep;
  logic tlast;
  // Masters drive valid low from time zero, as the protocol asks during reset
  logic tvalid = 1'b0;
  logic tready;
endinterface

interface gx_axis_out_if (
    input logic clk
);
  logic [31:0] tdata;
  logic tlast;
  logic tvalid;
  logic tready = 1'b0;
endinterface

interface gx_axil_if (
    input logic clk
);
  logic [11:0] awaddr;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [11:0] araddr;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;
endinterface

// Step progress of the design: one pulse of step_done per start tag whose step finished,
// with the cycles the step took and the size of the parent's active set
interface gx_progress_if (
    input logic clk
);
  logic connected;
  logic step_done;
  logic [31:0] step_cycles;
  logic [31:0] step_states;

  // Work credits: the lexer's free count out of its total, and the start tags the step engine
  // holds from its tag queue until their credits return
  logic [31:0] credits_total;
  logic [31:0] credits_free;
  logic [31:0] engine_tags;
endinterface
