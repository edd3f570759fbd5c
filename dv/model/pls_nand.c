#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "pls_model_internal.h"

pls_word *pls_model_word(int h);
void pls_model_set_word_format(int h, int format);

/* TLC CELL MODEL, in DAC steps */
#define STATES 8
#define ERASED_MEAN (-40.0)
#define ERASED_SIGMA 9.0
#define STATE_PITCH 36.0
#define STATE_SIGMA 5.5
#define WIDENING 0.01   /* relative sigma growth per step of retention shift */
#define READ_NOISE 0.5

/* Gray code, bit order lower, middle, upper; erased reads 1 on every page. */
static const int state_bits[STATES][3] = {
    {1, 1, 1}, {1, 1, 0}, {1, 0, 0}, {0, 0, 0}, {0, 1, 0}, {0, 1, 1}, {0, 0, 1}, {1, 0, 1},
};

/* read levels 1..7 used by each page type */
static const int page_levels[3][3] = {{3, 7, 0}, {2, 4, 6}, {1, 5, 0}};
static const int page_level_count[3] = {2, 3, 2};

/* QLC CELL MODEL, same window and erased state as TLC */
#define QLC_STATES 16
#define QLC_LEVELS 15
#define QLC_EOL_SHIFT 32
#define QLC_RETRY_EOL_ENTRY 16 /* retry entry e follows a shift of e / 16 of the end-of-life shift */

static const double qlc_mean[QLC_STATES] = {
    -40.0, 20.0, 36.6, 53.2, 69.8, 86.4, 103.0, 119.6, 136.2, 152.8, 169.4, 186.0, 202.6, 219.2, 235.8, 252.4,
};
static const double qlc_sigma[QLC_STATES] = {
    9.0, 2.9, 2.6, 2.5, 2.5, 2.5, 2.5, 2.5, 2.5, 2.5, 2.5, 2.5, 2.5, 2.6, 2.6, 2.8,
};

/* Gray code, bit order lower, middle, upper, top, with 4, 4, 4 and 3 levels per page */
static const int qlc_state_bits[QLC_STATES][4] = {
    {1, 1, 1, 1}, {0, 1, 1, 1}, {0, 0, 1, 1}, {1, 0, 1, 1}, {1, 0, 0, 1}, {1, 1, 0, 1}, {1, 1, 0, 0}, {1, 0, 0, 0},
    {1, 0, 1, 0}, {0, 0, 1, 0}, {0, 0, 0, 0}, {0, 0, 0, 1}, {0, 1, 0, 1}, {0, 1, 0, 0}, {0, 1, 1, 0}, {1, 1, 1, 0},
};

static const int qlc_page_levels[4][4] = {{1, 3, 9, 15}, {2, 5, 7, 12}, {4, 8, 10, 14}, {6, 11, 13, 0}};
static const int qlc_page_level_count[4] = {4, 4, 4, 3};

/* PROGRAMMED PAGES */
typedef struct {
    uint64_t key;
    pls_word *data;
} page_slot;

static page_slot *pages;
static long page_capacity;
static long page_count;

typedef struct {
    int die;
    int block;
    int shift;
    int noise; /* percent of nominal */
    int mode;
} retention_entry;

static retention_entry *retention;
static int retention_count;
static int retention_capacity;

static uint64_t location_key(int die, int block, int page, int cw_index)
{
    return ((uint64_t)(die & 31) << 56) | ((uint64_t)(block & 0xFFFFF) << 36) | ((uint64_t)(page & 0xFFFF) << 20) |
           ((uint64_t)(cw_index & 0xFF) << 12) | 1u;
}

