/* gaur-xpf register map */
#ifndef GX_XPF_REGS_H
#define GX_XPF_REGS_H

/* Identification and capabilities */
#define GX_XPF_ID                    0x000u
#define GX_XPF_VERSION               0x004u
#define GX_XPF_BUILD                 0x008u
#define GX_XPF_CAP_QUERIES           0x010u
#define GX_XPF_CAP_STATES            0x014u
#define GX_XPF_CAP_TRANS_BUCKETS     0x018u
#define GX_XPF_CAP_SYMS              0x01Cu
#define GX_XPF_CAP_NAME_BUCKETS      0x020u
#define GX_XPF_NAME_STORE_WORDS      0x024u
#define GX_XPF_CAP_PREDS             0x028u
#define GX_XPF_CAP_PRED_BUCKETS      0x02Cu
#define GX_XPF_CAP_DEPTH             0x030u
#define GX_XPF_CAP_ACTIVE            0x034u
#define GX_XPF_CHAIN_LIMIT           0x038u
#define GX_XPF_CAP_NFA_BANKS         0x03Cu

#define GX_XPF_ID_VALUE              0x47585046u
#define GX_XPF_VERSION_VALUE         0x00010000u
#define GX_XPF_VERSION_MAJOR_SHIFT   16
#define GX_XPF_VERSION_MAJOR_MASK    0xFFFF0000u
#define GX_XPF_CHAIN_LIMIT_VALUE     64u

/* BUILD fields */
#define GX_XPF_BUILD_BYTES_SHIFT     0
#define GX_XPF_BUILD_BYTES_MASK      0x000000FFu
#define GX_XPF_BUILD_LANES_SHIFT     8
#define GX_XPF_BUILD_LANES_MASK      0x0000FF00u
#define GX_XPF_BUILD_SMALL_SHIFT     16
#define GX_XPF_BUILD_SMALL_MASK      0x00010000u

/* Control and image */
#define GX_XPF_CTRL                  0x040u
#define GX_XPF_STATUS                0x044u
#define GX_XPF_START_STATE           0x048u
#define GX_XPF_ACCEPT_COUNT          0x04Cu
#define GX_XPF_DOC_LIMIT             0x050u
#define GX_XPF_SPREAD_FIRST          0x054u

#define GX_XPF_CTRL_ENABLE_SHIFT     0
#define GX_XPF_CTRL_ENABLE_MASK      0x00000001u
#define GX_XPF_CTRL_DRAIN_SHIFT      1
#define GX_XPF_CTRL_DRAIN_MASK       0x00000002u

#define GX_XPF_STATUS_DRAINED_SHIFT  0
#define GX_XPF_STATUS_DRAINED_MASK   0x00000001u
#define GX_XPF_STATUS_READY_SHIFT    1
#define GX_XPF_STATUS_READY_MASK     0x00000002u
#define GX_XPF_STATUS_ACCEPTING_SHIFT 2
#define GX_XPF_STATUS_ACCEPTING_MASK 0x00000004u

#define GX_XPF_DOC_LIMIT_MIN         1u
#define GX_XPF_DOC_LIMIT_MAX         16777216u
#define GX_XPF_DOC_LIMIT_RESET       16777216u

/* Table access */
#define GX_XPF_TBL_SEL               0x080u
#define GX_XPF_TBL_ADDR              0x084u
#define GX_XPF_TBL_CMD               0x088u
#define GX_XPF_TBL_DATA0             0x0C0u
#define GX_XPF_TBL_DATA(i)           (0x0C0u + 4u * (unsigned)(i))
#define GX_XPF_TBL_DATA_WORDS        16

#define GX_XPF_TBL_SEL_SHIFT         0
#define GX_XPF_TBL_SEL_MASK          0x0000000Fu
#define GX_XPF_TBL_ADDR_SHIFT        0
#define GX_XPF_TBL_ADDR_MASK         0x0000FFFFu
#define GX_XPF_TBL_CMD_WRITE         1u
#define GX_XPF_TBL_CMD_READ          2u

