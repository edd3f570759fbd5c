#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pls_code_table.h"
#include "pls_model_internal.h"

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

static void report_code(const pls_code *code, const char *what, int ok, const char *detail)
{
    char name[96];
    snprintf(name, sizeof name, "%s Z=%d: %s", code->format == PLS_FMT_2K ? "2K" : "4K", code->z, what);
    report(name, ok, detail);
}

/* shift of column c in row r, or -1 */
static int entry_shift(const pls_code *code, int r, int c)
{
    int k;
    for (k = 0; k < code->col_weight[c]; k++)
        if (code->col_row[c][k] == r)
            return code->col_shift[c][k];
    return -1;
}

/* FIELDS */
static void test_fields(const pls_code *code)
{
    int is2k = code->format == PLS_FMT_2K;
    int ok = code->cols == (is2k ? 73 : 146) && code->info_cols == (is2k ? 65 : 130) &&
             code->rows == (is2k ? 8 : 16) && code->sched_len == (is2k ? PLS_SCHED_LEN_2K : PLS_SCHED_LEN) &&
             code->bf_load_cycles == (is2k ? 41 : 73) && code->bf_groups == (is2k ? 21 : 37);
    char detail[128];
    snprintf(detail, sizeof detail, "cols %d info %d rows %d pairs %d bf load %d groups %d", code->cols,
             code->info_cols, code->rows, code->sched_len, code->bf_load_cycles, code->bf_groups);
    report_code(code, "sizes", ok, detail);
}

/* STRUCTURE OF THE 2 KIB MATRIX */
static void test_structure_2k(const pls_code *code)
{
    int c, k, r, ok = 1, adjacent = 1, degrees = 1, links = 1;
    char detail[96];
    for (c = 0; c < code->info_cols; c++) {
        int pairs = 0;
        ok &= code->col_weight[c] == 4;
        for (r = 0; r < 8; r++)
            pairs += entry_shift(code, r, c) >= 0 && entry_shift(code, (r + 1) % 8, c) >= 0;
        adjacent &= pairs <= 1;
    }
    report_code(code, "information columns weight 4", ok, "");
    report_code(code, "at most one pair of consecutive rows per column", adjacent, "");

    ok = code->col_weight[65] == 3 && entry_shift(code, 0, 65) == 1 && entry_shift(code, 4, 65) == 0 &&
         entry_shift(code, 7, 65) == 1;
    for (k = 0; k < 7; k++)
        ok &= code->col_weight[66 + k] == 2 && entry_shift(code, k, 66 + k) == 0 &&
              entry_shift(code, k + 1, 66 + k) == 0;
    report_code(code, "dual-diagonal parity, column 65 weight 3", ok, "");

    for (r = 0; r < 8; r++) {
        int degree = 0, shared_info = 0, shared_parity = 0;
        for (c = 0; c < code->cols; c++) {
            int both = entry_shift(code, r, c) >= 0 && entry_shift(code, (r + 1) % 8, c) >= 0;
            if (c < code->info_cols) {
                degree += entry_shift(code, r, c) >= 0;
                shared_info += both;
            } else {
                shared_parity += both;
            }
        }
        degrees &= degree == 32 || degree == 33;
        links &= shared_info == 2 && shared_parity == 1;
    }
    report_code(code, "row information degrees 32 or 33", degrees, "");
    snprintf(detail, sizeof detail, "layers l and l+1, 7 and 0 included");
    report_code(code, "consecutive layers share 2 info, 1 parity column", links, detail);
}

/* GIRTH: no two columns meet in two rows with equal shift differences */
static void test_girth(const pls_code *code)
{
    int c1, c2, r1, r2, cycles = 0;
    char detail[64];
    for (c1 = 0; c1 < code->cols; c1++)
        for (c2 = c1 + 1; c2 < code->cols; c2++)
            for (r1 = 0; r1 < code->rows; r1++)
                for (r2 = r1 + 1; r2 < code->rows; r2++) {
                    int a1 = entry_shift(code, r1, c1), b1 = entry_shift(code, r2, c1);
                    int a2 = entry_shift(code, r1, c2), b2 = entry_shift(code, r2, c2);
                    if (a1 < 0 || b1 < 0 || a2 < 0 || b2 < 0)
                        continue;
                    if (((a1 - b1 - a2 + b2) % code->z + code->z) % code->z == 0)
                        cycles++;
                }
    snprintf(detail, sizeof detail, "%d 4-cycles", cycles);
    report_code(code, "girth at least 6", cycles == 0, detail);
}

