+define+GX_BUILD_LARGE
+incdir+rtl/include
