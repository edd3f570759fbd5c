#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pls_code_table.h"
#include "pls_model.h"

static int passed;
static int failed;

static void report(const char *name, int ok, const char *detail)
{
    printf("%-58s %s%s%s\n", name, ok ? "PASS" : "FAIL", detail[0] ? "  " : "", detail);
    if (ok)
        passed++;
    else
        failed++;
}

static int cyclic_distance(int a, int b)
{
    int d = abs(a - b);
    return d < 16 - d ? d : 16 - d;
}

/* CRC */
static void test_crc(void)
{
    static const char message[] = "123456789";
    char detail[64];
    int value = pls_crc32c((const uint8_t *)message, 9), state = -1, i;
    snprintf(detail, sizeof detail, "got %08X", (unsigned)value);
    report("crc32c check value of \"123456789\"", (unsigned)value == 0xE3069283u, detail);
    for (i = 0; i < 9; i++)
        state = pls_crc32c_add(state, message[i]);
    report("crc32c byte-at-a-time matches", (unsigned)~state == 0xE3069283u, "");
}

/* CODE TABLE */
static void test_structure(void)
{
    int degree[16] = {0}, bank_count[2] = {0, 0}, first_seen[PLS_COLS] = {0};
    int c, k, m, ok = 1, n, layer;
    char detail[96] = "";

    for (c = 0; c < PLS_INFO_COLS; c++) {
        if (pls_tab_col_weight[c] != 4)
            ok = 0;
        for (k = 0; k < 4; k++)
            for (m = k + 1; m < 4; m++)
                if (cyclic_distance(pls_tab_col_row[c * 4 + k], pls_tab_col_row[c * 4 + m]) < 3)
                    ok = 0;
        for (k = 0; k < 4; k++)
            degree[pls_tab_col_row[c * 4 + k]]++;
    }
    for (k = 0; k < 16; k++)
        if (degree[k] != 32 && degree[k] != 33)
            ok = 0;
    report("information columns: weight 4, rows 3 apart, degree 32/33", ok, "");

    ok = pls_tab_col_weight[130] == 3 && pls_tab_col_row[130 * 4] == 0 && pls_tab_col_row[130 * 4 + 1] == 8 &&
         pls_tab_col_row[130 * 4 + 2] == 15 && pls_tab_col_shift256[130 * 4] == 1 &&
         pls_tab_col_shift256[130 * 4 + 1] == 0 && pls_tab_col_shift256[130 * 4 + 2] == 1 &&
         pls_tab_col_shift64[130 * 4] == 1 && pls_tab_col_shift64[130 * 4 + 2] == 1;
    for (k = 0; k < 15; k++) {
        c = 131 + k;
        if (pls_tab_col_weight[c] != 2 || pls_tab_col_row[c * 4] != k || pls_tab_col_row[c * 4 + 1] != k + 1 ||
            pls_tab_col_shift256[c * 4] || pls_tab_col_shift256[c * 4 + 1] || pls_tab_col_shift64[c * 4] ||
            pls_tab_col_shift64[c * 4 + 1])
            ok = 0;
    }
    report("parity columns: weight-3 column and dual diagonal", ok, "");

    for (c = 0; c < PLS_COLS; c++) {
        if (pls_tab_col_addr[c] != bank_count[pls_tab_col_bank[c]])
            ok = 0;
        bank_count[pls_tab_col_bank[c]]++;
    }
    report("banks hold 73 columns each, addresses by rank", ok && bank_count[0] == 73 && bank_count[1] == 73, "");

    /* schedule */
    ok = 1;
    for (n = 0; n < PLS_SCHED_LEN; n++)
        for (k = 0; k < 2; k++) {
            if (!pls_tab_sched_valid[n * 2 + k])
                continue;
            c = pls_tab_sched_col[n * 2 + k];
            if (pls_tab_col_bank[c] != k)
                ok = 0;
            if (pls_tab_sched_init[n * 2 + k] != !first_seen[c])
                ok = 0;
            first_seen[c]++;
        }
    for (c = 0; c < PLS_COLS; c++)
        if (first_seen[c] != pls_tab_col_weight[c])
            ok = 0;
    report("schedule: side matches bank, one first appearance each", ok, "");

    ok = 1;
    for (layer = 0; layer < 16; layer++) {
        int next_shared = layer < 15 ? 131 + layer : 130, previous_shared = layer == 0 ? 130 : 130 + layer;
        int first = -1, last = -1, found_next = 0, found_previous = 0, count = 0;
        for (n = 0; n < PLS_SCHED_LEN; n++)
            if (pls_tab_sched_layer[n] == layer) {
                if (first < 0)
                    first = n;
                last = n;
                count++;
            }
        if (!pls_tab_sched_first_pair[first] || !pls_tab_sched_last_pair[last])
            ok = 0;
        for (k = 0; k < 2; k++) {
            found_next |= pls_tab_sched_valid[first * 2 + k] && pls_tab_sched_col[first * 2 + k] == next_shared;
            found_previous |= pls_tab_sched_valid[last * 2 + k] && pls_tab_sched_col[last * 2 + k] == previous_shared;
        }
        if (!found_next || !found_previous || count != (degree[layer] + (layer == 8 ? 3 : 2) + 1) / 2)
            ok = 0;
    }
    snprintf(detail, sizeof detail, "%d pairs", PLS_SCHED_LEN);
    report("schedule: shared columns first and last, ceil(d/2) pairs", ok, detail);
}

/* Every pair of columns, every pair of shared rows. */
static int count_four_cycles(const uint16_t *shift, int z)
{
    int c1, c2, a, b, k1, k2, cycles = 0;
    for (c1 = 0; c1 < PLS_COLS; c1++)
        for (c2 = c1 + 1; c2 < PLS_COLS; c2++)
            for (a = 0; a < pls_tab_col_weight[c1]; a++)
                for (b = a + 1; b < pls_tab_col_weight[c1]; b++)
                    for (k1 = 0; k1 < pls_tab_col_weight[c2]; k1++)
                        for (k2 = 0; k2 < pls_tab_col_weight[c2]; k2++) {
                            int d1, d2;
                            if (k1 == k2 || pls_tab_col_row[c2 * 4 + k1] != pls_tab_col_row[c1 * 4 + a] ||
                                pls_tab_col_row[c2 * 4 + k2] != pls_tab_col_row[c1 * 4 + b])
                                continue;
                            d1 = ((shift[c1 * 4 + a] - shift[c1 * 4 + b]) % z + z) % z;
                            d2 = ((shift[c2 * 4 + k1] - shift[c2 * 4 + k2]) % z + z) % z;
                            cycles += d1 == d2;
                        }
    return cycles;
}

static void test_girth(void)
{
    int cycles256 = count_four_cycles(pls_tab_col_shift256, 256);
    int cycles64 = count_four_cycles(pls_tab_col_shift64, 64);
    char detail[64];
    snprintf(detail, sizeof detail, "%d 4-cycles", cycles256);
    report("girth at least 6, Z = 256", cycles256 == 0, detail);
    snprintf(detail, sizeof detail, "%d 4-cycles", cycles64);
    report("girth at least 6, Z = 64", cycles64 == 0, detail);
}

/* ENCODER */
static void test_encoder(int z)
{
    char name[80], detail[64];
    int h, i, bad = 0, crc_bad = 0, k_ok;
    uint8_t zeros[130 * 256 / 8];
    pls_model_init(z, 11);
    h = pls_cw_alloc();
    for (i = 0; i < 20; i++) {
        pls_cw_random(h, 1);
        bad += pls_cw_syndrome_weight(h) != 0;
        crc_bad += pls_cw_crc_pass(h) != 1;
    }
    snprintf(name, sizeof name, "encoder: zero syndrome and CRC on random data, Z = %d", z);
    snprintf(detail, sizeof detail, "%d syndrome, %d CRC failures of 20", bad, crc_bad);
    report(name, bad == 0 && crc_bad == 0, detail);

    pls_cw_random(h, 0);
    snprintf(name, sizeof name, "encoder without CRC insertion fails CRC, Z = %d", z);
    report(name, pls_cw_syndrome_weight(h) == 0 && pls_cw_crc_pass(h) == 0, "");

    memset(zeros, 0, sizeof zeros);
    k_ok = (unsigned)pls_crc32c(zeros, 130 * z / 8 - 4) == (z == 256 ? PLS_REBUILD_K256 : PLS_REBUILD_K64);
    pls_cw_rebuild_init(h);
    snprintf(name, sizeof name, "rebuild start codeword: K, zero syndrome, CRC, Z = %d", z);
    report(name, k_ok && pls_cw_syndrome_weight(h) == 0 && pls_cw_crc_pass(h) == 1, "");
    pls_cw_free(h);
}

/* DECODER */
static const int hard_llr[8] = {8, 8, 8, 8, -8, -8, -8, -8};

static int decode_hard(int read, int out, int max_iter, int stall, int *layers, int *stop, int *flipped)
{
    int b = pls_bins_alloc(), rc;
    pls_bins_from_hard(b, read);
    rc = pls_decode(b, out, hard_llr[0], hard_llr[1], hard_llr[2], hard_llr[3], hard_llr[4], hard_llr[5],
                    hard_llr[6], hard_llr[7], max_iter, stall, 1, layers, stop, flipped);
    pls_bins_free(b);
    return rc;
}

static void test_decoder_patterns(int z)
{
    int data, read, out, layers, stop, flipped, i, bad;
    char name[96], detail[96];
    pls_model_init(z, 23);
    data = pls_cw_alloc();
    read = pls_cw_alloc();
    out = pls_cw_alloc();
    pls_cw_random(data, 1);

    pls_cw_copy(read, data);
    decode_hard(read, out, 20, 0, &layers, &stop, &flipped);
    snprintf(name, sizeof name, "decoder: clean word stops after 16 layers, Z = %d", z);
    snprintf(detail, sizeof detail, "layers %d stop %d flipped %d", layers, stop, flipped);
    report(name, layers == 16 && stop == PLS_STOP_CONVERGED && flipped == 0 && pls_cw_diff(out, data) == 0, detail);

    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 0, 0);
    decode_hard(read, out, 20, 0, &layers, &stop, &flipped);
    snprintf(name, sizeof name, "decoder: single error at bit 0, Z = %d", z);
    snprintf(detail, sizeof detail, "layers %d stop %d flipped %d", layers, stop, flipped);
    report(name, stop == PLS_STOP_CONVERGED && flipped == 1 && pls_cw_diff(out, data) == 0, detail);

    bad = 0;
    for (i = 0; i < 10; i++) {
        pls_cw_copy(read, data);
        pls_cw_flip_n(read, z == 256 ? 48 : 12, 130, 145);
        decode_hard(read, out, 20, 0, &layers, &stop, &flipped);
        bad += stop != PLS_STOP_CONVERGED || pls_cw_diff(out, data) != 0 || flipped != (z == 256 ? 48 : 12);
    }
    snprintf(name, sizeof name, "decoder: errors confined to parity columns, Z = %d", z);
    snprintf(detail, sizeof detail, "%d of 10 not corrected", bad);
    report(name, bad == 0, detail);

    bad = 0;
    for (i = 0; i < 10; i++) {
        pls_cw_copy(read, data);
        pls_cw_flip_n(read, z == 256 ? 40 : 10, 0, 127);
        decode_hard(read, out, 20, 0, &layers, &stop, &flipped);
        bad += stop != PLS_STOP_CONVERGED || pls_cw_diff(out, data) != 0;
    }
    snprintf(name, sizeof name, "decoder: errors confined to user data, Z = %d", z);
    snprintf(detail, sizeof detail, "%d of 10 not corrected", bad);
    report(name, bad == 0, detail);

    bad = 0;
    for (i = 0; i < 10; i++) {
        pls_cw_copy(read, data);
        pls_cw_flip_ber(read, 4e-3);
        decode_hard(read, out, 20, 0, &layers, &stop, &flipped);
        bad += stop != PLS_STOP_CONVERGED || pls_cw_diff(out, data) != 0 || flipped != pls_cw_diff(read, data);
    }
    snprintf(name, sizeof name, "decoder: hard reads at raw BER 4e-3, Z = %d", z);
    snprintf(detail, sizeof detail, "%d of 10 not corrected", bad);
    report(name, bad == 0, detail);

    pls_cw_copy(read, data);
    pls_cw_flip_ber(read, 0.06);
    decode_hard(read, out, 3, 0, &layers, &stop, &flipped);
    snprintf(name, sizeof name, "decoder: MAX_ITER 3 stops after 48 layers, Z = %d", z);
    snprintf(detail, sizeof detail, "layers %d stop %d", layers, stop);
    report(name, layers == 48 && stop == PLS_STOP_MAX_ITER, detail);

    decode_hard(read, out, 0, 0, &layers, &stop, &flipped);
    snprintf(name, sizeof name, "decoder: MAX_ITER 0 acts as 1, Z = %d", z);
    snprintf(detail, sizeof detail, "layers %d stop %d", layers, stop);
    report(name, layers == 16 && stop == PLS_STOP_MAX_ITER, detail);

    decode_hard(read, out, 20, 1, &layers, &stop, &flipped);
    snprintf(name, sizeof name, "decoder: STALL_ITERS 1 stop lands on an iteration end, Z = %d", z);
    snprintf(detail, sizeof detail, "layers %d stop %d", layers, stop);
    report(name, layers % 16 == 0 && layers >= 32 && (stop == PLS_STOP_STALL || stop == PLS_STOP_MAX_ITER), detail);

    pls_cw_free(data);
    pls_cw_free(read);
    pls_cw_free(out);
}

