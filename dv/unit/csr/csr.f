// Register unit testbench, top tb_gx_csr: make test TEST_ONLY=csr_unit
+incdir+rtl/include
rtl/gx_csr.v
rtl/ram/gx_ram_1rw.v
rtl/ram/gx_ram_1r1w.v
dv/checkers/gx_csr_chk.sv
dv/checkers/gx_axil_chk.sv
dv/checkers/gx_ram_chk.sv
dv/unit/csr/tb_gx_csr.sv