static page_slot *page_find(uint64_t key, int insert)
{
    long i;
    if (insert && (page_count + 1) * 2 > page_capacity) {
        long old_capacity = page_capacity, k;
        page_slot *old = pages;
        page_capacity = page_capacity ? page_capacity * 2 : 1024;
        pages = (page_slot *)calloc((size_t)page_capacity, sizeof *pages);
        if (!pages)
            abort();
        for (k = 0; k < old_capacity; k++)
            if (old[k].key) {
                for (i = (long)(pls_hash64(old[k].key) % (uint64_t)page_capacity); pages[i].key;
                     i = (i + 1) % page_capacity)
                    ;
                pages[i] = old[k];
            }
        free(old);
    }
    if (!page_capacity)
        return NULL;
    for (i = (long)(pls_hash64(key) % (uint64_t)page_capacity); pages[i].key; i = (i + 1) % page_capacity)
        if (pages[i].key == key)
            return &pages[i];
    if (!insert)
        return NULL;
    pages[i].key = key;
    pages[i].data = (pls_word *)malloc(sizeof(pls_word));
    if (!pages[i].data)
        abort();
    page_count++;
    return &pages[i];
}

void pls_nand_clear(void)
{
    long i;
    for (i = 0; i < page_capacity; i++)
        free(pages[i].data);
    free(pages);
    pages = NULL;
    page_capacity = 0;
    page_count = 0;
    retention_count = 0;
}

void pls_nand_reset(void)
{
    pls_nand_clear();
}

int pls_nand_program(int die, int block, int page, int cw_index, int h)
{
    pls_word *w = pls_model_word(h);
    page_slot *slot;
    if (!w || die < 0 || die >= PLS_MODEL_DIES || block < 0 || page < 0 || cw_index < 0)
        return -1;
    slot = page_find(location_key(die, block, page, cw_index), 1);
    *slot->data = *w;
    return 0;
}

static retention_entry *condition_entry(int die, int block)
{
    int i;
    block = block < 0 ? -1 : block;
    for (i = 0; i < retention_count; i++)
        if (retention[i].die == die && retention[i].block == block)
            return &retention[i];
    if (retention_count == retention_capacity) {
        retention_capacity = retention_capacity ? retention_capacity * 2 : 16;
        retention = (retention_entry *)realloc(retention, sizeof *retention * (size_t)retention_capacity);
        if (!retention)
            abort();
    }
    retention[retention_count].die = die;
    retention[retention_count].block = block;
    retention[retention_count].shift = -1;
    retention[retention_count].noise = -1;
    retention[retention_count].mode = -1;
    return &retention[retention_count++];
}

int pls_nand_set_retention(int die, int block, int shift)
{
    if (die < 0 || die >= PLS_MODEL_DIES || shift < 0)
        return -1;
    condition_entry(die, block)->shift = shift;
    return 0;
}

int pls_nand_set_noise(int die, int block, int percent)
{
    if (die < 0 || die >= PLS_MODEL_DIES || percent < 0)
        return -1;
    condition_entry(die, block)->noise = percent;
    return 0;
}

int pls_nand_set_mode(int die, int block, int mode)
{
    if (die < 0 || die >= PLS_MODEL_DIES || mode < 0 || mode > 1)
        return -1;
    condition_entry(die, block)->mode = mode;
    return 0;
}

/* A block's own setting wins over the die's, unset fields fall back to the die, then to nominal. */
static void condition_of(int die, int block, int *shift, int *noise, int *mode)
{
    int i, pass;
    *shift = 0;
    *noise = 100;
    *mode = 0;
    for (pass = 0; pass < 2; pass++)
        for (i = 0; i < retention_count; i++)
            if (retention[i].die == die && (pass ? retention[i].block == block : retention[i].block < 0)) {
                if (retention[i].shift >= 0)
                    *shift = retention[i].shift;
                if (retention[i].noise >= 0)
                    *noise = retention[i].noise;
                if (retention[i].mode >= 0)
                    *mode = retention[i].mode;
            }
}

static int retention_of(int die, int block)
{
    int shift, noise, mode;
    condition_of(die, block, &shift, &noise, &mode);
    return shift;
}

int pls_nand_suggested_offset(int die, int block, int level)
{
    double shift = retention_of(die, block);
    if (level < 1 || level > 7)
        return 0;
    return (int)lround(-shift * (2 * level - 1) / 14.0);
}