static void test_decoder_soft(void)
{
    int data, out, sense, b, layers, stop, flipped, i, bad = 0, flip_bad = 0;
    int real_layers, real_stop, real_flipped;
    char detail[96];
    pls_model_init(256, 31);
    data = pls_cw_alloc();
    out = pls_cw_alloc();
    sense = pls_cw_alloc();
    b = pls_bins_alloc();
    for (i = 0; i < 10; i++) {
        pls_cw_random(data, 1);
        pls_bins_from_soft(b, data, 8e-3, pls_model_default(PLS_CFG_SOFT_DELTA));
        pls_decode(b, out, pls_model_default_llr(0, 0), pls_model_default_llr(0, 1), pls_model_default_llr(0, 2),
                   pls_model_default_llr(0, 3), pls_model_default_llr(0, 4), pls_model_default_llr(0, 5),
                   pls_model_default_llr(0, 6), pls_model_default_llr(0, 7), 20, 0, pls_model_default(PLS_CFG_OFFSET),
                   &layers, &stop, &flipped);
        bad += stop != PLS_STOP_CONVERGED || pls_cw_diff(out, data) != 0;
        pls_bins_get_sense(b, 0, sense);
        flip_bad += flipped != pls_cw_diff(sense, data);
    }
    snprintf(detail, sizeof detail, "%d of 10 not corrected, %d flipped counts off", bad, flip_bad);
    report("decoder: soft reads at raw BER 8e-3 with default table", bad == 0 && flip_bad == 0, detail);

    pls_cw_random(data, 1);
    pls_bins_from_soft(b, data, 4e-3, 6);
    pls_decode(b, out, 8, 5, 3, 1, -1, -3, -5, -8, 20, 0, 0, &layers, &stop, &flipped);
    pls_decode_float(b, sense, 8, 5, 3, 1, -1, -3, -5, -8, 20, 0, 0.0, &real_layers, &real_stop, &real_flipped);
    snprintf(detail, sizeof detail, "layers %d/%d", layers, real_layers);
    report("decoder: fixed and float agree without saturation or offset",
           layers == real_layers && stop == real_stop && pls_cw_diff(out, sense) == 0, detail);
    pls_bins_free(b);
    pls_cw_free(data);
    pls_cw_free(out);
    pls_cw_free(sense);
}

/* LADDER */
static uint32_t entry_offsets[32][2];

static void set_entry(int entry, int shift)
{
    int level;
    entry_offsets[entry][0] = 0;
    entry_offsets[entry][1] = 0;
    for (level = 1; level <= 7; level++) {
        int k = level - 1, value = -(shift * (2 * level - 1) + 7) / 14;
        entry_offsets[entry][k >> 2] |= (uint32_t)(value & 0xFF) << (8 * (k & 3));
    }
    pls_cfg_set_retry(0, entry, entry_offsets[entry], 0);
}

/* Noiseless dies, so a read returns the programmed bits. Entry 3 follows a retention shift of 60. */
static void ladder_setup(void)
{
    int die, entry;
    pls_nand_reset();
    pls_cfg_reset();
    for (die = 0; die < 32; die++)
        pls_nand_set_noise(die, -1, 0);
    for (entry = 0; entry < 32; entry++)
        set_entry(entry, entry == 3 ? 60 : 0);
    pls_cfg_set(PLS_CFG_SOFT_EN, 0);
    pls_cfg_set(PLS_CFG_REBUILD_EN, 0);
    pls_cfg_set(PLS_CFG_RETRY_LIMIT, 0);
}

typedef struct {
    int status;
    int step;
    int reads;
    int corrected;
} completion;

static completion run_job(int die, int block, int page, int out)
{
    completion done;
    pls_policy_run(1, die, block, page, 0, 0, out, &done.status, &done.step, &done.reads, &done.corrected);
    return done;
}

static int read_is(int index, int die, int entry, int kind, int outcome)
{
    int d, e, k, w, o;
    if (pls_policy_get_read(index, &d, &e, &k, &w, &o) != 0)
        return 0;
    return d == die && e == entry && k == kind && (outcome < 0 || o == outcome);
}

static void test_ladder(void)
{
    int data, out, other, parity;
    int weight, dies[4], i;
    completion done;
    char detail[96];

    /* bypass */
    pls_model_init(256, 47);
    ladder_setup();
    data = pls_cw_alloc();
    out = pls_cw_alloc();
    other = pls_cw_alloc();
    parity = pls_cw_alloc();
    pls_cw_random(data, 1);
    pls_nand_program(0, 10, 0, 0, data);
    done = run_job(0, 10, 0, out);
    snprintf(detail, sizeof detail, "status %d step %d reads %d", done.status, done.step, done.reads);
    report("ladder: zero syndrome and good CRC bypasses", done.status == PLS_STATUS_OK &&
           done.step == PLS_STEP_STICKY && done.reads == 1 && done.corrected == 0 && pls_cw_diff(out, data) == 0 &&
           read_is(0, 0, 0, PLS_READ_HARD, PLS_OUTCOME_BYPASS), detail);

    /* CRC failure after zero syndrome walks on */
    pls_cw_random(other, 0);
    pls_nand_program(0, 11, 0, 0, other);
    pls_cfg_set(PLS_CFG_RETRY_LIMIT, 2);
    done = run_job(0, 11, 0, out);
    snprintf(detail, sizeof detail, "status %d step %d reads %d", done.status, done.step, done.reads);
    report("ladder: CRC failure after zero syndrome, RETRY_LIMIT 2",
           done.status == PLS_STATUS_UNCORRECTABLE && done.step == PLS_STEP_RETRY && done.reads == 3 &&
           read_is(0, 0, 0, PLS_READ_HARD, PLS_OUTCOME_CRC_FAIL) &&
           read_is(2, 0, 2, PLS_READ_HARD, PLS_OUTCOME_CRC_FAIL), detail);

    /* erased page */
    done = run_job(0, 12, 0, out);
    snprintf(detail, sizeof detail, "status %d reads %d", done.status, done.reads);
    report("ladder: erased page completes ERASED after one read",
           done.status == PLS_STATUS_ERASED && done.reads == 1 && read_is(0, 0, 0, PLS_READ_HARD, PLS_OUTCOME_ERASED),
           detail);

    /* RETRY_LIMIT 0, soft and rebuild off: one step */
    pls_cfg_set(PLS_CFG_RETRY_LIMIT, 0);
    done = run_job(0, 11, 0, out);
    report("ladder: RETRY_LIMIT 0 without soft or rebuild ends after one read",
           done.status == PLS_STATUS_UNCORRECTABLE && done.step == PLS_STEP_STICKY && done.reads == 1, "");

    /* ceiling exactly at and one above */
    pls_cw_copy(parity, data);
    pls_cw_flip_n(parity, 30, 0, 145);
    weight = pls_cw_syndrome_weight(parity);
    pls_nand_program(0, 13, 0, 0, parity);
    pls_cfg_set(PLS_CFG_SYN_CEILING, weight);
    done = run_job(0, 13, 0, out);
    snprintf(detail, sizeof detail, "weight %d: status %d corrected %d", weight, done.status, done.corrected);
    report("ladder: weight equal to SYN_CEILING is decoded", done.status == PLS_STATUS_OK && done.corrected == 30 &&
           pls_cw_diff(out, data) == 0 && read_is(0, 0, 0, PLS_READ_HARD, PLS_OUTCOME_DECODED), detail);
    pls_cfg_set(PLS_CFG_SYN_CEILING, weight - 1);
    done = run_job(0, 13, 0, out);
    snprintf(detail, sizeof detail, "weight %d: status %d reads %d", weight, done.status, done.reads);
    report("ladder: weight one above SYN_CEILING skips the decode", done.status == PLS_STATUS_UNCORRECTABLE &&
           done.reads == 1 && read_is(0, 0, 0, PLS_READ_HARD, PLS_OUTCOME_CEILING), detail);
    pls_cfg_set(PLS_CFG_SYN_CEILING, pls_model_default(PLS_CFG_SYN_CEILING));

    /* retry walk finds entry 3 and makes it sticky */
    pls_nand_set_retention(2, -1, 60);
    pls_nand_program(2, 20, 0, 0, data);
    pls_cfg_set(PLS_CFG_RETRY_LIMIT, 31);
    done = run_job(2, 20, 0, out);
    snprintf(detail, sizeof detail, "status %d step %d reads %d sticky %d", done.status, done.step, done.reads,
             pls_cfg_get_sticky(2));
    report("ladder: retry walk succeeds at entry 3, sticky updated", done.status == PLS_STATUS_OK &&
           done.step == PLS_STEP_RETRY && done.reads == 4 && pls_cfg_get_sticky(2) == 3 &&
           pls_cw_diff(out, data) == 0 && read_is(3, 2, 3, PLS_READ_HARD, -1), detail);
    done = run_job(2, 20, 0, out);
    snprintf(detail, sizeof detail, "status %d step %d reads %d", done.status, done.step, done.reads);
    report("ladder: next job on the die starts at the sticky entry",
           done.status == PLS_STATUS_OK && done.step == PLS_STEP_STICKY && done.reads == 1 &&
           read_is(0, 2, 3, PLS_READ_HARD, -1), detail);

    /* soft step centred on the lowest weight, not bound by the ceiling */
    pls_cfg_set_sticky(2, 0);
    pls_cw_copy(parity, data);
    pls_cw_flip_n(parity, 40, 0, 145);
    pls_nand_program(2, 21, 0, 0, parity);
    pls_cfg_set(PLS_CFG_SYN_CEILING, 0);
    pls_cfg_set(PLS_CFG_RETRY_LIMIT, 3);
    pls_cfg_set(PLS_CFG_SOFT_EN, 1);
    done = run_job(2, 21, 0, out);
    snprintf(detail, sizeof detail, "status %d step %d reads %d sticky %d", done.status, done.step, done.reads,
             pls_cfg_get_sticky(2));
    report("ladder: retry table exhausted, soft read at best entry", done.status == PLS_STATUS_OK &&
           done.step == PLS_STEP_SOFT && done.reads == 5 && pls_cfg_get_sticky(2) == 3 &&
           read_is(4, 2, 3, PLS_READ_SOFT, PLS_OUTCOME_DECODED) && pls_cw_diff(out, data) == 0, detail);
    pls_cfg_set(PLS_CFG_SYN_CEILING, pls_model_default(PLS_CFG_SYN_CEILING));

    /* rebuild with odd and even member counts */
    for (i = 0; i < 2; i++) {
        int members = i == 0 ? 2 : 3, m, broken = pls_cw_alloc(), member_data[3], reads_expected;
        ladder_setup();
        pls_cfg_set(PLS_CFG_RETRY_LIMIT, 2);
        pls_cfg_set(PLS_CFG_SOFT_EN, 1);
        pls_cfg_set(PLS_CFG_REBUILD_EN, 1);
        dies[0] = 1;
        dies[1] = 2;
        dies[2] = 3;
        dies[3] = 5;
        pls_cw_random(data, 1);
        pls_cw_copy(broken, data);
        pls_cw_flip_n(broken, 600, 0, 145);
        pls_nand_program(5, 30, 0, 0, broken);
        pls_cw_copy(parity, data);
        for (m = 0; m < members - 1; m++) {
            member_data[m] = pls_cw_alloc();
            pls_cw_random(member_data[m], 1);
            pls_nand_program(dies[m], 30, 0, 0, member_data[m]);
            pls_cw_xor(parity, member_data[m]);
        }
        pls_cw_encode(parity, 1);
        pls_nand_program(dies[members - 1], 30, 0, 0, parity);
        pls_cfg_set(PLS_CFG_STRIPE_MASK, (1 << 5) | ((1 << members) - 1) << 1);
        done = run_job(5, 30, 0, out);
        reads_expected = 3 + 1 + members;
        snprintf(detail, sizeof detail, "status %d step %d reads %d", done.status, done.step, done.reads);
        report(members & 1 ? "ladder: retry, soft, then rebuild with 3 members"
                           : "ladder: retry, soft, then rebuild with 2 members",
               done.status == PLS_STATUS_OK && done.step == PLS_STEP_REBUILD && done.reads == reads_expected &&
                   pls_cw_diff(out, data) == 0 && read_is(3, 5, 0, PLS_READ_SOFT, -1) &&
                   read_is(4, 1, 0, PLS_READ_HARD, PLS_OUTCOME_BYPASS),
               detail);
        for (m = 0; m < members - 1; m++)
            pls_cw_free(member_data[m]);
        pls_cw_free(broken);
    }

    /* die outside STRIPE_MASK */
    pls_cfg_set(PLS_CFG_STRIPE_MASK, 0x6);
    done = run_job(5, 30, 0, out);
    snprintf(detail, sizeof detail, "status %d step %d reads %d", done.status, done.step, done.reads);
    report("ladder: die outside STRIPE_MASK ends UNCORRECTABLE", done.status == PLS_STATUS_UNCORRECTABLE &&
           done.step == PLS_STEP_SOFT && done.reads == 4, detail);
    pls_cfg_set(PLS_CFG_STRIPE_MASK, 1 << 5);
    done = run_job(5, 30, 0, out);
    report("ladder: STRIPE_MASK with the job's die alone ends UNCORRECTABLE",
           done.status == PLS_STATUS_UNCORRECTABLE && done.reads == 4, "");

    /* member that is erased fails the rebuild */
    pls_cfg_set(PLS_CFG_STRIPE_MASK, (1 << 5) | (1 << 1) | (1 << 7));
    done = run_job(5, 30, 0, out);
    snprintf(detail, sizeof detail, "status %d step %d reads %d", done.status, done.step, done.reads);
    report("ladder: erased member fails the rebuild", done.status == PLS_STATUS_UNCORRECTABLE &&
           done.step == PLS_STEP_REBUILD && done.reads == 6 && read_is(5, 7, 0, PLS_READ_HARD, PLS_OUTCOME_ERASED),
           detail);

    /* nominal noise, retention 40, retry entries every 20 steps of shift */
    ladder_setup();
    pls_cfg_set(PLS_CFG_RETRY_LIMIT, 4);
    pls_cfg_set(PLS_CFG_SOFT_EN, 1);
    for (i = 0; i < 32; i++)
        set_entry(i, 20 * (i % 5));
    pls_nand_set_noise(9, -1, 100);
    pls_nand_set_retention(9, -1, 40);
    {
        int ok_count = 0, step_count[4] = {0, 0, 0, 0}, page;
        for (page = 0; page < 6; page++) {
            pls_cw_random(data, 1);
            pls_nand_program(9, 40, page, 0, data);
            pls_cfg_set_sticky(9, 0);
            done = run_job(9, 40, page, out);
            ok_count += done.status == PLS_STATUS_OK && pls_cw_diff(out, data) == 0;
            step_count[done.step & 3]++;
        }
        snprintf(detail, sizeof detail, "%d of 6 OK; sticky %d retry %d soft %d rebuild %d", ok_count, step_count[0],
                 step_count[1], step_count[2], step_count[3]);
        report("ladder: TLC die with retention 40 recovers every page", ok_count == 6 && step_count[0] == 0, detail);
    }

    pls_cw_free(data);
    pls_cw_free(out);
    pls_cw_free(other);
    pls_cw_free(parity);
}

