#include <math.h>
#include <string.h>

#include "pls_code_table.h"
#include "pls_model_internal.h"

pls_code pls_code_active;

/* RANDOM NUMBERS */
uint64_t pls_hash64(uint64_t x)
{
    x += 0x9e3779b97f4a7c15ull;
    x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
    x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
    return x ^ (x >> 31);
}

void pls_rng_seed(pls_rng *rng, uint64_t seed)
{
    rng->state = pls_hash64(seed ^ 0x7a3c5b1d00000000ull);
    rng->has_spare = 0;
    rng->spare = 0.0;
}

uint64_t pls_rng_next(pls_rng *rng)
{
    rng->state += 0x9e3779b97f4a7c15ull;
    return pls_hash64(rng->state);
}

double pls_rng_unit(pls_rng *rng)
{
    return (double)(pls_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

double pls_rng_gauss(pls_rng *rng)
{
    double u, v, s;
    if (rng->has_spare) {
        rng->has_spare = 0;
        return rng->spare;
    }
    do {
        u = 2.0 * pls_rng_unit(rng) - 1.0;
        v = 2.0 * pls_rng_unit(rng) - 1.0;
        s = u * u + v * v;
    } while (s >= 1.0 || s == 0.0);
    s = sqrt(-2.0 * log(s) / s);
    rng->spare = v * s;
    rng->has_spare = 1;
    return u * s;
}

/* CODE SETUP */
int pls_code_setup(pls_code *code, int z)
{
    return pls_code_setup_format(code, z, PLS_FMT_4K);
}

int pls_code_setup_format(pls_code *code, int z, int format)
{
    const uint8_t *col_weight, *col_row, *sched_layer, *sched_valid, *sched_col, *sched_init;
    const uint16_t *col_shift, *sched_shift;
    const uint64_t *rebuild;
    int c, k, n, side, layer, w, highest = 0;
    if ((z != 256 && z != 64) || (format != PLS_FMT_4K && format != PLS_FMT_2K))
        return -1;
    memset(code, 0, sizeof *code);
    code->z = z;
    code->words = z / 64;
    code->format = format;
    if (format == PLS_FMT_2K) {
        code->cols = PLS_COLS_2K;
        code->info_cols = PLS_INFO_COLS_2K;
        code->rows = PLS_ROWS_2K;
        code->sched_len = PLS_SCHED_LEN_2K;
        col_weight = pls_tab_col_weight_2k;
        col_row = pls_tab_col_row_2k;
        col_shift = z == 256 ? pls_tab_col_shift256_2k : pls_tab_col_shift64_2k;
        sched_layer = pls_tab_sched_layer_2k;
        sched_valid = pls_tab_sched_valid_2k;
        sched_col = pls_tab_sched_col_2k;
        sched_init = pls_tab_sched_init_2k;
        sched_shift = z == 256 ? pls_tab_sched_shift256_2k : pls_tab_sched_shift64_2k;
        rebuild = z == 256 ? pls_tab_rebuild_init256_2k : pls_tab_rebuild_init64_2k;
    } else {
        code->cols = PLS_COLS;
        code->info_cols = PLS_INFO_COLS;
        code->rows = PLS_ROWS;
        code->sched_len = PLS_SCHED_LEN;
        col_weight = pls_tab_col_weight;
        col_row = pls_tab_col_row;
        col_shift = z == 256 ? pls_tab_col_shift256 : pls_tab_col_shift64;
        sched_layer = pls_tab_sched_layer;
        sched_valid = pls_tab_sched_valid;
        sched_col = pls_tab_sched_col;
        sched_init = pls_tab_sched_init;
        sched_shift = z == 256 ? pls_tab_sched_shift256 : pls_tab_sched_shift64;
        rebuild = z == 256 ? pls_tab_rebuild_init256 : pls_tab_rebuild_init64;
    }
    for (c = 0; c < code->cols; c++) {
        code->col_weight[c] = col_weight[c];
        for (k = 0; k < 4; k++) {
            code->col_row[c][k] = col_row[c * 4 + k];
            code->col_shift[c][k] = col_shift[c * 4 + k];
        }
        for (w = 0; w < code->words; w++)
            code->rebuild_init[c][w] = rebuild[c * code->words + w];
    }

    /* A 2 KiB column sits at the bank and address of the 4 KiB column of the same index.
     * BF group g holds addresses 2g and 2g + 1 of both banks. */
    for (c = 0; c < code->cols; c++) {
        int group = pls_tab_col_addr[c] >> 1;
        code->bf_group[group][code->bf_group_cols[group]++] = c;
        if (pls_tab_col_addr[c] > highest)
            highest = pls_tab_col_addr[c];
    }
    code->bf_load_cycles = highest + 1;
    code->bf_groups = (code->bf_load_cycles + 1) / 2;

    for (n = 0; n < code->sched_len; n++) {
        int pair_in_layer;
        layer = sched_layer[n];
        pair_in_layer = 0;
        while (n - pair_in_layer > 0 && sched_layer[n - pair_in_layer - 1] == layer)
            pair_in_layer++;
        for (side = 0; side < 2; side++) {
            pls_edge *e;
            if (!sched_valid[n * 2 + side])
                continue;
            e = &code->layer_edge[layer][code->layer_edges[layer]++];
            e->col = sched_col[n * 2 + side];
            e->shift = sched_shift[n * 2 + side];
            e->pos = 2 * pair_in_layer + side;
            e->init = sched_init[n * 2 + side];
            e->sign_index = n * 2 + side;
        }
    }
    return 0;
}

/* ROTATION: aligned[j] = x[(j + shift) mod Z] */
void pls_rotate(const pls_code *code, const uint64_t *x, int shift, uint64_t *aligned)
{
    if (code->words == 1) {
        aligned[0] = shift ? (x[0] >> shift) | (x[0] << (64 - shift)) : x[0];
    } else {
        int q = shift >> 6, r = shift & 63, i;
        for (i = 0; i < 4; i++) {
            uint64_t lo = x[(i + q) & 3], hi = x[(i + q + 1) & 3];
            aligned[i] = r ? (lo >> r) | (hi << (64 - r)) : lo;
        }
    }
}

/* CRC-32C */
static uint32_t crc_table[256];
static int crc_table_ready;

static void crc_table_build(void)
{
    uint32_t i, k, c;
    for (i = 0; i < 256; i++) {
        c = i;
        for (k = 0; k < 8; k++)
            c = (c >> 1) ^ ((c & 1u) ? 0x82F63B78u : 0u);
        crc_table[i] = c;
    }
    crc_table_ready = 1;
}

uint32_t pls_crc32c_update(uint32_t state, const uint8_t *data, int length)
{
    int i;
    if (!crc_table_ready)
        crc_table_build();
    for (i = 0; i < length; i++)
        state = (state >> 8) ^ crc_table[(state ^ data[i]) & 0xFFu];
    return state;
}

int pls_crc32c_add(int state, int value)
{
    uint8_t byte = (uint8_t)value;
    return (int)pls_crc32c_update((uint32_t)state, &byte, 1);
}

int pls_crc32c(const uint8_t *data, int length)
{
    return (int)(pls_crc32c_update(0xFFFFFFFFu, data, length) ^ 0xFFFFFFFFu);
}

uint32_t pls_word_crc(const pls_code *code, const pls_word *w)
{
    uint8_t bytes[PLS_INFO_COLS * PLS_ZMAX / 8];
    int col_bytes = code->z / 8, c, b;
    for (c = 0; c < code->info_cols; c++)
        for (b = 0; b < col_bytes; b++)
            bytes[c * col_bytes + b] = (uint8_t)(w->col[c][b >> 3] >> (8 * (b & 7)));
    return (uint32_t)pls_crc32c(bytes, code->info_cols * col_bytes - 4);
}

/* The CRC field is the top 32 bits of the last information column. */

static uint32_t stored_crc(const pls_code *code, const pls_word *w)
{
    int base = code->z - 32;
    return (uint32_t)(w->col[code->info_cols - 1][base >> 6] >> (base & 63));
}

void pls_word_insert_crc(const pls_code *code, pls_word *w)
{
    int base = code->z - 32, crc_col = code->info_cols - 1;
    uint32_t crc = pls_word_crc(code, w);
    w->col[crc_col][base >> 6] &= ~(0xFFFFFFFFull << (base & 63));
    w->col[crc_col][base >> 6] |= (uint64_t)crc << (base & 63);
}

int pls_word_crc_pass(const pls_code *code, const pls_word *w)
{
    return pls_word_crc(code, w) == stored_crc(code, w);
}

/* ENCODER */
static void row_accumulate(const pls_code *code, const pls_word *w, int col_limit,
                           uint64_t acc[PLS_MODEL_ROWS][PLS_WORDS_MAX])
{
    uint64_t aligned[PLS_WORDS_MAX];
    int c, k, i;
    memset(acc, 0, sizeof(uint64_t) * PLS_MODEL_ROWS * PLS_WORDS_MAX);
    for (c = 0; c < col_limit; c++)
        for (k = 0; k < code->col_weight[c]; k++) {
            pls_rotate(code, w->col[c], code->col_shift[c][k], aligned);
            for (i = 0; i < code->words; i++)
                acc[code->col_row[c][k]][i] ^= aligned[i];
        }
}

/* The first parity column (weight 3, rows 0, rows / 2 and rows - 1) is the sum of the row
 * accumulations, and each dual-diagonal column takes one XOR step after it. */
void pls_word_encode(const pls_code *code, pls_word *w, int crc_insert)
{
    uint64_t lambda[PLS_MODEL_ROWS][PLS_WORDS_MAX], aligned[PLS_WORDS_MAX];
    int first = code->info_cols, middle = code->rows / 2, r, i;
    if (crc_insert)
        pls_word_insert_crc(code, w);
    row_accumulate(code, w, first, lambda);
    memset(w->col[first], 0, sizeof w->col[first]);
    for (r = 0; r < code->rows; r++)
        for (i = 0; i < code->words; i++)
            w->col[first][i] ^= lambda[r][i];
    pls_rotate(code, w->col[first], 1, aligned);
    for (i = 0; i < code->words; i++)
        w->col[first + 1][i] = lambda[0][i] ^ aligned[i];
    for (r = 1; r < code->rows - 1; r++)
        for (i = 0; i < code->words; i++)
            w->col[first + 1 + r][i] = lambda[r][i] ^ w->col[first + r][i] ^ (r == middle ? w->col[first][i] : 0);
}

int pls_word_syndrome(const pls_code *code, const pls_word *w, uint64_t syndrome[PLS_MODEL_ROWS][PLS_WORDS_MAX])
{
    uint64_t local[PLS_MODEL_ROWS][PLS_WORDS_MAX];
    uint64_t (*acc)[PLS_WORDS_MAX] = syndrome ? syndrome : local;
    int r, i, weight = 0;
    row_accumulate(code, w, code->cols, acc);
    for (r = 0; r < code->rows; r++)
        for (i = 0; i < code->words; i++)
            weight += __builtin_popcountll(acc[r][i]);
    return weight;
}

int pls_word_zero_count(const pls_code *code, const pls_word *w)
{
    int c, i, ones = 0;
    for (c = 0; c < code->cols; c++)
        for (i = 0; i < code->words; i++)
            ones += __builtin_popcountll(w->col[c][i]);
    return code->cols * code->z - ones;
}

int pls_word_diff(const pls_code *code, const pls_word *a, const pls_word *b)
{
    int c, i, n = 0;
    for (c = 0; c < code->cols; c++)
        for (i = 0; i < code->words; i++)
            n += __builtin_popcountll(a->col[c][i] ^ b->col[c][i]);
    return n;
}

void pls_word_random_info(const pls_code *code, pls_word *w, pls_rng *rng)
{
    int c, i;
    memset(w, 0, sizeof *w);
    for (c = 0; c < code->info_cols; c++)
        for (i = 0; i < code->words; i++)
            w->col[c][i] = pls_rng_next(rng);
}

/* Geometric gaps between flipped bits keep the cost in the number of flips. */
int pls_word_flip_ber(const pls_code *code, pls_word *w, double p, pls_rng *rng)
{
    long total = (long)code->cols * code->z, position = -1;
    int flips = 0;
    double scale;
    if (p <= 0.0)
        return 0;
    if (p >= 1.0) {
        for (position = 0; position < total; position++)
            pls_word_flip(w, (int)(position / code->z), (int)(position % code->z));
        return (int)total;
    }
    scale = 1.0 / log(1.0 - p);
    for (;;) {
        double u = pls_rng_unit(rng);
        position += 1 + (long)floor(log(1.0 - u) * scale);
        if (position >= total || position < 0)
            break;
        pls_word_flip(w, (int)(position / code->z), (int)(position % code->z));
        flips++;
    }
    return flips;
}

int pls_word_flip_n(const pls_code *code, pls_word *w, int n, int col_first, int col_last, pls_rng *rng)
{
    pls_word mask;
    long span, done = 0;
    if (col_first < 0)
        col_first = 0;
    if (col_last >= code->cols)
        col_last = code->cols - 1;
    if (col_last < col_first || n <= 0)
        return 0;
    span = (long)(col_last - col_first + 1) * code->z;
    if (n > span)
        n = (int)span;
    memset(&mask, 0, sizeof mask);
    while (done < n) {
        long position = (long)(pls_rng_next(rng) % (uint64_t)span);
        int col = col_first + (int)(position / code->z), j = (int)(position % code->z);
        if (pls_word_bit(&mask, col, j))
            continue;
        pls_word_flip(&mask, col, j);
        pls_word_flip(w, col, j);
        done++;
    }
    return n;
}
