#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pls_code_table.h"
#include "pls_model.h"

static int passed;
static int failed;

static void report(const char *name, int ok, const char *detail)
{
    printf("%-62s %s%s%s\n", name, ok ? "PASS" : "FAIL", detail[0] ? "  " : "", detail);
    if (ok)
        passed++;
    else
        failed++;
}

/* REFERENCE ENGINE
 * One bit per byte, the syndrome summed check by check from the code table, and the pipeline
 * kept as a list of groups with the cycle of their commit. depth 5 is the engine, depth 1
 * commits every group before the next one reads. */
#define MAX_Z 256

typedef struct {
    int iteration;
    int col;
    int cycle;
    uint8_t bit[MAX_Z];
} ref_event;

typedef struct {
    int z;
    int format;
    int depth;
    int max_iter;
    int threshold[3]; /* column weight 4, 3, 2 */
    int keep_in_flight; /* commit the groups in flight at the stop, which the engine never does */
    uint8_t channel[PLS_COLS][MAX_Z];
    uint8_t decision[PLS_COLS][MAX_Z];
    uint8_t syndrome[PLS_ROWS][MAX_Z];
    int iterations;
    int converged;
    int cycles;
    int events;
    ref_event event[4096];
} ref_engine;

typedef struct {
    int valid;
    int iteration;
    int group;
    int commit_cycle;
    uint8_t flip[4][MAX_Z];
} ref_group;

/* Group g takes the columns at addresses 2g and 2g + 1 of banks A and B. A 2 KiB column sits at
 * the bank and address of the 4 KiB column of its index, so its groups come from the same map. */
static int group_count[37], group_col[37][4], group_of[PLS_COLS];
static int group_count_2k[37], group_col_2k[37][4];
static int groups_2k, load_done_2k;

static void build_groups(void)
{
    int c, highest = 0;
    for (c = 0; c < PLS_COLS; c++) {
        int g = pls_tab_col_addr[c] / 2;
        group_of[c] = g;
        group_col[g][group_count[g]++] = c;
    }
    for (c = 0; c < PLS_COLS_2K; c++) {
        int g = pls_tab_col_addr[c] / 2;
        group_col_2k[g][group_count_2k[g]++] = c;
        highest = pls_tab_col_addr[c] > highest ? pls_tab_col_addr[c] : highest;
    }
    groups_2k = highest / 2 + 1;
    load_done_2k = highest + 1 + 4;
}

/* TABLE OF THE ENGINE'S FORMAT */
static int ref_cols(const ref_engine *e)
{
    return e->format ? PLS_COLS_2K : PLS_COLS;
}

static int ref_rows(const ref_engine *e)
{
    return e->format ? PLS_ROWS_2K : PLS_ROWS;
}

static int ref_groups(const ref_engine *e)
{
    return e->format ? groups_2k : 37;
}

/* the cycle after the last load commit, 73 load cycles and four more for 4 KiB */
static int ref_load_done(const ref_engine *e)
{
    return e->format ? load_done_2k : 77;
}

static int ref_group_count(const ref_engine *e, int g)
{
    return e->format ? group_count_2k[g] : group_count[g];
}

static int ref_group_col(const ref_engine *e, int g, int p)
{
    return e->format ? group_col_2k[g][p] : group_col[g][p];
}

static int ref_weight(const ref_engine *e, int col)
{
    return e->format ? pls_tab_col_weight_2k[col] : pls_tab_col_weight[col];
}

static int ref_row(const ref_engine *e, int col, int k)
{
    return e->format ? pls_tab_col_row_2k[col * 4 + k] : pls_tab_col_row[col * 4 + k];
}

static int ref_shift(const ref_engine *e, int col, int k)
{
    if (e->format)
        return e->z == 256 ? pls_tab_col_shift256_2k[col * 4 + k] : pls_tab_col_shift64_2k[col * 4 + k];
    return e->z == 256 ? pls_tab_col_shift256[col * 4 + k] : pls_tab_col_shift64[col * 4 + k];
}

static int ref_threshold(const ref_engine *e, int col, int iteration)
{
    int weight = ref_weight(e, col);
    int packed = e->threshold[weight == 4 ? 0 : weight == 3 ? 1 : 2];
    return (packed >> (3 * ((iteration - 1) % 8))) & 7;
}

static void ref_load(ref_engine *e, int h)
{
    int c, t, k;
    memset(e->syndrome, 0, sizeof e->syndrome);
    for (c = 0; c < ref_cols(e); c++)
        for (t = 0; t < e->z; t++) {
            e->channel[c][t] = (uint8_t)pls_cw_get_bit(h, c, t);
            e->decision[c][t] = e->channel[c][t];
            for (k = 0; k < ref_weight(e, c); k++)
                e->syndrome[ref_row(e, c, k)][(t - ref_shift(e, c, k) + e->z) % e->z] ^= e->channel[c][t];
        }
}

static int ref_syndrome_zero(const ref_engine *e)
{
    int r, j;
    for (r = 0; r < ref_rows(e); r++)
        for (j = 0; j < e->z; j++)
            if (e->syndrome[r][j])
                return 0;
    return 1;
}

