/* Register header check */
#include <stdio.h>

#include "../../../sw/gx_xpf_regs.h"

static int passed;
static int failed;

/* Compare one value with the specification's */
static void check(const char *name, unsigned long got, unsigned long want)
{
    if (got == want) {
        passed++;
    } else {
        failed++;
        printf("FAIL %s: header gives 0x%lx, specification 0x%lx\n", name, got, want);
    }
}

int main(void)
{
    printf("regs_check: register addresses\n");
    check("ID", GX_XPF_ID, 0x000);
    check("DOC_LIMIT", GX_XPF_DOC_LIMIT, 0x050);
    check("TBL_CMD", GX_XPF_TBL_CMD, 0x088);
    check("TBL_DATA(15)", GX_XPF_TBL_DATA(15), 0x0FC);
    check("CNT_REJECTED", GX_XPF_CNT_REJECTED, 0x11C);
    check("CNT_MAL(14)", GX_XPF_CNT_MAL(GX_XPF_MAL_COMMENT), 0x178);
    check("CNT_OVF(6)", GX_XPF_CNT_OVF(GX_XPF_OVF_TABLE), 0x198);

    printf("regs_check: register fields and values\n");
    check("ID value", GX_XPF_ID_VALUE, 0x47585046);
    check("STATUS.ACCEPTING", GX_XPF_STATUS_ACCEPTING_MASK, 1u << 2);
    check("BUILD small bit", GX_XPF_BUILD_SMALL_MASK, 1u << 16);
    check("DOC_LIMIT reset", GX_XPF_DOC_LIMIT_RESET, 1u << 24);
    check("header FIELD", GX_XPF_HDR_FIELD_MASK >> GX_XPF_HDR_FIELD_SHIFT, (1u << 13) - 1);
    check("query list select", GX_XPF_TBL_QUERY_LIST, 11);

    printf("regs_check: table entry layouts\n");
    check("name entry, large", GX_XPF_NE_FIRST_LSB_LARGE + GX_XPF_NE_FIRST_W_LARGE - 1, 45);
    check("name entry, small", GX_XPF_NE_FIRST_LSB_SMALL + GX_XPF_NE_FIRST_W_SMALL - 1, 39);
    check("predicate entry, small", GX_XPF_PE_PRED_LSB + GX_XPF_PE_PRED_W_SMALL - 1, 24);
    check("value symbol, large", GX_XPF_PV_SYM_LSB + GX_XPF_PV_SYM_W_LARGE - 1, 274);
    check("header, small", GX_XPF_HDR_DESC_LSB_SMALL + GX_XPF_TGT_W_SMALL - 1, 41);
    check("second target, large", GX_XPF_TE_TGT_B_LSB_LARGE + GX_XPF_TGT_W_LARGE - 1, 72);
    check("second target, small", GX_XPF_TE_TGT_B_LSB_SMALL + GX_XPF_TGT_W_SMALL - 1, 57);
    check("overflow bit, large", GX_XPF_TB_OVERFLOW_LSB_LARGE, 4 * GX_XPF_TE_W_LARGE);
    check("overflow bit, small", GX_XPF_TB_OVERFLOW_LSB_SMALL, 232);
    check("accept count, small", GX_XPF_AM_COUNT_LSB_SMALL + GX_XPF_AM_COUNT_W - 1, 28);
    check("no predicate, small", GX_XPF_TE_PKEY_NONE_SMALL, 256);

    printf("regs_check: build sizes and hash widths\n");
    check("NFA banks, large", GX_XPF_NFA_BANKS_LARGE, 8);
    check("NFA banks, small", GX_XPF_NFA_BANKS_SMALL, 2);
    check("transition buckets, large", GX_XPF_TRANS_BUCKETS_LARGE, 2048);
    check("transition buckets, small", GX_XPF_TRANS_BUCKETS_SMALL, 1024);
    check("home bucket bits, large", 1ul << GX_XPF_TRANS_HASH_W_LARGE, GX_XPF_TRANS_BUCKETS_LARGE);
    check("home bucket bits, small", 1ul << GX_XPF_TRANS_HASH_W_SMALL, GX_XPF_TRANS_BUCKETS_SMALL);
    check("name bucket bits, large", 1ul << GX_XPF_NAME_BANK_W_LARGE, GX_XPF_NAME_BUCKETS_LARGE);
    check("name bucket bits, small", 1ul << GX_XPF_NAME_BANK_W_SMALL, GX_XPF_NAME_BUCKETS_SMALL);
    check("predicate bucket bits, large", 1ul << GX_XPF_PRED_BANK_W_LARGE, GX_XPF_PRED_BUCKETS_LARGE);
    check("predicate bucket bits, small", 1ul << GX_XPF_PRED_BANK_W_SMALL, GX_XPF_PRED_BUCKETS_SMALL);
    check("states, large", GX_XPF_STATES_LARGE, 16384);
    check("states, small", GX_XPF_STATES_SMALL, 2048);

    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}
