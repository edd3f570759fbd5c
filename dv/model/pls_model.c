#include <stdlib.h>
#include <string.h>

#include "pls_code_table.h"
#include "pls_model_internal.h"

#define WORD_HANDLES 4096
#define BIN_HANDLES 256

/* DEFAULTS */
const int pls_default_llr_table[4][8] = {
    {8, 5, 3, 1, -1, -3, -5, -8},
    {8, 5, 3, 1, -1, -3, -5, -8},
    {8, 5, 3, 1, -1, -3, -5, -8},
    {8, 5, 3, 1, -1, -3, -5, -8},
};

/* The table for the retry class of QLC entries. At the SOFT_DELTA_QLC reset value the QLC channel's
 * bin LLRs fall on the TLC reset table. Larger outer bins rescue more soft reads but are also the
 * hard LLRs of the walk's reads, and 12 already fails hard reads at raw BER 4e-3. */
const int pls_qlc_llr_table[8] = {8, 5, 3, 1, -1, -3, -5, -8};

const int pls_default_config[PLS_CFG_FIELDS] = {
    20,   /* MAX_ITER */
    3,    /* STALL_ITERS */
    1,    /* OFFSET */
    1024, /* SYN_CEILING */
    256,  /* ERASED_THRESHOLD */
    31,   /* RETRY_LIMIT */
    6,    /* SOFT_DELTA */
    -1,   /* STRIPE_MASK, every die */
    1,    /* SOFT_EN */
    1,    /* REBUILD_EN */
    2,    /* SOFT_DELTA_QLC */
    0,    /* NS_FORMAT, every namespace 4 KiB */
};

/* STATE */
pls_code pls_code_active_2k;

static pls_word *word_pool[WORD_HANDLES];
static int word_used[WORD_HANDLES];
static int word_format[WORD_HANDLES];
static pls_binset *bin_pool[BIN_HANDLES];
static int bin_used[BIN_HANDLES];
static int bin_format[BIN_HANDLES];
static pls_rng model_rng;
static int model_ready;

void pls_nand_clear(void);
void pls_policy_clear(void);
void pls_request_clear(void);

static pls_word *word_of(int h)
{
    if (!model_ready || h < 0 || h >= WORD_HANDLES || !word_used[h])
        return NULL;
    return word_pool[h];
}

static pls_binset *bins_of(int b)
{
    if (!model_ready || b < 0 || b >= BIN_HANDLES || !bin_used[b])
        return NULL;
    return bin_pool[b];
}

pls_word *pls_model_word(int h)
{
    return word_of(h);
}

pls_binset *pls_model_bins(int b)
{
    return bins_of(b);
}

pls_rng *pls_model_rng(void)
{
    return &model_rng;
}

/* FORMATS */
const pls_code *pls_code_of(int format)
{
    return format == PLS_FMT_2K ? &pls_code_active_2k : &pls_code_active;
}

static int format_valid(int format)
{
    return format == PLS_FMT_4K || format == PLS_FMT_2K;
}

static const pls_code *word_code(int h)
{
    return pls_code_of(word_format[h]);
}

static const pls_code *bins_code(int b)
{
    return pls_code_of(bin_format[b]);
}

int pls_model_word_format(int h)
{
    return word_of(h) ? word_format[h] : -1;
}

void pls_model_set_word_format(int h, int format)
{
    if (word_of(h) && format_valid(format))
        word_format[h] = format;
}

int pls_model_bins_format(int b)
{
    return bins_of(b) ? bin_format[b] : -1;
}

int pls_model_cols(int format)
{
    return format_valid(format) ? pls_code_of(format)->cols : -1;
}

int pls_model_info_cols(int format)
{
    return format_valid(format) ? pls_code_of(format)->info_cols : -1;
}

int pls_model_rows(int format)
{
    return format_valid(format) ? pls_code_of(format)->rows : -1;
}

int pls_model_sched_len_format(int format)
{
    return format_valid(format) ? pls_code_of(format)->sched_len : -1;
}

static void clear_tail(pls_word *w, const pls_code *code)
{
    memset(w->col[code->cols], 0, sizeof w->col[0] * (size_t)(PLS_MODEL_COLS - code->cols));
}

int pls_cw_set_format(int h, int format)
{
    pls_word *w = word_of(h);
    if (!w || !format_valid(format))
        return -1;
    word_format[h] = format;
    clear_tail(w, pls_code_of(format));
    return 0;
}

int pls_cw_get_format(int h)
{
    return pls_model_word_format(h);
}

