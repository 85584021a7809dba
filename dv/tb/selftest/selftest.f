+incdir+dv/tb
dv/tb/gx_tb_if.sv
dv/tb/gx_tb_pkg.sv
dv/tb/selftest/gx_selftest.sv
