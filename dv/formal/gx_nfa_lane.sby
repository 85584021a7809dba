[tasks]
order
chains
cover

[options]
order: mode bmc
chains: mode prove
cover: mode cover
order: depth 12
cover: depth 12

[engines]
order: abc bmc3
chains: abc pdr
cover: smtbmc yices

[script]
read_slang -DGX_BUILD_LARGE -I. gx_ram_free.sv gx_nfa_iq.v gx_nfa_offer.v gx_nfa_lane.v gx_nfa_lane_props.sv --top gx_nfa_lane
setundef -anyseq
prep -top gx_nfa_lane
flatten
setundef -anyseq
order: chformal -remove c:u_gx_nfa_lane_props.chains_shared
chains: chformal -remove c:u_gx_nfa_lane_props.pq_older_first c:u_gx_nfa_lane_props.pq_steps_live

[files]
../../rtl/include/gx_params.vh
../../rtl/include/gx_params_small.vh
../../rtl/include/gx_params_large.vh
../../rtl/include/gx_params_large_pnr.vh
../../rtl/include/gx_defs.vh
../../rtl/include/gx_nfa_hash.vh
../../rtl/include/gx_nfa_cancel.vh
../../rtl/gx_nfa_iq.v
../../rtl/gx_nfa_offer.v
../../rtl/gx_nfa_lane.v
gx_ram_free.sv
gx_nfa_lane_props.sv