static void ref_commit(ref_engine *e, ref_group *g, int cycle)
{
    int p, t, k;
    for (p = 0; p < ref_group_count(e, g->group); p++) {
        int col = ref_group_col(e, g->group, p), any = 0;
        for (t = 0; t < e->z; t++) {
            if (!g->flip[p][t])
                continue;
            any = 1;
            e->decision[col][t] ^= 1;
            for (k = 0; k < ref_weight(e, col); k++)
                e->syndrome[ref_row(e, col, k)][(t - ref_shift(e, col, k) + e->z) % e->z] ^= 1;
        }
        if (any && e->events < 4096) {
            ref_event *event = &e->event[e->events++];
            event->iteration = g->iteration;
            event->col = col;
            event->cycle = cycle;
            memcpy(event->bit, g->flip[p], sizeof event->bit);
        }
    }
    g->valid = 0;
}

static void ref_run(ref_engine *e, int h)
{
    ref_group flight[8];
    int cycle = ref_load_done(e), n = 0, groups = ref_groups(e), test_due = 1, completed = 0, limit = e->max_iter == 0 ? 1 : e->max_iter, i;
    memset(flight, 0, sizeof flight);
    ref_load(e, h);
    e->events = 0;
    for (;;) {
        ref_group *g;
        int p, t, k;

        /* boundary test on the syndrome after the last commit */
        if (test_due) {
            test_due = 0;
            if (ref_syndrome_zero(e) || completed == limit) {
                e->converged = ref_syndrome_zero(e);
                e->iterations = completed;
                e->cycles = cycle + 1;
                break;
            }
        }

        /* issue group n */
        g = &flight[n % e->depth];
        g->valid = 1;
        g->iteration = n / groups + 1;
        g->group = n % groups;
        g->commit_cycle = cycle + e->depth - 1;
        for (p = 0; p < ref_group_count(e, g->group); p++) {
            int col = ref_group_col(e, g->group, p);
            for (t = 0; t < e->z; t++) {
                int energy = e->decision[col][t] != e->channel[col][t];
                for (k = 0; k < ref_weight(e, col); k++)
                    energy += e->syndrome[ref_row(e, col, k)][(t - ref_shift(e, col, k) + e->z) % e->z];
                g->flip[p][t] = energy >= ref_threshold(e, col, g->iteration);
            }
        }

        /* commit at the end of the cycle */
        for (i = 0; i < e->depth; i++)
            if (flight[i].valid && flight[i].commit_cycle == cycle) {
                if (flight[i].group == groups - 1) {
                    test_due = 1;
                    completed = flight[i].iteration;
                }
                ref_commit(e, &flight[i], cycle);
            }
        cycle++;
        n++;
    }
    if (e->keep_in_flight) {
        int order;
        for (order = 0; order < e->depth; order++)
            for (i = 0; i < e->depth; i++)
                if (flight[i].valid && flight[i].commit_cycle == cycle - 1 + order)
                    ref_commit(e, &flight[i], cycle - 1 + order);
    }
}

static ref_engine *ref_new(int z, int depth, int max_iter, int w4, int w3, int w2)
{
    ref_engine *e = (ref_engine *)calloc(1, sizeof *e);
    if (!e)
        abort();
    e->z = z;
    e->depth = depth;
    e->max_iter = max_iter;
    e->threshold[0] = w4;
    e->threshold[1] = w3;
    e->threshold[2] = w2;
    return e;
}

/* ENGINE UNDER TEST */
typedef struct {
    int iterations;
    int converged;
    int cycles;
} bf_outcome;

static bf_outcome engine_run(int h, int out, int max_iter, int w4, int w3, int w2)
{
    bf_outcome o;
    pls_bf_decode(h, out, max_iter, w4, w3, w2, &o.iterations, &o.converged, &o.cycles);
    return o;
}

static int decisions_match(const ref_engine *e, int out)
{
    int c, t;
    for (c = 0; c < ref_cols(e); c++)
        for (t = 0; t < e->z; t++)
            if (pls_cw_get_bit(out, c, t) != e->decision[c][t])
                return 0;
    return 1;
}

static int trace_matches(const ref_engine *e)
{
    uint32_t bits[PLS_MODEL_COL_WORDS];
    int index, t;
    if (pls_bf_trace_count() != e->events)
        return 0;
    for (index = 0; index < e->events; index++) {
        int iteration, col, cycle;
        const ref_event *event = &e->event[index];
        pls_bf_trace_get(index, &iteration, &col, &cycle, bits);
        if (iteration != event->iteration || col != event->col || cycle != event->cycle)
            return 0;
        for (t = 0; t < MAX_Z; t++)
            if ((int)((bits[t >> 5] >> (t & 31)) & 1u) != (t < e->z ? event->bit[t] : 0))
                return 0;
    }
    return 1;
}

