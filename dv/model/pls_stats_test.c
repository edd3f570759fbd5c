#include <stdio.h>

#include "pls_stats.h"

static int passed;
static int failed;

static void check(const char *name, int got, int want)
{
    int ok = got == want;
    printf("%-58s %s", name, ok ? "PASS" : "FAIL");
    if (!ok)
        printf("  got 0x%08X, want 0x%08X", (unsigned)got, (unsigned)want);
    printf("\n");
    if (ok)
        passed++;
    else
        failed++;
}

/* RESET AND CONTROL */
static void test_reset(void)
{
    pls_stats_reset();
    check("STATS_CONTROL resets to 0x00000A02", pls_stats_read(PLS_STATS_CONTROL), 0xA02);
    check("STATS_SEQUENCE resets to 0", pls_stats_read(PLS_STATS_SEQUENCE), 0);
    pls_stats_control(-1);
    check("STATS_CONTROL keeps bits 3:0 and 12:8", pls_stats_read(PLS_STATS_CONTROL), 0x1F0F);
    check("unlisted address reads zero", pls_stats_read(0x818), 0);
}

/* ONE INTERVAL */
static void test_interval(void)
{
    static const int weights[4] = {9, 2, 70, 4};
    int i, closed = 0;
    pls_stats_reset();
    pls_stats_control(0x0202); /* four codewords, bins of 4 */
    for (i = 0; i < 4; i++)
        closed += pls_stats_count(weights[i]);
    check("interval of 4 closes once", closed, 1);
    check("sequence after one interval", pls_stats_read(PLS_STATS_SEQUENCE), 1);
    check("count", pls_stats_read(PLS_STATS_COUNT), 4);
    check("least weight", pls_stats_read(PLS_STATS_MIN), 2);
    check("greatest weight", pls_stats_read(PLS_STATS_MAX), 70);
    check("sum", pls_stats_read(PLS_STATS_SUM), 85);
    check("bin 0 holds 2", pls_stats_read(PLS_STATS_HIST_BASE), 1);
    check("bin 1 holds 4", pls_stats_read(PLS_STATS_HIST_BASE + 4), 1);
    check("bin 2 holds 9", pls_stats_read(PLS_STATS_HIST_BASE + 8), 1);
    check("bin 15 holds 70", pls_stats_read(PLS_STATS_HIST_BASE + 60), 1);
    check("running interval empty", pls_stats_running_count(), 0);

    /* the write empties the running interval and keeps the snapshot */
    pls_stats_count(1);
    pls_stats_count(1);
    pls_stats_control(0x0202);
    check("write empties the running interval", pls_stats_running_count(), 0);
    check("write keeps the snapshot", pls_stats_read(PLS_STATS_SUM), 85);
}

/* SHIFTS AT THEIR LIMITS */
static void test_shifts(void)
{
    int i;
    pls_stats_reset();
    pls_stats_control(0x0000);
    for (i = 0; i < 20; i++) {
        pls_stats_count(i);
        if (pls_stats_read(PLS_STATS_HIST_BASE + 4 * (i < 15 ? i : 15)) != 1 ||
            pls_stats_read(PLS_STATS_COUNT) != 1)
            break;
    }
    check("INTERVAL_SHIFT 0, BIN_SHIFT 0: one bin per weight", i, 20);
    check("INTERVAL_SHIFT 0 closes every codeword", pls_stats_read(PLS_STATS_SEQUENCE), 20);
    pls_stats_control(0x000F);
    pls_stats_count(0xFFFF);
    check("BIN_SHIFT 15 puts 0xFFFF in bin 1", pls_stats_read(PLS_STATS_HIST_BASE + 4), 1);
    pls_stats_count(0x7FFF);
    check("BIN_SHIFT 15 puts 0x7FFF in bin 0", pls_stats_read(PLS_STATS_HIST_BASE), 1);
}

/* SATURATION */
static void test_saturation(void)
{
    int i;
    pls_stats_reset();
    pls_stats_control(0x1100); /* 2^17 codewords */
    for (i = 0; i < (1 << 17); i++)
        pls_stats_count(0xFFFF);
    check("sum stops at 0xFFFFFFFF", pls_stats_read(PLS_STATS_SUM), (int)0xFFFFFFFFu);
    check("count of 2^17", pls_stats_read(PLS_STATS_COUNT), 1 << 17);
    check("greatest weight 0xFFFF", pls_stats_read(PLS_STATS_MAX), 0xFFFF);
}

int main(void)
{
    test_reset();
    test_interval();
    test_shifts();
    test_saturation();
    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}
