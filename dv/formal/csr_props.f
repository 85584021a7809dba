// Register unit properties for the register unit test
dv/formal/gx_csr_props_sva.sv
