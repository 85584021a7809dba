// NFA unit testbench, from the repository root (GX_BUILD_SMALL for the small build; +define+GX_NFA_TB_GEN_W=16 for the full generation width):
// poppy sim -f dv/unit/nfa/nfa.f +define+GX_BUILD_LARGE --top tb_gx_nfa --seed 1
+incdir+rtl/include
rtl/ram/gx_ram_1rw.v
rtl/ram/gx_ram_1r1w.v
-f rtl/ram/models.f
rtl/gx_nfa_lane.v
rtl/gx_nfa_out.v
rtl/gx_nfa.v
rtl/gx_stk.v
dv/checkers/gx_nfa_chk.sv
dv/checkers/gx_stk_chk.sv
dv/unit/nfa/tb_gx_nfa.sv