static int same_as_reference(const ref_engine *e, int out, bf_outcome o)
{
    return o.iterations == e->iterations && o.converged == e->converged && o.cycles == e->cycles &&
           decisions_match(e, out) && trace_matches(e);
}

/* One trace event: its iteration, column, commit cycle and exactly the listed bits. */
static int trace_is(int index, int iteration, int col, int cycle, int bit)
{
    uint32_t bits[PLS_MODEL_COL_WORDS];
    int i, it, c, cy, ones = 0;
    if (pls_bf_trace_get(index, &it, &c, &cy, bits) != 0)
        return 0;
    for (i = 0; i < PLS_MODEL_COL_WORDS; i++)
        ones += __builtin_popcount(bits[i]);
    return it == iteration && c == col && cy == cycle && ones == 1 && ((bits[bit >> 5] >> (bit & 31)) & 1u);
}

static int pack(const char *digits)
{
    int k, packed = 0;
    for (k = 0; k < 8; k++)
        packed |= (digits[k] - '0') << (3 * k);
    return packed;
}

static int default_w4, default_w3, default_w2, default_max_iter;

/* Bit (col, t) of check row r: the check index (t - s) mod Z. */
static int check_of(int z, int col, int row, int t)
{
    int k;
    for (k = 0; k < pls_tab_col_weight[col]; k++)
        if (pls_tab_col_row[col * 4 + k] == row) {
            int s = z == 256 ? pls_tab_col_shift256[col * 4 + k] : pls_tab_col_shift64[col * 4 + k];
            return (t - s + z) % z;
        }
    return -1;
}

/* TESTS */
static void test_clean_and_single(void)
{
    int data = pls_cw_alloc(), read = pls_cw_alloc(), out = pls_cw_alloc();
    bf_outcome o;
    char detail[128];

    pls_cw_random(data, 1);
    o = engine_run(data, out, default_max_iter, default_w4, default_w3, default_w2);
    snprintf(detail, sizeof detail, "iterations %d converged %d cycles %d commits %d", o.iterations, o.converged,
             o.cycles, pls_bf_trace_count());
    report("bf: clean codeword converges after the load, 78 cycles",
           o.iterations == 0 && o.converged && o.cycles == 78 && pls_bf_trace_count() == 0 &&
               pls_cw_diff(out, data) == 0,
           detail);

    /* column 37 sits in group 10 (bank A, address 20), so its commit is at 77 + 10 + 4 */
    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 37, 200);
    o = engine_run(read, out, default_max_iter, default_w4, default_w3, default_w2);
    snprintf(detail, sizeof detail, "iterations %d cycles %d commits %d", o.iterations, o.cycles,
             pls_bf_trace_count());
    report("bf: information bit error flips in iteration 1, commit cycle 91",
           group_of[37] == 10 && o.iterations == 1 && o.converged && o.cycles == 119 && pls_bf_trace_count() == 1 &&
               trace_is(0, 1, 37, 91, 200) && pls_cw_diff(out, data) == 0,
           detail);

    /* a weight-2 bit reaches energy 2, below the iteration-1 threshold of 3 */
    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 140, 17);
    o = engine_run(read, out, default_max_iter, default_w4, default_w3, default_w2);
    snprintf(detail, sizeof detail, "iterations %d cycles %d commits %d", o.iterations, o.cycles,
             pls_bf_trace_count());
    report("bf: parity bit error flips in iteration 2, commit cycle 153",
           group_of[140] == 35 && o.iterations == 2 && o.converged && o.cycles == 156 && pls_bf_trace_count() == 1 &&
               trace_is(0, 2, 140, 77 + 37 + 35 + 4, 17) && pls_cw_diff(out, data) == 0,
           detail);

    /* weight-3 column 130 needs all three checks, threshold 3 from iteration 1 */
    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 130, 255);
    o = engine_run(read, out, default_max_iter, default_w4, default_w3, default_w2);
    report("bf: weight-3 column error flips in iteration 1, commit cycle 113",
           group_of[130] == 32 && o.iterations == 1 && o.converged && pls_bf_trace_count() == 1 &&
               trace_is(0, 1, 130, 77 + 32 + 4, 255) &&
               pls_cw_diff(out, data) == 0,
           "");
    pls_cw_free(data);
    pls_cw_free(read);
    pls_cw_free(out);
}

/* The 2 KiB columns keep the 4 KiB slot addresses 0 to 40 of bank B and 0 to 31 of bank A, so
 * the load takes 41 cycles and an iteration 21 groups. The first group issues in cycle 45. */
