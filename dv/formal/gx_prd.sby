[tasks]
events
match
cover

[options]
events: mode bmc
events: depth 16
match: mode bmc
match: depth 20
cover: mode cover
cover: depth 16
cover: skip 15
cover: vcd off

[engines]
events: abc bmc3
match: abc bmc3
cover: smtbmc yices

[script]
read_slang -DGX_BUILD_SMALL -I. gx_ram_free.sv gx_crc32c.v gx_prd_dec.v gx_prd.v gx_prd_props.sv --top gx_prd
setundef -anyseq
prep -top gx_prd
flatten
techmap t:$shiftx
setundef -anyseq
events: chformal -remove c:u_gx_prd_props.value_entry_stored c:u_gx_prd_props.preds_within_limit c:u_gx_prd_props.preds_per_attribute c:u_gx_prd_props.pred_matches_entry
cover: chformal -remove -assert
match: chformal -remove c:u_gx_prd_props.te_held c:u_gx_prd_props.te_kind_known c:u_gx_prd_props.event_expected c:u_gx_prd_props.event_in_order c:u_gx_prd_props.nothing_lost

[files]
../../rtl/include/gx_params.vh
../../rtl/include/gx_params_small.vh
../../rtl/include/gx_params_large.vh
../../rtl/include/gx_defs.vh
../../rtl/gx_crc32c.v
../../rtl/gx_prd_dec.v
../../rtl/gx_prd.v
gx_ram_free.sv
gx_prd_props.sv
