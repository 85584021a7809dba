// Result unit properties for the result unit test
dv/formal/gx_res_props_sva.sv
