// NFA table bus
module gx_nfa_tbus (
    clk,
    rst_n,
    gx_csr_tbl_req,
    gx_csr_tbl_we,
    gx_csr_tbl_sel,
    gx_csr_tbl_addr,
    gx_nfa_tbl_ack,
    gx_nfa_tbl_rdata,
    gx_nfa_lt_req,
    gx_nfa_lt_trans,
    gx_nfa_lt_we,
    gx_nfa_lt_lane,
    gx_nfa_lt_bank,
    gx_nfa_lt_row,
    gx_nfa_lt_pick,
    gx_nfa_tb_state_q
);

  // Take the shared definitions, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "gx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = GX_NBANKS / GX_LANES;
  localparam LANE_W = GX_NBANK_W - ((BANKS == 2) ? 1 : 0);
  localparam [GX_NBANK_W-1:0] BANK_LANE_MASK = GX_LANES[GX_NBANK_W-1:0] - 1'b1;

  localparam [2:0] TB_IDLE = 3'd0;
  localparam [2:0] TB_ISSUE = 3'd1;
  localparam [2:0] TB_WAIT1 = 3'd2;
  localparam [2:0] TB_WAIT2 = 3'd3;
  localparam [2:0] TB_ACK = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire gx_csr_tbl_req;
  input wire gx_csr_tbl_we;
  input wire [3:0] gx_csr_tbl_sel;
  input wire [GX_TBL_ADDR_W-1:0] gx_csr_tbl_addr;
  output reg gx_nfa_tbl_ack;
  output reg [GX_TBL_DATA_W-1:0] gx_nfa_tbl_rdata;
  output reg gx_nfa_lt_req;
  output reg gx_nfa_lt_trans;
  output reg gx_nfa_lt_we;
  output reg [GX_NBANK_W-1:0] gx_nfa_lt_lane;
  output reg gx_nfa_lt_bank;
  output reg [GX_TBL_ADDR_W-1:0] gx_nfa_lt_row;
  input wire [GX_TBUCKET_W-1:0] gx_nfa_lt_pick;
  output reg [2:0] gx_nfa_tb_state_q;

  // Table bus: find the lane, its bank and the row, and register them towards the RAMs
  wire gx_nfa_tb_trans = gx_csr_tbl_sel == GX_TBL_NFA_TRANS;
  wire gx_nfa_tb_mine = gx_csr_tbl_sel == GX_TBL_NFA_HDR || gx_nfa_tb_trans;
  wire [GX_NBANK_W-1:0] gx_nfa_tb_bank = gx_nfa_tb_trans ?
      gx_csr_tbl_addr[GX_TBKT_W+:GX_NBANK_W] : gx_csr_tbl_addr[GX_NBANK_W-1:0];
  wire [GX_TBL_ADDR_W-1:0] gx_nfa_tb_row = gx_nfa_tb_trans ?
      {{(GX_TBL_ADDR_W - GX_TBKT_W) {1'b0}}, gx_csr_tbl_addr[GX_TBKT_W-1:0]} :
      (gx_csr_tbl_addr >> GX_NBANK_W);
  wire [GX_NBANK_W-1:0] gx_nfa_tb_lane = gx_nfa_tb_bank & BANK_LANE_MASK;
  // A lane of the large build owns one bank, and the small build's lane two
  wire gx_nfa_tb_lbank = (BANKS == 2) ? gx_nfa_tb_bank[LANE_W%GX_NBANK_W] : 1'b0;
  wire gx_nfa_tb_take = gx_nfa_tb_state_q == TB_IDLE && gx_csr_tbl_req && gx_nfa_tb_mine;

  // Hold the kind, lane, bank and row through reset, because they reach the lane RAMs and a
  // reset in the cycle of a table write must change only the write enable
  always @(posedge clk) begin
    if (gx_nfa_tb_take) begin
      gx_nfa_lt_trans <= gx_nfa_tb_trans;
      gx_nfa_lt_lane  <= gx_nfa_tb_lane;
      gx_nfa_lt_bank  <= gx_nfa_tb_lbank;
      gx_nfa_lt_row   <= gx_nfa_tb_row;
    end
  end

  // Step the request and its answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_nfa_tb_state_q <= TB_IDLE;
      gx_nfa_lt_req <= 1'b0;
      gx_nfa_lt_we <= 1'b0;
      gx_nfa_tbl_ack <= 1'b0;
      gx_nfa_tbl_rdata <= {GX_TBL_DATA_W{1'b0}};
    end else begin
      gx_nfa_lt_req <= 1'b0;
      gx_nfa_tbl_ack <= 1'b0;
      gx_nfa_tbl_rdata <= {GX_TBL_DATA_W{1'b0}};
      case (gx_nfa_tb_state_q)
        TB_IDLE: begin
          if (gx_nfa_tb_take) begin
            gx_nfa_tb_state_q <= TB_ISSUE;
            gx_nfa_lt_req <= 1'b1;
            gx_nfa_lt_we <= gx_csr_tbl_we;
          end
        end
        TB_ISSUE: gx_nfa_tb_state_q <= TB_WAIT1;
        TB_WAIT1: gx_nfa_tb_state_q <= TB_WAIT2;
        TB_WAIT2: begin
          gx_nfa_tb_state_q <= TB_ACK;
          gx_nfa_tbl_ack <= 1'b1;
          if (!gx_nfa_lt_we)
            gx_nfa_tbl_rdata <= {{(GX_TBL_DATA_W - GX_TBUCKET_W) {1'b0}}, gx_nfa_lt_pick};
        end
        default:  gx_nfa_tb_state_q <= TB_IDLE;
      endcase
    end
  end

endmodule
