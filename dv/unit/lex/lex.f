// Ingress and lexer unit testbench, top tb_lex: make test TEST_ONLY=lex_unit
+incdir+rtl/include
+incdir+dv/unit/lex
rtl/gx_ing.v
rtl/gx_lex_step.v
rtl/gx_lex_scan.v
rtl/gx_lex_ctx.v
rtl/gx_lex_tok.v
rtl/gx_lex.v
dv/checkers/gx_ing_chk.sv
dv/checkers/gx_lex_chk.sv
dv/unit/lex/tb_lex.sv