/* SCHEDULE */
static void test_schedule(const pls_code *code)
{
    static int seen[PLS_MODEL_ROWS][PLS_MODEL_COLS];
    int first[PLS_MODEL_COLS];
    int r, c, k, ok = 1, banks = 1, init = 1, edges = 0, pairs = 0;
    char detail[96];
    memset(seen, 0, sizeof seen);
    for (c = 0; c < PLS_MODEL_COLS; c++)
        first[c] = 1;
    for (r = 0; r < code->rows; r++) {
        int layer_pairs = 0;
        for (k = 0; k < code->layer_edges[r]; k++) {
            const pls_edge *e = &code->layer_edge[r][k];
            ok &= e->col < code->cols && entry_shift(code, r, e->col) == e->shift;
            seen[r][e->col]++;
            banks &= pls_tab_col_bank[e->col] == (e->pos & 1);
            init &= e->init == first[e->col];
            first[e->col] = 0;
            if (e->pos / 2 + 1 > layer_pairs)
                layer_pairs = e->pos / 2 + 1;
            edges++;
        }
        pairs += layer_pairs;
    }
    for (r = 0; r < code->rows; r++)
        for (c = 0; c < code->cols; c++)
            ok &= seen[r][c] == (entry_shift(code, r, c) >= 0);
    snprintf(detail, sizeof detail, "%d edges in %d pairs", edges, pairs);
    report_code(code, "schedule holds every edge once, with its shift", ok && pairs == code->sched_len, detail);
    report_code(code, "side A from bank A, side B from bank B", banks, "");
    report_code(code, "first appearance marked exactly once per column", init, "");
}

/* CORE TIMING
 * One pair per cycle; phase 2 writes pair p of a layer latency + p cycles after the layer's last
 * issue and after the previous layer's writes; a read must follow its column's write. The
 * schedule is run from an idle start, and the third iteration is counted. */
static int stall_cycles(const pls_code *code, int latency)
{
    static long ready[PLS_MODEL_COLS];
    long now = 0, writes_end = -1;
    int iteration, r, k, stalls = 0;
    for (k = 0; k < PLS_MODEL_COLS; k++)
        ready[k] = 0;
    for (iteration = 0; iteration < 3; iteration++)
        for (r = 0; r < code->rows; r++) {
            long issue[PLS_LAYER_EDGES_MAX / 2], first_write;
            int pairs = 0, pair;
            for (k = 0; k < code->layer_edges[r]; k++)
                if (code->layer_edge[r][k].pos / 2 + 1 > pairs)
                    pairs = code->layer_edge[r][k].pos / 2 + 1;
            for (pair = 0; pair < pairs; pair++) {
                long wait = now;
                for (k = 0; k < code->layer_edges[r]; k++)
                    if (code->layer_edge[r][k].pos / 2 == pair && ready[code->layer_edge[r][k].col] > wait)
                        wait = ready[code->layer_edge[r][k].col];
                if (iteration == 2)
                    stalls += (int)(wait - now);
                issue[pair] = wait;
                now = wait + 1;
            }
            first_write = issue[pairs - 1] + latency;
            if (first_write <= writes_end)
                first_write = writes_end + 1;
            for (k = 0; k < code->layer_edges[r]; k++)
                ready[code->layer_edge[r][k].col] = first_write + code->layer_edge[r][k].pos / 2 + 1;
            writes_end = first_write + pairs - 1;
        }
    return stalls;
}

/* The 2 KiB table is proved to 16 cycles, the 4 KiB one at the core's 12. */
static void test_timing(const pls_code *code)
{
    char detail[64], name[64];
    int limit = code->format == PLS_FMT_2K ? 16 : 12, latency = 1;
    while (latency < 40 && stall_cycles(code, latency) == 0)
        latency++;
    snprintf(detail, sizeof detail, "first stall at write latency %d", latency);
    snprintf(name, sizeof name, "no hazard stall up to write latency %d", limit);
    report_code(code, name, latency > limit, detail);
}

/* ENCODER AND SYNDROME */

/* row r, bit j of H x, one bit at a time */
static int check_bit(const pls_code *code, const pls_word *w, int r, int j)
{
    int c, s, v = 0;
    for (c = 0; c < code->cols; c++) {
        s = entry_shift(code, r, c);
        if (s >= 0)
            v ^= pls_word_bit(w, c, (j + s) % code->z);
    }
    return v;
}

