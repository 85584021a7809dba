// Large build sizes
localparam GX_W          = 4;
localparam GX_LANES      = 2;
localparam GX_QUERIES    = 4096;
localparam GX_STATES     = 16384;
localparam GX_TRANS      = 32768;
localparam GX_SYMS       = 8192;
localparam GX_PREDS      = 2048;
localparam GX_DEPTH      = 256;
localparam GX_ACTIVE     = 8192;
localparam GX_NHBKT      = 2048;
localparam GX_NSTORE     = 16384;
localparam GX_PBKT       = 512;
localparam GX_TBKT       = 8192;

// Widths of the sizes above
localparam GX_QID_W      = 12;
localparam GX_STATE_W    = 14;
localparam GX_NSYM_W     = 13;
localparam GX_PRED_W     = 11;
localparam GX_DEPTH_W    = 9;
localparam GX_ACT_W      = 13;
localparam GX_NHBKT_W    = 11;
localparam GX_NSTORE_W   = 14;
localparam GX_PBKT_W     = 9;
localparam GX_TBKT_W     = 13;
localparam GX_L2_W       = 6;
