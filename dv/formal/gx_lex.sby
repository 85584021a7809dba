[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DGX_BUILD_SMALL -I. gx_lex_step.v gx_lex_scan.v gx_lex_ctx.v gx_lex_tok.v gx_lex.v gx_lex_props.sv --top gx_lex
prep -top gx_lex
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/gx_params.vh
../../rtl/include/gx_params_small.vh
../../rtl/include/gx_params_large.vh
../../rtl/include/gx_defs.vh
../../rtl/gx_lex_step.v
../../rtl/gx_lex_scan.v
../../rtl/gx_lex_ctx.v
../../rtl/gx_lex_tok.v
../../rtl/gx_lex.v
gx_lex_props.sv
