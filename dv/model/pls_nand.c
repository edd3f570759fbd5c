#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "pls_model_internal.h"

pls_word *pls_model_word(int h);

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

/* A block's own setting wins over the die's, unset fields fall back to the die, then to nominal. */
static void condition_of(int die, int block, int *shift, int *noise)
{
    int i;
    *shift = 0;
    *noise = 100;
    for (i = 0; i < retention_count; i++)
        if (retention[i].die == die && retention[i].block < 0) {
            if (retention[i].shift >= 0)
                *shift = retention[i].shift;
            if (retention[i].noise >= 0)
                *noise = retention[i].noise;
        }
    for (i = 0; i < retention_count; i++)
        if (retention[i].die == die && retention[i].block == block) {
            if (retention[i].shift >= 0)
                *shift = retention[i].shift;
            if (retention[i].noise >= 0)
                *noise = retention[i].noise;
        }
}

static int retention_of(int die, int block)
{
    int shift, noise;
    condition_of(die, block, &shift, &noise);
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
 * the effective offsets and the sense, so every read can be repeated exactly. */
int pls_nand_read(int out_h, int die, int block, int page, int cw_index, const uint32_t *offsets, int sense,
                  int soft_delta)
{
    const pls_code *code = &pls_code_active;
    pls_word *out = pls_model_word(out_h);
    const pls_word *data[3];
    double threshold[8], mean[STATES], sigma[STATES];
    uint64_t cell_seed, noise_seed;
    int wordline, type, t, k, c, j, any = 0, shift, noise;
    double noise_scale;
    if (!out || die < 0 || die >= PLS_MODEL_DIES || block < 0 || page < 0 || cw_index < 0 || sense < 0 ||
        sense >= PLS_MODEL_SENSES)
        return -1;
    wordline = page / 3;
    type = page % 3;
    for (t = 0; t < 3; t++) {
        page_slot *slot = page_find(location_key(die, block, wordline * 3 + t, cw_index), 0);
        data[t] = slot ? slot->data : NULL;
        any |= data[t] != NULL;
    }
    condition_of(die, block, &shift, &noise);
    noise_scale = noise / 100.0;
    mean[0] = ERASED_MEAN;
    sigma[0] = ERASED_SIGMA * noise_scale;
    for (k = 1; k < STATES; k++) {
        double fraction = (double)shift * k / 7.0;
        mean[k] = STATE_PITCH * k - fraction;
        sigma[k] = STATE_SIGMA * (1.0 + WIDENING * fraction) * noise_scale;
    }
    noise_seed = pls_hash64(location_key(die, block, page, cw_index) ^ 0x5151ull) ^ (uint64_t)sense;
    for (k = 1; k <= 7; k++) {
        int effective = pls_sense_offset(sense, offset_field(offsets, k), soft_delta);
        threshold[k] = level_voltage(k) + effective;
        noise_seed = pls_hash64(noise_seed ^ (uint64_t)(effective & 0xFF) ^ ((uint64_t)k << 8));
    }
    cell_seed = pls_hash64(location_key(die, block, wordline * 3, cw_index) ^ 0xce11ull);
    memset(out, 0, sizeof *out);
    for (c = 0; c < PLS_MODEL_COLS; c++)
        for (j = 0; j < code->z; j++) {
            uint64_t cell = pls_hash64(cell_seed + (uint64_t)(c * PLS_ZMAX + j));
            int state = 0, crossed = 0;
            double voltage;
            if (any) {
                int bits[3];
                for (t = 0; t < 3; t++)
                    bits[t] = data[t] ? pls_word_bit(data[t], c, j) : (int)((pls_hash64(cell ^ 0xb175ull) >> (61 + t)) & 1u);
                for (state = 0; state < STATES; state++)
                    if (state_bits[state][0] == bits[0] && state_bits[state][1] == bits[1] &&
                        state_bits[state][2] == bits[2])
                        break;
            }
            voltage = mean[state] + sigma[state] * gauss_from_hash(cell) +
                      READ_NOISE * noise_scale * gauss_from_hash(pls_hash64(noise_seed + (uint64_t)(c * PLS_ZMAX + j)));
            for (k = 0; k < page_level_count[type]; k++)
                crossed += voltage >= threshold[page_levels[type][k]];
            if (!(crossed & 1))
                out->col[c][j >> 6] |= 1ull << (j & 63);
        }
    return 0;
}