static void test_clean_and_single_2k(void)
{
    int data = pls_cw_alloc(), read = pls_cw_alloc(), out = pls_cw_alloc();
    bf_outcome o;
    char detail[128];
    pls_cw_set_format(data, PLS_FMT_2K);
    pls_cw_random(data, 1);
    o = engine_run(data, out, default_max_iter, default_w4, default_w3, default_w2);
    snprintf(detail, sizeof detail, "iterations %d converged %d cycles %d, %d groups", o.iterations, o.converged,
             o.cycles, groups_2k);
    report("bf 2K: clean codeword converges after the load, 46 cycles",
           groups_2k == 21 && o.iterations == 0 && o.converged && o.cycles == 46 && pls_bf_trace_count() == 0 &&
               pls_cw_diff(out, data) == 0 && pls_cw_get_format(out) == PLS_FMT_2K,
           detail);

    /* column 37 sits in group 10 (bank B, address 21), so its commit is at 45 + 10 + 4 */
    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 37, 200);
    o = engine_run(read, out, default_max_iter, default_w4, default_w3, default_w2);
    snprintf(detail, sizeof detail, "iterations %d cycles %d commits %d", o.iterations, o.cycles,
             pls_bf_trace_count());
    report("bf 2K: information bit error flips in iteration 1, commit cycle 59",
           group_of[37] == 10 && o.iterations == 1 && o.converged && o.cycles == 71 && pls_bf_trace_count() == 1 &&
               trace_is(0, 1, 37, 59, 200) && pls_cw_diff(out, data) == 0,
           detail);

    /* parity column 70 (bank A, address 30, group 15) waits for iteration 2 */
    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 70, 3);
    o = engine_run(read, out, default_max_iter, default_w4, default_w3, default_w2);
    snprintf(detail, sizeof detail, "iterations %d cycles %d commits %d", o.iterations, o.cycles,
             pls_bf_trace_count());
    report("bf 2K: parity bit error flips in iteration 2, commit cycle 85",
           group_of[70] == 15 && o.iterations == 2 && o.converged && o.cycles == 92 && pls_bf_trace_count() == 1 &&
               trace_is(0, 2, 70, 85, 3) && pls_cw_diff(out, data) == 0,
           detail);

    /* the last group holds column 71 alone (bank B, address 40) */
    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 65, 0);
    o = engine_run(read, out, default_max_iter, default_w4, default_w3, default_w2);
    snprintf(detail, sizeof detail, "group of 65 %d, of 71 %d, iterations %d", group_of[65], group_of[71],
             o.iterations);
    report("bf 2K: weight-3 column 65 flips in iteration 1, last group is column 71",
           group_count_2k[20] == 1 && group_col_2k[20][0] == 71 && o.iterations == 1 && o.converged &&
               pls_bf_trace_count() == 1 && trace_is(0, 1, 65, 45 + group_of[65] + 4, 0) &&
               pls_cw_diff(out, data) == 0,
           detail);
    pls_cw_free(data);
    pls_cw_free(read);
    pls_cw_free(out);
}

/* Adjacent parity columns wrong at one lane leave each bit one unsatisfied check, energy 1.
 * Iterations 1 to 4 flip nothing. Iteration 5 (weight-2 threshold 1) flips 134 to 137 from the
 * same syndrome, and iteration 6 (threshold 3) flips 134 and 137 back, energy 2 + 1. */
static void test_escape(void)
{
    int data = pls_cw_alloc(), read = pls_cw_alloc(), out = pls_cw_alloc(), ok;
    const int lane = 5, c5 = 77 + 4 * 37, c6 = 77 + 5 * 37;
    bf_outcome o;
    char detail[128];
    pls_cw_random(data, 1);
    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 135, lane);
    pls_cw_flip_bit(read, 136, lane);
    o = engine_run(read, out, default_max_iter, default_w4, default_w3, default_w2);
    ok = group_of[134] == 33 && group_of[135] == 33 && group_of[136] == 34 && group_of[137] == 34 &&
         o.iterations == 6 && o.converged && o.cycles == 82 + 6 * 37 && pls_bf_trace_count() == 6 &&
         trace_is(0, 5, 134, c5 + 33 + 4, lane) && trace_is(1, 5, 135, c5 + 33 + 4, lane) &&
         trace_is(2, 5, 136, c5 + 34 + 4, lane) && trace_is(3, 5, 137, c5 + 34 + 4, lane) &&
         trace_is(4, 6, 134, c6 + 33 + 4, lane) && trace_is(5, 6, 137, c6 + 34 + 4, lane) &&
         pls_cw_diff(out, data) == 0;
    snprintf(detail, sizeof detail, "iterations %d cycles %d commits %d", o.iterations, o.cycles,
             pls_bf_trace_count());
    report("bf: adjacent parity pair, threshold 1 then 3 in iterations 5 and 6", ok, detail);

    /* BF_MAX_ITER: with weight-2 threshold 2 throughout the pair never moves */
    o = engine_run(read, out, 3, default_w4, default_w3, pack("22222222"));
    snprintf(detail, sizeof detail, "iterations %d converged %d cycles %d", o.iterations, o.converged, o.cycles);
    report("bf: BF_MAX_ITER 3 stops unconverged after 3 iterations, 193 cycles",
           o.iterations == 3 && !o.converged && o.cycles == 82 + 3 * 37 && pls_bf_trace_count() == 0 &&
               pls_cw_diff(out, read) == 0,
           detail);
    o = engine_run(read, out, 0, default_w4, default_w3, pack("22222222"));
    report("bf: BF_MAX_ITER 0 acts as 1", o.iterations == 1 && !o.converged && o.cycles == 119, "");
    o = engine_run(read, out, 31, default_w4, default_w3, pack("22222222"));
    report("bf: BF_MAX_ITER 31 runs 31 iterations", o.iterations == 31 && !o.converged && o.cycles == 82 + 31 * 37,
           "");
    pls_cw_free(data);
    pls_cw_free(read);
    pls_cw_free(out);
}

