// Shared limits
localparam GX_OFF_W        = 25;
localparam GX_DOC_MAX      = 25'd16777216;
localparam GX_NAME_MAX     = 255;
localparam GX_ATTR_MAX     = 32;
localparam GX_PVAL_MAX     = 32;
localparam GX_CHAIN_LIMIT  = 64;
localparam GX_GEN_W        = 15;
localparam GX_CREDITS      = 3;
localparam GX_SEQ_W        = 16;
localparam GX_CNT_W        = 13;

// Symbol space: names, then the unknown and the wildcard symbol
localparam GX_SYM_W        = GX_NSYM_W + 1;
localparam GX_SYM_UNKNOWN  = GX_SYMS;
localparam GX_SYM_WILD     = GX_SYMS + 1;

// Predicate key field: a predicate ID, or NONE
localparam GX_PKEY_W       = GX_PRED_W + 1;
localparam GX_PKEY_NONE    = GX_PREDS;

// Result status
localparam [1:0] GX_ST_OK        = 2'd0;
localparam [1:0] GX_ST_MALFORMED = 2'd1;
localparam [1:0] GX_ST_OVERFLOW  = 2'd2;

// MALFORMED codes
localparam [3:0] GX_MAL_UTF8      = 4'd1;
localparam [3:0] GX_MAL_CHAR      = 4'd2;
localparam [3:0] GX_MAL_EOF       = 4'd3;
localparam [3:0] GX_MAL_DOCTYPE   = 4'd4;
localparam [3:0] GX_MAL_XMLDECL   = 4'd5;
localparam [3:0] GX_MAL_SYNTAX    = 4'd6;
localparam [3:0] GX_MAL_ROOT      = 4'd7;
localparam [3:0] GX_MAL_CDEND     = 4'd8;
localparam [3:0] GX_MAL_REFSYNTAX = 4'd9;
localparam [3:0] GX_MAL_REFNAME   = 4'd10;
localparam [3:0] GX_MAL_REFCHAR   = 4'd11;
localparam [3:0] GX_MAL_MISMATCH  = 4'd12;
localparam [3:0] GX_MAL_DUPATTR   = 4'd13;
localparam [3:0] GX_MAL_COMMENT   = 4'd14;

// OVERFLOW limit codes
localparam [3:0] GX_OVF_NAMELEN   = 4'd1;
localparam [3:0] GX_OVF_ATTRS     = 4'd2;
localparam [3:0] GX_OVF_DOCLEN    = 4'd3;
localparam [3:0] GX_OVF_DEPTH     = 4'd4;
localparam [3:0] GX_OVF_ACTIVE    = 4'd5;
localparam [3:0] GX_OVF_TABLE     = 4'd6;

// Token events, lexer to resolver to predicate unit
localparam [3:0] GX_EV_NONE       = 4'd0;
localparam [3:0] GX_EV_STAG_NAME  = 4'd1;
localparam [3:0] GX_EV_STAG       = 4'd2;
localparam [3:0] GX_EV_ATTR_NAME  = 4'd3;
localparam [3:0] GX_EV_ATTR_VALUE = 4'd4;
localparam [3:0] GX_EV_STAG_CLOSE = 4'd5;
localparam [3:0] GX_EV_STAG_EMPTY = 4'd6;
localparam [3:0] GX_EV_ETAG       = 4'd7;
localparam [3:0] GX_EV_DOC_END    = 4'd8;
localparam [3:0] GX_EV_EXC        = 4'd9;

// Tag events, predicate unit to NFA
localparam [2:0] GX_TE_PRED       = 3'd1;
localparam [2:0] GX_TE_START      = 3'd2;
localparam [2:0] GX_TE_END        = 3'd3;
localparam [2:0] GX_TE_DOC_END    = 3'd4;
localparam [2:0] GX_TE_EXC        = 3'd5;

// Accept events, NFA to result unit
localparam [1:0] GX_AE_ACCEPT     = 2'd1;
localparam [1:0] GX_AE_DOC_END    = 2'd2;
localparam [1:0] GX_AE_EXC        = 2'd3;

