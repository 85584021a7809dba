+define+GX_BUILD_LARGE_PNR
-f rtl/build_large.f