static double level_voltage(int level)
{
    return level == 1 ? 0.5 * (ERASED_MEAN + STATE_PITCH) : STATE_PITCH * level - 0.5 * STATE_PITCH;
}

/* QLC states at a retention shift: state k moves down by S k / 15 and widens as TLC states do. */
static void qlc_states(double shift, double noise_scale, double mean[QLC_STATES], double sigma[QLC_STATES])
{
    int k;
    mean[0] = qlc_mean[0];
    sigma[0] = qlc_sigma[0] * noise_scale;
    for (k = 1; k < QLC_STATES; k++) {
        double fraction = shift * k / 15.0;
        mean[k] = qlc_mean[k] - fraction;
        sigma[k] = qlc_sigma[k] * (1.0 + WIDENING * fraction) * noise_scale;
    }
}

/* The valley of two neighbouring states is where both tails sit equally many sigmas away. */
static double qlc_valley(double shift, int level)
{
    double mean[QLC_STATES], sigma[QLC_STATES];
    qlc_states(shift, 1.0, mean, sigma);
    return (mean[level - 1] * sigma[level] + mean[level] * sigma[level - 1]) / (sigma[level - 1] + sigma[level]);
}

static double qlc_level_voltage(int level)
{
    return qlc_valley(0.0, level);
}

static int qlc_offset_at(double shift, int level)
{
    return (int)lround(qlc_valley(shift, level) - qlc_level_voltage(level));
}

int pls_nand_suggested_offset_mode(int die, int block, int level, int mode)
{
    if (mode == 0)
        return pls_nand_suggested_offset(die, block, level);
    if (mode != 1 || level < 1 || level > QLC_LEVELS)
        return 0;
    return qlc_offset_at(retention_of(die, block), level);
}

int pls_model_qlc_eol_shift(void)
{
    return QLC_EOL_SHIFT;
}

/* Entry 0 reads at the default levels, and entry e at the valleys of a shift of e / 16 of the
 * end-of-life shift, so the walk passes the end-of-life valleys at entry 16 and goes on to
 * almost twice that shift. */
int pls_model_qlc_retry_offsets(int entry, uint32_t *offsets)
{
    int level;
    if (entry < 0 || entry >= PLS_MODEL_RETRY_ENTRIES)
        return -1;
    offsets[0] = offsets[1] = offsets[2] = offsets[3] = 0;
    for (level = 1; level <= QLC_LEVELS; level++) {
        int k = level - 1, value = qlc_offset_at((double)QLC_EOL_SHIFT * entry / QLC_RETRY_EOL_ENTRY, level);
        offsets[k >> 2] |= (uint32_t)(value & 0xFF) << (8 * (k & 3));
    }
    return PLS_MODEL_QLC_RETRY_CLASS;
}

/* Bin probabilities of a QLC soft read at the valleys of a shift, from the state distributions with
 * the read noise added to each state's spread, every page type pooled. Between two neighbouring
 * thresholds of a page the bin is constant, so each state's share of a bin is a sum of normal
 * intervals. */
static double normal_below(double x)
{
    return 0.5 * erfc(-x / sqrt(2.0));
}

