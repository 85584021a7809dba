// make test TEST_ONLY=prd, or the simulator on @build and this list with top tb_gx_prd from the repository root
+incdir+rtl/include
+incdir+dv/unit/prd
rtl/gx_crc32c.v
rtl/ram/gx_ram_1rw.v
-f rtl/ram/models.f
rtl/gx_prd_dec.v
rtl/gx_prd.v
dv/checkers/gx_prd_chk.sv
dv/unit/prd/tb_gx_prd.sv
