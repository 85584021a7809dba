[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DGX_BUILD_SMALL -I. gx_ram_1rw.v gx_sym_fifo.v gx_sym_check.v gx_sym_props.sv --top gx_sym_check
prep -top gx_sym_check
flatten
techmap t:$shiftx
setundef -anyseq
prove: chformal -remove c:u_gx_sym_props.etag_operand c:u_gx_sym_props.etag_verdict
~bmc: chformal -remove c:u_gx_sym_props.id_one_bit
bmc: chformal -remove -assert c:* c:u_gx_sym_props.etag_operand c:u_gx_sym_props.etag_verdict %u %d

[files]
../../rtl/include/gx_params.vh
../../rtl/include/gx_params_small.vh
../../rtl/include/gx_params_large.vh
../../rtl/include/gx_defs.vh
../../rtl/include/gx_ram_pick.vh
../../rtl/ram/gx_ram_1rw.v
../../rtl/gx_sym_fifo.v
../../rtl/gx_sym_check.v
gx_sym_props.sv