int pls_bins_set_format(int b, int format)
{
    pls_binset *set = bins_of(b);
    int s;
    if (!set || !format_valid(format))
        return -1;
    bin_format[b] = format;
    for (s = 0; s < PLS_MODEL_SENSES; s++)
        clear_tail(&set->sense[s], pls_code_of(format));
    pls_bins_build(pls_code_of(format), set);
    return 0;
}

int pls_bins_get_format(int b)
{
    return pls_model_bins_format(b);
}

/* SETUP */
int pls_model_init(int z, int seed)
{
    int i;
    if (pls_code_setup(&pls_code_active, z) != 0 || pls_code_setup_format(&pls_code_active_2k, z, PLS_FMT_2K) != 0)
        return -1;
    for (i = 0; i < WORD_HANDLES; i++)
        word_used[i] = 0;
    for (i = 0; i < BIN_HANDLES; i++)
        bin_used[i] = 0;
    pls_rng_seed(&model_rng, (uint64_t)(uint32_t)seed);
    model_ready = 1;
    pls_nand_clear();
    pls_policy_clear();
    pls_request_clear();
    pls_wr_reset();
    return 0;
}

int pls_model_z(void)
{
    return model_ready ? pls_code_active.z : 0;
}

int pls_model_sched_len(void)
{
    return PLS_SCHED_LEN;
}

int pls_model_default(int field)
{
    if (field < 0 || field >= PLS_CFG_FIELDS)
        return -1;
    return pls_default_config[field];
}

int pls_model_default_llr(int table_index, int bin)
{
    if (table_index < 0 || table_index > 3 || bin < 0 || bin > 7)
        return 0;
    return pls_default_llr_table[table_index][bin];
}

int pls_model_qlc_llr(int bin)
{
    if (bin < 0 || bin > 7)
        return 0;
    return pls_qlc_llr_table[bin];
}

/* CODEWORD HANDLES */
int pls_cw_alloc(void)
{
    int h;
    if (!model_ready)
        return -1;
    for (h = 0; h < WORD_HANDLES; h++)
        if (!word_used[h]) {
            if (!word_pool[h]) {
                word_pool[h] = (pls_word *)malloc(sizeof(pls_word));
                if (!word_pool[h])
                    return -1;
            }
            memset(word_pool[h], 0, sizeof(pls_word));
            word_used[h] = 1;
            word_format[h] = PLS_FMT_4K;
            return h;
        }
    return -1;
}

void pls_cw_free(int h)
{
    if (word_of(h))
        word_used[h] = 0;
}

int pls_cw_random(int h, int crc_insert)
{
    pls_word *w = word_of(h);
    if (!w)
        return -1;
    pls_word_random_info(word_code(h), w, &model_rng);
    pls_word_encode(word_code(h), w, crc_insert);
    return 0;
}

int pls_cw_zero(int h)
{
    pls_word *w = word_of(h);
    if (!w)
        return -1;
    memset(w, 0, sizeof *w);
    return 0;
}

int pls_cw_all_ones(int h)
{
    pls_word *w = word_of(h);
    int c, i;
    if (!w)
        return -1;
    memset(w, 0, sizeof *w);
    for (c = 0; c < word_code(h)->cols; c++)
        for (i = 0; i < word_code(h)->words; i++)
            w->col[c][i] = ~0ull;
    return 0;
}

int pls_cw_copy(int dst, int src)
{
    pls_word *d = word_of(dst), *s = word_of(src);
    if (!d || !s)
        return -1;
    *d = *s;
    word_format[dst] = word_format[src];
    return 0;
}

int pls_cw_xor(int dst, int src)
{
    pls_word *d = word_of(dst), *s = word_of(src);
    int c, i;
    if (!d || !s)
        return -1;
    for (c = 0; c < PLS_MODEL_COLS; c++)
        for (i = 0; i < PLS_WORDS_MAX; i++)
            d->col[c][i] ^= s->col[c][i];
    return 0;
}

int pls_cw_get_col(int h, int col, uint32_t *bits)
{
    pls_word *w = word_of(h);
    int i;
    if (!w || col < 0 || col >= word_code(h)->cols)
        return -1;
    for (i = 0; i < PLS_MODEL_COL_WORDS; i++)
        bits[i] = (uint32_t)(w->col[col][i >> 1] >> (32 * (i & 1)));
    return 0;
}

int pls_cw_set_col(int h, int col, const uint32_t *bits)
{
    pls_word *w = word_of(h);
    int i;
    if (!w || col < 0 || col >= word_code(h)->cols)
        return -1;
    for (i = 0; i < PLS_WORDS_MAX; i++)
        w->col[col][i] = i < pls_code_active.words ? ((uint64_t)bits[2 * i + 1] << 32) | bits[2 * i] : 0;
    return 0;
}

