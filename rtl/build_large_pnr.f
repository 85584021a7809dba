+define+GX_BUILD_LARGE
+define+GX_BUILD_LARGE_PNR
+incdir+rtl/include
