#include <string.h>

#include "pls_model_internal.h"

pls_word *pls_model_word(int h);
pls_binset *pls_model_bins(int b);
int pls_model_word_format(int h);
void pls_model_set_word_format(int h, int format);
int pls_model_bins_format(int b);

/* DEFAULTS */
const int pls_bf_default_config[PLS_BF_CFG_FIELDS] = {
    1,        /* BF_ENABLE */
    431,      /* BF_WEIGHT_LIMIT */
    8,        /* BF_MAX_ITER */
    0x6DB6DC, /* weight 4: 4 3 3 3 3 3 3 3 */
    0x6DB6DB, /* weight 3: 3 3 3 3 3 3 3 3 */
    0x499493, /* weight 2: 3 2 2 2 1 3 2 2 */
};

/* Threshold of a column weight in iteration i (from 1), from its row of eight, repeated. */
int pls_bf_threshold(const int bf[PLS_BF_CFG_FIELDS], int weight, int iteration)
{
    int field = weight >= 4 ? PLS_BF_CFG_THRESHOLD_W4 : weight == 3 ? PLS_BF_CFG_THRESHOLD_W3 : PLS_BF_CFG_THRESHOLD_W2;
    return (bf[field] >> (3 * ((iteration - 1) & 7))) & 7;
}

int pls_bf_iteration_limit(const int bf[PLS_BF_CFG_FIELDS])
{
    int limit = bf[PLS_BF_CFG_MAX_ITER] & 31;
    return limit == 0 ? 1 : limit;
}

/* ENERGY AND COMPARE
 * Counts the unsatisfied checks of every bit of one column, plus its channel disagreement, in
 * three bit planes, and returns the bits whose count is at least the threshold. */
static void column_flips(const pls_code *code, int col, const uint64_t syndrome[PLS_MODEL_ROWS][PLS_WORDS_MAX],
                         const uint64_t *decision, const uint64_t *channel, int threshold, uint64_t *flips)
{
    uint64_t count0[PLS_WORDS_MAX], count1[PLS_WORDS_MAX], count2[PLS_WORDS_MAX], unsatisfied[PLS_WORDS_MAX];
    int k, i, b;
    for (i = 0; i < code->words; i++) {
        count0[i] = decision[i] ^ channel[i];
        count1[i] = 0;
        count2[i] = 0;
    }
    for (k = 0; k < code->col_weight[col]; k++) {
        int shift = code->col_shift[col][k];
        pls_rotate(code, syndrome[code->col_row[col][k]], shift ? code->z - shift : 0, unsatisfied);
        for (i = 0; i < code->words; i++) {
            uint64_t carry = count0[i] & unsatisfied[i], carry2 = count1[i] & carry;
            count0[i] ^= unsatisfied[i];
            count1[i] ^= carry;
            count2[i] |= carry2;
        }
    }
    for (i = 0; i < code->words; i++) {
        uint64_t planes[3] = {count0[i], count1[i], count2[i]}, greater = 0, equal = ~0ull;
        if (threshold > 7) {
            flips[i] = 0;
            continue;
        }
        for (b = 2; b >= 0; b--) {
            if ((threshold >> b) & 1) {
                equal &= planes[b];
            } else {
                greater |= equal & planes[b];
                equal &= ~planes[b];
            }
        }
        flips[i] = greater | equal;
    }
}

/* COMMIT: decisions and syndrome rows in one step */
static void commit_column(const pls_code *code, int col, const uint64_t *flips, pls_word *decision,
                          uint64_t syndrome[PLS_MODEL_ROWS][PLS_WORDS_MAX])
{
    uint64_t aligned[PLS_WORDS_MAX];
    int k, i;
    for (i = 0; i < code->words; i++)
        decision->col[col][i] ^= flips[i];
    for (k = 0; k < code->col_weight[col]; k++) {
        pls_rotate(code, flips, code->col_shift[col][k], aligned);
        for (i = 0; i < code->words; i++)
            syndrome[code->col_row[col][k]][i] ^= aligned[i];
    }
}

static int syndrome_zero(const pls_code *code, const uint64_t syndrome[PLS_MODEL_ROWS][PLS_WORDS_MAX])
{
    uint64_t any = 0;
    int r, i;
    for (r = 0; r < code->rows; r++)
        for (i = 0; i < code->words; i++)
            any |= syndrome[r][i];
    return any == 0;
}

/* ENGINE
 * With G groups (37 for 4 KiB, 21 for 2 KiB) and L load cycles (73 or 41), group n of the decode
 * (iteration n / G + 1, group g = n mod G) issues in cycle L + 4 + n and commits at the end of
 * cycle L + 8 + n, so it reads the syndrome with the commits of groups up to n - 5 and without
 * those of n - 4 to n - 1. */
