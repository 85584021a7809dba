// Resolver tag stack entry
localparam GX_SYM_LEN_W = 8;
localparam GX_SYM_EN_CRC = 0;
localparam GX_SYM_EN_LEN = GX_SYM_EN_CRC + 32;
localparam GX_SYM_EN_SYM = GX_SYM_EN_LEN + GX_SYM_LEN_W;
localparam GX_SYM_EN_PTR = GX_SYM_EN_SYM + GX_SYM_W;
localparam GX_SYM_EN_AMB = GX_SYM_EN_PTR + GX_NSTORE_W;
localparam GX_SYM_EN_HEAD = GX_SYM_EN_AMB + 1;
localparam GX_SYM_ENTRY_W = GX_SYM_EN_HEAD + 64;
