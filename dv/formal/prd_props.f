// Predicate unit properties for the predicate unit test
dv/formal/gx_prd_props_sva.sv
