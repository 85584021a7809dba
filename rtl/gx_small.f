-f rtl/build_small.f
rtl/ram/gx_rst_sync.v
rtl/ram/gx_ram_1rw.v
rtl/ram/gx_ram_1r1w.v
rtl/gx_crc32c.v
rtl/gx_ing.v
rtl/gx_lex_scan.v
rtl/gx_lex_step.v
rtl/gx_lex_ctx.v
rtl/gx_lex_tok.v
rtl/gx_lex.v
rtl/gx_sym_fifo.v
rtl/gx_sym_lookup.v
rtl/gx_sym_check.v
rtl/gx_sym_front.v
rtl/gx_sym.v
rtl/gx_prd_dec.v
rtl/gx_prd.v
rtl/gx_nfa_iq.v
rtl/gx_nfa_offer.v
rtl/gx_nfa_lane.v
rtl/gx_nfa_out.v
rtl/gx_nfa_col.v
rtl/gx_nfa_stream.v
rtl/gx_nfa_issue.v
rtl/gx_nfa_tbus.v
rtl/gx_nfa.v
rtl/gx_stk_list.v
rtl/gx_stk.v
rtl/gx_res_out.v
rtl/gx_res.v
rtl/gx_csr.v
rtl/gx_xpf.v