static int group_has_row(int group, int row)
{
    int j, k;
    for (j = 0; j < group_count[group]; j++)
        for (k = 0; k < 4; k++)
            if (pls_tab_col_row[group_col[group][j] * 4 + k] == row)
                return 1;
    return 0;
}

/* Bit v of column 44 shares row r1 with error e1 of a column one group earlier and rows r2 to
 * r4 with errors in columns of later groups. In iteration 1 the engine issues v before e1's
 * commit lands, so v sees four unsatisfied checks and flips at threshold 4. Committing each
 * group before the next reads gives v three, and v keeps its value. */
static void test_staleness(void)
{
    const int z = 256, v_col = 44, v_bit = 100, w4 = pack("43333333"), w3 = pack("33333333");
    const int w2 = pack("32221322");
    int data = pls_cw_alloc(), read = pls_cw_alloc(), out = pls_cw_alloc();
    int rows[4], partner[4], k, c, j, found = 1, v_flipped_engine = 0, v_flipped_plain = 0, index;
    ref_engine *piped = ref_new(z, 5, default_max_iter, w4, w3, w2);
    ref_engine *plain = ref_new(z, 1, default_max_iter, w4, w3, w2);
    bf_outcome o;
    char detail[160];

    /* r1 is the first row of v that a column of the group before v holds */
    for (k = 0; k < 4; k++)
        rows[k] = pls_tab_col_row[v_col * 4 + k];
    for (k = 0; k < 4 && !group_has_row(group_of[v_col] - 1, rows[k]); k++)
        ;
    if (k < 4) {
        int first_row = rows[k];
        rows[k] = rows[0];
        rows[0] = first_row;
    }

    /* e1 one group before v, the others in groups well after v */
    for (k = 0; k < 4; k++) {
        partner[k] = -1;
        for (c = k == 0 ? 0 : 60 + 12 * k; c < PLS_INFO_COLS && partner[k] < 0; c++)
            for (j = 0; j < 4; j++)
                if (pls_tab_col_row[c * 4 + j] == rows[k] && (k > 0 || group_of[c] == group_of[v_col] - 1))
                    partner[k] = c;
        found &= partner[k] >= 0;
    }
    pls_cw_random(data, 1);
    pls_cw_copy(read, data);
    for (k = 0; k < 4 && found; k++) {
        int check = check_of(z, v_col, rows[k], v_bit), s, bit;
        for (j = 0; j < 4; j++)
            if (pls_tab_col_row[partner[k] * 4 + j] == rows[k])
                break;
        s = pls_tab_col_shift256[partner[k] * 4 + j];
        bit = (check + s) % z;
        pls_cw_flip_bit(read, partner[k], bit);
    }

    o = engine_run(read, out, default_max_iter, w4, w3, w2);
    ref_run(piped, read);
    ref_run(plain, read);
    for (index = 0; index < piped->events; index++)
        if (piped->event[index].iteration == 1 && piped->event[index].col == v_col && piped->event[index].bit[v_bit])
            v_flipped_engine = 1;
    for (index = 0; index < plain->events; index++)
        if (plain->event[index].iteration == 1 && plain->event[index].col == v_col && plain->event[index].bit[v_bit])
            v_flipped_plain = 1;
    snprintf(detail, sizeof detail, "partners %d %d %d %d; engine %d iterations, unpipelined %d", partner[0],
             partner[1], partner[2], partner[3], piped->iterations, plain->iterations);
    report("bf: stale syndrome flips a correct bit the unpipelined order keeps",
           found && v_flipped_engine && !v_flipped_plain && same_as_reference(piped, out, o), detail);
    free(piped);
    free(plain);
    pls_cw_free(data);
    pls_cw_free(read);
    pls_cw_free(out);
}

/* Parity errors in columns 138, 141 and 145 on the checks of bit w of column 0 (rows 7, 10, 14)
 * all flip in iteration 1 (weight-2 threshold 2), in groups 34 to 36. Group 0 of iteration 2
 * issues before their commits land, sees three unsatisfied checks on w and, at threshold 3,
 * flips it. The syndrome is zero after iteration 1, so that flip is discarded. */
