// Run the simulator from the repository root with -f dv/unit/ram/ram.f, top tb_ram and any seed
+incdir+rtl/include
rtl/ram/gx_ram_1rw.v
rtl/ram/gx_ram_1r1w.v
-f rtl/ram/models.f
dv/unit/ram/ram_1rw_check.sv
dv/unit/ram/ram_1r1w_check.sv
dv/unit/ram/tb_ram.sv
