// CRC-32C update over up to NB bytes
module gx_crc32c #(
    parameter NB = 4
) (
    input  wire [31:0]   crc_in,
    input  wire [8*NB-1:0] data,
    input  wire [2:0]    count,
    output reg  [31:0]   crc_out
);

  localparam [31:0] POLY = 32'h82F63B78;

  // Shift one byte through the reflected polynomial
  function [31:0] crc_byte;
    input [31:0] crc;
    input [7:0] b;
    integer bit_index;
    reg [31:0] c;
    begin
      c = crc ^ {24'd0, b};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        c = c[0] ? ((c >> 1) ^ POLY) : (c >> 1);
      end
      crc_byte = c;
    end
  endfunction

  reg [31:0] partial [0:NB];
  integer byte_index;

  // Chain the bytes and pick the result after count of them
  always @* begin
    partial[0] = crc_in;
    for (byte_index = 0; byte_index < NB; byte_index = byte_index + 1) begin
      partial[byte_index+1] = crc_byte(partial[byte_index], data[8*byte_index+:8]);
    end
    crc_out = crc_in;
    for (byte_index = 1; byte_index <= NB; byte_index = byte_index + 1) begin
      if ({29'd0, count} == byte_index) crc_out = partial[byte_index];
    end
  end

endmodule
