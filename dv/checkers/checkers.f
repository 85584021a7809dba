dv/checkers/gx_axil_chk.sv
dv/checkers/gx_axis_chk.sv
dv/checkers/gx_csr_chk.sv
dv/checkers/gx_ing_chk.sv
dv/checkers/gx_lex_chk.sv
dv/checkers/gx_nfa_chk.sv
dv/checkers/gx_prd_chk.sv
dv/checkers/gx_res_chk.sv
dv/checkers/gx_stk_chk.sv
dv/checkers/gx_sym_chk.sv
dv/checkers/gx_xpf_chk.sv
dv/checkers/gx_ram_chk.sv