/* Table selects */
#define GX_XPF_TBL_NAME_HASH0        0u
#define GX_XPF_TBL_NAME_HASH1        1u
#define GX_XPF_TBL_NAME_STORE        2u
#define GX_XPF_TBL_PRED_HASH0        3u
#define GX_XPF_TBL_PRED_HASH1        4u
#define GX_XPF_TBL_PRED_VALUE        5u
#define GX_XPF_TBL_NFA_HDR           6u
#define GX_XPF_TBL_NFA_TRANS         8u
#define GX_XPF_TBL_ACCEPT_MAP        10u
#define GX_XPF_TBL_QUERY_LIST        11u
#define GX_XPF_TBL_COUNT             12u

/* Counters */
#define GX_XPF_CNT_DOCS              0x100u
#define GX_XPF_CNT_OK                0x104u
#define GX_XPF_CNT_MALFORMED         0x108u
#define GX_XPF_CNT_OVERFLOW          0x10Cu
#define GX_XPF_CNT_BYTES             0x110u
#define GX_XPF_CNT_MATCHES           0x114u
#define GX_XPF_CNT_TABLE_FAULTS      0x118u
#define GX_XPF_CNT_REJECTED          0x11Cu
#define GX_XPF_CNT_MAL(c)            (0x140u + 4u * (unsigned)(c))
#define GX_XPF_CNT_OVF(l)            (0x180u + 4u * (unsigned)(l))

/* AXI4-Lite responses */
#define GX_XPF_RESP_OKAY             0u
#define GX_XPF_RESP_SLVERR           2u

/* Result header */
#define GX_XPF_HDR_SEQ_SHIFT         0
#define GX_XPF_HDR_SEQ_MASK          0x0000FFFFu
#define GX_XPF_HDR_STATUS_SHIFT      16
#define GX_XPF_HDR_STATUS_MASK       0x00030000u
#define GX_XPF_HDR_FIELD_SHIFT       18
#define GX_XPF_HDR_FIELD_MASK        0x7FFC0000u
#define GX_XPF_OFFSET_MASK           0x01FFFFFFu
#define GX_XPF_ID_LOW_SHIFT          0
#define GX_XPF_ID_HIGH_SHIFT         16
#define GX_XPF_ID_PAD                0xFFFFu

/* Result status */
#define GX_XPF_ST_OK                 0u
#define GX_XPF_ST_MALFORMED          1u
#define GX_XPF_ST_OVERFLOW           2u

/* MALFORMED codes */
#define GX_XPF_MAL_UTF8              1u
#define GX_XPF_MAL_CHAR              2u
#define GX_XPF_MAL_EOF               3u
#define GX_XPF_MAL_DOCTYPE           4u
#define GX_XPF_MAL_XMLDECL           5u
#define GX_XPF_MAL_SYNTAX            6u
#define GX_XPF_MAL_ROOT              7u
#define GX_XPF_MAL_CDEND             8u
#define GX_XPF_MAL_REFSYNTAX         9u
#define GX_XPF_MAL_REFNAME           10u
#define GX_XPF_MAL_REFCHAR           11u
#define GX_XPF_MAL_MISMATCH          12u
#define GX_XPF_MAL_DUPATTR           13u
#define GX_XPF_MAL_COMMENT           14u

/* OVERFLOW limit codes */
#define GX_XPF_OVF_NAMELEN           1u
#define GX_XPF_OVF_ATTRS             2u
#define GX_XPF_OVF_DOCLEN            3u
#define GX_XPF_OVF_DEPTH             4u
#define GX_XPF_OVF_ACTIVE            5u
#define GX_XPF_OVF_TABLE             6u

/*
 * Table entries. Each field is given as its lowest bit (_LSB) and width
 * (_W) within the entry, and an entry's bit i is bit i % 32 of
 * TBL_DATA[i / 32]. Names ending in _LARGE or _SMALL hold for that build
 * only.
 */