/* CHANNEL */
static void test_channel(void)
{
    int data = 0, a, b, errors_default, errors_suggested, level, k;
    uint32_t offsets[2] = {0, 0};
    char detail[96];
    pls_model_init(256, 3);
    data = pls_cw_alloc();
    a = pls_cw_alloc();
    b = pls_cw_alloc();
    pls_cw_random(data, 1);
    pls_nand_program(4, 7, 1, 2, data);
    pls_nand_set_retention(4, 7, 40);
    pls_nand_read(a, 4, 7, 1, 2, offsets, 0, 0);
    pls_nand_read(b, 4, 7, 1, 2, offsets, 0, 0);
    report("channel: the same read gives the same bits", pls_cw_diff(a, b) == 0, "");
    errors_default = pls_cw_diff(a, data);
    for (level = 1; level <= 7; level++) {
        k = level - 1;
        offsets[k >> 2] |= (uint32_t)(pls_nand_suggested_offset(4, 7, level) & 0xFF) << (8 * (k & 3));
    }
    pls_nand_read(a, 4, 7, 1, 2, offsets, 0, 0);
    errors_suggested = pls_cw_diff(a, data);
    snprintf(detail, sizeof detail, "%d errors at default levels, %d at suggested", errors_default,
             errors_suggested);
    report("channel: retention shift is undone by the suggested offsets", errors_suggested * 4 < errors_default,
           detail);
    pls_nand_read(b, 4, 7, 1, 2, offsets, 3, 6);
    report("channel: an offset sense differs from the centre sense", pls_cw_diff(a, b) > 0, "");
}

/* TLC REFERENCE */
static uint64_t fold(uint64_t x, uint32_t v)
{
    return (x ^ v) * 1099511628211ull;
}

static uint64_t fold_word(uint64_t x, int h)
{
    uint32_t column[PLS_MODEL_COL_WORDS];
    int c, i;
    for (c = 0; c < PLS_MODEL_COLS; c++) {
        pls_cw_get_col(h, c, column);
        for (i = 0; i < PLS_MODEL_COL_WORDS; i++)
            x = fold(x, column[i]);
    }
    return x;
}

/* Reads and one job on TLC blocks, folded into one value that the model before the QLC channel gave. */
static uint64_t tlc_reference_hash(void)
{
    uint64_t x = 1469598103934665603ull;
    uint32_t offsets[4];
    int data, read, page, cw, sense, set, level, entry, status, step, reads, corrected, i;
    pls_model_init(256, 7);
    data = pls_cw_alloc();
    read = pls_cw_alloc();
    for (page = 0; page < 6; page++)
        for (cw = 0; cw < 2; cw++)
            if (page != 4) {
                pls_cw_random(data, 1);
                pls_nand_program(3, 5, page, cw, data);
                pls_nand_program(7, 9, page, cw, data);
            }
    pls_nand_set_retention(3, -1, 30);
    pls_nand_set_retention(7, 9, 55);
    pls_nand_set_noise(7, -1, 120);
    for (set = 0; set < 3; set++)
        for (page = 0; page < 7; page++)
            for (sense = 0; sense < 7; sense += 3) {
                offsets[0] = 0;
                offsets[1] = 0;
                offsets[2] = 0xDEADBEEFu;
                offsets[3] = 0x12345678u;
                for (level = 1; level <= 7; level++) {
                    int value = set == 0 ? 0 : set == 1 ? pls_nand_suggested_offset(3, 5, level) : -3 * level;
                    offsets[(level - 1) >> 2] |= (uint32_t)(value & 0xFF) << (8 * ((level - 1) & 3));
                }
                pls_nand_read(read, 3, 5, page, page & 1, offsets, sense, 6);
                x = fold_word(x, read);
                pls_nand_read(read, 7, 9, page, page & 1, offsets, sense, 4);
                x = fold_word(x, read);
            }
    for (entry = 0; entry < 32; entry++) {
        offsets[0] = 0;
        offsets[1] = 0;
        offsets[2] = 0xFFFFFFFFu;
        offsets[3] = 0xFFFFFFFFu;
        for (level = 1; level <= 7; level++) {
            int value = -(entry * 3 * (2 * level - 1)) / 14;
            offsets[(level - 1) >> 2] |= (uint32_t)(value & 0xFF) << (8 * ((level - 1) & 3));
        }
        pls_cfg_set_retry(0, entry, offsets, entry & 3);
    }
    for (page = 0; page < 4; page++) {
        pls_policy_run(1, 3, 5, page, 0, 0, read, &status, &step, &reads, &corrected);
        x = fold(fold(fold(fold(x, (uint32_t)status), (uint32_t)step), (uint32_t)reads), (uint32_t)corrected);
        x = fold(x, (uint32_t)pls_cfg_get_sticky(3));
        if (status == PLS_STATUS_OK)
            x = fold_word(x, read);
        for (i = 0; i < reads; i++) {
            int die, read_entry, kind, weight, outcome;
            pls_policy_get_read(i, &die, &read_entry, &kind, &weight, &outcome);
            x = fold(fold(fold(fold(fold(x, (uint32_t)die), (uint32_t)read_entry), (uint32_t)kind), (uint32_t)weight),
                     (uint32_t)outcome);
        }
    }
    pls_cw_free(data);
    pls_cw_free(read);
    return x;
}

static void test_tlc_unchanged(void)
{
    uint32_t two[2], four[4];
    int data, a, b, status[2], step[2], reads[2], corrected[2], ok;
    uint64_t value = tlc_reference_hash();
    char detail[64];
    snprintf(detail, sizeof detail, "got 0x%016llX", (unsigned long long)value);
    report("tlc: reads and a job match the TLC channel before QLC", value == 0x5C3093953C0A654Bull, detail);

    /* the TLC read ignores words 2 and 3, and other blocks' modes */
    pls_model_init(256, 9);
    data = pls_cw_alloc();
    a = pls_cw_alloc();
    b = pls_cw_alloc();
    pls_cw_random(data, 1);
    pls_nand_program(6, 3, 4, 0, data);
    pls_nand_set_retention(6, -1, 30);
    two[0] = four[0] = 0xF4F8FCFEu;
    two[1] = four[1] = 0x00EEF0F2u;
    four[2] = 0x80808080u;
    four[3] = 0x7F7F7F7Fu;
    pls_nand_read(a, 6, 3, 4, 0, two, 2, 6);
    pls_nand_set_mode(6, 4, PLS_MODE_QLC);
    pls_nand_read_mode(b, 6, 3, 4, 0, four, 2, 6, PLS_MODE_TLC);
    ok = pls_cw_diff(a, b) == 0;
    pls_nand_read(b, 6, 3, 4, 0, four, 2, 6);
    report("tlc: mode 0 read equals pls_nand_read whatever words 2 and 3 hold", ok && pls_cw_diff(a, b) == 0, "");

    pls_cfg_set_retry(0, 0, four, 0);
    pls_cfg_set_sticky(6, 0);
    pls_policy_run(1, 6, 3, 4, 0, 0, a, &status[0], &step[0], &reads[0], &corrected[0]);
    pls_cfg_set_sticky(6, 0);
    pls_policy_run_mode(1, 6, 3, 4, 0, 0, PLS_MODE_TLC, b, &status[1], &step[1], &reads[1], &corrected[1]);
    report("tlc: pls_policy_run equals mode 0", status[0] == status[1] && step[0] == step[1] &&
           reads[0] == reads[1] && corrected[0] == corrected[1] && pls_cw_diff(a, b) == 0, "");
    pls_cw_free(data);
    pls_cw_free(a);
    pls_cw_free(b);
}

/* QLC */
/* The Gray code as documented, bit order lower, middle, upper, top. */
static const char *const qlc_code[16] = {
    "1111", "0111", "0011", "1011", "1001", "1101", "1100", "1000",
    "1010", "0010", "0000", "0001", "0101", "0100", "0110", "1110",
};

static int qlc_state(const int bits[4])
{
    int s, t;
    for (s = 0; s < 16; s++) {
        for (t = 0; t < 4 && qlc_code[s][t] - '0' == bits[t]; t++)
            ;
        if (t == 4)
            return s;
    }
    return -1;
}

static void set_level(uint32_t *offsets, int level, int value)
{
    int k = level - 1;
    offsets[k >> 2] = (offsets[k >> 2] & ~(0xFFu << (8 * (k & 3)))) | (uint32_t)(value & 0xFF) << (8 * (k & 3));
}

static int level_of(const uint32_t *offsets, int level)
{
    int k = level - 1;
    return (int8_t)(offsets[k >> 2] >> (8 * (k & 3)));
}

static void test_qlc_gray(void)
{
    uint32_t offsets[4];
    int data[4], read, t, s, level, c, j, ok = 1, exact = 1, counts[4] = {0, 0, 0, 0}, used = 0;
    static int state[146][256];
    char detail[96];

    /* the code itself */
    for (s = 0; s < 16; s++) {
        int other;
        for (other = s + 1; other < 16; other++)
            ok &= strcmp(qlc_code[s], qlc_code[other]) != 0;
        if (s > 0) {
            int differ = 0;
            for (t = 0; t < 4; t++)
                if (qlc_code[s][t] != qlc_code[s - 1][t]) {
                    differ++;
                    counts[t]++;
                }
            ok &= differ == 1;
        }
    }
    snprintf(detail, sizeof detail, "levels per page %d %d %d %d", counts[0], counts[1], counts[2], counts[3]);
    report("qlc: Gray code, erased all ones, 4-4-4-3 levels", ok && !strcmp(qlc_code[0], "1111") &&
           counts[0] == 4 && counts[1] == 4 && counts[2] == 4 && counts[3] == 3, detail);

    /* exact cells read back their pages */
    pls_model_init(256, 13);
    read = pls_cw_alloc();
    pls_nand_set_mode(2, 8, PLS_MODE_QLC);
    pls_nand_set_noise(2, 8, 0);
    for (t = 0; t < 4; t++) {
        data[t] = pls_cw_alloc();
        pls_cw_random(data[t], 1);
        pls_nand_program(2, 8, 4 + t, 1, data[t]);
    }
    memset(offsets, 0, sizeof offsets);
    for (t = 0; t < 4; t++) {
        pls_nand_read_mode(read, 2, 8, 4 + t, 1, offsets, 0, 0, PLS_MODE_QLC);
        exact &= pls_cw_diff(read, data[t]) == 0;
    }
    report("qlc: noiseless cells read back all four pages", exact, "");

    for (c = 0; c < 146; c++)
        for (j = 0; j < 256; j++) {
            int bits[4];
            for (t = 0; t < 4; t++)
                bits[t] = pls_cw_get_bit(data[t], c, j);
            state[c][j] = qlc_state(bits);
        }

    /* moving level L below state L-1 flips exactly the cells of state L-1, and only on pages reading at L */
    ok = 1;
    for (level = 1; level <= 15; level++) {
        int expected = 0;
        memset(offsets, 0, sizeof offsets);
        set_level(offsets, level, level == 1 ? -50 : -12);
        for (c = 0; c < 146; c++)
            for (j = 0; j < 256; j++)
                expected += state[c][j] == level - 1;
        for (t = 0; t < 4; t++) {
            int senses = 0, flips, k;
            for (k = 1; k <= 15; k++)
                if (k == level && qlc_code[k][t] != qlc_code[k - 1][t])
                    senses = 1;
            pls_nand_read_mode(read, 2, 8, 4 + t, 1, offsets, 0, 0, PLS_MODE_QLC);
            flips = pls_cw_diff(read, data[t]);
            ok &= flips == (senses ? expected : 0);
            used += senses;
        }
    }
    snprintf(detail, sizeof detail, "%d page levels seen", used);
    report("qlc: each page flips across exactly the levels it senses", ok && used == 15, detail);
    for (t = 0; t < 4; t++)
        pls_cw_free(data[t]);
    pls_cw_free(read);
}

