// Build selection
`ifdef GX_BUILD_LARGE_PNR
`include "gx_params_large_pnr.vh"
`elsif GX_BUILD_LARGE
`include "gx_params_large.vh"
`elsif GX_BUILD_SMALL
`include "gx_params_small.vh"
`else
  gx_params_need_GX_BUILD_LARGE_or_GX_BUILD_SMALL missing_build_define();
`endif
`include "gx_defs.vh"