void pls_qlc_soft_channel(int shift, int noise_percent, int soft_delta, double *raw_ber, double llr[8])
{
    double mean[QLC_STATES], sigma[QLC_STATES], noise_scale = noise_percent / 100.0;
    double share[2][8], errors = 0.0;
    int type, k, b;
    qlc_states((double)shift, noise_scale, mean, sigma);
    memset(share, 0, sizeof share);
    for (type = 0; type < 4; type++) {
        const int *levels = qlc_page_levels[type];
        int count = qlc_page_level_count[type];
        double edge[QLC_LEVELS * PLS_MODEL_SENSES + 2];
        int edges = 0, i, j, s;
        edge[edges++] = -1e9;
        for (i = 0; i < count; i++)
            for (s = 0; s < PLS_MODEL_SENSES; s++)
                edge[edges++] = qlc_level_voltage(levels[i]) +
                                pls_sense_offset(s, qlc_offset_at(shift, levels[i]), soft_delta);
        edge[edges++] = 1e9;
        for (i = 1; i < edges; i++)
            for (j = i; j > 0 && edge[j] < edge[j - 1]; j--) {
                double t = edge[j];
                edge[j] = edge[j - 1];
                edge[j - 1] = t;
            }
        for (i = 0; i + 1 < edges; i++) {
            double centre = 0.5 * (edge[i] + edge[i + 1]);
            int bin = 0, centre_bit;
            if (edge[i + 1] - edge[i] <= 0.0)
                continue;
            for (s = 0; s < PLS_MODEL_SENSES; s++) {
                int crossed = 0, l;
                for (l = 0; l < count; l++)
                    crossed += centre >= qlc_level_voltage(levels[l]) +
                                             pls_sense_offset(s, qlc_offset_at(shift, levels[l]), soft_delta);
                bin += !(crossed & 1);
            }
            {
                int crossed = 0, l;
                for (l = 0; l < count; l++)
                    crossed += centre >= qlc_level_voltage(levels[l]) + qlc_offset_at(shift, levels[l]);
                centre_bit = !(crossed & 1);
            }
            for (k = 0; k < QLC_STATES; k++) {
                double spread = sqrt(sigma[k] * sigma[k] + READ_NOISE * READ_NOISE * noise_scale * noise_scale);
                double p = normal_below((edge[i + 1] - mean[k]) / spread) - normal_below((edge[i] - mean[k]) / spread);
                share[qlc_state_bits[k][type]][bin] += p;
                if (centre_bit != qlc_state_bits[k][type])
                    errors += p;
            }
        }
    }
    for (b = 0; b < 8; b++)
        llr[b] = log((share[0][b] + 1e-300) / (share[1][b] + 1e-300));
    *raw_ber = errors / (4.0 * QLC_STATES);
}