static void test_qlc_eol(void)
{
    uint32_t zero[4] = {0, 0, 0, 0}, suggested[4], entry_offsets_qlc[4];
    int data, read, t, level, errors_zero = 0, errors_suggested = 0, ok = 1, entry, shift = pls_model_qlc_eol_shift();
    double bits = 4.0 * 146 * 256;
    char detail[128];
    pls_model_init(256, 17);
    data = pls_cw_alloc();
    read = pls_cw_alloc();
    pls_nand_set_mode(5, -1, PLS_MODE_QLC);
    pls_nand_set_retention(5, 2, shift);
    memset(suggested, 0, sizeof suggested);
    for (level = 1; level <= 15; level++)
        set_level(suggested, level, pls_nand_suggested_offset_mode(5, 2, level, PLS_MODE_QLC));
    for (t = 0; t < 4; t++) {
        pls_cw_random(data, 1);
        pls_nand_program(5, 2, 40 + t, 0, data);
        pls_nand_read_mode(read, 5, 2, 40 + t, 0, zero, 0, 0, PLS_MODE_QLC);
        errors_zero += pls_cw_diff(read, data);
        pls_nand_read_mode(read, 5, 2, 40 + t, 0, suggested, 0, 0, PLS_MODE_QLC);
        errors_suggested += pls_cw_diff(read, data);
    }
    snprintf(detail, sizeof detail, "shift %d: raw BER %.2e at zero offsets, %.2e at suggested", shift,
             errors_zero / bits, errors_suggested / bits);
    report("qlc: end of life, suggested offsets low BER, zero offsets high",
           errors_suggested / bits < 6e-3 && errors_zero / bits > 5e-2, detail);

    /* table: entry 0 zero, entry 16 at the end-of-life valleys, levels growing along the walk */
    for (entry = 0; entry < 32; entry++) {
        uint32_t previous[4];
        memcpy(previous, entry_offsets_qlc, sizeof previous);
        ok &= pls_model_qlc_retry_offsets(entry, entry_offsets_qlc) == PLS_MODEL_QLC_RETRY_CLASS &&
              (entry_offsets_qlc[3] >> 24) == 0;
        if (entry == 0)
            ok &= !entry_offsets_qlc[0] && !entry_offsets_qlc[1] && !entry_offsets_qlc[2] && !entry_offsets_qlc[3];
        if (entry == 16)
            ok &= !memcmp(entry_offsets_qlc, suggested, sizeof suggested);
        if (entry > 0)
            for (level = 1; level <= 15; level++)
                ok &= level_of(entry_offsets_qlc, level) <= level_of(previous, level);
    }
    ok &= pls_model_qlc_retry_offsets(32, entry_offsets_qlc) < 0;
    report("qlc: retry table from zero through the end-of-life valleys", ok, "");
    pls_cw_free(data);
    pls_cw_free(read);
}

static void test_qlc_mismatch(void)
{
    uint32_t offsets[4] = {0xFCFDFEFFu, 0x0u, 0x01020304u, 0x00F0F0F0u};
    int data, a, b, t, ok = 1, garbage = 1;
    char detail[96];
    pls_model_init(256, 19);
    data = pls_cw_alloc();
    a = pls_cw_alloc();
    b = pls_cw_alloc();
    pls_nand_set_mode(1, 4, PLS_MODE_QLC);
    for (t = 0; t < 12; t++) {
        pls_cw_random(data, 1);
        pls_nand_program(0, 4, t, 0, data);
        pls_nand_program(1, 4, t, 0, data);
    }
    for (t = 0; t < 12; t++) {
        pls_nand_read_mode(a, 0, 4, t, 0, offsets, t % 7, 6, PLS_MODE_QLC);
        pls_nand_read_mode(b, 0, 4, t, 0, offsets, t % 7, 6, PLS_MODE_QLC);
        ok &= pls_cw_diff(a, b) == 0;
        pls_nand_read(a, 1, 4, t, 0, offsets, t % 7, 6);
        pls_nand_read_mode(b, 1, 4, t, 0, offsets, t % 7, 6, PLS_MODE_TLC);
        ok &= pls_cw_diff(a, b) == 0;
    }
    /* a TLC wordline read as QLC pages gives wrong data */
    pls_model_init(256, 19);
    data = pls_cw_alloc();
    a = pls_cw_alloc();
    for (t = 0; t < 3; t++) {
        pls_cw_random(data, 1);
        pls_nand_program(0, 4, t, 0, data);
    }
    memset(offsets, 0, sizeof offsets);
    pls_nand_read_mode(a, 0, 4, 0, 0, offsets, 0, 0, PLS_MODE_QLC);
    garbage = pls_cw_diff(a, data) > 1000 && pls_cw_syndrome_weight(a) > 1024;
    snprintf(detail, sizeof detail, "%d bits differ, syndrome weight %d", pls_cw_diff(a, data),
             pls_cw_syndrome_weight(a));
    report("qlc: reads in the other mode repeat exactly", ok, "");
    report("qlc: TLC cells read as a QLC page are uncorrectable", garbage, detail);
    pls_cw_free(data);
    pls_cw_free(a);
    pls_cw_free(b);
}

/* Noiseless dies; class 1 has zero offsets in every entry and nonzero levels 8 to 15 in entry 6. */
static void qlc_ladder_setup(void)
{
    uint32_t offsets[4] = {0, 0, 0, 0};
    int die, entry;
    pls_nand_reset();
    pls_cfg_reset();
    for (die = 0; die < 32; die++)
        pls_nand_set_noise(die, -1, 0);
    for (entry = 0; entry < 32; entry++)
        pls_cfg_set_retry(1, entry, offsets, 0);
    pls_cfg_set(PLS_CFG_SOFT_EN, 0);
    pls_cfg_set(PLS_CFG_REBUILD_EN, 0);
}

static int job_mode(int die, int block, int page, int block_class, int mode, int out, completion *done)
{
    return pls_policy_run_mode(1, die, block, page, 0, block_class, mode, out, &done->status, &done->step,
                               &done->reads, &done->corrected);
}

static void test_qlc_policy(void)
{
    uint32_t offsets[4], reported[4], wide[4] = {0x11223344u, 0x55667788u, 0x99AABBCCu, 0xDDEEFF00u};
    int data, out, entry, ok, i, words_ok, weight, outcome, tlc_weight, tlc_outcome;
    completion done, tlc_done;
    char detail[128];
    pls_model_init(256, 29);
    data = pls_cw_alloc();
    out = pls_cw_alloc();

    /* sticky per die and mode */
    pls_cfg_reset();
    ok = pls_cfg_set_sticky(4, 3) == 0 && pls_cfg_set_sticky_mode(4, PLS_MODE_QLC, 9) == 0 &&
         pls_cfg_get_sticky(4) == 3 && pls_cfg_get_sticky_mode(4, PLS_MODE_TLC) == 3 &&
         pls_cfg_get_sticky_mode(4, PLS_MODE_QLC) == 9 && pls_cfg_set_sticky_mode(4, 2, 1) < 0 &&
         pls_cfg_get_sticky_mode(4, 2) < 0;
    pls_cfg_set_sticky_mode(4, PLS_MODE_TLC, 5);
    ok &= pls_cfg_get_sticky(4) == 5 && pls_cfg_get_sticky_mode(4, PLS_MODE_QLC) == 9;
    report("qlc: sticky entries per die and mode are independent", ok, "");

    /* QLC walk at end of life with the model's table updates the QLC sticky alone */
    pls_cfg_reset();
    for (entry = 0; entry < 32; entry++)
        pls_cfg_set_retry(2, entry, offsets, pls_model_qlc_retry_offsets(entry, offsets));
    pls_nand_set_mode(11, 7, PLS_MODE_QLC);
    pls_nand_set_retention(11, 7, pls_model_qlc_eol_shift());
    pls_cfg_set(PLS_CFG_REBUILD_EN, 0);
    pls_cfg_set_sticky(11, 2);
    pls_cw_random(data, 1);
    pls_nand_program(11, 7, 9, 0, data);
    job_mode(11, 7, 9, 2, PLS_MODE_QLC, out, &done);
    snprintf(detail, sizeof detail, "status %d step %d reads %d, QLC sticky %d, TLC sticky %d", done.status,
             done.step, done.reads, pls_cfg_get_sticky_mode(11, PLS_MODE_QLC), pls_cfg_get_sticky(11));
    report("qlc: end-of-life walk from entry 0 succeeds, QLC sticky moves",
           done.status == PLS_STATUS_OK && done.step == PLS_STEP_RETRY && pls_cw_diff(out, data) == 0 &&
               read_is(0, 11, 0, PLS_READ_HARD, -1) &&
               pls_cfg_get_sticky_mode(11, PLS_MODE_QLC) == done.reads - 1 && pls_cfg_get_sticky(11) == 2,
           detail);
    job_mode(11, 7, 9, 2, PLS_MODE_QLC, out, &done);
    report("qlc: next QLC job reads once at its sticky entry", done.status == PLS_STATUS_OK &&
           done.step == PLS_STEP_STICKY && done.reads == 1 && pls_cfg_get_sticky(11) == 2, "");

    /* TLC job zeroes levels 8 to 15, QLC job sends all fifteen */
    qlc_ladder_setup();
    pls_cfg_set_retry(0, 6, wide, 0);
    pls_cfg_set_retry(1, 6, wide, 0);
    pls_cfg_set_sticky(12, 6);
    pls_cfg_set_sticky_mode(12, PLS_MODE_QLC, 6);
    pls_cw_random(data, 1);
    pls_nand_program(12, 1, 0, 0, data);
    pls_cfg_set(PLS_CFG_RETRY_LIMIT, 0);
    job_mode(12, 1, 0, 0, PLS_MODE_TLC, out, &tlc_done);
    pls_policy_get_read(0, &i, &entry, &ok, &tlc_weight, &tlc_outcome);
    pls_policy_get_read_offsets(0, reported);
    words_ok = reported[0] == wide[0] && reported[1] == (wide[1] & 0xFFFFFFu) && reported[2] == 0 && reported[3] == 0;
    memcpy(offsets, wide, sizeof offsets);
    offsets[1] &= 0xFFFFFFu;
    offsets[2] = offsets[3] = 0;
    pls_cfg_set_retry(0, 6, offsets, 0);
    job_mode(12, 1, 0, 0, PLS_MODE_TLC, out, &done);
    pls_policy_get_read(0, &i, &entry, &ok, &weight, &outcome);
    snprintf(detail, sizeof detail, "reported %08X %08X %08X %08X, weight %d and %d", reported[3], reported[2],
             reported[1], reported[0], tlc_weight, weight);
    report("qlc: TLC job sends zero levels 8 to 15 whatever the entry holds", words_ok && tlc_done.reads == 1 &&
           done.reads == 1 && done.status == tlc_done.status && weight == tlc_weight && outcome == tlc_outcome,
           detail);

    job_mode(12, 1, 0, 1, PLS_MODE_QLC, out, &done);
    pls_policy_get_read_offsets(0, reported);
    ok = reported[0] == wide[0] && reported[1] == wide[1] && reported[2] == wide[2] &&
         reported[3] == (wide[3] & 0xFFFFFFu);
    snprintf(detail, sizeof detail, "reported %08X %08X %08X %08X", reported[3], reported[2], reported[1],
             reported[0]);
    report("qlc: offsets are four words, level 15 in bits 119:112", ok && pls_policy_get_read_offsets(1, reported) < 0,
           detail);

    /* rebuild members read in the job's mode from their own QLC sticky */
    qlc_ladder_setup();
    {
        int member = pls_cw_alloc(), parity = pls_cw_alloc(), broken = pls_cw_alloc(), kind, weight, outcome, die;
        int first_entry[3] = {-1, -1, -1};
        pls_nand_set_mode(20, 3, PLS_MODE_QLC);
        pls_nand_set_mode(21, 3, PLS_MODE_QLC);
        pls_nand_set_mode(22, 3, PLS_MODE_QLC);
        pls_cw_random(data, 1);
        pls_cw_copy(broken, data);
        pls_cw_flip_n(broken, 600, 0, 145);
        pls_nand_program(20, 3, 7, 0, broken);
        pls_cw_random(member, 1);
        pls_nand_program(21, 3, 7, 0, member);
        pls_cw_copy(parity, data);
        pls_cw_xor(parity, member);
        pls_cw_encode(parity, 1);
        pls_nand_program(22, 3, 7, 0, parity);
        pls_cfg_set(PLS_CFG_REBUILD_EN, 1);
        pls_cfg_set(PLS_CFG_RETRY_LIMIT, 1);
        pls_cfg_set(PLS_CFG_STRIPE_MASK, 7 << 20);
        pls_cfg_set_sticky_mode(21, PLS_MODE_QLC, 4);
        pls_cfg_set_sticky_mode(22, PLS_MODE_QLC, 13);
        pls_cfg_set_sticky(21, 30);
        pls_cfg_set_sticky(22, 30);
        job_mode(20, 3, 7, 1, PLS_MODE_QLC, out, &done);
        for (i = 0; i < done.reads; i++) {
            pls_policy_get_read(i, &die, &entry, &kind, &weight, &outcome);
            if (die >= 20 && die <= 22 && first_entry[die - 20] < 0)
                first_entry[die - 20] = entry;
        }
        snprintf(detail, sizeof detail, "status %d step %d reads %d, member entries %d %d", done.status, done.step,
                 done.reads, first_entry[1], first_entry[2]);
        report("qlc: rebuild members read in QLC from their QLC sticky", done.status == PLS_STATUS_OK &&
               done.step == PLS_STEP_REBUILD && pls_cw_diff(out, data) == 0 && first_entry[1] == 4 &&
               first_entry[2] == 13 && pls_cfg_get_sticky(21) == 30, detail);
        pls_cw_free(member);
        pls_cw_free(parity);
        pls_cw_free(broken);
    }
    pls_cw_free(data);
    pls_cw_free(out);
}

