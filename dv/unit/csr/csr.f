// Register unit testbench, top tb_gx_csr: make test TEST_ONLY=csr_unit
+incdir+rtl/include
rtl/gx_csr.v
dv/checkers/gx_csr_chk.sv
dv/checkers/gx_axil_chk.sv
dv/unit/csr/tb_gx_csr.sv
