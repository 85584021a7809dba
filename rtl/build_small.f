+define+GX_BUILD_SMALL
+incdir+rtl/include
