// Active-state stack properties for the NFA unit test
dv/formal/gx_stk_props_sva.sv
