// Large build structure at reduced sizes, for layout
localparam GX_W          = 4;
localparam GX_LANES      = 8;
localparam GX_QUERIES    = 512;
localparam GX_STATES     = 2048;
localparam GX_TRANS      = 4096;
localparam GX_SYMS       = 1024;
localparam GX_PREDS      = 256;
localparam GX_DEPTH      = 64;
localparam GX_ACTIVE     = 1024;
localparam GX_NHBKT      = 256;
localparam GX_NSTORE     = 2048;
localparam GX_PBKT       = 64;
localparam GX_TBKT       = 256;
localparam GX_NBANKS     = 8;
localparam GX_SPW        = 8;
localparam GX_DBANKS     = 8;

// Widths of the sizes above
localparam GX_QID_W      = 9;
localparam GX_STATE_W    = 11;
localparam GX_NSYM_W     = 10;
localparam GX_PRED_W     = 8;
localparam GX_DEPTH_W    = 7;
localparam GX_ACT_W      = 10;
localparam GX_NHBKT_W    = 8;
localparam GX_NSTORE_W   = 11;
localparam GX_PBKT_W     = 6;
localparam GX_TBKT_W     = 8;
localparam GX_NBANK_W    = 3;
localparam GX_L2_W       = 3;
