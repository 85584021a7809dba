[tasks]
credit
order
cover
pred

[options]
credit: mode bmc
order: mode bmc
cover: mode cover
pred: mode bmc
credit: depth 16
order: depth 15
cover: depth 16
pred: depth 24

[engines]
credit: abc bmc3
order: abc bmc3
cover: smtbmc yices
pred: abc bmc3

[script]
read_slang -DGX_BUILD_SMALL -I. gx_ram_free.sv gx_nfa_iq.v gx_nfa_offer.v gx_nfa_lane.v gx_nfa_out.v gx_nfa_col.v gx_nfa_stream.v gx_nfa_issue.v gx_nfa_tbus.v gx_nfa.v gx_nfa_props.sv --top gx_nfa -G EARLY_RESOLVE=0
setundef -anyseq
prep -top gx_nfa
flatten
techmap t:$shiftx
setundef -anyseq
credit: chformal -remove c:u_gx_nfa_props.first_exc_offset c:u_gx_nfa_props.first_exc_kind c:u_gx_nfa_props.only_end_after_exc c:u_gx_nfa_props.exc_before_end c:u_gx_nfa_props.launch_own_preds
order: chformal -remove c:u_gx_nfa_props.credits_owed c:u_gx_nfa_props.credits_back_when_idle c:u_gx_nfa_props.one_read_open c:u_gx_nfa_props.ae_held_stable c:u_gx_nfa_props.launch_own_preds
cover: chformal -remove c:u_gx_nfa_props.launch_own_preds
pred: chformal -remove c:u_gx_nfa_props.te_no_pred c:u_gx_nfa_props.first_exc_offset c:u_gx_nfa_props.first_exc_kind c:u_gx_nfa_props.only_end_after_exc c:u_gx_nfa_props.exc_before_end c:u_gx_nfa_props.credits_owed c:u_gx_nfa_props.credits_back_when_idle c:u_gx_nfa_props.one_read_open c:u_gx_nfa_props.ae_held_stable

[files]
../../rtl/include/gx_params.vh
../../rtl/include/gx_params_small.vh
../../rtl/include/gx_params_large.vh
../../rtl/include/gx_defs.vh
../../rtl/include/gx_nfa_hash.vh
../../rtl/include/gx_nfa_cancel.vh
../../rtl/gx_nfa_iq.v
../../rtl/gx_nfa_offer.v
../../rtl/gx_nfa_lane.v
../../rtl/gx_nfa_out.v
../../rtl/gx_nfa_col.v
../../rtl/gx_nfa_stream.v
../../rtl/gx_nfa_issue.v
../../rtl/gx_nfa_tbus.v
../../rtl/gx_nfa.v
gx_ram_free.sv
gx_nfa_props.sv