/* QLC SOFT READS */
static int decode_with_qlc_table(int bins, int out, int *layers)
{
    int stop, flipped;
    pls_decode(bins, out, pls_model_qlc_llr(0), pls_model_qlc_llr(1), pls_model_qlc_llr(2), pls_model_qlc_llr(3),
               pls_model_qlc_llr(4), pls_model_qlc_llr(5), pls_model_qlc_llr(6), pls_model_qlc_llr(7),
               pls_model_default(PLS_CFG_MAX_ITER), pls_model_default(PLS_CFG_STALL_ITERS),
               pls_model_default(PLS_CFG_OFFSET), layers, &stop, &flipped);
    return stop;
}

/* One noisy soft-read case per mode: the hard read is above SYN_CEILING, so the job reads soft at
 * its sticky entry. */
static void soft_case_setup(int soft_delta, int soft_delta_qlc)
{
    uint32_t offsets[4] = {0, 0, 0, 0};
    int entry, bin;
    pls_nand_reset();
    pls_cfg_reset();
    for (entry = 0; entry < 32; entry++) {
        pls_cfg_set_retry(0, entry, offsets, 0);
        pls_cfg_set_retry(1, entry, offsets, PLS_MODEL_QLC_RETRY_CLASS);
    }
    for (bin = 0; bin < 8; bin++)
        pls_cfg_set_llr(PLS_MODEL_QLC_RETRY_CLASS, bin, pls_model_qlc_llr(bin));
    pls_cfg_set(PLS_CFG_SYN_CEILING, 1);
    pls_cfg_set(PLS_CFG_RETRY_LIMIT, 0);
    pls_cfg_set(PLS_CFG_REBUILD_EN, 0);
    pls_cfg_set(PLS_CFG_SOFT_DELTA, soft_delta);
    pls_cfg_set(PLS_CFG_SOFT_DELTA_QLC, soft_delta_qlc);
    pls_nand_set_noise(5, 2, 150);
    pls_nand_set_mode(5, 3, PLS_MODE_QLC);
    pls_nand_set_noise(5, 3, 153);
}

static void test_qlc_soft(void)
{
    int data[4], out, sense, bins, t, s, layers, ok, bad = 0, errors = 0, i, step_of_read[2];
    int tlc_data, tlc_out, qlc_out;
    uint32_t offsets[4] = {0, 0, 0, 0};
    completion done[2], tlc_done[2], qlc_done[2];
    char detail[160];
    pls_model_init(256, 41);
    for (t = 0; t < 4; t++)
        data[t] = pls_cw_alloc();
    out = pls_cw_alloc();
    sense = pls_cw_alloc();
    bins = pls_bins_alloc();

    ok = pls_model_qlc_llr(0) > 0 && pls_model_qlc_llr(7) < 0 && pls_model_qlc_llr(8) == 0 &&
         pls_model_qlc_llr(-1) == 0;
    for (i = 0; i < 8; i++)
        ok &= pls_model_qlc_llr(i) == -pls_model_qlc_llr(7 - i) && pls_model_qlc_llr(i) >= -15 &&
              pls_model_qlc_llr(i) <= 15;
    report("qlc soft: QLC table symmetric and within -15 to 15", ok, "");

    /* every page type of a wordline at raw BER near 8e-3, read soft at the default step */
    pls_nand_reset();
    pls_nand_set_mode(9, 4, PLS_MODE_QLC);
    pls_nand_set_noise(9, 4, 153);
    for (t = 0; t < 4; t++) {
        pls_cw_random(data[t], 1);
        pls_nand_program(9, 4, 8 + t, 0, data[t]);
    }
    for (t = 0; t < 4; t++) {
        for (s = 0; s < 7; s++) {
            pls_nand_read_mode(sense, 9, 4, 8 + t, 0, offsets, s, pls_model_default(PLS_CFG_SOFT_DELTA_QLC),
                               PLS_MODE_QLC);
            pls_bins_set_sense(bins, s, sense);
        }
        pls_bins_get_sense(bins, 0, sense);
        errors += pls_cw_diff(sense, data[t]) > 0 ? 1 : 0;
        bad += decode_with_qlc_table(bins, out, &layers) != PLS_STOP_CONVERGED || pls_cw_diff(out, data[t]) != 0;
    }
    snprintf(detail, sizeof detail, "SOFT_DELTA_QLC %d: %d of 4 pages with errors, %d not corrected",
             pls_model_default(PLS_CFG_SOFT_DELTA_QLC), errors, bad);
    report("qlc soft: every page type decodes at the default step", errors == 4 && bad == 0, detail);

    /* the policy's soft reads, each mode with its own step */
    tlc_data = data[0];
    soft_case_setup(pls_model_default(PLS_CFG_SOFT_DELTA), pls_model_default(PLS_CFG_SOFT_DELTA_QLC));
    pls_nand_program(5, 2, 4, 0, tlc_data);
    pls_nand_program(5, 3, 4, 0, data[1]);
    tlc_out = pls_cw_alloc();
    qlc_out = pls_cw_alloc();
    job_mode(5, 3, 4, 1, PLS_MODE_QLC, qlc_out, &done[0]);
    step_of_read[0] = pls_policy_get_read_soft_delta(0);
    step_of_read[1] = pls_policy_get_read_soft_delta(1);
    snprintf(detail, sizeof detail, "status %d step %d reads %d, steps sent %d %d", done[0].status, done[0].step,
             done[0].reads, step_of_read[0], step_of_read[1]);
    report("qlc soft: soft read rescues a QLC job at the default step",
           done[0].status == PLS_STATUS_OK && done[0].step == PLS_STEP_SOFT && done[0].reads == 2 &&
               pls_cw_diff(qlc_out, data[1]) == 0 && read_is(1, 5, 0, PLS_READ_SOFT, PLS_OUTCOME_DECODED),
           detail);

    /* distinct steps show which field each mode sends */
    soft_case_setup(5, 3);
    pls_nand_program(5, 2, 4, 0, tlc_data);
    pls_nand_program(5, 3, 4, 0, data[1]);
    job_mode(5, 3, 4, 1, PLS_MODE_QLC, out, &done[0]);
    step_of_read[0] = pls_policy_get_read_soft_delta(1);
    job_mode(5, 2, 4, 0, PLS_MODE_TLC, out, &done[1]);
    step_of_read[1] = pls_policy_get_read_soft_delta(1);
    snprintf(detail, sizeof detail, "QLC soft read step %d, TLC soft read step %d, hard reads %d",
             step_of_read[0], step_of_read[1], pls_policy_get_read_soft_delta(0));
    report("qlc soft: QLC sends SOFT_DELTA_QLC, TLC sends SOFT_DELTA",
           done[0].step == PLS_STEP_SOFT && done[1].step == PLS_STEP_SOFT && step_of_read[0] == 3 &&
               step_of_read[1] == 5 && pls_policy_get_read_soft_delta(0) == 0 &&
               pls_policy_get_read_soft_delta(2) < 0,
           detail);

    /* a TLC job does not depend on SOFT_DELTA_QLC, nor a QLC job on SOFT_DELTA */
    for (i = 0; i < 2; i++) {
        soft_case_setup(pls_model_default(PLS_CFG_SOFT_DELTA), i ? 9 : pls_model_default(PLS_CFG_SOFT_DELTA_QLC));
        pls_nand_program(5, 2, 4, 0, tlc_data);
        job_mode(5, 2, 4, 0, PLS_MODE_TLC, i ? out : tlc_out, &tlc_done[i]);
        step_of_read[i] = pls_policy_get_read_soft_delta(1);
    }
    snprintf(detail, sizeof detail, "status %d/%d corrected %d/%d, steps sent %d/%d", tlc_done[0].status,
             tlc_done[1].status, tlc_done[0].corrected, tlc_done[1].corrected, step_of_read[0], step_of_read[1]);
    report("qlc soft: TLC soft read unchanged by SOFT_DELTA_QLC",
           tlc_done[0].status == PLS_STATUS_OK && tlc_done[0].step == PLS_STEP_SOFT &&
               tlc_done[0].status == tlc_done[1].status && tlc_done[0].step == tlc_done[1].step &&
               tlc_done[0].reads == tlc_done[1].reads && tlc_done[0].corrected == tlc_done[1].corrected &&
               tlc_done[0].corrected > 0 && pls_cw_diff(out, tlc_out) == 0 && pls_cw_diff(out, tlc_data) == 0 &&
               step_of_read[0] == pls_model_default(PLS_CFG_SOFT_DELTA) && step_of_read[1] == step_of_read[0],
           detail);
    for (i = 0; i < 2; i++) {
        soft_case_setup(i ? 11 : pls_model_default(PLS_CFG_SOFT_DELTA), pls_model_default(PLS_CFG_SOFT_DELTA_QLC));
        pls_nand_program(5, 3, 4, 0, data[1]);
        job_mode(5, 3, 4, 1, PLS_MODE_QLC, i ? out : qlc_out, &qlc_done[i]);
    }
    report("qlc soft: QLC soft read unchanged by SOFT_DELTA",
           qlc_done[0].status == PLS_STATUS_OK && qlc_done[0].status == qlc_done[1].status &&
               qlc_done[0].corrected == qlc_done[1].corrected && pls_cw_diff(out, qlc_out) == 0,
           "");
    for (t = 0; t < 4; t++)
        pls_cw_free(data[t]);
    pls_cw_free(out);
    pls_cw_free(sense);
    pls_cw_free(tlc_out);
    pls_cw_free(qlc_out);
    pls_bins_free(bins);
}

/* API */
static void test_api(void)
{
    uint32_t column[PLS_MODEL_COL_WORDS], bins[PLS_MODEL_BIN_WORDS], back[PLS_MODEL_BIN_WORDS];
    int a, b, set, i, ok;
    pls_model_init(64, 5);
    a = pls_cw_alloc();
    b = pls_cw_alloc();
    set = pls_bins_alloc();
    pls_cw_random(a, 1);
    for (i = 0; i < 146; i++) {
        pls_cw_get_col(a, i, column);
        pls_cw_set_col(b, i, column);
    }
    ok = pls_cw_diff(a, b) == 0 && column[2] == 0 && column[7] == 0;
    report("api: column get and set round trip, Z = 64 leaves high bits zero", ok, "");

    pls_bins_from_soft(set, a, 2e-2, 6);
    pls_bins_get_col(set, 77, bins);
    pls_bins_set_col(set, 77, bins);
    pls_bins_get_col(set, 77, back);
    ok = memcmp(bins, back, sizeof bins) == 0 && bins[6] == 0;
    for (i = 0; i < 64; i++) {
        int bin = 0, count = 0, s, k;
        for (k = 0; k < 3; k++)
            bin |= (int)((bins[(3 * i + k) >> 5] >> ((3 * i + k) & 31)) & 1u) << k;
        for (s = 0; s < 7; s++) {
            pls_bins_get_sense(set, s, b);
            count += pls_cw_get_bit(b, 77, i);
        }
        ok &= bin == count;
    }
    report("api: bins are the count of senses reading 1", ok, "");

    ok = pls_cw_get_col(999, 0, column) < 0 && pls_cw_flip_bit(a, 0, 64) < 0 && pls_bins_get_col(-1, 0, bins) < 0;
    report("api: bad handles and indices are refused", ok, "");
    pls_cw_free(a);
    pls_cw_free(b);
    pls_bins_free(set);
}

/* 2 KIB CODE TABLE */
static int count_four_cycles_2k(const uint16_t *shift, int z)
{
    int c1, c2, a, b, k1, k2, cycles = 0;
    for (c1 = 0; c1 < PLS_COLS_2K; c1++)
        for (c2 = c1 + 1; c2 < PLS_COLS_2K; c2++)
            for (a = 0; a < pls_tab_col_weight_2k[c1]; a++)
                for (b = a + 1; b < pls_tab_col_weight_2k[c1]; b++)
                    for (k1 = 0; k1 < pls_tab_col_weight_2k[c2]; k1++)
                        for (k2 = 0; k2 < pls_tab_col_weight_2k[c2]; k2++) {
                            int d1, d2;
                            if (k1 == k2 || pls_tab_col_row_2k[c2 * 4 + k1] != pls_tab_col_row_2k[c1 * 4 + a] ||
                                pls_tab_col_row_2k[c2 * 4 + k2] != pls_tab_col_row_2k[c1 * 4 + b])
                                continue;
                            d1 = ((shift[c1 * 4 + a] - shift[c1 * 4 + b]) % z + z) % z;
                            d2 = ((shift[c2 * 4 + k1] - shift[c2 * 4 + k2]) % z + z) % z;
                            cycles += d1 == d2;
                        }
    return cycles;
}