/* Build sizes */
#define GX_XPF_QUERIES_LARGE         4096u
#define GX_XPF_QUERIES_SMALL         512u
#define GX_XPF_STATES_LARGE          16384u
#define GX_XPF_STATES_SMALL          2048u
#define GX_XPF_NFA_BANKS_LARGE       8u
#define GX_XPF_NFA_BANKS_SMALL       2u
#define GX_XPF_TRANS_BUCKETS_LARGE   2048u
#define GX_XPF_TRANS_BUCKETS_SMALL   1024u
#define GX_XPF_SYMS_LARGE            8192u
#define GX_XPF_SYMS_SMALL            1024u
#define GX_XPF_NAME_BUCKETS_LARGE    2048u
#define GX_XPF_NAME_BUCKETS_SMALL    256u
#define GX_XPF_NAME_STORE_LARGE      16384u
#define GX_XPF_NAME_STORE_SMALL      2048u
#define GX_XPF_PREDS_LARGE           2048u
#define GX_XPF_PREDS_SMALL           256u
#define GX_XPF_PRED_BUCKETS_LARGE    512u
#define GX_XPF_PRED_BUCKETS_SMALL    64u
#define GX_XPF_DEPTH_LARGE           256u
#define GX_XPF_DEPTH_SMALL           64u
#define GX_XPF_ACTIVE_LARGE          8192u
#define GX_XPF_ACTIVE_SMALL          1024u
#define GX_XPF_BUCKET_ENTRIES        4

/* Symbols */
#define GX_XPF_SYM_UNKNOWN_LARGE     8192u
#define GX_XPF_SYM_UNKNOWN_SMALL     1024u
#define GX_XPF_SYM_WILD_LARGE        8193u
#define GX_XPF_SYM_WILD_SMALL        1025u

/* CRC-32C and the hash bits taken from it */
#define GX_XPF_CRC32C_POLY           0x82F63B78u
#define GX_XPF_CRC32C_INIT           0xFFFFFFFFu
#define GX_XPF_CRC32C_XOROUT         0xFFFFFFFFu
#define GX_XPF_TAG_LSB               22
#define GX_XPF_TAG_W                 10
#define GX_XPF_NAME_BANK0_LSB        0
#define GX_XPF_NAME_BANK1_LSB_LARGE  11
#define GX_XPF_NAME_BANK1_LSB_SMALL  8
#define GX_XPF_NAME_BANK_W_LARGE     11
#define GX_XPF_NAME_BANK_W_SMALL     8
#define GX_XPF_PRED_BANK0_LSB        0
#define GX_XPF_PRED_BANK1_LSB_LARGE  9
#define GX_XPF_PRED_BANK1_LSB_SMALL  6
#define GX_XPF_PRED_BANK_W_LARGE     9
#define GX_XPF_PRED_BANK_W_SMALL     6
#define GX_XPF_TRANS_HASH_W_LARGE    11
#define GX_XPF_TRANS_HASH_W_SMALL    10

/* Name hash entry, four to a bucket (selects 0 and 1) */
#define GX_XPF_NE_VALID_LSB          0
#define GX_XPF_NE_VALID_W            1
#define GX_XPF_NE_TAG_LSB            1
#define GX_XPF_NE_TAG_W              10
#define GX_XPF_NE_LEN_LSB            11
#define GX_XPF_NE_LEN_W              8
#define GX_XPF_NE_SYM_LSB            19
#define GX_XPF_NE_SYM_W_LARGE        13
#define GX_XPF_NE_SYM_W_SMALL        10
#define GX_XPF_NE_FIRST_LSB_LARGE    32
#define GX_XPF_NE_FIRST_LSB_SMALL    29
#define GX_XPF_NE_FIRST_W_LARGE      14
#define GX_XPF_NE_FIRST_W_SMALL      11
#define GX_XPF_NE_W_LARGE            46
#define GX_XPF_NE_W_SMALL            40

/* Name store word (select 2), eight name bytes */
#define GX_XPF_NAME_STORE_W          64
#define GX_XPF_NAME_BYTES_PER_WORD   8

/* Predicate hash entry, four to a bucket (selects 3 and 4) */
#define GX_XPF_PE_VALID_LSB          0
#define GX_XPF_PE_VALID_W            1
#define GX_XPF_PE_TAG_LSB            1
#define GX_XPF_PE_TAG_W              10
#define GX_XPF_PE_LEN_LSB            11
#define GX_XPF_PE_LEN_W              6
#define GX_XPF_PE_PRED_LSB           17
#define GX_XPF_PE_PRED_W_LARGE       11
#define GX_XPF_PE_PRED_W_SMALL       8
#define GX_XPF_PE_W_LARGE            28
#define GX_XPF_PE_W_SMALL            25

