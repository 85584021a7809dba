[tasks]
order
end
idle
cover

[options]
~cover: mode bmc
cover: mode cover
order: depth 12
end: depth 14
idle: depth 14
cover: depth 14

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
read_slang -DGX_BUILD_SMALL -I. gx_ing.v gx_ing_props.sv --top gx_ing
prep -top gx_ing
flatten
techmap t:$shiftx
setundef -anyseq
order: chformal -remove c:u_gx_ing_props.end_* c:u_gx_ing_props.idle_*
end: chformal -remove c:u_gx_ing_props.order_* c:u_gx_ing_props.idle_*
idle: chformal -remove c:u_gx_ing_props.order_* c:u_gx_ing_props.end_*

[files]
../../rtl/include/gx_params.vh
../../rtl/include/gx_params_small.vh
../../rtl/include/gx_params_large.vh
../../rtl/include/gx_defs.vh
../../rtl/gx_ing.v
gx_ing_props.sv
