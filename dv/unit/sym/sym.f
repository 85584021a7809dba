// Run: make test TEST_ONLY=sym, or the simulator with -f dv/unit/sym/sym.f +define+GX_BUILD_LARGE (or GX_BUILD_SMALL) and top tb_gx_sym
+incdir+rtl/include
rtl/gx_crc32c.v
rtl/gx_sym_fifo.v
rtl/gx_sym_lookup.v
rtl/gx_sym_check.v
rtl/gx_sym_front.v
rtl/gx_sym.v
rtl/ram/gx_ram_1rw.v
rtl/ram/gx_ram_1r1w.v
-f rtl/ram/models.f
dv/checkers/gx_sym_chk.sv
dv/unit/sym/tb_gx_sym.sv
dv/formal/gx_sym_props_sva.sv
