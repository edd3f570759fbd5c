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
    check("unlisted address 0x820 reads zero", pls_stats_read(0x820), 0);
    check("STATS_MEAN resets to 0", pls_stats_read(PLS_STATS_MEAN), 0);
    check("STATS_RAW_BER resets to 0", pls_stats_read(PLS_STATS_RAW_BER), 0);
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
    check("mean of 85 over 4 codewords", pls_stats_read(PLS_STATS_MEAN), 5440);
    check("raw BER of 85 over 4 codewords, Z 256", pls_stats_read(PLS_STATS_RAW_BER), 2441889);

    /* the write empties the running interval and keeps the snapshot */
    pls_stats_count(1);
    pls_stats_count(1);
    pls_stats_control(0x0202);
    check("write empties the running interval", pls_stats_running_count(), 0);
    check("write keeps the snapshot", pls_stats_read(PLS_STATS_SUM), 85);
    check("write keeps the mean", pls_stats_read(PLS_STATS_MEAN), 5440);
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
    check("mean from a saturated sum over 2^17", pls_stats_read(PLS_STATS_MEAN), 8388607);
    check("raw BER from a saturated sum over 2^17, Z 256", pls_stats_read(PLS_STATS_RAW_BER),
          (int)3765450779u);
    pls_stats_set_z(64);
    check("raw BER from a saturated sum over 2^17, Z 64, held",
          pls_stats_read(PLS_STATS_RAW_BER), (int)0xFFFFFFFFu);
    pls_stats_set_z(256);
}

/* DERIVED FIGURES */
/* The worked example of the interface note: 1,024 codewords at Z = 256 with a sum of 38,273,
 * here 385 codewords of weight 38 and 639 of weight 37. */
static void test_worked_example(void)
{
    int i, z;
    for (z = 256; z >= 64; z -= 192) {
        pls_stats_set_z(z);
        pls_stats_reset();
        for (i = 0; i < 1024; i++)
            pls_stats_count(i < 385 ? 38 : 37);
        check("worked example: sum 38,273", pls_stats_read(PLS_STATS_SUM), 38273);
        check("worked example: mean 9,568 (37.375)", pls_stats_read(PLS_STATS_MEAN), 9568);
        check(z == 256 ? "worked example: raw BER 4,294,964 at Z 256"
                       : "worked example: raw BER 17,179,858 at Z 64",
              pls_stats_read(PLS_STATS_RAW_BER), z == 256 ? 4294964 : 17179858);
    }
    pls_stats_set_z(256);
}

/* INTERVAL_SHIFT 0, 8 and 31 */
static void test_interval_lengths(void)
{
    int i;
    pls_stats_set_z(256);
    pls_stats_reset();
    pls_stats_control(0x0000);
    pls_stats_count(37);
    check("INTERVAL_SHIFT 0: mean of 37", pls_stats_read(PLS_STATS_MEAN), 9472);
    check("INTERVAL_SHIFT 0: raw BER of 37, Z 256", pls_stats_read(PLS_STATS_RAW_BER), 4251760);
    pls_stats_count(37375);
    check("INTERVAL_SHIFT 0: 37,375 of 37,376 bits, Z 256", pls_stats_read(PLS_STATS_RAW_BER),
          (int)4294852383u);
    pls_stats_count(37376);
    check("INTERVAL_SHIFT 0: every bit, Z 256, held", pls_stats_read(PLS_STATS_RAW_BER),
          (int)0xFFFFFFFFu);
    pls_stats_count(0xFFFF);
    check("INTERVAL_SHIFT 0: weight 0xFFFF, Z 256, held", pls_stats_read(PLS_STATS_RAW_BER),
          (int)0xFFFFFFFFu);
    check("INTERVAL_SHIFT 0: mean of 0xFFFF", pls_stats_read(PLS_STATS_MEAN), 0xFFFF00);
    pls_stats_set_z(64);
    pls_stats_count(37);
    check("INTERVAL_SHIFT 0: raw BER of 37, Z 64", pls_stats_read(PLS_STATS_RAW_BER), 17007040);
    pls_stats_count(9343);
    check("INTERVAL_SHIFT 0: 9,343 of 9,344 bits, Z 64", pls_stats_read(PLS_STATS_RAW_BER),
          (int)4294507646u);
    pls_stats_count(9344);
    check("INTERVAL_SHIFT 0: every bit, Z 64, held", pls_stats_read(PLS_STATS_RAW_BER),
          (int)0xFFFFFFFFu);
    pls_stats_count(0);
    check("INTERVAL_SHIFT 0: weight 0", pls_stats_read(PLS_STATS_RAW_BER), 0);

    pls_stats_control(0x0800);
    for (i = 0; i < 256; i++)
        pls_stats_count(i);
    check("INTERVAL_SHIFT 8: sum of 0 to 255", pls_stats_read(PLS_STATS_SUM), 32640);
    check("INTERVAL_SHIFT 8: mean 127.5", pls_stats_read(PLS_STATS_MEAN), 32640);
    check("INTERVAL_SHIFT 8: raw BER, Z 64", pls_stats_read(PLS_STATS_RAW_BER), 58605343);
    pls_stats_set_z(256);
    check("INTERVAL_SHIFT 8: raw BER, Z 256", pls_stats_read(PLS_STATS_RAW_BER), 14651335);

    /* 2^31 codewords take too long to count here, so the interval is shown to stay open and
     * the figures of its snapshot are checked on the quotients alone */
    check("INTERVAL_SHIFT 0 and 8: nine snapshots", pls_stats_read(PLS_STATS_SEQUENCE), 9);
    pls_stats_control(0x1F00);
    for (i = 0; i < 1000; i++)
        pls_stats_count(0xFFFF);
    check("INTERVAL_SHIFT 31: no snapshot after 1,000 codewords",
          pls_stats_read(PLS_STATS_SEQUENCE), 9);
    check("INTERVAL_SHIFT 31: snapshot mean kept", pls_stats_read(PLS_STATS_MEAN), 32640);
    check("INTERVAL_SHIFT 31: mean of a saturated sum", (int)pls_stats_mean(0xFFFFFFFFu, 1u << 31),
          511);
    check("INTERVAL_SHIFT 31: raw BER of a saturated sum, Z 256",
          (int)pls_stats_raw_ber(0xFFFFFFFFu, 1u << 31, 256), 229824);
    check("INTERVAL_SHIFT 31: raw BER of a saturated sum, Z 64",
          (int)pls_stats_raw_ber(0xFFFFFFFFu, 1u << 31, 64), 919299);
}