int pls_cw_get_bit(int h, int col, int bit_index)
{
    pls_word *w = word_of(h);
    if (!w || col < 0 || col >= word_code(h)->cols || bit_index < 0 || bit_index >= pls_code_active.z)
        return -1;
    return pls_word_bit(w, col, bit_index);
}

int pls_cw_flip_bit(int h, int col, int bit_index)
{
    pls_word *w = word_of(h);
    if (!w || col < 0 || col >= word_code(h)->cols || bit_index < 0 || bit_index >= pls_code_active.z)
        return -1;
    pls_word_flip(w, col, bit_index);
    return 0;
}

int pls_cw_flip_ber(int h, double p)
{
    pls_word *w = word_of(h);
    if (!w)
        return -1;
    return pls_word_flip_ber(word_code(h), w, p, &model_rng);
}

int pls_cw_flip_n(int h, int n, int col_first, int col_last)
{
    pls_word *w = word_of(h);
    if (!w)
        return -1;
    return pls_word_flip_n(word_code(h), w, n, col_first, col_last, &model_rng);
}

int pls_cw_syndrome_weight(int h)
{
    pls_word *w = word_of(h);
    if (!w)
        return -1;
    return pls_word_syndrome(word_code(h), w, NULL);
}

int pls_cw_get_syndrome_row(int h, int row, uint32_t *bits)
{
    uint64_t syndrome[PLS_MODEL_ROWS][PLS_WORDS_MAX];
    pls_word *w = word_of(h);
    int i;
    if (!w || row < 0 || row >= word_code(h)->rows)
        return -1;
    pls_word_syndrome(word_code(h), w, syndrome);
    for (i = 0; i < PLS_MODEL_COL_WORDS; i++)
        bits[i] = (i >> 1) < pls_code_active.words ? (uint32_t)(syndrome[row][i >> 1] >> (32 * (i & 1))) : 0;
    return 0;
}

int pls_cw_zero_count(int h)
{
    pls_word *w = word_of(h);
    if (!w)
        return -1;
    return pls_word_zero_count(word_code(h), w);
}

int pls_cw_crc_pass(int h)
{
    pls_word *w = word_of(h);
    if (!w)
        return -1;
    return pls_word_crc_pass(word_code(h), w);
}

int pls_cw_crc_value(int h)
{
    pls_word *w = word_of(h);
    if (!w)
        return 0;
    return (int)pls_word_crc(word_code(h), w);
}

int pls_cw_diff(int a, int b)
{
    pls_word *x = word_of(a), *y = word_of(b);
    if (!x || !y)
        return -1;
    return pls_word_diff(word_code(a), x, y);
}

/* ENCODER */
int pls_cw_encode(int h, int crc_insert)
{
    pls_word *w = word_of(h);
    if (!w)
        return -1;
    pls_word_encode(word_code(h), w, crc_insert);
    return 0;
}

int pls_cw_rebuild_init(int h)
{
    pls_word *w = word_of(h);
    if (!w)
        return -1;
    memset(w, 0, sizeof *w);
    memcpy(w->col, word_code(h)->rebuild_init, sizeof word_code(h)->rebuild_init);
    return 0;
}

/* BINS */
int pls_bins_alloc(void)
{
    int b;
    if (!model_ready)
        return -1;
    for (b = 0; b < BIN_HANDLES; b++)
        if (!bin_used[b]) {
            if (!bin_pool[b]) {
                bin_pool[b] = (pls_binset *)malloc(sizeof(pls_binset));
                if (!bin_pool[b])
                    return -1;
            }
            memset(bin_pool[b], 0, sizeof(pls_binset));
            bin_used[b] = 1;
            bin_format[b] = PLS_FMT_4K;
            return b;
        }
    return -1;
}

void pls_bins_free(int b)
{
    if (bins_of(b))
        bin_used[b] = 0;
}

int pls_bins_from_hard(int b, int h)
{
    pls_binset *set = bins_of(b);
    pls_word *w = word_of(h);
    if (!set || !w)
        return -1;
    bin_format[b] = word_format[h];
    pls_bins_hard(bins_code(b), set, w);
    return 0;
}

int pls_bins_from_soft(int b, int h, double raw_ber, int soft_delta)
{
    pls_binset *set = bins_of(b);
    pls_word *w = word_of(h);
    if (!set || !w || raw_ber <= 0.0 || raw_ber >= 0.5)
        return -1;
    bin_format[b] = word_format[h];
    pls_bins_soft(bins_code(b), set, w, raw_ber, soft_delta, &model_rng);
    return 0;
}