// Table selects
localparam [3:0] GX_TBL_NAME_HASH0  = 4'd0;
localparam [3:0] GX_TBL_NAME_HASH1  = 4'd1;
localparam [3:0] GX_TBL_NAME_STORE  = 4'd2;
localparam [3:0] GX_TBL_PRED_HASH0  = 4'd3;
localparam [3:0] GX_TBL_PRED_HASH1  = 4'd4;
localparam [3:0] GX_TBL_PRED_VALUE  = 4'd5;
localparam [3:0] GX_TBL_NFA_HDR     = 4'd6;
localparam [3:0] GX_TBL_NFA_TRANS   = 4'd8;
localparam [3:0] GX_TBL_ACCEPT_MAP  = 4'd10;
localparam [3:0] GX_TBL_QUERY_LIST  = 4'd11;
localparam GX_TBL_ADDR_W   = 16;
localparam GX_TBL_DATA_W   = 512;

// Transition target: valid, dedup mark, state
localparam GX_TGT_W        = GX_STATE_W + 2;

// NFA state header
localparam GX_HDR_NAMED    = 0;
localparam GX_HDR_PWILD    = 1;
localparam GX_HDR_SELF     = 2;
localparam GX_HDR_WILD_A   = 3;
localparam GX_HDR_WILD_B   = GX_HDR_WILD_A + GX_TGT_W;
localparam GX_HDR_DESC     = GX_HDR_WILD_B + GX_TGT_W;
localparam GX_HDR_W        = GX_HDR_DESC + GX_TGT_W;

// Transition entry, four to a bucket, overflow bit above them
localparam GX_TE_VALID     = 0;
localparam GX_TE_STATE     = 1;
localparam GX_TE_SYM       = GX_TE_STATE + GX_STATE_W;
localparam GX_TE_PKEY      = GX_TE_SYM + GX_SYM_W;
localparam GX_TE_TGT_A     = GX_TE_PKEY + GX_PKEY_W;
localparam GX_TE_TGT_B     = GX_TE_TGT_A + GX_TGT_W;
localparam GX_TENT_W       = GX_TE_TGT_B + GX_TGT_W;
localparam GX_TBUCKET_W    = 4 * GX_TENT_W + 1;

// Name hash entry, four to a bucket
localparam GX_NE_VALID     = 0;
localparam GX_NE_TAG       = 1;
localparam GX_NE_LEN       = 11;
localparam GX_NE_SYM       = 19;
localparam GX_NE_PTR       = GX_NE_SYM + GX_NSYM_W;
localparam GX_NENT_W       = GX_NE_PTR + GX_NSTORE_W;
localparam GX_NBUCKET_W    = 4 * GX_NENT_W;

// Predicate hash entry, four to a bucket
localparam GX_PE_VALID     = 0;
localparam GX_PE_TAG       = 1;
localparam GX_PE_LEN       = 11;
localparam GX_PE_PRED      = 17;
localparam GX_PENT_W       = GX_PE_PRED + GX_PRED_W;
localparam GX_PBUCKET_W    = 4 * GX_PENT_W;

// Predicate value entry
localparam GX_PV_VALUE     = 0;
localparam GX_PV_LEN       = 256;
localparam GX_PV_SYM       = 262;
localparam GX_PVAL_W       = GX_PV_SYM + GX_NSYM_W;

// Accept map entry and query list item
localparam GX_QITEM_W      = GX_QID_W;
localparam GX_AM_FIRST     = 0;
localparam GX_AM_ITEMS     = GX_QITEM_W;
localparam GX_AM_COUNT     = GX_AM_ITEMS + 7;
localparam GX_AM_W         = GX_AM_COUNT + GX_CNT_W;
localparam GX_QI_MASK      = 0;
localparam GX_QI_WORD      = 64;
localparam GX_QI_W         = 70;
localparam GX_L2_WORDS     = GX_QUERIES / 64;
