#include <stdlib.h>
#include <string.h>

#include "pls_code_table.h"
#include "pls_model_internal.h"

#define APP_MAX 63
#define MAG_MAX 31

/* WORKSPACES, one per thread */
typedef struct {
    int8_t app[PLS_MODEL_COLS][PLS_ZMAX];
    uint8_t sign[PLS_SCHED_LEN * 2][PLS_ZMAX];
    uint8_t min1[PLS_MODEL_ROWS][PLS_ZMAX];
    uint8_t min2[PLS_MODEL_ROWS][PLS_ZMAX];
    uint8_t index[PLS_MODEL_ROWS][PLS_ZMAX];
    int8_t q[PLS_LAYER_EDGES_MAX][PLS_ZMAX];
    uint8_t hd_read[PLS_LAYER_EDGES_MAX][PLS_ZMAX];
} fixed_workspace;

typedef struct {
    float app[PLS_MODEL_COLS][PLS_ZMAX];
    uint8_t sign[PLS_SCHED_LEN * 2][PLS_ZMAX];
    float min1[PLS_MODEL_ROWS][PLS_ZMAX];
    float min2[PLS_MODEL_ROWS][PLS_ZMAX];
    uint8_t index[PLS_MODEL_ROWS][PLS_ZMAX];
    float q[PLS_LAYER_EDGES_MAX][PLS_ZMAX];
    uint8_t hd_read[PLS_LAYER_EDGES_MAX][PLS_ZMAX];
} real_workspace;

static __thread fixed_workspace *fixed_space;
static __thread real_workspace *real_space;

static inline int sat7(int x)
{
    return x > APP_MAX ? APP_MAX : (x < -APP_MAX ? -APP_MAX : x);
}

/* STOP RULES */
typedef struct {
    int clean_run;
    int stall_run;
    int weight;
    int previous_weight;
    int max_iter;
    int stall_iters;
    int layers; /* per iteration, and clean layers for a full zero-syndrome pass */
} stop_state;

static void stop_start(stop_state *s, int max_iter, int stall_iters, int layers)
{
    s->clean_run = 0;
    s->stall_run = 0;
    s->weight = 0;
    s->previous_weight = 0;
    s->max_iter = max_iter == 0 ? 1 : max_iter;
    s->stall_iters = stall_iters;
    s->layers = layers;
}

/* Returns the stop reason, or -1 to go on. */
static int stop_check(stop_state *s, int iteration, int layer, int parity_weight, int flipped)
{
    int clean = parity_weight == 0 && !flipped;
    s->clean_run = clean ? s->clean_run + 1 : 0;
    s->weight += parity_weight;
    if (s->clean_run == s->layers)
        return PLS_STOP_CONVERGED;
    if (layer != s->layers - 1)
        return -1;
    if (iteration == s->max_iter)
        return PLS_STOP_MAX_ITER;
    if (iteration >= 2)
        s->stall_run = s->weight == s->previous_weight ? s->stall_run + 1 : 0;
    s->previous_weight = s->weight;
    s->weight = 0;
    if (s->stall_iters != 0 && s->stall_run == s->stall_iters)
        return PLS_STOP_STALL;
    return -1;
}

static void collect_result(const pls_code *code, const pls_binset *b, pls_word *hd, pls_decoder_result *result,
                           int layers, int reason)
{
    result->layers = layers;
    result->stop_reason = reason;
    result->flipped = pls_word_diff(code, hd, &b->sense[0]);
}

