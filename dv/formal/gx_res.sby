[tasks]
order
docs
status
ids
apart
empty
cover

[options]
order: mode prove
docs: mode prove
docs: depth 6
apart: mode bmc
apart: depth 25
status: mode bmc
status: depth 16
ids: mode bmc
ids: depth 20
empty: mode bmc
empty: depth 17
cover: mode cover
cover: depth 30
cover: skip 25
cover: vcd off

[engines]
order: abc pdr
docs: smtbmc yices
apart: abc bmc3
status: abc bmc3
ids: abc bmc3
empty: abc bmc3
cover: smtbmc yices

[script]
read_slang -DGX_BUILD_SMALL -I. gx_ram_1rw.v gx_ram_1r1w.v gx_res_out.v gx_res.v gx_res_props.sv --top gx_res -G STATES=4 -G ITEMS=4 -G WORDS=2 -G WORD_BITS=4 -G SEQ_BITS=3
prep -top gx_res
flatten
setundef -undriven -anyseq
order: chformal -assert -remove c:u_gx_res_props.packet_has_document c:u_gx_res_props.packet_documents_bounded c:u_gx_res_props.idle_* c:u_gx_res_props.witness_header_after_end c:u_gx_res_props.witness_status_kept c:u_gx_res_props.witness_offset_kept c:u_gx_res_props.ids_* c:u_gx_res_props.pair_* c:u_gx_res_props.low_* c:u_gx_res_props.count_matches_ids c:u_gx_res_props.fill_* c:u_gx_res_props.count_apart c:u_gx_res_props.witness_empty_document
docs: chformal -assert -remove c:u_gx_res_props.packet_framing c:u_gx_res_props.packet_in_order c:u_gx_res_props.header_* c:u_gx_res_props.offset_* c:u_gx_res_props.witness_header_after_end c:u_gx_res_props.witness_status_kept c:u_gx_res_props.witness_offset_kept c:u_gx_res_props.ids_* c:u_gx_res_props.pair_* c:u_gx_res_props.low_* c:u_gx_res_props.count_matches_ids c:u_gx_res_props.fill_* c:u_gx_res_props.count_apart c:u_gx_res_props.witness_empty_document
status: chformal -assert -remove c:u_gx_res_props.packet_framing c:u_gx_res_props.packet_in_order c:u_gx_res_props.header_* c:u_gx_res_props.offset_* c:u_gx_res_props.packet_has_document c:u_gx_res_props.packet_documents_bounded c:u_gx_res_props.idle_* c:u_gx_res_props.ids_* c:u_gx_res_props.pair_* c:u_gx_res_props.low_* c:u_gx_res_props.count_matches_ids c:u_gx_res_props.fill_* c:u_gx_res_props.count_apart c:u_gx_res_props.witness_empty_document
ids: chformal -assert -remove c:u_gx_res_props.packet_framing c:u_gx_res_props.packet_in_order c:u_gx_res_props.header_* c:u_gx_res_props.offset_* c:u_gx_res_props.packet_has_document c:u_gx_res_props.packet_documents_bounded c:u_gx_res_props.idle_* c:u_gx_res_props.witness_header_after_end c:u_gx_res_props.witness_status_kept c:u_gx_res_props.witness_offset_kept c:u_gx_res_props.fill_* c:u_gx_res_props.count_apart c:u_gx_res_props.witness_empty_document
apart: chformal -assert -remove c:u_gx_res_props.packet_framing c:u_gx_res_props.packet_in_order c:u_gx_res_props.header_* c:u_gx_res_props.offset_* c:u_gx_res_props.packet_has_document c:u_gx_res_props.packet_documents_bounded c:u_gx_res_props.idle_* c:u_gx_res_props.witness_header_after_end c:u_gx_res_props.witness_status_kept c:u_gx_res_props.witness_offset_kept c:u_gx_res_props.ids_* c:u_gx_res_props.pair_* c:u_gx_res_props.low_* c:u_gx_res_props.count_matches_ids c:u_gx_res_props.witness_empty_document
empty: chformal -assert -remove c:u_gx_res_props.packet_framing c:u_gx_res_props.packet_in_order c:u_gx_res_props.header_* c:u_gx_res_props.offset_* c:u_gx_res_props.packet_has_document c:u_gx_res_props.packet_documents_bounded c:u_gx_res_props.idle_* c:u_gx_res_props.witness_header_after_end c:u_gx_res_props.witness_status_kept c:u_gx_res_props.witness_offset_kept c:u_gx_res_props.ids_* c:u_gx_res_props.pair_* c:u_gx_res_props.low_* c:u_gx_res_props.count_matches_ids c:u_gx_res_props.fill_* c:u_gx_res_props.count_apart

[files]
../../rtl/include/gx_params.vh
../../rtl/include/gx_params_small.vh
../../rtl/include/gx_params_large.vh
../../rtl/include/gx_defs.vh
../../rtl/include/gx_ram_pick.vh
../../rtl/ram/gx_ram_1rw.v
../../rtl/ram/gx_ram_1r1w.v
../../rtl/gx_res_out.v
../../rtl/gx_res.v
gx_res_props.sv
