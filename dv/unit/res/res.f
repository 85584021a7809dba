// Run the simulator from the repository root with -f dv/unit/res/res.f +define+GX_BUILD_LARGE (or GX_BUILD_SMALL), top tb_res and any seed
+incdir+rtl/include
+incdir+dv/unit/res
rtl/ram/gx_ram_1rw.v
rtl/ram/gx_ram_1r1w.v
-f rtl/ram/models.f
rtl/gx_res_out.v
rtl/gx_res.v
dv/checkers/gx_res_chk.sv
dv/unit/res/tb_res.sv
-f dv/formal/res_props.f