static void test_encoder(const pls_code *code, uint64_t seed)
{
    static pls_word w, v, sum;
    uint64_t syndrome[PLS_MODEL_ROWS][PLS_WORDS_MAX];
    pls_rng rng;
    int t, c, r, j, i, zero = 1, crc = 1, tail = 1, single = 1, dense = 1, linear = 1;
    char detail[96];
    pls_rng_seed(&rng, seed);
    for (t = 0; t < 200; t++) {
        pls_word_random_info(code, &w, &rng);
        pls_word_encode(code, &w, 1);
        zero &= pls_word_syndrome(code, &w, NULL) == 0;
        crc &= pls_word_crc_pass(code, &w);
        for (c = code->cols; c < PLS_MODEL_COLS; c++)
            for (i = 0; i < PLS_WORDS_MAX; i++)
                tail &= w.col[c][i] == 0;

        /* one flipped bit lights exactly the checks of its column */
        c = (int)(pls_rng_next(&rng) % (uint64_t)code->cols);
        j = (int)(pls_rng_next(&rng) % (uint64_t)code->z);
        v = w;
        pls_word_flip(&v, c, j);
        single &= pls_word_syndrome(code, &v, NULL) == code->col_weight[c];

        /* bit-serial H x against the word-wide syndrome on a noisy word */
        if (t < 20) {
            v = w;
            pls_word_flip_ber(code, &v, 0.01, &rng);
            pls_word_syndrome(code, &v, syndrome);
            for (r = 0; r < PLS_MODEL_ROWS; r++)
                for (j = 0; j < code->z; j++)
                    dense &= (int)((syndrome[r][j >> 6] >> (j & 63)) & 1u) ==
                             (r < code->rows ? check_bit(code, &v, r, j) : 0);
        }

        /* parity is linear in the information */
        pls_word_random_info(code, &v, &rng);
        for (c = 0; c < code->info_cols; c++)
            for (i = 0; i < code->words; i++)
                sum.col[c][i] = v.col[c][i] ^ w.col[c][i];
        pls_word_encode(code, &v, 0);
        pls_word_encode(code, &w, 0);
        pls_word_encode(code, &sum, 0);
        for (c = code->info_cols; c < code->cols; c++)
            for (i = 0; i < code->words; i++)
                linear &= sum.col[c][i] == (v.col[c][i] ^ w.col[c][i]);
    }
    report_code(code, "200 random codewords, zero syndrome", zero, "");
    report_code(code, "CRC-32C in the last information column passes", crc, "");
    report_code(code, "columns past the format stay zero", tail, "");
    report_code(code, "a single flipped bit sets column-weight checks", single, "");
    report_code(code, "syndrome matches bit-serial H x, 20 noisy words", dense, "");
    report_code(code, "encoder linear over information", linear, "");

    /* a data flip fails the CRC and not the syndrome check */
    pls_word_random_info(code, &w, &rng);
    pls_word_encode(code, &w, 1);
    pls_word_flip(&w, 0, 3);
    pls_word_encode(code, &w, 0);
    snprintf(detail, sizeof detail, "syndrome %d", pls_word_syndrome(code, &w, NULL));
    report_code(code, "flipped data bit re-encoded fails only the CRC",
                !pls_word_crc_pass(code, &w) && pls_word_syndrome(code, &w, NULL) == 0, detail);
}

/* REBUILD START CODEWORD, written by the generator's own encoder */
static void test_rebuild(const pls_code *code)
{
    static pls_word w, zero;
    uint32_t k;
    int c, i, j, same = 1, base = code->z - 32;
    char detail[64];
    memset(&zero, 0, sizeof zero);
    k = pls_word_crc(code, &zero);
    if (code->format == PLS_FMT_2K)
        same &= k == (code->z == 256 ? PLS_REBUILD_K256_2K : PLS_REBUILD_K64_2K);
    else
        same &= k == (code->z == 256 ? PLS_REBUILD_K256 : PLS_REBUILD_K64);
    memset(&w, 0, sizeof w);
    for (j = 0; j < 32; j++)
        if ((k >> j) & 1u)
            pls_word_flip(&w, code->info_cols - 1, base + j);
    pls_word_encode(code, &w, 0);
    for (c = 0; c < PLS_MODEL_COLS; c++)
        for (i = 0; i < code->words; i++)
            same &= w.col[c][i] == code->rebuild_init[c][i];
    snprintf(detail, sizeof detail, "K %08X", (unsigned)k);
    report_code(code, "rebuild start codeword equals the encoded K word", same && pls_word_crc_pass(code, &w), detail);
}

int main(void)
{
    static pls_code code;
    int zi, format;
    for (format = PLS_FMT_4K; format <= PLS_FMT_2K; format++)
        for (zi = 0; zi < 2; zi++) {
            if (pls_code_setup_format(&code, zi ? 64 : 256, format) != 0) {
                report("code setup", 0, "");
                continue;
            }
            test_fields(&code);
            if (format == PLS_FMT_2K)
                test_structure_2k(&code);
            test_timing(&code);
            test_girth(&code);
            test_schedule(&code);
            test_encoder(&code, 0x2000u + (uint64_t)(2 * format + zi));
            test_rebuild(&code);
        }
    report("setup refuses an unknown format", pls_code_setup_format(&code, 256, 2) != 0, "");
    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}
