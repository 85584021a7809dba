// Single-port RAM wrapper
module gx_ram_1rw #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter AW    = 8
) (
    input  wire             clk,
    input  wire             req,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output reg  [WIDTH-1:0] rdata
);

  // Macro shapes, in the order of the generate case below
  localparam MACRO_KINDS = 15;
  localparam FLOP_BITS = 4096;

  // Count a macro as its area plus this much for halo and routing
  localparam MACRO_OVERHEAD = 300;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 128;
        1: macro_depth = 2048;
        2: macro_depth = 256;
        3: macro_depth = 256;
        4: macro_depth = 256;
        5: macro_depth = 64;
        6: macro_depth = 64;
        7: macro_depth = 64;
        8: macro_depth = 64;
        9: macro_depth = 256;
        10: macro_depth = 256;
        11: macro_depth = 32;
        12: macro_depth = 512;
        13: macro_depth = 64;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 64;
        1: macro_width = 39;
        2: macro_width = 256;
        3: macro_width = 32;
        4: macro_width = 34;
        5: macro_width = 21;
        6: macro_width = 25;
        7: macro_width = 256;
        8: macro_width = 28;
        9: macro_width = 128;
        10: macro_width = 64;
        11: macro_width = 46;
        12: macro_width = 8;
        13: macro_width = 20;
        default: macro_width = 22;
      endcase
    end
  endfunction

  // Cell areas from the liberty files, rounded to square microns
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 344;
        1: macro_area = 3354;
        2: macro_area = 2752;
        3: macro_area = 344;
        4: macro_area = 365;
        5: macro_area = 56;
        6: macro_area = 67;
        7: macro_area = 1517;
        8: macro_area = 75;
        9: macro_area = 1376;
        10: macro_area = 688;
        11: macro_area = 62;
        12: macro_area = 172;
        13: macro_area = 54;
        default: macro_area = 59;
      endcase
    end
  endfunction

  `include "gx_ram_pick.vh"

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flop

      reg [WIDTH-1:0] gx_ram_mem     [0:DEPTH-1];
      reg             gx_ram_req_q;
      reg             gx_ram_we_q;
      reg [   AW-1:0] gx_ram_addr_q;
      reg [WIDTH-1:0] gx_ram_wdata_q;

      // Register the request
      always @(posedge clk) begin
        gx_ram_req_q   <= req;
        gx_ram_we_q    <= we;
        gx_ram_addr_q  <= addr;
        gx_ram_wdata_q <= wdata;
      end

      // Access the array
      always @(posedge clk) begin
        if (gx_ram_req_q && gx_ram_we_q) gx_ram_mem[gx_ram_addr_q] <= gx_ram_wdata_q;
        if (gx_ram_req_q && !gx_ram_we_q) rdata <= gx_ram_mem[gx_ram_addr_q];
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

      wire [             XW-1:0] gx_ram_addr_x;
      wire [             BW-1:0] gx_ram_bank;
      wire [      MW*SLICES-1:0] gx_ram_wdata_x;
      wire [WIDTH*(BANKS+1)-1:0] gx_ram_rd_or;
      reg                        gx_ram_rd_q;

      // Split the address and pad the data
      assign gx_ram_addr_x  = {{(XW - AW) {1'b0}}, addr};
      assign gx_ram_bank    = gx_ram_addr_x[XW-1:MAW];
      assign gx_ram_wdata_x = {{(MW * SLICES - WIDTH) {1'b0}}, wdata};
      assign gx_ram_rd_or[WIDTH-1:0] = {WIDTH{1'b0}};

      genvar bank;
      genvar slice;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [BW-1:0] BANK_ID = bank;
        wire                 gx_ram_ce;
        // Macro bits above WIDTH are written as zero and never read
        /* verilator lint_off UNUSEDSIGNAL */
        wire [MW*SLICES-1:0] gx_ram_q_all;
        /* verilator lint_on UNUSEDSIGNAL */
        reg                  gx_ram_rsel_q;

        // Decode the bank and remember which one a read went to
        assign gx_ram_ce = req && (gx_ram_bank == BANK_ID);
        always @(posedge clk) begin
          gx_ram_rsel_q <= gx_ram_ce && !we;
        end

        // Merge this bank into the output mux
        assign gx_ram_rd_or[(bank+1)*WIDTH+:WIDTH] = gx_ram_rd_or[bank*WIDTH+:WIDTH] |
            ({WIDTH{gx_ram_rsel_q}} & gx_ram_q_all[WIDTH-1:0]);

        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          wire [MAW-1:0] gx_ram_a;
          wire [ MW-1:0] gx_ram_d;
          wire [ MW-1:0] gx_ram_q;
          assign gx_ram_a = gx_ram_addr_x[MAW-1:0];
          assign gx_ram_d = gx_ram_wdata_x[slice*MW+:MW];
          assign gx_ram_q_all[slice*MW+:MW] = gx_ram_q;

          case (KIND)
            0: begin : g_m
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            1: begin : g_m
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            2: begin : g_m
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            3: begin : g_m
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            4: begin : g_m
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            5: begin : g_m
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            6: begin : g_m
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            7: begin : g_m
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            8: begin : g_m
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            9: begin : g_m
              fakeram_256x128 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            10: begin : g_m
              fakeram_256x64 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            11: begin : g_m
              fakeram_32x46 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            12: begin : g_m
              fakeram_512x8 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            13: begin : g_m
              fakeram_64x20 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
            default:
            begin : g_m
              fakeram_64x22 u_macro (
                  .clk    (clk),
                  .ce_in  (gx_ram_ce),
                  .we_in  (we),
                  .addr_in(gx_ram_a),
                  .wd_in  (gx_ram_d),
                  .rd_out (gx_ram_q)
              );
            end
          endcase
        end
      end

      // Register the read data, held until the next read returns
      always @(posedge clk) begin
        gx_ram_rd_q <= req && !we;
        if (gx_ram_rd_q) rdata <= gx_ram_rd_or[BANKS*WIDTH+:WIDTH];
      end

    end
  endgenerate

endmodule