typedef struct {
    int cols;
    int col[PLS_BF_GROUP_COLS];
    uint64_t flips[PLS_BF_GROUP_COLS][PLS_WORDS_MAX];
} pending_group;

void pls_bf_run(const pls_code *code, const pls_word *hard, const int bf[PLS_BF_CFG_FIELDS], pls_word *decision,
                pls_bf_result *result, pls_bf_trace *trace)
{
    uint64_t syndrome[PLS_MODEL_ROWS][PLS_WORDS_MAX];
    pending_group pending[PLS_BF_DEPTH];
    const int limit = pls_bf_iteration_limit(bf), groups = code->bf_groups;
    const int iteration_start = code->bf_load_cycles + PLS_BF_DEPTH - 1;
    int n, iteration = 0, converged;

    /* load pass */
    memset(pending, 0, sizeof pending);
    *decision = *hard;
    pls_word_syndrome(code, hard, syndrome);
    memset(result, 0, sizeof *result);
    if (trace)
        trace->count = 0;
    converged = syndrome_zero(code, syndrome);

    for (n = 0; !converged && iteration < limit; n++) {
        const int group = n % groups, cycle = iteration_start + n;
        pending_group *slot = &pending[n % PLS_BF_DEPTH];
        int c, k;

        /* commit of group n - 5, then the boundary test after the last group of an iteration */
        if (n >= PLS_BF_DEPTH) {
            const int done = n - PLS_BF_DEPTH;
            for (k = 0; k < slot->cols; k++) {
                int ones = 0, i;
                for (i = 0; i < code->words; i++)
                    ones += __builtin_popcountll(slot->flips[k][i]);
                if (!ones)
                    continue;
                commit_column(code, slot->col[k], slot->flips[k], decision, syndrome);
                result->flips += ones;
                if (trace && trace->count < PLS_BF_TRACE_MAX) {
                    pls_bf_event *event = &trace->event[trace->count++];
                    event->iteration = done / groups + 1;
                    event->col = slot->col[k];
                    event->cycle = cycle - 1;
                    memcpy(event->flips, slot->flips[k], sizeof event->flips);
                }
            }
            if (done % groups == groups - 1) {
                iteration = done / groups + 1;
                converged = syndrome_zero(code, syndrome);
                if (converged || iteration == limit)
                    break;
            }
        }

        /* issue group n */
        slot->cols = code->bf_group_cols[group];
        for (k = 0; k < slot->cols; k++) {
            c = code->bf_group[group][k];
            column_flips(code, c, syndrome, decision->col[c], hard->col[c],
                         pls_bf_threshold(bf, code->col_weight[c], n / groups + 1), slot->flips[k]);
            slot->col[k] = c;
        }
    }

    result->iterations = iteration;
    result->converged = converged;
    result->cycles = iteration == 0 ? iteration_start + 1 : iteration_start + groups * iteration + PLS_BF_DEPTH;
}

/* DISPATCH */
int pls_bf_eligible(const pls_code *code, const pls_decode_settings *settings, int kind, int member, int ingest_weight)
{
    int limit = settings->bf[PLS_BF_CFG_WEIGHT_LIMIT] & 0xFFFF;
    if (code->format == PLS_FMT_2K)
        limit >>= 1;
    return kind == PLS_READ_HARD && !member && (settings->bf[PLS_BF_CFG_ENABLE] & 1) && ingest_weight <= limit;
}

static int release_check(const pls_code *code, const pls_word *w)
{
    return pls_word_syndrome(code, w, NULL) == 0 && pls_word_crc_pass(code, w);
}

void pls_request_run(const pls_code *code, const pls_binset *b, int kind, int member, int ingest_weight,
                     const pls_decode_settings *settings, pls_word *out, pls_request_result *result)
{
    memset(result, 0, sizeof *result);
    if (pls_bf_eligible(code, settings, kind, member, ingest_weight)) {
        pls_bf_run(code, &b->sense[0], settings->bf, out, &result->bf, NULL);
        if (result->bf.converged && release_check(code, out)) {
            result->engine = PLS_ENGINE_BF;
            result->outcome = PLS_OUTCOME_DECODED;
            result->corrected = pls_word_diff(code, out, &b->sense[0]);
            return;
        }
        result->fallback = result->bf.converged ? PLS_FALLBACK_CHECK_FAIL : PLS_FALLBACK_NOT_CONVERGED;
    }

    /* min-sum with the settings of the request */
    pls_decode_fixed(code, b, &settings->minsum, out, &result->minsum);
    result->engine = PLS_ENGINE_CORE;
    if (result->minsum.stop_reason != PLS_STOP_CONVERGED) {
        result->outcome = PLS_OUTCOME_NOT_CONVERGED;
    } else if (!release_check(code, out)) {
        result->outcome = PLS_OUTCOME_RELEASE_FAIL;
    } else {
        result->outcome = PLS_OUTCOME_DECODED;
        result->corrected = result->minsum.flipped;
    }
}

