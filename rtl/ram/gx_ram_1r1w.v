// One-read one-write RAM wrapper
module gx_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter AW    = 8
) (
    input  wire             clk,
    input  wire             re,
    input  wire [   AW-1:0] raddr,
    output reg  [WIDTH-1:0] rdata,
    input  wire             we,
    input  wire [   AW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata
);

  // Register file shapes, in the order of the generate case below. The
  // 128-word register file is left out because its signal pins sit beside
  // the ends of its M4 power stripes, and the router cannot reach them
  // without spacing faults.
  localparam MACRO_KINDS = 2;
  localparam FLOP_BITS = 4096;

  // Count a macro as its area plus this much for halo and routing
  localparam MACRO_OVERHEAD = 300;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  // Cell areas from the liberty files, rounded to square microns
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 229;
        default: macro_area = 82;
      endcase
    end
  endfunction

  `include "gx_ram_pick.vh"

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flop

      reg [WIDTH-1:0] gx_ram_mem     [0:DEPTH-1];
      reg             gx_ram_re_q;
      reg [   AW-1:0] gx_ram_raddr_q;
      reg             gx_ram_we_q;
      reg [   AW-1:0] gx_ram_waddr_q;
      reg [WIDTH-1:0] gx_ram_wdata_q;

      // Register the requests
      always @(posedge clk) begin
        gx_ram_re_q    <= re;
        gx_ram_raddr_q <= raddr;
        gx_ram_we_q    <= we;
        gx_ram_waddr_q <= waddr;
        gx_ram_wdata_q <= wdata;
      end

      // Read before write on one address
      always @(posedge clk) begin
        if (gx_ram_re_q) rdata <= gx_ram_mem[gx_ram_raddr_q];
        if (gx_ram_we_q) gx_ram_mem[gx_ram_waddr_q] <= gx_ram_wdata_q;
      end

    end else begin : g_macro

      localparam KIND = best_kind(DEPTH, WIDTH);
      localparam MD = macro_depth(KIND);
      localparam MW = macro_width(KIND);
      localparam MAW = log2_ceil(MD);
      localparam BANKS = (DEPTH + MD - 1) / MD;
      localparam SLICES = (WIDTH + MW - 1) / MW;
      localparam XW = (AW > MAW ? AW : MAW) + 1;
      localparam BW = XW - MAW;

      wire [             XW-1:0] gx_ram_raddr_x;
      wire [             XW-1:0] gx_ram_waddr_x;
      wire [             BW-1:0] gx_ram_rbank;
      wire [             BW-1:0] gx_ram_wbank;
      wire [      MW*SLICES-1:0] gx_ram_wdata_x;
      wire [WIDTH*(BANKS+1)-1:0] gx_ram_rd_or;
      reg                        gx_ram_rd_q;

      // Split the addresses and pad the data
      assign gx_ram_raddr_x = {{(XW - AW) {1'b0}}, raddr};
      assign gx_ram_waddr_x = {{(XW - AW) {1'b0}}, waddr};
      assign gx_ram_rbank = gx_ram_raddr_x[XW-1:MAW];
      assign gx_ram_wbank = gx_ram_waddr_x[XW-1:MAW];
      assign gx_ram_wdata_x = {{(MW * SLICES - WIDTH) {1'b0}}, wdata};
      assign gx_ram_rd_or[WIDTH-1:0] = {WIDTH{1'b0}};

      genvar bank;
      genvar slice;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [BW-1:0] BANK_ID = bank;
        wire                 gx_ram_ren;
        wire                 gx_ram_wen;
        // Macro bits above WIDTH are written as zero and never read
        /* verilator lint_off UNUSEDSIGNAL */
        wire [MW*SLICES-1:0] gx_ram_q_all;
        /* verilator lint_on UNUSEDSIGNAL */
        reg                  gx_ram_rsel_q;

        // Decode the banks and remember which one a read went to
        assign gx_ram_ren = re && (gx_ram_rbank == BANK_ID);
        assign gx_ram_wen = we && (gx_ram_wbank == BANK_ID);
        always @(posedge clk) begin
          gx_ram_rsel_q <= gx_ram_ren;
        end

        // Merge this bank into the output mux
        assign gx_ram_rd_or[(bank+1)*WIDTH+:WIDTH] = gx_ram_rd_or[bank*WIDTH+:WIDTH] |
            ({WIDTH{gx_ram_rsel_q}} & gx_ram_q_all[WIDTH-1:0]);

        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          wire [MAW-1:0] gx_ram_ra;
          wire [MAW-1:0] gx_ram_wa;
          wire [ MW-1:0] gx_ram_d;
          wire [ MW-1:0] gx_ram_q;
          assign gx_ram_ra = gx_ram_raddr_x[MAW-1:0];
          assign gx_ram_wa = gx_ram_waddr_x[MAW-1:0];
          assign gx_ram_d = gx_ram_wdata_x[slice*MW+:MW];
          assign gx_ram_q_all[slice*MW+:MW] = gx_ram_q;

          // Write every bit; the mask is taken as active high
          case (KIND)
            0: begin : g_m
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (gx_ram_ren),
                  .wen_in   (gx_ram_wen),
                  .raddr_in (gx_ram_ra),
                  .waddr_in (gx_ram_wa),
                  .wdata_in (gx_ram_d),
                  .wmask_in ({MW{1'b1}}),
                  .rdata_out(gx_ram_q)
              );
            end
            default:
            begin : g_m
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (gx_ram_ren),
                  .wen_in   (gx_ram_wen),
                  .raddr_in (gx_ram_ra),
                  .waddr_in (gx_ram_wa),
                  .wdata_in (gx_ram_d),
                  .wmask_in ({MW{1'b1}}),
                  .rdata_out(gx_ram_q)
              );
            end
          endcase
        end
      end

      // Register the read data, held until the next read returns
      always @(posedge clk) begin
        gx_ram_rd_q <= re;
        if (gx_ram_rd_q) rdata <= gx_ram_rd_or[BANKS*WIDTH+:WIDTH];
      end

    end
  endgenerate

endmodule
