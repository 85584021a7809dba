// Register unit testbench, from the repository root (GX_BUILD_SMALL for the small build):
// poppy sim -f dv/unit/csr/csr.f +define+GX_BUILD_LARGE --top tb_gx_csr --seed 1
+incdir+rtl/include
rtl/gx_csr.v
dv/checkers/gx_csr_chk.sv
dv/checkers/gx_axil_chk.sv
dv/unit/csr/tb_gx_csr.sv