/* API */
static pls_bf_trace last_trace;

#define REQUEST_HANDLES 256

static pls_decode_settings request_pool[REQUEST_HANDLES];
static int request_used[REQUEST_HANDLES];

int pls_bf_default(int field)
{
    if (field < 0 || field >= PLS_BF_CFG_FIELDS)
        return -1;
    return pls_bf_default_config[field];
}

int pls_bf_decode(int h, int out_h, int max_iter, int threshold_w4, int threshold_w3, int threshold_w2, int *iterations,
                  int *converged, int *cycles)
{
    pls_word *hard = pls_model_word(h), *out = pls_model_word(out_h);
    pls_word result_word;
    pls_bf_result result;
    int bf[PLS_BF_CFG_FIELDS];
    if (!hard || !out)
        return -1;
    memcpy(bf, pls_bf_default_config, sizeof bf);
    bf[PLS_BF_CFG_MAX_ITER] = max_iter;
    bf[PLS_BF_CFG_THRESHOLD_W4] = threshold_w4;
    bf[PLS_BF_CFG_THRESHOLD_W3] = threshold_w3;
    bf[PLS_BF_CFG_THRESHOLD_W2] = threshold_w2;
    pls_bf_run(pls_code_of(pls_model_word_format(h)), hard, bf, &result_word, &result, &last_trace);
    pls_model_set_word_format(out_h, pls_model_word_format(h));
    *out = result_word;
    *iterations = result.iterations;
    *converged = result.converged;
    *cycles = result.cycles;
    return 0;
}

int pls_bf_trace_count(void)
{
    return last_trace.count;
}

int pls_bf_trace_get(int index, int *iteration, int *col, int *cycle, uint32_t *bits)
{
    const pls_bf_event *event;
    int i;
    if (index < 0 || index >= last_trace.count)
        return -1;
    event = &last_trace.event[index];
    *iteration = event->iteration;
    *col = event->col;
    *cycle = event->cycle;
    for (i = 0; i < PLS_MODEL_COL_WORDS; i++)
        bits[i] = (uint32_t)(event->flips[i >> 1] >> (32 * (i & 1)));
    return 0;
}

int pls_request_sample(int table_index)
{
    int r;
    if (table_index < 0 || table_index > 3)
        return -1;
    for (r = 0; r < REQUEST_HANDLES; r++)
        if (!request_used[r]) {
            request_used[r] = 1;
            pls_settings_sample(&request_pool[r], table_index);
            return r;
        }
    return -1;
}

static pls_decode_settings *request_of(int r)
{
    return r >= 0 && r < REQUEST_HANDLES && request_used[r] ? &request_pool[r] : NULL;
}

int pls_request_get(int r, int field)
{
    const pls_decode_settings *settings = request_of(r);
    if (!settings)
        return -1;
    switch (field) {
    case PLS_CFG_MAX_ITER:
        return settings->minsum.max_iter;
    case PLS_CFG_STALL_ITERS:
        return settings->minsum.stall_iters;
    case PLS_CFG_OFFSET:
        return settings->minsum.offset;
    default:
        return -1;
    }
}

int pls_request_get_bf(int r, int field)
{
    const pls_decode_settings *settings = request_of(r);
    if (!settings || field < 0 || field >= PLS_BF_CFG_FIELDS)
        return -1;
    return settings->bf[field];
}

void pls_request_free(int r)
{
    if (request_of(r))
        request_used[r] = 0;
}

void pls_request_clear(void)
{
    memset(request_used, 0, sizeof request_used);
}

int pls_request_decode(int r, int b, int out_h, int kind, int member, int ingest_weight, int *engine, int *fallback,
                       int *bf_iterations, int *bf_cycles, int *layers, int *stop_reason, int *outcome, int *corrected)
{
    const pls_decode_settings *settings = request_of(r);
    pls_binset *bins = pls_model_bins(b);
    pls_word *out = pls_model_word(out_h);
    pls_request_result result;
    if (!settings || !bins || !out)
        return -1;
    pls_model_set_word_format(out_h, pls_model_bins_format(b));
    pls_request_run(pls_code_of(pls_model_bins_format(b)), bins, kind, member, ingest_weight, settings, out, &result);
    *engine = result.engine;
    *fallback = result.fallback;
    *bf_iterations = result.bf.iterations;
    *bf_cycles = result.bf.cycles;
    *layers = result.minsum.layers;
    *stop_reason = result.minsum.stop_reason;
    *outcome = result.outcome;
    *corrected = result.corrected;
    return 0;
}
