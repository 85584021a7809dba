[tasks]
prove
etag
cover

[options]
prove: mode prove
etag: mode bmc
etag: depth 13
cover: mode cover
cover: depth 20
cover: skip 11
cover: vcd off

[engines]
prove: abc pdr
etag: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -DGX_BUILD_SMALL -I. gx_sym_ram.sv gx_sym_fifo.v gx_sym_check.v gx_sym_props.sv --top gx_sym_check
prove: prep -top gx_sym_check
~prove: read_slang -DGX_BUILD_SMALL -I. gx_sym_ram.sv gx_sym_fifo.v gx_sym_check.v gx_sym_props.sv gx_sym_narrow.sv --top gx_sym_narrow
~prove: prep -top gx_sym_narrow
flatten
techmap t:$shiftx
setundef -anyseq
~prove: memory_map
~prove: setundef -zero -init c:* t:*dff* %co w:*witness_level %i %ci %d
~prove: opt -full c:* t:*dff* %co w:*witness_level %i %ci %d
~prove: opt_dff -sat c:* t:*dff* %co w:*witness_level %i %ci %d
prove: chformal -remove c:*u_gx_sym_props.etag_operand c:*u_gx_sym_props.etag_verdict c:*u_gx_sym_props.peek_operand
etag: chformal -remove -assert c:* c:*u_gx_sym_props.etag_operand c:*u_gx_sym_props.etag_verdict %u c:*u_gx_sym_props.peek_operand %u %d

[files]
../../rtl/include/gx_params.vh
../../rtl/include/gx_params_small.vh
../../rtl/include/gx_params_large.vh
../../rtl/include/gx_defs.vh
../../rtl/include/gx_sym_entry.vh
../../rtl/gx_sym_fifo.v
../../rtl/gx_sym_check.v
gx_sym_props.sv
gx_sym_narrow.sv
gx_sym_ram.sv