/* The mean cannot overflow with 16-bit weights, so its hold is shown on the quotient. */
static void test_mean_hold(void)
{
    check("mean of 0x00FFFFFF over 1", (int)pls_stats_mean(0x00FFFFFFu, 1), (int)0xFFFFFF00u);
    check("mean of 0x01000000 over 1, held", (int)pls_stats_mean(0x01000000u, 1),
          (int)0xFFFFFFFFu);
    check("mean of 0xFFFFFFFF over 1, held", (int)pls_stats_mean(0xFFFFFFFFu, 1), (int)0xFFFFFFFFu);
    check("mean of 0x01000000 over 2", (int)pls_stats_mean(0x01000000u, 2), (int)0x80000000u);
    check("figures of an empty snapshot", (int)(pls_stats_mean(5, 0) | pls_stats_raw_ber(5, 0, 256)),
          0);
}

/* 2 KIB CODEWORDS: the histogram, the extremes, the sum and the mean take the weight once, the
 * raw BER sum twice */
static void test_formats(void)
{
    static const int weights[4] = {9, 2, 70, 4};
    int i;
    pls_stats_reset();
    pls_stats_control(0x0202);
    for (i = 0; i < 4; i++)
        pls_stats_count_format(weights[i], 1);
    check("2K interval: sum of 85 once", pls_stats_read(PLS_STATS_SUM), 85);
    check("2K interval: least and greatest", pls_stats_read(PLS_STATS_MIN) << 16 | pls_stats_read(PLS_STATS_MAX),
          2 << 16 | 70);
    check("2K interval: bin 15 holds 70", pls_stats_read(PLS_STATS_HIST_BASE + 60), 1);
    check("2K interval: mean of 85 over 4 codewords", pls_stats_read(PLS_STATS_MEAN), 5440);
    check("2K interval: raw BER of 85 over 4 x 73 x 256 bits", pls_stats_read(PLS_STATS_RAW_BER), 4883778);

    pls_stats_count_format(10, 0);
    pls_stats_count_format(5, 1);
    pls_stats_count(20);
    pls_stats_count_format(7, 1);
    check("mixed interval: sum 42", pls_stats_read(PLS_STATS_SUM), 42);
    check("mixed interval: raw BER of 10 + 20 + 2 x 12 over 4 x 146 x 256", pls_stats_read(PLS_STATS_RAW_BER),
          1551317);
    check("mixed interval: least 5", pls_stats_read(PLS_STATS_MIN), 5);

    pls_stats_set_z(64);
    for (i = 0; i < 4; i++)
        pls_stats_count_format(weights[i], 1);
    check("2K interval at Z 64: raw BER of 85 over 4 x 73 x 64 bits", pls_stats_read(PLS_STATS_RAW_BER), 19535114);
    pls_stats_set_z(256);

    /* a STATS_CONTROL write empties the BER sum too */
    pls_stats_count_format(1000, 1);
    pls_stats_control(0x0202);
    for (i = 0; i < 4; i++)
        pls_stats_count(weights[i]);
    check("BER sum emptied by the control write", pls_stats_read(PLS_STATS_RAW_BER), 2441889);
}

int main(void)
{
    test_reset();
    test_interval();
    test_shifts();
    test_saturation();
    test_worked_example();
    test_interval_lengths();
    test_mean_hold();
    test_formats();
    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}