static int shares_row(int col, int row)
{
    int k;
    for (k = 0; k < pls_tab_col_weight_2k[col]; k++)
        if (pls_tab_col_row_2k[col * 4 + k] == row)
            return 1;
    return 0;
}

static void test_structure_2k(void)
{
    int degree[8] = {0}, pair_count[8] = {0}, first_seen[PLS_COLS_2K] = {0}, c, k, n, layer, ok = 1;
    int cycles256, cycles64;
    char detail[96];

    /* weight 4, at most one pair of cyclically adjacent rows per column */
    for (c = 0; c < PLS_INFO_COLS_2K; c++) {
        int mask = 0, adjacent = 0, r;
        if (pls_tab_col_weight_2k[c] != 4)
            ok = 0;
        for (k = 0; k < 4; k++) {
            mask |= 1 << pls_tab_col_row_2k[c * 4 + k];
            degree[pls_tab_col_row_2k[c * 4 + k]]++;
        }
        for (r = 0; r < 8; r++)
            if ((mask >> r & 1) && (mask >> ((r + 1) & 7) & 1)) {
                adjacent++;
                pair_count[r]++;
            }
        if (adjacent > 1 || __builtin_popcount((unsigned)mask) != 4)
            ok = 0;
    }
    for (k = 0; k < 8; k++)
        if (degree[k] != 32 && degree[k] != 33)
            ok = 0;
    snprintf(detail, sizeof detail, "columns per layer pair %d %d %d %d %d %d %d %d", pair_count[0], pair_count[1],
             pair_count[2], pair_count[3], pair_count[4], pair_count[5], pair_count[6], pair_count[7]);
    report("2K information columns: weight 4, one adjacent row pair at most, degree 32/33", ok, detail);

    ok = pls_tab_col_weight_2k[65] == 3 && pls_tab_col_row_2k[65 * 4] == 0 && pls_tab_col_row_2k[65 * 4 + 2] == 7 &&
         pls_tab_col_shift256_2k[65 * 4] == 1 && pls_tab_col_shift256_2k[65 * 4 + 1] == 0 &&
         pls_tab_col_shift256_2k[65 * 4 + 2] == 1 && pls_tab_col_shift64_2k[65 * 4] == 1 &&
         pls_tab_col_shift64_2k[65 * 4 + 2] == 1;
    for (k = 0; k < 7; k++) {
        c = 66 + k;
        if (pls_tab_col_weight_2k[c] != 2 || pls_tab_col_row_2k[c * 4] != k || pls_tab_col_row_2k[c * 4 + 1] != k + 1 ||
            pls_tab_col_shift256_2k[c * 4] || pls_tab_col_shift256_2k[c * 4 + 1] || pls_tab_col_shift64_2k[c * 4] ||
            pls_tab_col_shift64_2k[c * 4 + 1])
            ok = 0;
    }
    report("2K parity columns: weight-3 column and dual diagonal", ok, "");

    /* the 4 KiB bank map, one first appearance */
    ok = 1;
    for (n = 0; n < PLS_SCHED_LEN_2K; n++)
        for (k = 0; k < 2; k++) {
            if (!pls_tab_sched_valid_2k[n * 2 + k])
                continue;
            c = pls_tab_sched_col_2k[n * 2 + k];
            if (pls_tab_col_bank[c] != k || pls_tab_sched_init_2k[n * 2 + k] != !first_seen[c])
                ok = 0;
            first_seen[c]++;
        }
    for (c = 0; c < PLS_COLS_2K; c++)
        if (first_seen[c] != pls_tab_col_weight_2k[c])
            ok = 0;
    report("2K schedule: side is the 4 KiB bank, one first appearance each", ok, "");

    /* every column shared with the next layer in the first three pairs, every one shared with the
     * previous layer in the last three */
    ok = 1;
    for (layer = 0; layer < 8; layer++) {
        int next = (layer + 1) & 7, previous = (layer + 7) & 7;
        int first = -1, last = -1, count = 0, side_count[2] = {0, 0}, shared = 0;
        for (n = 0; n < PLS_SCHED_LEN_2K; n++)
            if (pls_tab_sched_layer_2k[n] == layer) {
                if (first < 0)
                    first = n;
                last = n;
                count++;
                side_count[0] += pls_tab_sched_valid_2k[n * 2];
                side_count[1] += pls_tab_sched_valid_2k[n * 2 + 1];
            }
        if (first < 0 || !pls_tab_sched_first_pair_2k[first] || !pls_tab_sched_last_pair_2k[last] ||
            count != (side_count[0] > side_count[1] ? side_count[0] : side_count[1]))
            ok = 0;
        for (n = first; n <= last && first >= 0; n++)
            for (k = 0; k < 2; k++) {
                int col = pls_tab_sched_col_2k[n * 2 + k];
                if (!pls_tab_sched_valid_2k[n * 2 + k])
                    continue;
                if (shares_row(col, next)) {
                    shared++;
                    ok &= n - first < 3;
                }
                if (shares_row(col, previous)) {
                    shared++;
                    ok &= last - n < 3;
                }
            }
        if (shared != 6)
            ok = 0;
    }
    snprintf(detail, sizeof detail, "%d pairs", PLS_SCHED_LEN_2K);
    report("2K schedule: columns shared with a neighbour within three pairs of it", ok, detail);

    cycles256 = count_four_cycles_2k(pls_tab_col_shift256_2k, 256);
    cycles64 = count_four_cycles_2k(pls_tab_col_shift64_2k, 64);
    snprintf(detail, sizeof detail, "%d and %d 4-cycles", cycles256, cycles64);
    report("2K girth at least 6, Z = 256 and Z = 64", cycles256 == 0 && cycles64 == 0, detail);
}

/* 2 KIB CODEWORDS */
static void test_format_api(void)
{
    uint32_t column[PLS_MODEL_COL_WORDS], row[PLS_MODEL_COL_WORDS];
    int a, b, set, i, ok;
    pls_model_init(256, 61);
    a = pls_cw_alloc();
    b = pls_cw_alloc();
    set = pls_bins_alloc();
    ok = pls_model_cols(PLS_FMT_2K) == 73 && pls_model_info_cols(PLS_FMT_2K) == 65 && pls_model_rows(PLS_FMT_2K) == 8 &&
         pls_model_cols(PLS_FMT_4K) == 146 && pls_model_sched_len_format(PLS_FMT_4K) == pls_model_sched_len() &&
         pls_model_sched_len_format(PLS_FMT_2K) == PLS_SCHED_LEN_2K && pls_model_cols(2) < 0 &&
         pls_cw_get_format(a) == PLS_FMT_4K && pls_bins_get_format(set) == PLS_FMT_4K;
    report("2K api: sizes, and new handles are 4 KiB", ok, "");

    pls_cw_random(a, 1);
    pls_cw_set_format(a, PLS_FMT_2K);
    pls_cw_get_col(a, 72, column);
    ok = pls_cw_get_format(a) == PLS_FMT_2K && pls_cw_get_col(a, 73, column) < 0 && pls_cw_set_col(a, 73, column) < 0 &&
         pls_cw_flip_bit(a, 73, 0) < 0 && pls_cw_get_syndrome_row(a, 8, row) < 0 && pls_cw_get_syndrome_row(a, 7, row) == 0;
    pls_cw_set_format(a, PLS_FMT_4K);
    pls_cw_get_col(a, 73, column);
    for (i = 0; i < PLS_MODEL_COL_WORDS; i++)
        ok &= column[i] == 0;
    report("2K api: columns 73 and up refused and cleared by the format", ok, "");

    pls_cw_set_format(a, PLS_FMT_2K);
    pls_cw_all_ones(a);
    ok = pls_cw_zero_count(a) == 0;
    pls_cw_zero(a);
    ok &= pls_cw_zero_count(a) == 73 * 256;
    pls_cw_random(a, 1);
    pls_cw_copy(b, a);
    ok &= pls_cw_get_format(b) == PLS_FMT_2K && pls_cw_diff(a, b) == 0;
    pls_bins_from_hard(set, a);
    ok &= pls_bins_get_format(set) == PLS_FMT_2K;
    pls_cw_set_format(b, PLS_FMT_4K);
    pls_bins_get_sense(set, 0, b);
    ok &= pls_cw_get_format(b) == PLS_FMT_2K && pls_cw_diff(a, b) == 0;
    report("2K api: zero count over 73 columns, formats follow copies and bins", ok, "");
    pls_cw_free(a);
    pls_cw_free(b);
    pls_bins_free(set);
}

static void test_encoder_2k(int z)
{
    char name[80], detail[96];
    uint8_t zeros[65 * 256 / 8];
    uint32_t column[PLS_MODEL_COL_WORDS];
    int h, i, bad = 0, crc_bad = 0, k_ok, crc_top;
    pls_model_init(z, 67);
    h = pls_cw_alloc();
    pls_cw_set_format(h, PLS_FMT_2K);
    for (i = 0; i < 20; i++) {
        pls_cw_random(h, 1);
        bad += pls_cw_syndrome_weight(h) != 0;
        crc_bad += pls_cw_crc_pass(h) != 1;
    }
    pls_cw_get_col(h, 64, column);
    crc_top = (int)(z == 256 ? column[7] : column[1]);
    snprintf(name, sizeof name, "2K encoder: zero syndrome and CRC in column 64, Z = %d", z);
    snprintf(detail, sizeof detail, "%d syndrome, %d CRC failures of 20", bad, crc_bad);
    report(name, bad == 0 && crc_bad == 0 && crc_top == pls_cw_crc_value(h), detail);

    /* the CRC covers columns 0 to 64 up to the field */
    pls_cw_flip_bit(h, 64, z - 33);
    snprintf(name, sizeof name, "2K CRC covers column 64 below the field, Z = %d", z);
    report(name, pls_cw_crc_pass(h) == 0, "");

    pls_cw_random(h, 0);
    snprintf(name, sizeof name, "2K encoder without CRC insertion fails CRC, Z = %d", z);
    report(name, pls_cw_syndrome_weight(h) == 0 && pls_cw_crc_pass(h) == 0, "");

    memset(zeros, 0, sizeof zeros);
    k_ok = (unsigned)pls_crc32c(zeros, 65 * z / 8 - 4) == (z == 256 ? PLS_REBUILD_K256_2K : PLS_REBUILD_K64_2K);
    pls_cw_rebuild_init(h);
    snprintf(name, sizeof name, "2K rebuild start codeword: K, zero syndrome, CRC, Z = %d", z);
    report(name, k_ok && pls_cw_get_format(h) == PLS_FMT_2K && pls_cw_syndrome_weight(h) == 0 && pls_cw_crc_pass(h) == 1,
           "");
    pls_cw_free(h);
}

