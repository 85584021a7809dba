[tasks]
prove
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 40

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
read_slang -DGX_BUILD_SMALL -I. gx_csr.v gx_csr_props.sv --top gx_csr
prep -top gx_csr

[files]
../../rtl/include/gx_params.vh
../../rtl/include/gx_params_small.vh
../../rtl/include/gx_params_large.vh
../../rtl/include/gx_defs.vh
../../rtl/gx_csr.v
gx_csr_props.sv
