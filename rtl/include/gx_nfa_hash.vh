// Transition bucket of a (state, symbol) key

  function [GX_TBKT_W-1:0] gx_nfa_bucket_of;
    input [15:0] state;
    input [15:0] symbol;
    reg [31:0] crc;
    reg [31:0] data;
    integer n;
    begin
      crc  = 32'hFFFF_FFFF;
      data = {symbol, state};
      for (n = 0; n < 32; n = n + 1) begin
        crc = (crc[0] ^ data[n]) ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
      end
      crc = ~crc;
      gx_nfa_bucket_of = crc[GX_TBKT_W-1:0];
    end
  endfunction
