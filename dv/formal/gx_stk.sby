[tasks]
reset two
once two dedup
append two fill
ovf two capacity
cover six
once4 four dedup
append4 four fill
ovf4 four capacity
pack pair dedup
pack4 pair4 dedup

[options]
reset: mode prove
once: mode prove
append: mode prove
ovf: mode prove
once4: mode prove
append4: mode prove
ovf4: mode prove
pack: mode bmc
pack: depth 16
pack4: mode bmc
pack4: depth 16
cover: mode cover
cover: depth 30

[engines]
reset: abc pdr
once: abc pdr
append: abc pdr
ovf: abc pdr
once4: abc pdr
append4: abc pdr
ovf4: abc pdr
pack: smtbmc yices
pack4: smtbmc yices
cover: smtbmc yices

[script]
two: read_slang -DGX_BUILD_SMALL -I. -G GEN_W=3 -G STATE_BITS=2 -G DEPTH_MAX=2 -G ACTIVE_MAX=4 -G WORD_SLOTS=2 -G DEDUP_BANKS=2 -G FWD_WORDS=2 gx_ram_1r1w.v gx_stk_list.v gx_stk.v gx_stk_props.sv --top gx_stk
six: read_slang -DGX_BUILD_SMALL -I. -G GEN_W=3 -G STATE_BITS=3 -G DEPTH_MAX=2 -G ACTIVE_MAX=6 -G WORD_SLOTS=2 -G DEDUP_BANKS=2 -G FWD_WORDS=2 gx_ram_1r1w.v gx_stk_list.v gx_stk.v gx_stk_props.sv --top gx_stk
pair: read_slang -DGX_BUILD_SMALL -I. -G GEN_W=3 -G STATE_BITS=3 -G DEPTH_MAX=2 -G ACTIVE_MAX=4 -G WORD_SLOTS=2 -G DEDUP_BANKS=2 -G FWD_WORDS=2 gx_ram_1r1w.v gx_stk_list.v gx_stk.v gx_stk_props.sv --top gx_stk
pair4: read_slang -DGX_BUILD_SMALL -I. -G GEN_W=3 -G STATE_BITS=3 -G DEPTH_MAX=2 -G ACTIVE_MAX=8 -G WORD_SLOTS=4 -G DEDUP_BANKS=2 -G FWD_WORDS=2 gx_ram_1r1w.v gx_stk_list.v gx_stk.v gx_stk_props.sv --top gx_stk
four: read_slang -DGX_BUILD_SMALL -I. -G GEN_W=3 -G STATE_BITS=2 -G DEPTH_MAX=2 -G ACTIVE_MAX=8 -G WORD_SLOTS=4 -G DEDUP_BANKS=2 -G FWD_WORDS=2 gx_ram_1r1w.v gx_stk_list.v gx_stk.v gx_stk_props.sv --top gx_stk
prep -top gx_stk
flatten
setundef -anyseq
reset: chformal -remove c:u_gx_stk_props.once_* c:u_gx_stk_props.append_* c:u_gx_stk_props.ovf_* c:u_gx_stk_props.read_* c:u_gx_stk_props.data_*
dedup: chformal -remove c:u_gx_stk_props.rdenv_* c:u_gx_stk_props.reset_* c:u_gx_stk_props.append_* c:u_gx_stk_props.ovf_* c:u_gx_stk_props.read_* c:u_gx_stk_props.data_*
fill: chformal -remove c:u_gx_stk_props.rdenv_* c:u_gx_stk_props.witenv_* c:u_gx_stk_props.reset_* c:u_gx_stk_props.once_* c:u_gx_stk_props.ovf_* c:u_gx_stk_props.read_* c:u_gx_stk_props.data_*
capacity: chformal -remove c:u_gx_stk_props.rdenv_* c:u_gx_stk_props.witenv_* c:u_gx_stk_props.reset_* c:u_gx_stk_props.once_* c:u_gx_stk_props.append_* c:u_gx_stk_props.read_* c:u_gx_stk_props.data_*
fill: cutpoint w:*u_dd.rdata
capacity: cutpoint w:*u_dd.rdata
opt_clean

[files]
../../rtl/include/gx_params.vh
../../rtl/include/gx_params_small.vh
../../rtl/include/gx_params_large.vh
../../rtl/include/gx_defs.vh
../../rtl/include/gx_ram_pick.vh
../../rtl/ram/gx_ram_1r1w.v
../../rtl/gx_stk_list.v
../../rtl/gx_stk.v
gx_stk_props.sv