static void test_boundary_discard(void)
{
    const int z = 256, w_bit = 0, w4 = pack("43333333"), w3 = pack("33333333"), w2 = pack("22222222");
    int data = pls_cw_alloc(), read = pls_cw_alloc(), out = pls_cw_alloc(), ok;
    ref_engine *kept = ref_new(z, 5, default_max_iter, w4, w3, w2);
    ref_engine *engine = ref_new(z, 5, default_max_iter, w4, w3, w2);
    bf_outcome o;
    char detail[128];
    pls_cw_random(data, 1);
    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 138, check_of(z, 0, 7, w_bit));
    pls_cw_flip_bit(read, 141, check_of(z, 0, 10, w_bit));
    pls_cw_flip_bit(read, 145, check_of(z, 0, 14, w_bit));
    o = engine_run(read, out, default_max_iter, w4, w3, w2);
    ok = group_of[0] == 0 && group_of[138] == 34 && group_of[141] == 35 && group_of[145] == 36 &&
         o.iterations == 1 && o.converged && o.cycles == 119 && pls_bf_trace_count() == 3 &&
         trace_is(0, 1, 138, 77 + 34 + 4, check_of(z, 0, 7, w_bit)) &&
         trace_is(1, 1, 141, 77 + 35 + 4, check_of(z, 0, 10, w_bit)) &&
         trace_is(2, 1, 145, 77 + 36 + 4, check_of(z, 0, 14, w_bit)) && pls_cw_diff(out, data) == 0;
    ref_run(engine, read);
    ok &= same_as_reference(engine, out, o);
    snprintf(detail, sizeof detail, "iterations %d cycles %d commits %d", o.iterations, o.cycles,
             pls_bf_trace_count());
    report("bf: converged at the boundary, iteration-2 flip in flight discarded", ok, detail);

    kept->keep_in_flight = 1;
    ref_run(kept, read);
    snprintf(detail, sizeof detail, "%d commits when kept, w decided %d, sent %d", kept->events,
             kept->decision[0][w_bit], pls_cw_get_bit(data, 0, w_bit));
    report("bf: kept in flight, the flip of w in iteration 2 would commit",
           kept->events == 4 && kept->event[3].iteration == 2 && kept->event[3].col == 0 &&
               kept->event[3].bit[w_bit] && kept->decision[0][w_bit] != (uint8_t)pls_cw_get_bit(data, 0, w_bit),
           detail);
    free(kept);
    free(engine);
    pls_cw_free(data);
    pls_cw_free(read);
    pls_cw_free(out);
}

static void test_random_against_reference(int z, int format)
{
    static const double rates[] = {1e-3, 2e-3, 3e-3, 4e-3, 6e-3};
    int data = pls_cw_alloc(), read = pls_cw_alloc(), out = pls_cw_alloc(), i, ok = 1, converged = 0;
    int plain_differs = 0, errors = 0;
    char name[96], detail[128];
    ref_engine *e = ref_new(z, 5, default_max_iter, default_w4, default_w3, default_w2);
    ref_engine *plain = ref_new(z, 1, default_max_iter, default_w4, default_w3, default_w2);
    e->format = format;
    plain->format = format;
    pls_cw_set_format(data, format);
    for (i = 0; i < 40; i++) {
        bf_outcome o;
        pls_cw_random(data, 1);
        pls_cw_copy(read, data);
        errors += pls_cw_flip_ber(read, rates[i % 5] * (z == 64 ? 2.0 : 1.0));
        o = engine_run(read, out, default_max_iter, default_w4, default_w3, default_w2);
        ref_run(e, read);
        ref_run(plain, read);
        if (!same_as_reference(e, out, o)) {
            if (ok)
                printf("  page %d: engine %d/%d/%d, reference %d/%d/%d, decisions %d, trace %d (%d events, %d)\n", i,
                       o.iterations, o.converged, o.cycles, e->iterations, e->converged, e->cycles,
                       decisions_match(e, out), trace_matches(e), pls_bf_trace_count(), e->events);
            ok = 0;
        }
        converged += o.converged;
        plain_differs += plain->iterations != e->iterations || plain->events != e->events;
    }
    snprintf(detail, sizeof detail, "%d errors, %d of 40 converged, unpipelined differs on %d", errors, converged,
             plain_differs);
    snprintf(name, sizeof name, "bf: 40 random %s pages match the reference, Z = %d", format ? "2 KiB" : "4 KiB", z);
    report(name, ok && converged > 0 && converged < 40 && pls_cw_get_format(out) == format, detail);
    free(e);
    free(plain);
    pls_cw_free(data);
    pls_cw_free(read);
    pls_cw_free(out);
}

/* DISPATCH */
typedef struct {
    int engine;
    int fallback;
    int bf_iterations;
    int bf_cycles;
    int layers;
    int stop;
    int outcome;
    int corrected;
} request_outcome;

static request_outcome request(int r, int bins, int out, int kind, int member, int weight)
{
    request_outcome q;
    pls_request_decode(r, bins, out, kind, member, weight, &q.engine, &q.fallback, &q.bf_iterations, &q.bf_cycles,
                       &q.layers, &q.stop, &q.outcome, &q.corrected);
    return q;
}