/* BIT-EXACT DECODER */
void pls_decode_fixed(const pls_code *code, const pls_binset *b, const pls_decoder_config *config, pls_word *hd,
                      pls_decoder_result *result)
{
    fixed_workspace *w;
    stop_state stop;
    const int z = code->z, offset = config->offset;
    int iteration, layer, layers = 0, reason = -1, c, j;
    if (!fixed_space) {
        fixed_space = (fixed_workspace *)malloc(sizeof *fixed_space);
        if (!fixed_space)
            abort();
    }
    w = fixed_space;
    stop_start(&stop, config->max_iter, config->stall_iters, code->rows);
    for (iteration = 1; reason < 0; iteration++) {
        for (layer = 0; layer < code->rows && reason < 0; layer++) {
            const pls_edge *edges = code->layer_edge[layer];
            const int degree = code->layer_edges[layer];
            uint8_t *min1 = w->min1[layer], *min2 = w->min2[layer], *index = w->index[layer];
            uint8_t new_min1[PLS_ZMAX], new_min2[PLS_ZMAX], new_index[PLS_ZMAX], product[PLS_ZMAX];
            uint8_t parity[PLS_ZMAX];
            int parity_weight = 0, flipped = 0, e;

            /* phase 1 */
            memset(new_min1, MAG_MAX, sizeof new_min1);
            memset(new_min2, MAG_MAX, sizeof new_min2);
            memset(new_index, 0, sizeof new_index);
            memset(product, 0, sizeof product);
            memset(parity, 0, sizeof parity);
            for (e = 0; e < degree; e++) {
                const pls_edge *edge = &edges[e];
                int8_t aligned[PLS_ZMAX];
                const uint8_t *sign = w->sign[edge->sign_index];
                int8_t *q = w->q[e];
                uint8_t *hd_read = w->hd_read[e];
                const int s = edge->shift, pos = edge->pos;
                if (iteration == 1 && edge->init) {
                    for (j = 0; j < z; j++) {
                        int t = j + s;
                        t -= t >= z ? z : 0;
                        aligned[j] = (int8_t)config->llr[b->bin[edge->col][t]];
                    }
                } else {
                    memcpy(aligned, &w->app[edge->col][s], (size_t)(z - s));
                    memcpy(aligned + (z - s), w->app[edge->col], (size_t)s);
                }
                for (j = 0; j < z; j++) {
                    int app = aligned[j], r_old = 0, value, magnitude, negative;
                    if (iteration > 1) {
                        int m = (pos == index[j] ? min2[j] : min1[j]) - offset;
                        m = m < 0 ? 0 : m;
                        r_old = sign[j] ? -m : m;
                    }
                    value = sat7(app - r_old);
                    parity[j] ^= (uint8_t)(app < 0);
                    hd_read[j] = (uint8_t)(app < 0);
                    negative = value < 0;
                    magnitude = negative ? -value : value;
                    magnitude = magnitude > MAG_MAX ? MAG_MAX : magnitude;
                    if (magnitude < new_min1[j]) {
                        new_min2[j] = new_min1[j];
                        new_min1[j] = (uint8_t)magnitude;
                        new_index[j] = (uint8_t)pos;
                    } else if (magnitude < new_min2[j]) {
                        new_min2[j] = (uint8_t)magnitude;
                    }
                    product[j] ^= (uint8_t)negative;
                    q[j] = (int8_t)value;
                }
            }

            /* phase 2 */
            for (e = 0; e < degree; e++) {
                const pls_edge *edge = &edges[e];
                int8_t updated[PLS_ZMAX];
                uint8_t *sign = w->sign[edge->sign_index];
                const int8_t *q = w->q[e];
                const uint8_t *hd_read = w->hd_read[e];
                const int s = edge->shift, pos = edge->pos;
                for (j = 0; j < z; j++) {
                    int m = (pos == new_index[j] ? new_min2[j] : new_min1[j]) - offset;
                    int negative = product[j] ^ (q[j] < 0), value;
                    m = m < 0 ? 0 : m;
                    value = sat7(q[j] + (negative ? -m : m));
                    updated[j] = (int8_t)value;
                    sign[j] = (uint8_t)negative;
                    flipped |= (value < 0) != hd_read[j];
                }
                memcpy(&w->app[edge->col][s], updated, (size_t)(z - s));
                memcpy(w->app[edge->col], updated + (z - s), (size_t)s);
            }
            memcpy(min1, new_min1, (size_t)z);
            memcpy(min2, new_min2, (size_t)z);
            memcpy(index, new_index, (size_t)z);
            for (j = 0; j < z; j++)
                parity_weight += parity[j];
            layers++;
            reason = stop_check(&stop, iteration, layer, parity_weight, flipped);
        }
    }

    /* hard decisions are the APP signs, every column was written in iteration 1 */
    memset(hd, 0, sizeof *hd);
    for (c = 0; c < code->cols; c++)
        for (j = 0; j < z; j++)
            if (w->app[c][j] < 0)
                hd->col[c][j >> 6] |= 1ull << (j & 63);
    collect_result(code, b, hd, result, layers, reason);
}