static void test_decoder_2k(int z)
{
    int data, read, out, layers, stop, flipped, i, bad, b;
    int real_layers, real_stop, real_flipped;
    char name[96], detail[96];
    pls_model_init(z, 71);
    data = pls_cw_alloc();
    read = pls_cw_alloc();
    out = pls_cw_alloc();
    pls_cw_set_format(data, PLS_FMT_2K);
    pls_cw_random(data, 1);

    pls_cw_copy(read, data);
    decode_hard(read, out, 20, 0, &layers, &stop, &flipped);
    snprintf(name, sizeof name, "2K decoder: clean word stops after 8 layers, Z = %d", z);
    snprintf(detail, sizeof detail, "layers %d stop %d flipped %d", layers, stop, flipped);
    report(name, layers == 8 && stop == PLS_STOP_CONVERGED && flipped == 0 && pls_cw_diff(out, data) == 0 &&
           pls_cw_get_format(out) == PLS_FMT_2K, detail);

    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 72, z - 1);
    decode_hard(read, out, 20, 0, &layers, &stop, &flipped);
    snprintf(name, sizeof name, "2K decoder: single error in the last parity column, Z = %d", z);
    snprintf(detail, sizeof detail, "layers %d stop %d flipped %d", layers, stop, flipped);
    report(name, stop == PLS_STOP_CONVERGED && flipped == 1 && pls_cw_diff(out, data) == 0, detail);

    bad = 0;
    for (i = 0; i < 10; i++) {
        pls_cw_copy(read, data);
        pls_cw_flip_n(read, z == 256 ? 24 : 6, 65, 72);
        decode_hard(read, out, 20, 0, &layers, &stop, &flipped);
        bad += stop != PLS_STOP_CONVERGED || pls_cw_diff(out, data) != 0 || flipped != (z == 256 ? 24 : 6);
    }
    snprintf(name, sizeof name, "2K decoder: errors confined to parity columns, Z = %d", z);
    snprintf(detail, sizeof detail, "%d of 10 not corrected", bad);
    report(name, bad == 0, detail);

    bad = 0;
    for (i = 0; i < 10; i++) {
        pls_cw_copy(read, data);
        pls_cw_flip_n(read, z == 256 ? 20 : 5, 0, 63);
        decode_hard(read, out, 20, 0, &layers, &stop, &flipped);
        bad += stop != PLS_STOP_CONVERGED || pls_cw_diff(out, data) != 0;
    }
    snprintf(name, sizeof name, "2K decoder: errors confined to user data, Z = %d", z);
    snprintf(detail, sizeof detail, "%d of 10 not corrected", bad);
    report(name, bad == 0, detail);

    bad = 0;
    for (i = 0; i < 10; i++) {
        pls_cw_copy(read, data);
        pls_cw_flip_ber(read, 4e-3);
        decode_hard(read, out, 20, 0, &layers, &stop, &flipped);
        bad += stop != PLS_STOP_CONVERGED || pls_cw_diff(out, data) != 0 || flipped != pls_cw_diff(read, data);
    }
    snprintf(name, sizeof name, "2K decoder: hard reads at raw BER 4e-3, Z = %d", z);
    snprintf(detail, sizeof detail, "%d of 10 not corrected", bad);
    report(name, bad == 0, detail);

    pls_cw_copy(read, data);
    pls_cw_flip_ber(read, 0.06);
    decode_hard(read, out, 3, 0, &layers, &stop, &flipped);
    snprintf(name, sizeof name, "2K decoder: MAX_ITER 3 stops after 24 layers, Z = %d", z);
    snprintf(detail, sizeof detail, "layers %d stop %d", layers, stop);
    report(name, layers == 24 && stop == PLS_STOP_MAX_ITER, detail);

    decode_hard(read, out, 0, 0, &layers, &stop, &flipped);
    snprintf(name, sizeof name, "2K decoder: MAX_ITER 0 acts as 1, Z = %d", z);
    snprintf(detail, sizeof detail, "layers %d stop %d", layers, stop);
    report(name, layers == 8 && stop == PLS_STOP_MAX_ITER, detail);

    decode_hard(read, out, 20, 1, &layers, &stop, &flipped);
    snprintf(name, sizeof name, "2K decoder: STALL_ITERS 1 stop lands on an iteration end, Z = %d", z);
    snprintf(detail, sizeof detail, "layers %d stop %d", layers, stop);
    report(name, layers % 8 == 0 && layers >= 16 && (stop == PLS_STOP_STALL || stop == PLS_STOP_MAX_ITER), detail);

    /* without saturation or offset the two decoders are the same algorithm */
    b = pls_bins_alloc();
    pls_bins_from_soft(b, data, 4e-3, 6);
    pls_decode(b, out, 8, 5, 3, 1, -1, -3, -5, -8, 20, 0, 0, &layers, &stop, &flipped);
    pls_decode_float(b, read, 8, 5, 3, 1, -1, -3, -5, -8, 20, 0, 0.0, &real_layers, &real_stop, &real_flipped);
    snprintf(name, sizeof name, "2K decoder: fixed and float agree without saturation, Z = %d", z);
    snprintf(detail, sizeof detail, "layers %d/%d", layers, real_layers);
    report(name, layers == real_layers && stop == real_stop && pls_cw_diff(out, read) == 0 &&
           pls_cw_get_format(read) == PLS_FMT_2K, detail);

    bad = 0;
    for (i = 0; i < 10; i++) {
        pls_cw_random(data, 1);
        pls_bins_from_soft(b, data, 8e-3, pls_model_default(PLS_CFG_SOFT_DELTA));
        pls_decode(b, out, 8, 5, 3, 1, -1, -3, -5, -8, 20, 0, 1, &layers, &stop, &flipped);
        bad += stop != PLS_STOP_CONVERGED || pls_cw_diff(out, data) != 0;
    }
    snprintf(name, sizeof name, "2K decoder: soft reads at raw BER 8e-3, Z = %d", z);
    snprintf(detail, sizeof detail, "%d of 10 not corrected", bad);
    report(name, bad == 0, detail);
    pls_bins_free(b);
    pls_cw_free(data);
    pls_cw_free(read);
    pls_cw_free(out);
}

/* A 4 KiB decode is unchanged by a 2 KiB decode before it on the same thread. */
static void test_decoder_mixed(void)
{
    int data4, data2, read, out, first, layers, stop, flipped, layers_again, ok;
    pls_model_init(256, 73);
    data4 = pls_cw_alloc();
    data2 = pls_cw_alloc();
    read = pls_cw_alloc();
    out = pls_cw_alloc();
    first = pls_cw_alloc();
    pls_cw_random(data4, 1);
    pls_cw_set_format(data2, PLS_FMT_2K);
    pls_cw_random(data2, 1);
    pls_cw_copy(read, data4);
    pls_cw_flip_ber(read, 5e-3);
    decode_hard(read, first, 20, 3, &layers, &stop, &flipped);
    pls_cw_copy(out, data2);
    pls_cw_flip_ber(out, 3e-3);
    decode_hard(out, out, 20, 3, &layers_again, &stop, &flipped);
    decode_hard(read, out, 20, 3, &layers_again, &stop, &flipped);
    ok = layers == layers_again && pls_cw_diff(first, out) == 0 && pls_cw_get_format(out) == PLS_FMT_4K;
    report("decoder: 4 KiB decode repeats exactly after a 2 KiB one", ok, "");
    pls_cw_free(data4);
    pls_cw_free(data2);
    pls_cw_free(read);
    pls_cw_free(out);
    pls_cw_free(first);
}

/* 2 KIB LADDER */
static completion run_job_format(int die, int block, int page, int cw_index, int format, int out)
{
    completion done;
    pls_policy_run_format(1, die, block, page, cw_index, 0, PLS_MODE_TLC, format, out, &done.status, &done.step,
                          &done.reads, &done.corrected);
    return done;
}

static int reads_all_format(int format, int cw_index)
{
    int index, ok = pls_policy_read_count() > 0;
    for (index = 0; index < pls_policy_read_count(); index++)
        ok &= pls_policy_get_read_format(index) == format && pls_policy_get_read_cw_index(index) == cw_index;
    return ok;
}

static void test_ladder_2k(void)
{
    int data, out, word, weight, zeros, i;
    completion done;
    char detail[96];
    pls_model_init(256, 79);
    ladder_setup();
    data = pls_cw_alloc();
    out = pls_cw_alloc();
    word = pls_cw_alloc();
    pls_cw_set_format(data, PLS_FMT_2K);
    pls_cw_set_format(word, PLS_FMT_2K);

    pls_cw_random(data, 1);
    pls_nand_program(0, 10, 0, 5, data);
    done = run_job_format(0, 10, 0, 5, PLS_FMT_2K, out);
    snprintf(detail, sizeof detail, "status %d step %d reads %d", done.status, done.step, done.reads);
    report("2K ladder: bypass, read carries the format and index 5",
           done.status == PLS_STATUS_OK && done.reads == 1 && pls_cw_diff(out, data) == 0 &&
               pls_cw_get_format(out) == PLS_FMT_2K && reads_all_format(PLS_FMT_2K, 5) &&
               read_is(0, 0, 0, PLS_READ_HARD, PLS_OUTCOME_BYPASS),
           detail);

    pls_nand_program(0, 10, 0, 7, data);
    done = run_job_format(0, 10, 0, 7, PLS_FMT_2K, out);
    run_job(0, 10, 0, out);
    report("2K ladder: index 7, and a 4 KiB job reads 4 KiB", done.status == PLS_STATUS_OK &&
           pls_policy_get_read_format(0) == PLS_FMT_4K && pls_policy_get_read_cw_index(0) == 0, "");

    /* SYN_CEILING halved, equal decodes */
    pls_cw_copy(word, data);
    pls_cw_flip_n(word, 20, 0, 72);
    weight = pls_cw_syndrome_weight(word);
    pls_nand_program(0, 13, 0, 1, word);
    pls_cfg_set(PLS_CFG_SYN_CEILING, 2 * weight + 1);
    done = run_job_format(0, 13, 0, 1, PLS_FMT_2K, out);
    i = done.status == PLS_STATUS_OK && done.corrected == 20 && read_is(0, 0, 0, PLS_READ_HARD, PLS_OUTCOME_DECODED);
    pls_cfg_set(PLS_CFG_SYN_CEILING, 2 * weight);
    done = run_job_format(0, 13, 0, 1, PLS_FMT_2K, out);
    snprintf(detail, sizeof detail, "weight %d: status %d corrected %d", weight, done.status, done.corrected);
    report("2K ladder: weight equal to SYN_CEILING >> 1 is decoded", i && done.status == PLS_STATUS_OK &&
           pls_cw_diff(out, data) == 0 && read_is(0, 0, 0, PLS_READ_HARD, PLS_OUTCOME_DECODED), detail);
    pls_cfg_set(PLS_CFG_SYN_CEILING, 2 * weight - 1);
    done = run_job_format(0, 13, 0, 1, PLS_FMT_2K, out);
    snprintf(detail, sizeof detail, "weight %d: status %d reads %d", weight, done.status, done.reads);
    report("2K ladder: weight one above SYN_CEILING >> 1 skips the decode", done.status == PLS_STATUS_UNCORRECTABLE &&
           done.reads == 1 && read_is(0, 0, 0, PLS_READ_HARD, PLS_OUTCOME_CEILING), detail);
    pls_cfg_set(PLS_CFG_SYN_CEILING, pls_model_default(PLS_CFG_SYN_CEILING));

    /* ERASED_THRESHOLD halved, equal is erased */
    pls_cw_all_ones(word);
    for (i = 0; i < 37; i++)
        pls_cw_flip_bit(word, 2 * i, i);
    zeros = pls_cw_zero_count(word);
    pls_nand_program(0, 14, 0, 0, word);
    pls_cfg_set(PLS_CFG_ERASED_THRESHOLD, 2 * zeros + 1);
    done = run_job_format(0, 14, 0, 0, PLS_FMT_2K, out);
    i = done.status == PLS_STATUS_ERASED;
    pls_cfg_set(PLS_CFG_ERASED_THRESHOLD, 2 * zeros);
    done = run_job_format(0, 14, 0, 0, PLS_FMT_2K, out);
    i &= done.status == PLS_STATUS_ERASED && done.reads == 1;
    pls_cfg_set(PLS_CFG_ERASED_THRESHOLD, 2 * zeros - 1);
    done = run_job_format(0, 14, 0, 0, PLS_FMT_2K, out);
    snprintf(detail, sizeof detail, "%d zeros: status %d", zeros, done.status);
    report("2K ladder: zero count at ERASED_THRESHOLD >> 1 is erased, one above is not",
           i && done.status == PLS_STATUS_UNCORRECTABLE && read_is(0, 0, 0, PLS_READ_HARD, PLS_OUTCOME_CEILING), detail);
    pls_cfg_set(PLS_CFG_ERASED_THRESHOLD, pls_model_default(PLS_CFG_ERASED_THRESHOLD));
    done = run_job_format(0, 15, 0, 0, PLS_FMT_2K, out);
    report("2K ladder: unprogrammed page completes ERASED", done.status == PLS_STATUS_ERASED && done.reads == 1, "");

    /* retry, soft, rebuild with the 2 KiB start codeword for an even member count */
    for (i = 0; i < 2; i++) {
        int members = i == 0 ? 2 : 3, m, broken = pls_cw_alloc(), member_data[3], parity = pls_cw_alloc();
        int dies[3] = {1, 2, 3};
        ladder_setup();
        pls_cfg_set(PLS_CFG_RETRY_LIMIT, 2);
        pls_cfg_set(PLS_CFG_SOFT_EN, 1);
        pls_cfg_set(PLS_CFG_REBUILD_EN, 1);
        pls_cw_random(data, 1);
        pls_cw_copy(broken, data);
        pls_cw_flip_n(broken, 400, 0, 72);
        pls_nand_program(5, 30, 0, 3, broken);
        pls_cw_copy(parity, data);
        for (m = 0; m < members - 1; m++) {
            member_data[m] = pls_cw_alloc();
            pls_cw_set_format(member_data[m], PLS_FMT_2K);
            pls_cw_random(member_data[m], 1);
            pls_nand_program(dies[m], 30, 0, 3, member_data[m]);
            pls_cw_xor(parity, member_data[m]);
        }
        pls_cw_encode(parity, 1);
        pls_nand_program(dies[members - 1], 30, 0, 3, parity);
        pls_cfg_set(PLS_CFG_STRIPE_MASK, (1 << 5) | ((1 << members) - 1) << 1);
        done = run_job_format(5, 30, 0, 3, PLS_FMT_2K, out);
        snprintf(detail, sizeof detail, "status %d step %d reads %d", done.status, done.step, done.reads);
        report(members & 1 ? "2K ladder: retry, soft, rebuild with 3 members in 2 KiB"
                           : "2K ladder: retry, soft, rebuild with 2 members, 2 KiB start",
               done.status == PLS_STATUS_OK && done.step == PLS_STEP_REBUILD && done.reads == 4 + members &&
                   pls_cw_diff(out, data) == 0 && pls_cw_get_format(out) == PLS_FMT_2K &&
                   reads_all_format(PLS_FMT_2K, 3) && read_is(3, 5, 0, PLS_READ_SOFT, -1),
               detail);
        for (m = 0; m < members - 1; m++)
            pls_cw_free(member_data[m]);
        pls_cw_free(broken);
        pls_cw_free(parity);
    }

    /* the job's namespace selects the format */
    ladder_setup();
    pls_cfg_set(PLS_CFG_NS_FORMAT, 1 << 9);
    pls_cw_random(data, 1);
    pls_nand_program(6, 40, 2, 0, data);
    pls_policy_run_ns(1, 6, 40, 2, 0, 0, PLS_MODE_TLC, 9, out, &done.status, &done.step, &done.reads, &done.corrected);
    i = done.status == PLS_STATUS_OK && pls_cw_diff(out, data) == 0 && reads_all_format(PLS_FMT_2K, 0);
    pls_policy_run_ns(1, 6, 40, 2, 0, 0, PLS_MODE_TLC, 8, out, &done.status, &done.step, &done.reads, &done.corrected);
    report("2K ladder: NS_FORMAT bit of the job's namespace selects the format",
           i && pls_policy_job_format(9) == 1 && pls_policy_job_format(8) == 0 && pls_policy_job_format(32) < 0 &&
               reads_all_format(PLS_FMT_4K, 0) && pls_model_default(PLS_CFG_NS_FORMAT) == 0,
           "");

    /* a QLC job of 2 KiB codewords walks from its QLC sticky entry */
    ladder_setup();
    pls_cfg_set(PLS_CFG_RETRY_LIMIT, 31);
    pls_nand_set_mode(6, 41, PLS_MODE_QLC);
    pls_nand_set_noise(6, 41, 0);
    pls_cw_random(data, 1);
    pls_nand_program(6, 41, 3, 4, data);
    pls_cfg_set_sticky_mode(6, PLS_MODE_QLC, 5);
    pls_policy_run_format(1, 6, 41, 3, 4, 0, PLS_MODE_QLC, PLS_FMT_2K, out, &done.status, &done.step, &done.reads,
                          &done.corrected);
    snprintf(detail, sizeof detail, "status %d step %d reads %d", done.status, done.step, done.reads);
    report("2K ladder: QLC job reads 2 KiB at its QLC sticky entry",
           done.status == PLS_STATUS_OK && done.reads == 1 && pls_cw_diff(out, data) == 0 &&
               reads_all_format(PLS_FMT_2K, 4) && read_is(0, 6, 5, PLS_READ_HARD, PLS_OUTCOME_BYPASS),
           detail);
    pls_cw_free(data);
    pls_cw_free(out);
    pls_cw_free(word);
}

