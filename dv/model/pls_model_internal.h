#ifndef PLS_MODEL_INTERNAL_H
#define PLS_MODEL_INTERNAL_H

#include <stdint.h>

#include "pls_model.h"

#define PLS_ZMAX 256
#define PLS_WORDS_MAX (PLS_ZMAX / 64)
#define PLS_EDGES_MAX 600
#define PLS_LAYER_EDGES_MAX 40
#define PLS_BF_GROUPS 37 /* 4 KiB, the most of either format */
#define PLS_BF_GROUP_COLS 4

/* RANDOM NUMBERS */
typedef struct {
    uint64_t state;
    int has_spare;
    double spare;
} pls_rng;

void pls_rng_seed(pls_rng *rng, uint64_t seed);
uint64_t pls_rng_next(pls_rng *rng);
double pls_rng_unit(pls_rng *rng);
double pls_rng_gauss(pls_rng *rng);
uint64_t pls_hash64(uint64_t x);

/* CODE */
typedef struct {
    int col;
    int shift;
    int pos;     /* 2 * pair in layer + side */
    int init;    /* first appearance */
    int sign_index; /* 2 * schedule index + side */
} pls_edge;

typedef struct {
    int z;
    int words;
    int format;         /* PLS_FMT_4K or PLS_FMT_2K */
    int cols;           /* 146 or 73 */
    int info_cols;      /* 130 or 65, the CRC in the top 32 bits of column info_cols - 1 */
    int rows;           /* 16 or 8, also the layers */
    int sched_len;      /* pairs per iteration */
    int bf_load_cycles; /* 1 + the highest slot address of the format's columns */
    int bf_groups;      /* (bf_load_cycles + 1) / 2 */
    int col_weight[PLS_MODEL_COLS];
    int col_row[PLS_MODEL_COLS][4];
    int col_shift[PLS_MODEL_COLS][4];
    int layer_edges[PLS_MODEL_ROWS];
    pls_edge layer_edge[PLS_MODEL_ROWS][PLS_LAYER_EDGES_MAX];
    uint64_t rebuild_init[PLS_MODEL_COLS][PLS_WORDS_MAX];
    int bf_group_cols[PLS_BF_GROUPS]; /* BF iteration groups, columns in ascending order */
    int bf_group[PLS_BF_GROUPS][PLS_BF_GROUP_COLS];
} pls_code;

extern pls_code pls_code_active;    /* 4 KiB */
extern pls_code pls_code_active_2k; /* 2 KiB */
int pls_code_setup(pls_code *code, int z); /* 4 KiB */
int pls_code_setup_format(pls_code *code, int z, int format);
const pls_code *pls_code_of(int format);

/* CODEWORDS, one bit per codeword bit */
typedef struct {
    uint64_t col[PLS_MODEL_COLS][PLS_WORDS_MAX];
} pls_word;

static inline int pls_word_bit(const pls_word *w, int col, int j)
{
    return (int)((w->col[col][j >> 6] >> (j & 63)) & 1u);
}

static inline void pls_word_flip(pls_word *w, int col, int j)
{
    w->col[col][j >> 6] ^= 1ull << (j & 63);
}

void pls_rotate(const pls_code *code, const uint64_t *x, int shift, uint64_t *aligned);
uint32_t pls_word_crc(const pls_code *code, const pls_word *w);
void pls_word_insert_crc(const pls_code *code, pls_word *w);
int pls_word_crc_pass(const pls_code *code, const pls_word *w);
void pls_word_encode(const pls_code *code, pls_word *w, int crc_insert);
int pls_word_syndrome(const pls_code *code, const pls_word *w, uint64_t syndrome[PLS_MODEL_ROWS][PLS_WORDS_MAX]);
int pls_word_zero_count(const pls_code *code, const pls_word *w);
int pls_word_diff(const pls_code *code, const pls_word *a, const pls_word *b);
void pls_word_random_info(const pls_code *code, pls_word *w, pls_rng *rng);
int pls_word_flip_ber(const pls_code *code, pls_word *w, double p, pls_rng *rng);
int pls_word_flip_n(const pls_code *code, pls_word *w, int n, int col_first, int col_last, pls_rng *rng);

/* BINS */
typedef struct {
    pls_word sense[PLS_MODEL_SENSES];
    uint8_t bin[PLS_MODEL_COLS][PLS_ZMAX];
} pls_binset;

void pls_bins_build(const pls_code *code, pls_binset *b);
void pls_bins_hard(const pls_code *code, pls_binset *b, const pls_word *w);
void pls_bins_soft(const pls_code *code, pls_binset *b, const pls_word *w, double raw_ber, int soft_delta,
                   pls_rng *rng);
double pls_soft_sigma(double raw_ber);
void pls_soft_llr_table(double raw_ber, int soft_delta, double llr[8]);
int pls_sense_offset(int sense, int centre, int soft_delta);
void pls_qlc_soft_channel(int shift, int noise_percent, int soft_delta, double *raw_ber, double llr[8]);

/* DECODERS */
typedef struct {
    int llr[8];
    int max_iter;
    int stall_iters;
    int offset;
} pls_decoder_config;

typedef struct {
    int layers;
    int stop_reason;
    int flipped;
} pls_decoder_result;

void pls_decode_fixed(const pls_code *code, const pls_binset *b, const pls_decoder_config *config, pls_word *hd,
                      pls_decoder_result *result);
void pls_decode_real(const pls_code *code, const pls_binset *b, const double llr[8], int max_iter, int stall_iters,
                     double offset, pls_word *hd, pls_decoder_result *result);

/* BIT-FLIPPING ENGINE */
#define PLS_BF_DEPTH 5 /* syndrome read to commit */
#define PLS_BF_TRACE_MAX 8192

typedef struct {
    int iterations;
    int converged;
    int cycles;
    int flips; /* committed flips, a bit flipped twice counts twice */
} pls_bf_result;

typedef struct {
    int iteration;
    int col;
    int cycle; /* commit cycle, cycle 0 being the first load read */
    uint64_t flips[PLS_WORDS_MAX];
} pls_bf_event;

typedef struct {
    int count;
    pls_bf_event event[PLS_BF_TRACE_MAX];
} pls_bf_trace;

int pls_bf_threshold(const int bf[PLS_BF_CFG_FIELDS], int weight, int iteration);
int pls_bf_iteration_limit(const int bf[PLS_BF_CFG_FIELDS]);
void pls_bf_run(const pls_code *code, const pls_word *hard, const int bf[PLS_BF_CFG_FIELDS], pls_word *decision,
                pls_bf_result *result, pls_bf_trace *trace);

/* DECODE REQUESTS, every setting sampled once at the request */
typedef struct {
    pls_decoder_config minsum;
    int bf[PLS_BF_CFG_FIELDS];
} pls_decode_settings;

typedef struct {
    int engine;
    int fallback;
    int outcome;
    int corrected;
    pls_bf_result bf;
    pls_decoder_result minsum;
} pls_request_result;

void pls_settings_sample(pls_decode_settings *settings, int table_index);
int pls_bf_eligible(const pls_code *code, const pls_decode_settings *settings, int kind, int member, int ingest_weight);
void pls_request_run(const pls_code *code, const pls_binset *b, int kind, int member, int ingest_weight,
                     const pls_decode_settings *settings, pls_word *out, pls_request_result *result);

/* DEFAULTS */
extern const int pls_default_llr_table[4][8];
extern const int pls_default_config[PLS_CFG_FIELDS];
extern const int pls_qlc_llr_table[8];
extern const int pls_bf_default_config[PLS_BF_CFG_FIELDS];

#endif