int pls_bins_get_col(int b, int col, uint32_t *bin_bits)
{
    pls_binset *set = bins_of(b);
    int j;
    if (!set || col < 0 || col >= bins_code(b)->cols)
        return -1;
    memset(bin_bits, 0, sizeof(uint32_t) * PLS_MODEL_BIN_WORDS);
    for (j = 0; j < pls_code_active.z; j++) {
        int k;
        for (k = 0; k < 3; k++)
            if ((set->bin[col][j] >> k) & 1)
                bin_bits[(3 * j + k) >> 5] |= 1u << ((3 * j + k) & 31);
    }
    return 0;
}

int pls_bins_set_col(int b, int col, const uint32_t *bin_bits)
{
    pls_binset *set = bins_of(b);
    int j;
    if (!set || col < 0 || col >= bins_code(b)->cols)
        return -1;
    for (j = 0; j < pls_code_active.z; j++) {
        int k, value = 0;
        for (k = 0; k < 3; k++)
            value |= (int)((bin_bits[(3 * j + k) >> 5] >> ((3 * j + k) & 31)) & 1u) << k;
        set->bin[col][j] = (uint8_t)value;
    }
    return 0;
}

int pls_bins_get_sense(int b, int sense, int h)
{
    pls_binset *set = bins_of(b);
    pls_word *w = word_of(h);
    if (!set || !w || sense < 0 || sense >= PLS_MODEL_SENSES)
        return -1;
    *w = set->sense[sense];
    word_format[h] = bin_format[b];
    return 0;
}

int pls_bins_set_sense(int b, int sense, int h)
{
    pls_binset *set = bins_of(b);
    pls_word *w = word_of(h);
    if (!set || !w || sense < 0 || sense >= PLS_MODEL_SENSES)
        return -1;
    bin_format[b] = word_format[h];
    set->sense[sense] = *w;
    pls_bins_build(bins_code(b), set);
    return 0;
}

double pls_soft_bin_llr(double raw_ber, int soft_delta, int bin)
{
    double llr[8];
    if (bin < 0 || bin > 7 || raw_ber <= 0.0 || raw_ber >= 0.5)
        return 0.0;
    pls_soft_llr_table(raw_ber, soft_delta, llr);
    return llr[bin];
}

/* DECODERS */
int pls_decode(int b, int out_h, int llr0, int llr1, int llr2, int llr3, int llr4, int llr5, int llr6, int llr7,
               int max_iter, int stall_iters, int offset, int *layers, int *stop_reason, int *flipped)
{
    pls_binset *set = bins_of(b);
    pls_word *w = word_of(out_h);
    pls_decoder_config config;
    pls_decoder_result result;
    int i;
    if (!set || !w)
        return -1;
    config.llr[0] = llr0;
    config.llr[1] = llr1;
    config.llr[2] = llr2;
    config.llr[3] = llr3;
    config.llr[4] = llr4;
    config.llr[5] = llr5;
    config.llr[6] = llr6;
    config.llr[7] = llr7;
    for (i = 0; i < 8; i++)
        if (config.llr[i] < -15 || config.llr[i] > 15)
            return -2;
    config.max_iter = max_iter & 63;
    config.stall_iters = stall_iters & 15;
    config.offset = offset & 3;
    word_format[out_h] = bin_format[b];
    pls_decode_fixed(bins_code(b), set, &config, w, &result);
    *layers = result.layers;
    *stop_reason = result.stop_reason;
    *flipped = result.flipped;
    return 0;
}

int pls_decode_float(int b, int out_h, double llr0, double llr1, double llr2, double llr3, double llr4,
                     double llr5, double llr6, double llr7, int max_iter, int stall_iters, double offset,
                     int *layers, int *stop_reason, int *flipped)
{
    pls_binset *set = bins_of(b);
    pls_word *w = word_of(out_h);
    pls_decoder_result result;
    double llr[8];
    if (!set || !w)
        return -1;
    llr[0] = llr0;
    llr[1] = llr1;
    llr[2] = llr2;
    llr[3] = llr3;
    llr[4] = llr4;
    llr[5] = llr5;
    llr[6] = llr6;
    llr[7] = llr7;
    word_format[out_h] = bin_format[b];
    pls_decode_real(bins_code(b), set, llr, max_iter, stall_iters, offset, w, &result);
    *layers = result.layers;
    *stop_reason = result.stop_reason;
    *flipped = result.flipped;
    return 0;
}
