// NFA and stack unit testbench, top tb_gx_nfa: make test TEST_ONLY=nfa_unit (+define+GX_NFA_TB_GEN_W=15 for the full generation width)
+incdir+rtl/include
rtl/ram/gx_ram_1rw.v
rtl/ram/gx_ram_1r1w.v
-f rtl/ram/models.f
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
dv/checkers/gx_nfa_chk.sv
dv/checkers/gx_stk_chk.sv
dv/unit/nfa/tb_gx_nfa.sv
dv/formal/gx_nfa_props_sva.sv
dv/formal/gx_nfa_lane_props_sva.sv