static double gauss_from_hash(uint64_t h)
{
    double u = ((double)(h >> 40) + 0.5) / 16777216.0;
    double v = ((double)(h & 0xFFFFFF) + 0.5) / 16777216.0;
    return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

static int8_t offset_field(const uint32_t *offsets, int level)
{
    int k = level - 1;
    return (int8_t)(offsets[k >> 2] >> (8 * (k & 3)));
}

/* The cell voltage is fixed by the location, the read noise by the location,
 * the effective offsets and the sense, so every read can be repeated exactly.
 * The cells follow the block's own mode, and the levels and page grouping the
 * read's mode, so a read in the other mode senses the programmed cells at
 * levels meant for another state layout. A 2 KiB read senses the first 73
 * columns of the location's cells. */
int pls_nand_read_format(int out_h, int die, int block, int page, int cw_index, const uint32_t *offsets, int sense,
                         int soft_delta, int mode, int format)
{
    const pls_code *code = pls_code_of(format);
    pls_word *out = pls_model_word(out_h);
    const pls_word *data[4];
    double threshold[QLC_LEVELS + 1], mean[QLC_STATES], sigma[QLC_STATES];
    uint64_t cell_seed, noise_seed;
    int wordline, type, t, k, c, j, any = 0, shift, noise, programmed, programmed_pages, read_levels;
    int level_count, state_of_code[QLC_STATES];
    const int *levels;
    double noise_scale;
    if (!out || die < 0 || die >= PLS_MODEL_DIES || block < 0 || page < 0 || cw_index < 0 || sense < 0 ||
        sense >= PLS_MODEL_SENSES || mode < 0 || mode > 1 || format < 0 || format > 1)
        return -1;
    pls_model_set_word_format(out_h, format);
    condition_of(die, block, &shift, &noise, &programmed);
    noise_scale = noise / 100.0;

    /* page grouping and levels of the read */
    wordline = page / (mode ? 4 : 3);
    type = page % (mode ? 4 : 3);
    levels = mode ? qlc_page_levels[type] : page_levels[type];
    level_count = mode ? qlc_page_level_count[type] : page_level_count[type];
    read_levels = mode ? QLC_LEVELS : 7;

    /* cells of the wordline as programmed */
    programmed_pages = programmed ? 4 : 3;
    for (k = 0; k < QLC_STATES; k++)
        state_of_code[qlc_state_bits[k][0] << 3 | qlc_state_bits[k][1] << 2 | qlc_state_bits[k][2] << 1 |
                      qlc_state_bits[k][3]] = k;
    for (t = 0; t < programmed_pages; t++) {
        page_slot *slot = page_find(location_key(die, block, wordline * programmed_pages + t, cw_index), 0);
        data[t] = slot ? slot->data : NULL;
        any |= data[t] != NULL;
    }
    if (programmed) {
        qlc_states(shift, noise_scale, mean, sigma);
    } else {
        mean[0] = ERASED_MEAN;
        sigma[0] = ERASED_SIGMA * noise_scale;
        for (k = 1; k < STATES; k++) {
            double fraction = (double)shift * k / 7.0;
            mean[k] = STATE_PITCH * k - fraction;
            sigma[k] = STATE_SIGMA * (1.0 + WIDENING * fraction) * noise_scale;
        }
    }

    noise_seed = pls_hash64(location_key(die, block, page, cw_index) ^ 0x5151ull) ^ (uint64_t)sense;
    for (k = 1; k <= read_levels; k++) {
        int effective = pls_sense_offset(sense, offset_field(offsets, k), soft_delta);
        threshold[k] = (mode ? qlc_level_voltage(k) : level_voltage(k)) + effective;
        noise_seed = pls_hash64(noise_seed ^ (uint64_t)(effective & 0xFF) ^ ((uint64_t)k << 8));
    }
    cell_seed = pls_hash64(location_key(die, block, wordline * programmed_pages, cw_index) ^ 0xce11ull);
    memset(out, 0, sizeof *out);
    for (c = 0; c < code->cols; c++)
        for (j = 0; j < code->z; j++) {
            uint64_t cell = pls_hash64(cell_seed + (uint64_t)(c * PLS_ZMAX + j));
            int state = 0, crossed = 0;
            double voltage;
            if (any) {
                int bits[4];
                for (t = 0; t < programmed_pages; t++)
                    bits[t] = data[t] ? pls_word_bit(data[t], c, j)
                                      : (int)((pls_hash64(cell ^ 0xb175ull) >> (programmed ? 60 + t : 61 + t)) & 1u);
                if (programmed) {
                    state = state_of_code[bits[0] << 3 | bits[1] << 2 | bits[2] << 1 | bits[3]];
                } else {
                    for (state = 0; state < STATES; state++)
                        if (state_bits[state][0] == bits[0] && state_bits[state][1] == bits[1] &&
                            state_bits[state][2] == bits[2])
                            break;
                }
            }
            voltage = mean[state] + sigma[state] * gauss_from_hash(cell) +
                      READ_NOISE * noise_scale * gauss_from_hash(pls_hash64(noise_seed + (uint64_t)(c * PLS_ZMAX + j)));
            for (k = 0; k < level_count; k++)
                crossed += voltage >= threshold[levels[k]];
            if (!(crossed & 1))
                out->col[c][j >> 6] |= 1ull << (j & 63);
        }
    return 0;
}

int pls_nand_read_mode(int out_h, int die, int block, int page, int cw_index, const uint32_t *offsets, int sense,
                       int soft_delta, int mode)
{
    return pls_nand_read_format(out_h, die, block, page, cw_index, offsets, sense, soft_delta, mode, PLS_FMT_4K);
}

int pls_nand_read(int out_h, int die, int block, int page, int cw_index, const uint32_t *offsets, int sense,
                  int soft_delta)
{
    uint32_t levels[4];
    levels[0] = offsets[0];
    levels[1] = offsets[1];
    levels[2] = 0;
    levels[3] = 0;
    return pls_nand_read_mode(out_h, die, block, page, cw_index, levels, sense, soft_delta, 0);
}