/* Predicate value entry (select 5) */
#define GX_XPF_PV_VALUE_LSB          0
#define GX_XPF_PV_VALUE_W            256
#define GX_XPF_PV_LEN_LSB            256
#define GX_XPF_PV_LEN_W              6
#define GX_XPF_PV_SYM_LSB            262
#define GX_XPF_PV_SYM_W_LARGE        13
#define GX_XPF_PV_SYM_W_SMALL        10
#define GX_XPF_PV_W_LARGE            275
#define GX_XPF_PV_W_SMALL            272
#define GX_XPF_PRED_VALUE_MAX        32

/* Transition target: valid, dedup mark, state */
#define GX_XPF_TGT_VALID_LSB         0
#define GX_XPF_TGT_MARK_LSB          1
#define GX_XPF_TGT_STATE_LSB         2
#define GX_XPF_TGT_STATE_W_LARGE     14
#define GX_XPF_TGT_STATE_W_SMALL     11
#define GX_XPF_TGT_W_LARGE           16
#define GX_XPF_TGT_W_SMALL           13

/* State header (select 6, address state) */
#define GX_XPF_HDR_NAMED_LSB         0
#define GX_XPF_HDR_PWILD_LSB         1
#define GX_XPF_HDR_SELF_LSB          2
#define GX_XPF_HDR_WILD_A_LSB        3
#define GX_XPF_HDR_WILD_B_LSB_LARGE  19
#define GX_XPF_HDR_WILD_B_LSB_SMALL  16
#define GX_XPF_HDR_DESC_LSB_LARGE    35
#define GX_XPF_HDR_DESC_LSB_SMALL    29
#define GX_XPF_HDR_W_LARGE           51
#define GX_XPF_HDR_W_SMALL           42

/* Transition entry, four to a bucket (select 8, address bank * buckets + bucket) */
#define GX_XPF_TE_VALID_LSB          0
#define GX_XPF_TE_STATE_LSB          1
#define GX_XPF_TE_STATE_W_LARGE      14
#define GX_XPF_TE_STATE_W_SMALL      11
#define GX_XPF_TE_SYM_LSB_LARGE      15
#define GX_XPF_TE_SYM_LSB_SMALL      12
#define GX_XPF_TE_SYM_W_LARGE        14
#define GX_XPF_TE_SYM_W_SMALL        11
#define GX_XPF_TE_PKEY_LSB_LARGE     29
#define GX_XPF_TE_PKEY_LSB_SMALL     23
#define GX_XPF_TE_PKEY_W_LARGE       12
#define GX_XPF_TE_PKEY_W_SMALL       9
#define GX_XPF_TE_PKEY_NONE_LARGE    2048u
#define GX_XPF_TE_PKEY_NONE_SMALL    256u
#define GX_XPF_TE_TGT_A_LSB_LARGE    41
#define GX_XPF_TE_TGT_A_LSB_SMALL    32
#define GX_XPF_TE_TGT_B_LSB_LARGE    57
#define GX_XPF_TE_TGT_B_LSB_SMALL    45
#define GX_XPF_TE_W_LARGE            73
#define GX_XPF_TE_W_SMALL            58
#define GX_XPF_TB_OVERFLOW_LSB_LARGE 292
#define GX_XPF_TB_OVERFLOW_LSB_SMALL 232
#define GX_XPF_TB_W_LARGE            293
#define GX_XPF_TB_W_SMALL            233

/* Accept map entry (select 10, address state) */
#define GX_XPF_AM_FIRST_LSB          0
#define GX_XPF_AM_FIRST_W_LARGE      12
#define GX_XPF_AM_FIRST_W_SMALL      9
#define GX_XPF_AM_ITEMS_LSB_LARGE    12
#define GX_XPF_AM_ITEMS_LSB_SMALL    9
#define GX_XPF_AM_ITEMS_W            7
#define GX_XPF_AM_COUNT_LSB_LARGE    19
#define GX_XPF_AM_COUNT_LSB_SMALL    16
#define GX_XPF_AM_COUNT_W            13
#define GX_XPF_AM_W_LARGE            32
#define GX_XPF_AM_W_SMALL            29
#define GX_XPF_AM_ITEMS_MAX          64

/* Query list item (select 11) */
#define GX_XPF_QI_MASK_LSB           0
#define GX_XPF_QI_MASK_W             64
#define GX_XPF_QI_WORD_LSB           64
#define GX_XPF_QI_WORD_W             6
#define GX_XPF_QI_W                  70

#endif