static void test_dispatch(void)
{
    int data = pls_cw_alloc(), read = pls_cw_alloc(), out = pls_cw_alloc(), bins = pls_bins_alloc();
    int weight, r, ok;
    request_outcome q;
    char detail[160];

    pls_cfg_reset();
    pls_cw_random(data, 1);
    pls_cw_copy(read, data);
    pls_cw_flip_n(read, 12, 0, 129);
    weight = pls_cw_syndrome_weight(read);
    pls_bins_from_hard(bins, read);

    report("dispatch: BF_ENABLE resets to 1", pls_bf_cfg_get(PLS_BF_CFG_ENABLE) == 1 &&
           pls_bf_default(PLS_BF_CFG_ENABLE) == 1, "");
    pls_bf_cfg_set(PLS_BF_CFG_WEIGHT_LIMIT, weight);
    r = pls_request_sample(0);
    q = request(r, bins, out, PLS_READ_HARD, 0, weight);
    snprintf(detail, sizeof detail, "weight %d: engine %d iterations %d corrected %d", weight, q.engine,
             q.bf_iterations, q.corrected);
    report("dispatch: weight equal to BF_WEIGHT_LIMIT goes to BF",
           q.engine == PLS_ENGINE_BF && q.fallback == PLS_FALLBACK_NONE && q.outcome == PLS_OUTCOME_DECODED &&
               q.corrected == 12 && q.layers == 0 && pls_cw_diff(out, data) == 0,
           detail);
    pls_request_free(r);

    pls_bf_cfg_set(PLS_BF_CFG_WEIGHT_LIMIT, weight - 1);
    r = pls_request_sample(0);
    q = request(r, bins, out, PLS_READ_HARD, 0, weight);
    snprintf(detail, sizeof detail, "engine %d bf iterations %d layers %d", q.engine, q.bf_iterations, q.layers);
    report("dispatch: weight one above BF_WEIGHT_LIMIT goes to a core",
           q.engine == PLS_ENGINE_CORE && q.fallback == PLS_FALLBACK_NONE && q.bf_cycles == 0 && q.layers >= 16 &&
               q.outcome == PLS_OUTCOME_DECODED && q.corrected == 12,
           detail);
    pls_request_free(r);

    pls_bf_cfg_set(PLS_BF_CFG_WEIGHT_LIMIT, 4096);
    r = pls_request_sample(0);
    ok = request(r, bins, out, PLS_READ_SOFT, 0, weight).engine == PLS_ENGINE_CORE &&
         request(r, bins, out, PLS_READ_HARD, 1, weight).engine == PLS_ENGINE_CORE &&
         request(r, bins, out, PLS_READ_HARD, 0, weight).engine == PLS_ENGINE_BF;
    pls_request_free(r);
    pls_bf_cfg_set(PLS_BF_CFG_ENABLE, 2);
    r = pls_request_sample(0);
    ok &= request(r, bins, out, PLS_READ_HARD, 0, weight).engine == PLS_ENGINE_CORE;
    pls_request_free(r);
    report("dispatch: soft reads, members and BF_ENABLE 0 skip BF", ok, "");
    pls_bf_cfg_set(PLS_BF_CFG_ENABLE, 1);

    /* settings travel with the request */
    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 135, 9);
    pls_cw_flip_bit(read, 136, 9);
    pls_bins_from_hard(bins, read);
    pls_cfg_set(PLS_CFG_MAX_ITER, 1);
    pls_bf_cfg_set(PLS_BF_CFG_MAX_ITER, 3);
    r = pls_request_sample(0);
    pls_cfg_set(PLS_CFG_MAX_ITER, 20);
    pls_bf_cfg_set(PLS_BF_CFG_MAX_ITER, 8);
    q = request(r, bins, out, PLS_READ_HARD, 0, pls_cw_syndrome_weight(read));
    snprintf(detail, sizeof detail, "bf iterations %d fallback %d layers %d stop %d outcome %d", q.bf_iterations,
             q.fallback, q.layers, q.stop, q.outcome);
    report("dispatch: fallback keeps BF_MAX_ITER 3 and MAX_ITER 1 of the request",
           pls_request_get(r, PLS_CFG_MAX_ITER) == 1 && pls_request_get_bf(r, PLS_BF_CFG_MAX_ITER) == 3 &&
               q.engine == PLS_ENGINE_CORE && q.fallback == PLS_FALLBACK_NOT_CONVERGED && q.bf_iterations == 3 &&
               q.bf_cycles == 193 && q.layers == 16 && q.stop == PLS_STOP_MAX_ITER &&
               q.outcome == PLS_OUTCOME_NOT_CONVERGED,
           detail);
    pls_request_free(r);
    r = pls_request_sample(0);
    q = request(r, bins, out, PLS_READ_HARD, 0, pls_cw_syndrome_weight(read));
    snprintf(detail, sizeof detail, "bf iterations %d engine %d corrected %d", q.bf_iterations, q.engine, q.corrected);
    report("dispatch: a request sampled after the writes uses the new values",
           q.engine == PLS_ENGINE_BF && q.bf_iterations == 6 && q.outcome == PLS_OUTCOME_DECODED && q.corrected == 2,
           detail);
    pls_request_free(r);

    /* BF converges on a page whose stored CRC is wrong */
    pls_cw_random(data, 0);
    pls_cw_copy(read, data);
    pls_cw_flip_bit(read, 3, 3);
    pls_bins_from_hard(bins, read);
    r = pls_request_sample(0);
    q = request(r, bins, out, PLS_READ_HARD, 0, pls_cw_syndrome_weight(read));
    snprintf(detail, sizeof detail, "engine %d fallback %d bf iterations %d layers %d outcome %d", q.engine,
             q.fallback, q.bf_iterations, q.layers, q.outcome);
    report("dispatch: BF result failing the CRC falls back to a core",
           !pls_cw_crc_pass(data) && q.engine == PLS_ENGINE_CORE && q.fallback == PLS_FALLBACK_CHECK_FAIL &&
               q.bf_iterations == 1 && q.layers >= 16 && q.stop == PLS_STOP_CONVERGED &&
               q.outcome == PLS_OUTCOME_RELEASE_FAIL && pls_cw_diff(out, data) == 0,
           detail);
    pls_request_free(r);

    pls_cw_free(data);
    pls_cw_free(read);
    pls_cw_free(out);
    pls_bins_free(bins);
}

