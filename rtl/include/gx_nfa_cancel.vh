// Dedup verdict of a marked state on its way to a lane

  function gx_nfa_cancel_of;
    input pend;
    input [TAG_W-1:0] tag;
    input [SLOT_IW-1:0] pos;
    input dv_valid;
    input [TAG_W-1:0] dv_tag;
    input [SPW-1:0] dv_dup;
    integer n;
    begin
      gx_nfa_cancel_of = 1'b0;
      for (n = 0; n < SPW; n = n + 1)
      if (pend && dv_valid && dv_tag == tag && pos == n[SLOT_IW-1:0] && dv_dup[n])
        gx_nfa_cancel_of = 1'b1;
    end
  endfunction