/* BF_WEIGHT_LIMIT halved for a 2 KiB decode request */
static void test_bf_limit_2k(void)
{
    int data, read, out, b, r, weight, engine[3], fallback, bf_iterations, bf_cycles, layers, stop, outcome, corrected;
    char detail[96];
    pls_model_init(256, 83);
    data = pls_cw_alloc();
    read = pls_cw_alloc();
    out = pls_cw_alloc();
    b = pls_bins_alloc();
    pls_cw_set_format(data, PLS_FMT_2K);
    pls_cw_random(data, 1);
    pls_cw_copy(read, data);
    pls_cw_flip_n(read, 8, 0, 72);
    weight = pls_cw_syndrome_weight(read);
    pls_bins_from_hard(b, read);
    pls_bf_cfg_set(PLS_BF_CFG_WEIGHT_LIMIT, 2 * weight);
    r = pls_request_sample(0);
    pls_request_decode(r, b, out, PLS_READ_HARD, 0, weight, &engine[0], &fallback, &bf_iterations, &bf_cycles, &layers,
                       &stop, &outcome, &corrected);
    pls_request_free(r);
    pls_bf_cfg_set(PLS_BF_CFG_WEIGHT_LIMIT, 2 * weight - 1);
    r = pls_request_sample(0);
    pls_request_decode(r, b, out, PLS_READ_HARD, 0, weight, &engine[1], &fallback, &bf_iterations, &bf_cycles, &layers,
                       &stop, &outcome, &corrected);
    pls_request_free(r);
    pls_cw_set_format(data, PLS_FMT_4K);
    pls_cw_random(data, 1);
    pls_cw_copy(read, data);
    pls_cw_flip_n(read, 4, 0, 145);
    pls_bins_from_hard(b, read);
    r = pls_request_sample(0);
    pls_request_decode(r, b, out, PLS_READ_HARD, 0, 2 * weight - 1, &engine[2], &fallback, &bf_iterations, &bf_cycles,
                       &layers, &stop, &outcome, &corrected);
    pls_request_free(r);
    snprintf(detail, sizeof detail, "weight %d: engines %d %d, 4 KiB %d", weight, engine[0], engine[1], engine[2]);
    report("2K request: BF eligible at BF_WEIGHT_LIMIT >> 1, 4 KiB unhalved",
           engine[0] == PLS_ENGINE_BF && engine[1] == PLS_ENGINE_CORE && engine[2] == PLS_ENGINE_BF &&
               pls_cw_get_format(out) == PLS_FMT_4K,
           detail);
    pls_bins_free(b);
    pls_cw_free(data);
    pls_cw_free(read);
    pls_cw_free(out);
}

/* 2 KIB CHANNEL */
static void test_channel_2k(void)
{
    uint32_t offsets[4] = {0, 0, 0, 0}, left[PLS_MODEL_COL_WORDS], right[PLS_MODEL_COL_WORDS];
    int data, wide, narrow, c, ok = 1, errors, t, page_data[4];
    char detail[96];
    pls_model_init(256, 89);
    data = pls_cw_alloc();
    wide = pls_cw_alloc();
    narrow = pls_cw_alloc();
    pls_cw_set_format(data, PLS_FMT_2K);
    pls_cw_random(data, 1);
    pls_nand_program(4, 7, 1, 6, data);
    pls_nand_set_retention(4, 7, 40);
    pls_nand_read_format(narrow, 4, 7, 1, 6, offsets, 3, 6, PLS_MODE_TLC, PLS_FMT_2K);
    pls_nand_read_mode(wide, 4, 7, 1, 6, offsets, 3, 6, PLS_MODE_TLC);
    for (c = 0; c < 73; c++) {
        pls_cw_get_col(narrow, c, left);
        pls_cw_get_col(wide, c, right);
        ok &= memcmp(left, right, sizeof left) == 0;
    }
    errors = pls_cw_diff(narrow, data);
    snprintf(detail, sizeof detail, "%d errors at retention 40, default levels", errors);
    report("2K channel: a TLC 2 KiB read is the first 73 columns of the cells",
           ok && pls_cw_get_format(narrow) == PLS_FMT_2K && pls_cw_get_format(wide) == PLS_FMT_4K && errors > 0, detail);

    /* QLC wordline of 2 KiB pages, noiseless */
    pls_nand_set_mode(8, 3, PLS_MODE_QLC);
    pls_nand_set_noise(8, 3, 0);
    for (t = 0; t < 4; t++) {
        page_data[t] = pls_cw_alloc();
        pls_cw_set_format(page_data[t], PLS_FMT_2K);
        pls_cw_random(page_data[t], 1);
        pls_nand_program(8, 3, 4 + t, 2, page_data[t]);
    }
    ok = 1;
    for (t = 0; t < 4; t++) {
        pls_nand_read_format(narrow, 8, 3, 4 + t, 2, offsets, 0, 0, PLS_MODE_QLC, PLS_FMT_2K);
        ok &= pls_cw_diff(narrow, page_data[t]) == 0 && pls_cw_syndrome_weight(narrow) == 0;
        pls_cw_free(page_data[t]);
    }
    report("2K channel: noiseless QLC wordline of 2 KiB pages reads back", ok, "");
    pls_cw_free(data);
    pls_cw_free(wide);
    pls_cw_free(narrow);
}

/* WRITE-PATH ENCODER */
static int write_packet(int h, int beats, int tlast_beat, int format, int crc_insert)
{
    uint32_t column[PLS_MODEL_COL_WORDS];
    int beat, kind = PLS_WR_BEAT;
    for (beat = 0; beat < beats; beat++) {
        pls_cw_get_col(h, beat, column);
        kind = pls_wr_input(column, beat == tlast_beat, beat == 0 ? format : !format, crc_insert);
    }
    return kind;
}

/* Pops a packet and compares it with the first `length` columns of h. */
static int read_packet(int h, int length, int format, int framing)
{
    uint32_t column[PLS_MODEL_COL_WORDS], want[PLS_MODEL_COL_WORDS];
    int beat, last, user, ok = 1;
    for (beat = 0; beat < length; beat++) {
        if (pls_wr_output(column, &last, &user) != 0)
            return 0;
        pls_cw_get_col(h, beat, want);
        ok &= memcmp(column, want, sizeof want) == 0 && last == (beat == length - 1) &&
              ((user >> PLS_WR_USER_FMT) & 1) == format &&
              ((user >> PLS_WR_USER_FRAMING) & 1) == (beat == length - 1 && framing);
    }
    return ok;
}

static void test_write_path(void)
{
    uint32_t column[PLS_MODEL_COL_WORDS];
    int data, expect, kind, ok, i;
    pls_model_init(256, 97);
    data = pls_cw_alloc();
    expect = pls_cw_alloc();

    /* good codewords of both sizes, the format sampled at the first beat */
    pls_cw_set_format(data, PLS_FMT_2K);
    pls_cw_random(data, 0);
    pls_cw_copy(expect, data);
    pls_cw_encode(expect, 1);
    kind = write_packet(data, 65, 64, PLS_FMT_2K, 1);
    ok = kind == PLS_WR_GOOD && pls_wr_output_count() == 73 && read_packet(expect, 73, PLS_FMT_2K, 0) &&
         pls_cw_crc_pass(expect) && pls_cw_syndrome_weight(expect) == 0;
    pls_cw_set_format(data, PLS_FMT_4K);
    pls_cw_random(data, 0);
    pls_cw_copy(expect, data);
    pls_cw_encode(expect, 0);
    kind = write_packet(data, 130, 129, PLS_FMT_4K, 0);
    ok &= kind == PLS_WR_GOOD && read_packet(expect, 146, PLS_FMT_4K, 0) && pls_wr_output_count() == 0;
    report("write path: 65 beats in, 73 out for 2 KiB, 130 and 146 for 4 KiB", ok, "");

    /* early TLAST in both formats */
    ok = 1;
    for (i = 0; i < 2; i++) {
        int format = i ? PLS_FMT_4K : PLS_FMT_2K, last = i ? 128 : 63;
        pls_cw_set_format(data, format);
        pls_cw_random(data, 0);
        ok &= write_packet(data, 11, 10, format, 1) == PLS_WR_SHORT && read_packet(data, 11, format, 1);
        ok &= write_packet(data, last + 1, last, format, 1) == PLS_WR_SHORT && read_packet(data, last + 1, format, 1);
        ok &= write_packet(data, 1, 0, format, 1) == PLS_WR_SHORT && read_packet(data, 1, format, 1);
    }
    report("write path: early TLAST ends the packet with the framing flag", ok && pls_wr_output_count() == 0, "");

    /* missing TLAST: the information columns with the CRC, then a drop to the next TLAST */
    ok = 1;
    for (i = 0; i < 2; i++) {
        int format = i ? PLS_FMT_4K : PLS_FMT_2K, info = i ? 130 : 65;
        pls_cw_set_format(data, format);
        pls_cw_random(data, 0);
        pls_cw_copy(expect, data);
        pls_cw_encode(expect, 1);
        ok &= write_packet(data, info, -1, format, 1) == PLS_WR_UNENDED && read_packet(expect, info, format, 1);
        pls_cw_get_col(data, 0, column);
        ok &= pls_wr_input(column, 0, PLS_FMT_4K, 1) == PLS_WR_DROPPED && pls_wr_input(column, 1, 0, 1) == PLS_WR_DROPPED;
        ok &= pls_wr_output_count() == 0;
    }
    pls_cw_set_format(data, PLS_FMT_2K);
    pls_cw_random(data, 0);
    pls_cw_copy(expect, data);
    pls_cw_encode(expect, 0);
    ok &= write_packet(data, 65, 64, PLS_FMT_2K, 0) == PLS_WR_GOOD && read_packet(expect, 73, PLS_FMT_2K, 0);
    report("write path: missing TLAST sends the CRC, drops to TLAST, then recovers", ok, "");

    /* NS_FORMAT of the namespace at the first beat */
    pls_cfg_set(PLS_CFG_NS_FORMAT, 1 << 31);
    pls_cw_set_format(data, PLS_FMT_2K);
    pls_cw_random(data, 1);
    for (i = 0; i < 65; i++) {
        pls_cw_get_col(data, i, column);
        kind = pls_wr_input_ns(column, i == 64, i == 0 ? 31 : 0, 1);
        if (i == 0)
            pls_cfg_set(PLS_CFG_NS_FORMAT, 0);
    }
    pls_cw_copy(expect, data);
    pls_cw_encode(expect, 1);
    ok = kind == PLS_WR_GOOD && read_packet(expect, 73, PLS_FMT_2K, 0);
    pls_wr_reset();
    report("write path: namespace format sampled at the first beat", ok && pls_wr_output_count() == 0, "");
    pls_cw_free(data);
    pls_cw_free(expect);
}

int main(void)
{
    test_api();
    test_crc();
    test_structure();
    test_girth();
    test_encoder(256);
    test_encoder(64);
    test_decoder_patterns(256);
    test_decoder_patterns(64);
    test_decoder_soft();
    test_ladder();
    test_channel();
    test_tlc_unchanged();
    test_qlc_gray();
    test_qlc_eol();
    test_qlc_mismatch();
    test_qlc_policy();
    test_qlc_soft();
    test_structure_2k();
    test_format_api();
    test_encoder_2k(256);
    test_encoder_2k(64);
    test_decoder_2k(256);
    test_decoder_2k(64);
    test_decoder_mixed();
    test_ladder_2k();
    test_bf_limit_2k();
    test_channel_2k();
    test_write_path();
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