/* LADDER WITH THE TIER ON */
static void test_ladder(void)
{
    int data = pls_cw_alloc(), bad = pls_cw_alloc(), read = pls_cw_alloc(), out = pls_cw_alloc(), die;
    int status, step, reads, corrected, engine, fallback, bf_iterations, d, e, k, w, outcome;
    char detail[160];
    pls_nand_reset();
    pls_cfg_reset();
    for (die = 0; die < 32; die++)
        pls_nand_set_noise(die, -1, 0);
    pls_cfg_set(PLS_CFG_SOFT_EN, 0);
    pls_cfg_set(PLS_CFG_REBUILD_EN, 0);
    pls_cfg_set(PLS_CFG_RETRY_LIMIT, 0);
    pls_bf_cfg_set(PLS_BF_CFG_ENABLE, 1);

    pls_cw_random(data, 1);
    pls_cw_copy(read, data);
    pls_cw_flip_n(read, 20, 0, 145);
    pls_nand_program(0, 3, 0, 0, read);
    pls_policy_run(1, 0, 3, 0, 0, 0, out, &status, &step, &reads, &corrected);
    pls_policy_get_read_engine(0, &engine, &fallback, &bf_iterations);
    pls_policy_get_read(0, &d, &e, &k, &w, &outcome);
    snprintf(detail, sizeof detail, "status %d reads %d corrected %d engine %d", status, reads, corrected, engine);
    report("ladder: BF decodes a hard read and the step ends OK",
           status == PLS_STATUS_OK && reads == 1 && corrected == 20 && engine == PLS_ENGINE_BF &&
               fallback == PLS_FALLBACK_NONE && bf_iterations >= 1 && outcome == PLS_OUTCOME_DECODED &&
               pls_cw_diff(out, data) == 0,
           detail);

    /* one read, the check failure falls back and the sticky entry stays */
    pls_cw_random(bad, 0);
    pls_cw_flip_bit(bad, 50, 7);
    pls_nand_program(0, 4, 0, 0, bad);
    pls_cfg_set_sticky(0, 0);
    pls_policy_run(1, 0, 4, 0, 0, 0, out, &status, &step, &reads, &corrected);
    pls_policy_get_read_engine(0, &engine, &fallback, &bf_iterations);
    pls_policy_get_read(0, &d, &e, &k, &w, &outcome);
    snprintf(detail, sizeof detail, "status %d reads %d engine %d fallback %d outcome %d", status, reads, engine,
             fallback, outcome);
    report("ladder: BF check failure falls back to a core, one read",
           status == PLS_STATUS_UNCORRECTABLE && reads == 1 && engine == PLS_ENGINE_CORE &&
               fallback == PLS_FALLBACK_CHECK_FAIL && outcome == PLS_OUTCOME_RELEASE_FAIL &&
               pls_cfg_get_sticky(0) == 0,
           detail);
    pls_cw_free(data);
    pls_cw_free(bad);
    pls_cw_free(read);
    pls_cw_free(out);
}

int main(void)
{
    build_groups();
    pls_model_init(256, 11);
    default_max_iter = pls_bf_default(PLS_BF_CFG_MAX_ITER);
    default_w4 = pls_bf_default(PLS_BF_CFG_THRESHOLD_W4);
    default_w3 = pls_bf_default(PLS_BF_CFG_THRESHOLD_W3);
    default_w2 = pls_bf_default(PLS_BF_CFG_THRESHOLD_W2);
    test_clean_and_single();
    test_escape();
    test_staleness();
    test_boundary_discard();
    test_random_against_reference(256, PLS_FMT_4K);
    test_random_against_reference(256, PLS_FMT_2K);
    test_clean_and_single_2k();
    test_dispatch();
    test_ladder();
    pls_model_init(64, 12);
    test_random_against_reference(64, PLS_FMT_4K);
    test_random_against_reference(64, PLS_FMT_2K);
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
