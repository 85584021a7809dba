+define+GX_BUILD_LARGE_PNR
-f rtl/gx_large.f
