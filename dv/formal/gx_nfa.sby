[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 20

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DGX_BUILD_SMALL -I. gx_ram_free.sv gx_nfa_lane.v gx_nfa_out.v gx_nfa.v gx_nfa_props.sv --top gx_nfa
prep -top gx_nfa
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/gx_params.vh
../../rtl/include/gx_params_small.vh
../../rtl/include/gx_params_large.vh
../../rtl/include/gx_defs.vh
../../rtl/gx_nfa_lane.v
../../rtl/gx_nfa_out.v
../../rtl/gx_nfa.v
gx_ram_free.sv
gx_nfa_props.sv