/* FLOATING-POINT REFERENCE, same schedule and stop rules, no saturation */
void pls_decode_real(const pls_code *code, const pls_binset *b, const double llr[8], int max_iter, int stall_iters,
                     double offset_value, pls_word *hd, pls_decoder_result *result)
{
    real_workspace *w;
    stop_state stop;
    const int z = code->z;
    const float offset = (float)offset_value;
    float table[8];
    int iteration, layer, layers = 0, reason = -1, c, j;
    if (!real_space) {
        real_space = (real_workspace *)malloc(sizeof *real_space);
        if (!real_space)
            abort();
    }
    w = real_space;
    for (j = 0; j < 8; j++)
        table[j] = (float)llr[j];
    stop_start(&stop, max_iter, stall_iters, code->rows);
    for (iteration = 1; reason < 0; iteration++) {
        for (layer = 0; layer < code->rows && reason < 0; layer++) {
            const pls_edge *edges = code->layer_edge[layer];
            const int degree = code->layer_edges[layer];
            float *min1 = w->min1[layer], *min2 = w->min2[layer];
            uint8_t *index = w->index[layer];
            float new_min1[PLS_ZMAX], new_min2[PLS_ZMAX];
            uint8_t new_index[PLS_ZMAX], product[PLS_ZMAX], parity[PLS_ZMAX];
            int parity_weight = 0, flipped = 0, e;

            for (j = 0; j < z; j++) {
                new_min1[j] = 1e30f;
                new_min2[j] = 1e30f;
            }
            memset(new_index, 0, sizeof new_index);
            memset(product, 0, sizeof product);
            memset(parity, 0, sizeof parity);
            for (e = 0; e < degree; e++) {
                const pls_edge *edge = &edges[e];
                float aligned[PLS_ZMAX];
                const uint8_t *sign = w->sign[edge->sign_index];
                float *q = w->q[e];
                uint8_t *hd_read = w->hd_read[e];
                const int s = edge->shift, pos = edge->pos;
                for (j = 0; j < z; j++) {
                    int t = j + s;
                    t -= t >= z ? z : 0;
                    aligned[j] = (iteration == 1 && edge->init) ? table[b->bin[edge->col][t]] : w->app[edge->col][t];
                }
                for (j = 0; j < z; j++) {
                    float app = aligned[j], r_old = 0.0f, value, magnitude;
                    if (iteration > 1) {
                        float m = (pos == index[j] ? min2[j] : min1[j]) - offset;
                        m = m < 0.0f ? 0.0f : m;
                        r_old = sign[j] ? -m : m;
                    }
                    value = app - r_old;
                    parity[j] ^= (uint8_t)(app < 0.0f);
                    hd_read[j] = (uint8_t)(app < 0.0f);
                    magnitude = value < 0.0f ? -value : value;
                    if (magnitude < new_min1[j]) {
                        new_min2[j] = new_min1[j];
                        new_min1[j] = magnitude;
                        new_index[j] = (uint8_t)pos;
                    } else if (magnitude < new_min2[j]) {
                        new_min2[j] = magnitude;
                    }
                    product[j] ^= (uint8_t)(value < 0.0f);
                    q[j] = value;
                }
            }
            for (e = 0; e < degree; e++) {
                const pls_edge *edge = &edges[e];
                uint8_t *sign = w->sign[edge->sign_index];
                const float *q = w->q[e];
                const uint8_t *hd_read = w->hd_read[e];
                const int s = edge->shift, pos = edge->pos;
                for (j = 0; j < z; j++) {
                    float m = (pos == new_index[j] ? new_min2[j] : new_min1[j]) - offset, value;
                    int negative = product[j] ^ (q[j] < 0.0f), t = j + s;
                    m = m < 0.0f ? 0.0f : m;
                    value = q[j] + (negative ? -m : m);
                    t -= t >= z ? z : 0;
                    w->app[edge->col][t] = value;
                    sign[j] = (uint8_t)negative;
                    flipped |= (value < 0.0f) != hd_read[j];
                }
            }
            memcpy(min1, new_min1, sizeof(float) * (size_t)z);
            memcpy(min2, new_min2, sizeof(float) * (size_t)z);
            memcpy(index, new_index, (size_t)z);
            for (j = 0; j < z; j++)
                parity_weight += parity[j];
            layers++;
            reason = stop_check(&stop, iteration, layer, parity_weight, flipped);
        }
    }
    memset(hd, 0, sizeof *hd);
    for (c = 0; c < code->cols; c++)
        for (j = 0; j < z; j++)
            if (w->app[c][j] < 0.0f)
                hd->col[c][j >> 6] |= 1ull << (j & 63);
    collect_result(code, b, hd, result, layers, reason);
}
