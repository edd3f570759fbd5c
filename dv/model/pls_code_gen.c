#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define ROWS 16
#define COLS 146
#define INFO_COLS 130
#define PARITY_FIRST 130
#define MAX_WEIGHT 4
#define ZMAX 256
#define WORDS_MAX (ZMAX / 64)
#define SCHED_MAX 320
#define ROWS_2K 8
#define COLS_2K 73
#define INFO_COLS_2K 65
#define LINK_COLS_2K 2     /* information columns shared by consecutive 2 KiB layers */
#define WRITE_LATENCY_2K 12 /* core write-back, cycles after a layer's last issue */
#define WRITE_LATENCY_MAX_2K 16
#define SEED 0x5ee0c0de2026ull
#define SEED_2K 0x5ee0c0de2048ull

static const char *generator_name = "dv/model/pls_code_gen.c";

/* PRNG */
static uint64_t rng_state = SEED;

static uint64_t rng_next(void)
{
    uint64_t z = (rng_state += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
}

static int rng_below(int n)
{
    return (int)(rng_next() % (uint64_t)n);
}

static double rng_unit(void)
{
    return (double)(rng_next() >> 11) * (1.0 / 9007199254740992.0);
}

/* CODE DESCRIPTION, one per codeword format */
typedef struct {
    int rows;
    int cols;
    int info_cols;
    int col_weight[COLS];
    int col_rows[COLS][MAX_WEIGHT];
    int col_shift[2][COLS][MAX_WEIGHT]; /* [0] Z = 256, [1] Z = 64 */
    int row_member[ROWS][COLS];         /* index k into col_rows, or -1 */
    int sched_len;
    int max_layer_pairs;
    int sched_layer[SCHED_MAX];
    int sched_first[SCHED_MAX];
    int sched_last[SCHED_MAX];
    int sched_valid[SCHED_MAX][2];
    int sched_col[SCHED_MAX][2];
    int sched_init[SCHED_MAX][2];
    int sched_shift[2][SCHED_MAX][2];
    uint64_t rebuild_init[2][COLS][WORDS_MAX];
    uint32_t rebuild_crc[2];
} code_def;

static code_def code_4k = {.rows = ROWS, .cols = COLS, .info_cols = INFO_COLS};
static code_def code_2k = {.rows = ROWS_2K, .cols = COLS_2K, .info_cols = INFO_COLS_2K};

/* BANKS, chosen for the 4 KiB code and used by both */
static int col_bank[COLS];
static int col_addr[COLS];

static int cyclic_distance(int a, int b)
{
    int d = abs(a - b);
    return d < ROWS - d ? d : ROWS - d;
}

/* ROW PATTERNS */
static int pattern_count;
static int pattern_rows[2048][MAX_WEIGHT];

static void enumerate_patterns(void)
{
    int a, b, c, d;
    for (a = 0; a < ROWS; a++)
        for (b = a + 1; b < ROWS; b++)
            for (c = b + 1; c < ROWS; c++)
                for (d = c + 1; d < ROWS; d++) {
                    int r[4] = {a, b, c, d};
                    int ok = 1, i, j;
                    for (i = 0; i < 4; i++)
                        for (j = i + 1; j < 4; j++)
                            if (cyclic_distance(r[i], r[j]) < 3)
                                ok = 0;
                    if (ok) {
                        memcpy(pattern_rows[pattern_count], r, sizeof r);
                        pattern_count++;
                    }
                }
}

static int column_pattern[INFO_COLS];
static int row_degree[ROWS];
static int pair_count[ROWS][ROWS];
static int pattern_use[2048];

static double pattern_cost(void)
{
    double cost = 0.0, mean = 0.0;
    int r, s, pairs = 0, p;
    for (r = 0; r < ROWS; r++) {
        if (row_degree[r] > 33)
            cost += 1000.0 * (row_degree[r] - 33);
        if (row_degree[r] < 32)
            cost += 1000.0 * (32 - row_degree[r]);
    }
    for (r = 0; r < ROWS; r++)
        for (s = r + 1; s < ROWS; s++)
            if (cyclic_distance(r, s) >= 3) {
                mean += pair_count[r][s];
                pairs++;
            }
    mean /= pairs;
    for (r = 0; r < ROWS; r++)
        for (s = r + 1; s < ROWS; s++)
            if (cyclic_distance(r, s) >= 3) {
                double e = pair_count[r][s] - mean;
                cost += e * e;
            }
    /* spread over many patterns */
    for (p = 0; p < pattern_count; p++)
        if (pattern_use[p] > 1)
            cost += 4.0 * (pattern_use[p] - 1) * (pattern_use[p] - 1);
    return cost;
}

static void apply_pattern(int col, int pattern, int sign)
{
    int i, j;
    const int *r = pattern_rows[pattern];
    for (i = 0; i < 4; i++) {
        row_degree[r[i]] += sign;
        for (j = i + 1; j < 4; j++)
            pair_count[r[i]][r[j]] += sign;
    }
    pattern_use[pattern] += sign;
    (void)col;
}

static void choose_row_patterns(code_def *m)
{
    int c, iter;
    double cost, temperature = 2.0;
    enumerate_patterns();
    for (c = 0; c < INFO_COLS; c++) {
        column_pattern[c] = rng_below(pattern_count);
        apply_pattern(c, column_pattern[c], 1);
    }
    cost = pattern_cost();
    for (iter = 0; iter < 400000; iter++) {
        int col = rng_below(INFO_COLS);
        int old = column_pattern[col];
        int candidate = rng_below(pattern_count);
        double next;
        apply_pattern(col, old, -1);
        apply_pattern(col, candidate, 1);
        next = pattern_cost();
        if (next <= cost || rng_unit() < exp((cost - next) / temperature)) {
            column_pattern[col] = candidate;
            cost = next;
        } else {
            apply_pattern(col, candidate, -1);
            apply_pattern(col, old, 1);
        }
        temperature *= 0.99998;
    }
    for (c = 0; c < ROWS; c++)
        if (row_degree[c] < 32 || row_degree[c] > 33) {
            fprintf(stderr, "row %d degree %d out of range\n", c, row_degree[c]);
            exit(1);
        }
    for (c = 0; c < INFO_COLS; c++) {
        m->col_weight[c] = 4;
        memcpy(m->col_rows[c], pattern_rows[column_pattern[c]], sizeof m->col_rows[c]);
    }
}

/* 2 KIB PLACEMENT
 * Information columns in the four even or the four odd rows alone decode poorly, because every
 * such column meets the same four checks. So LINK_COLS_2K columns per pair of consecutive rows
 * (a, a + 1), the wrap 7 -> 0 included, take rows {a, a + 1, a + x, a + y}, with x and y from
 * {3, 5}, {3, 6} or {4, 6} so that no other two of their rows are adjacent. The other columns
 * take the even or the odd rows. A swap search then places the patterns on the columns and
 * picks x and y, for row degrees of 32 or 33 and the fewest pairs under the fixed banks. */
static const int link_extra[3][2] = {{3, 5}, {3, 6}, {4, 6}};

static void pattern_rows_2k(int pattern, int choice, int *rows)
{
    int i, j;
    if (pattern < 0) {
        for (i = 0; i < 4; i++)
            rows[i] = 2 * i + (pattern == -2);
        return;
    }
    rows[0] = pattern;
    rows[1] = (pattern + 1) % ROWS_2K;
    rows[2] = (pattern + link_extra[choice][0]) % ROWS_2K;
    rows[3] = (pattern + link_extra[choice][1]) % ROWS_2K;
    for (i = 0; i < 4; i++)
        for (j = i + 1; j < 4; j++)
            if (rows[j] < rows[i]) {
                int t = rows[i];
                rows[i] = rows[j];
                rows[j] = t;
            }
}

/* pattern: boundary row a for a linking column, -1 even rows, -2 odd rows */
static int placement_cost(const code_def *m, const int *pattern, const int *choice)
{
    int bank_edges[ROWS_2K][2], degree[ROWS_2K], c, k, l, cost = 0;
    memset(bank_edges, 0, sizeof bank_edges);
    memset(degree, 0, sizeof degree);
    for (c = 0; c < m->info_cols; c++) {
        int rows[4];
        pattern_rows_2k(pattern[c], choice[c], rows);
        for (k = 0; k < 4; k++) {
            bank_edges[rows[k]][col_bank[c]]++;
            degree[rows[k]]++;
        }
    }
    for (c = m->info_cols; c < m->cols; c++)
        for (k = 0; k < m->col_weight[c]; k++)
            bank_edges[m->col_rows[c][k]][col_bank[c]]++;
    for (l = 0; l < ROWS_2K; l++) {
        int pairs = bank_edges[l][0] > bank_edges[l][1] ? bank_edges[l][0] : bank_edges[l][1];
        cost += 100 * pairs;
        if (pairs > 20)
            cost += 100000 * (pairs - 20);
        if (degree[l] < 32 || degree[l] > 33)
            cost += 100000;
    }
    return cost;
}

static void choose_rows_2k(code_def *m)
{
    int pattern[INFO_COLS_2K], choice[INFO_COLS_2K];
    int c, i, iter, cost, links = ROWS_2K * LINK_COLS_2K;
    for (c = 0; c < m->info_cols; c++) {
        pattern[c] = c < links ? c / LINK_COLS_2K : ((c - links) & 1) ? -2 : -1;
        choice[c] = c < links ? c % 3 : 0;
    }
    for (i = m->info_cols - 1; i > 0; i--) {
        int j = rng_below(i + 1), t = pattern[i], u = choice[i];
        pattern[i] = pattern[j];
        choice[i] = choice[j];
        pattern[j] = t;
        choice[j] = u;
    }
    cost = placement_cost(m, pattern, choice);
    for (iter = 0; iter < 200000; iter++) {
        int x = rng_below(m->info_cols), y = rng_below(m->info_cols), old = choice[x], next;
        if (rng_below(2)) {
            if (pattern[x] < 0)
                continue;
            choice[x] = rng_below(3);
            next = placement_cost(m, pattern, choice);
            if (next <= cost)
                cost = next;
            else
                choice[x] = old;
        } else {
            int t = pattern[x], u = choice[x];
            if (col_bank[x] == col_bank[y])
                continue;
            pattern[x] = pattern[y];
            choice[x] = choice[y];
            pattern[y] = t;
            choice[y] = u;
            next = placement_cost(m, pattern, choice);
            if (next <= cost) {
                cost = next;
            } else {
                pattern[y] = pattern[x];
                choice[y] = choice[x];
                pattern[x] = t;
                choice[x] = u;
            }
        }
    }
    if (cost >= 100000) {
        fprintf(stderr, "2K placement cost %d\n", cost);
        exit(1);
    }
    for (c = 0; c < m->info_cols; c++) {
        m->col_weight[c] = 4;
        pattern_rows_2k(pattern[c], choice[c], m->col_rows[c]);
    }
}

/* PARITY STRUCTURE
 * The first parity column has weight 3 (rows 0, rows / 2 and rows - 1), the others form the
 * dual diagonal. */
static void set_parity_structure(code_def *m)
{
    int j, z, first = m->info_cols, last_row = m->rows - 1;
    m->col_weight[first] = 3;
    m->col_rows[first][0] = 0;
    m->col_rows[first][1] = m->rows / 2;
    m->col_rows[first][2] = last_row;
    m->col_rows[first][3] = 0;
    for (z = 0; z < 2; z++) {
        m->col_shift[z][first][0] = 1;
        m->col_shift[z][first][1] = 0;
        m->col_shift[z][first][2] = 1;
        m->col_shift[z][first][3] = 0;
    }
    for (j = 0; j < last_row; j++) {
        int c = first + 1 + j;
        m->col_weight[c] = 2;
        m->col_rows[c][0] = j;
        m->col_rows[c][1] = j + 1;
        m->col_rows[c][2] = 0;
        m->col_rows[c][3] = 0;
        for (z = 0; z < 2; z++)
            memset(m->col_shift[z][c], 0, sizeof m->col_shift[z][c]);
    }
}

static void build_row_members(code_def *m)
{
    int r, c, k;
    for (r = 0; r < ROWS; r++)
        for (c = 0; c < COLS; c++)
            m->row_member[r][c] = -1;
    for (c = 0; c < m->cols; c++)
        for (k = 0; k < m->col_weight[c]; k++)
            m->row_member[m->col_rows[c][k]][c] = k;
}

/* SHIFT SEARCH */
/* diff_count[a][b][v]: columns placed so far with s(a) - s(b) == v.
 * path_count[a][b][v]: two-hop row paths a -> x -> b through two placed
 * columns whose summed difference is v. */
static int diff_count[ROWS][ROWS][ZMAX];
static long path_count[ROWS][ROWS][ZMAX];

static int mod_z(int v, int z)
{
    v %= z;
    return v < 0 ? v + z : v;
}

static void place_column(const code_def *m, int c, const int *shift, int z)
{
    int i, j, b, v, w = m->col_weight[c];
    for (i = 0; i < w; i++)
        for (j = 0; j < w; j++) {
            int a, x, e;
            if (i == j)
                continue;
            a = m->col_rows[c][i];
            x = m->col_rows[c][j];
            e = mod_z(shift[i] - shift[j], z);
            for (b = 0; b < m->rows; b++) {
                if (b == a)
                    continue;
                for (v = 0; v < z; v++) {
                    /* new column as first hop a -> x, placed column x -> b */
                    if (b != x && diff_count[x][b][v])
                        path_count[a][b][mod_z(e + v, z)] += diff_count[x][b][v];
                    /* placed column b -> a, new column as second hop a -> x */
                    if (b != x && diff_count[b][a][v])
                        path_count[b][x][mod_z(v + e, z)] += diff_count[b][a][v];
                }
            }
        }
    for (i = 0; i < w; i++)
        for (j = 0; j < w; j++)
            if (i != j)
                diff_count[m->col_rows[c][i]][m->col_rows[c][j]][mod_z(shift[i] - shift[j], z)]++;
}

static long four_cycles(const code_def *m, int c, const int *shift, int z)
{
    int i, j, w = m->col_weight[c];
    long n = 0;
    for (i = 0; i < w; i++)
        for (j = i + 1; j < w; j++)
            n += diff_count[m->col_rows[c][i]][m->col_rows[c][j]][mod_z(shift[i] - shift[j], z)];
    return n;
}

static long six_cycles(const code_def *m, int c, const int *shift, int z)
{
    int i, j, w = m->col_weight[c];
    long n = 0;
    for (i = 0; i < w; i++)
        for (j = 0; j < w; j++) {
            if (i == j)
                continue;
            /* new column r1 -> r2, then a path r2 -> r1 closing to zero */
            n += path_count[m->col_rows[c][j]][m->col_rows[c][i]][mod_z(shift[j] - shift[i], z)];
        }
    return n;
}

static void choose_shifts(code_def *m, int zi, int z, int trials)
{
    int order[INFO_COLS];
    int c, i, k, t;
    long total_six = 0;
    memset(diff_count, 0, sizeof diff_count);
    memset(path_count, 0, sizeof path_count);
    for (c = m->info_cols; c < m->cols; c++)
        place_column(m, c, m->col_shift[zi][c], z);
    for (i = 0; i < m->info_cols; i++)
        order[i] = i;
    for (i = m->info_cols - 1; i > 0; i--) {
        int j = rng_below(i + 1), tmp = order[i];
        order[i] = order[j];
        order[j] = tmp;
    }
    for (i = 0; i < m->info_cols; i++) {
        int best[MAX_WEIGHT];
        long best_six = -1;
        c = order[i];
        for (t = 0; t < trials; t++) {
            int shift[MAX_WEIGHT];
            long six;
            for (k = 0; k < MAX_WEIGHT; k++)
                shift[k] = rng_below(z);
            if (four_cycles(m, c, shift, z) != 0)
                continue;
            six = six_cycles(m, c, shift, z);
            if (best_six < 0 || six < best_six) {
                best_six = six;
                memcpy(best, shift, sizeof best);
            }
            if (six == 0)
                break;
        }
        if (best_six < 0) {
            fprintf(stderr, "no 4-cycle-free shifts for column %d at Z=%d\n", c, z);
            exit(1);
        }
        memcpy(m->col_shift[zi][c], best, sizeof best);
        total_six += best_six;
        place_column(m, c, best, z);
    }
    fprintf(stderr, "%d x %d, Z=%d: %ld directed 6-cycle closures at placement\n", m->rows, m->cols, z, total_six);
}

/* Girth proof: every pair of columns, every pair of shared rows. */
static int prove_girth6(const code_def *m, int zi, int z)
{
    int c1, c2, a, b, bad = 0;
    for (c1 = 0; c1 < m->cols; c1++)
        for (c2 = c1 + 1; c2 < m->cols; c2++)
            for (a = 0; a < m->col_weight[c1]; a++)
                for (b = a + 1; b < m->col_weight[c1]; b++) {
                    int r1 = m->col_rows[c1][a], r2 = m->col_rows[c1][b];
                    int k1 = m->row_member[r1][c2], k2 = m->row_member[r2][c2];
                    if (k1 < 0 || k2 < 0)
                        continue;
                    if (mod_z(m->col_shift[zi][c1][a] - m->col_shift[zi][c1][b], z) ==
                        mod_z(m->col_shift[zi][c2][k1] - m->col_shift[zi][c2][k2], z)) {
                        fprintf(stderr, "4-cycle %d x %d, Z=%d columns %d %d rows %d %d\n", m->rows, m->cols, z, c1,
                                c2, r1, r2);
                        bad++;
                    }
                }
    return bad;
}

/* BANKS */
static int bank_cost(const code_def *m)
{
    int r, c, cost = 0;
    for (r = 0; r < ROWS; r++) {
        int diff = 0;
        for (c = 0; c < COLS; c++)
            if (m->row_member[r][c] >= 0)
                diff += col_bank[c] ? -1 : 1;
        if (abs(diff) > 1)
            cost += abs(diff) - 1;
    }
    return cost;
}

static void choose_banks(const code_def *m)
{
    int perm[COLS], i, c, cost, iter;
    for (i = 0; i < COLS; i++)
        perm[i] = i;
    for (i = COLS - 1; i > 0; i--) {
        int j = rng_below(i + 1), tmp = perm[i];
        perm[i] = perm[j];
        perm[j] = tmp;
    }
    for (i = 0; i < COLS; i++)
        col_bank[perm[i]] = i < COLS / 2 ? 0 : 1;
    cost = bank_cost(m);
    for (iter = 0; iter < 2000000 && cost > 0; iter++) {
        int x = rng_below(COLS), y = rng_below(COLS), next;
        if (col_bank[x] == col_bank[y])
            continue;
        col_bank[x] ^= 1;
        col_bank[y] ^= 1;
        next = bank_cost(m);
        if (next <= cost || rng_unit() < 0.02) {
            cost = next;
        } else {
            col_bank[x] ^= 1;
            col_bank[y] ^= 1;
        }
    }
    if (cost != 0) {
        fprintf(stderr, "bank split not balanced (cost %d)\n", cost);
        exit(1);
    }
    {
        int rank[2] = {0, 0};
        for (c = 0; c < COLS; c++)
            col_addr[c] = rank[col_bank[c]]++;
        if (rank[0] != 73 || rank[1] != 73) {
            fprintf(stderr, "bank sizes %d %d\n", rank[0], rank[1]);
            exit(1);
        }
    }
}

/* LAYER SCHEDULE */
static int next_shared_col(const code_def *m, int l)
{
    return l < m->rows - 1 ? m->info_cols + 1 + l : m->info_cols;
}

static int prev_shared_col(const code_def *m, int l)
{
    return l == 0 ? m->info_cols : m->info_cols + l;
}

static void emit_layer(code_def *m, int l, int list[2][COLS], int pairs, int *seen, int *n)
{
    int p, side;
    for (p = 0; p < pairs; p++) {
        int i = *n;
        m->sched_layer[i] = l;
        m->sched_first[i] = p == 0;
        m->sched_last[i] = p == pairs - 1;
        for (side = 0; side < 2; side++) {
            int col = list[side][p];
            m->sched_valid[i][side] = col >= 0;
            m->sched_col[i][side] = col >= 0 ? col : 0;
            m->sched_init[i][side] = 0;
            m->sched_shift[0][i][side] = 0;
            m->sched_shift[1][i][side] = 0;
            if (col >= 0) {
                int k = m->row_member[l][col];
                m->sched_init[i][side] = !seen[col];
                seen[col] = 1;
                m->sched_shift[0][i][side] = m->col_shift[0][col][k];
                m->sched_shift[1][i][side] = m->col_shift[1][col][k];
            }
        }
        (*n)++;
    }
}

static void check_all_scheduled(const code_def *m, const int *seen)
{
    int c;
    for (c = 0; c < m->cols; c++)
        if (!seen[c]) {
            fprintf(stderr, "column %d never scheduled\n", c);
            exit(1);
        }
}

static void build_schedule(code_def *m)
{
    int seen[COLS];
    int l, c, side, n = 0;
    memset(seen, 0, sizeof seen);
    m->max_layer_pairs = 0;
    for (l = 0; l < m->rows; l++) {
        int list[2][COLS], count[2] = {0, 0};
        int next_shared = next_shared_col(m, l);
        int prev_shared = prev_shared_col(m, l);
        int pairs, p;
        /* shared with next layer first, shared with previous layer last */
        list[col_bank[next_shared]][count[col_bank[next_shared]]++] = next_shared;
        for (c = 0; c < m->cols; c++)
            if (m->row_member[l][c] >= 0 && c != next_shared && c != prev_shared)
                list[col_bank[c]][count[col_bank[c]]++] = c;
        list[col_bank[prev_shared]][count[col_bank[prev_shared]]++] = prev_shared;
        pairs = count[0] > count[1] ? count[0] : count[1];
        if (pairs > m->max_layer_pairs)
            m->max_layer_pairs = pairs;
        /* the short side gets its empty slot in the middle pair */
        for (side = 0; side < 2; side++)
            if (count[side] < pairs) {
                int mid = pairs / 2;
                for (p = count[side]; p > mid; p--)
                    list[side][p] = list[side][p - 1];
                list[side][mid] = -1;
                count[side]++;
            }
        emit_layer(m, l, list, pairs, seen, &n);
    }
    m->sched_len = n;
    check_all_scheduled(m, seen);
}

static int in_row_2k(const code_def *m, int c, int r)
{
    return m->row_member[(r + m->rows) % m->rows][c] >= 0;
}

/* Columns of a 2 KiB layer go in five groups:
 *   0  shared with the next layer
 *   1  early, because layer l + 2 has them in group 0 or 1
 *   2  the rest, in column order
 *   3  late, because layer l - 2 had them in group 3 or 4
 *   4  shared with the previous layer
 * The banks are uneven, so the short side of a layer has several empty slots. They go ahead of
 * its groups 3 and 4, which keeps late columns late on both sides. */
static void build_schedule_2k(code_def *m)
{
    int seen[COLS], group_of[ROWS_2K][COLS];
    int l, c, side, n = 0, changed = 1;
    memset(seen, 0, sizeof seen);
    for (l = 0; l < m->rows; l++)
        for (c = 0; c < m->cols; c++)
            group_of[l][c] = !in_row_2k(m, c, l)     ? -1
                             : in_row_2k(m, c, l + 1) ? 0
                             : in_row_2k(m, c, l - 1) ? 4
                                                      : 2;
    while (changed) {
        changed = 0;
        for (l = 0; l < m->rows; l++)
            for (c = 0; c < m->cols; c++) {
                int later = group_of[(l + 2) % m->rows][c], earlier = group_of[(l + m->rows - 2) % m->rows][c];
                int early = later == 0 || later == 1, late = earlier >= 3;
                int want = early ? 1 : late ? 3 : 2;
                if (group_of[l][c] < 1 || group_of[l][c] > 3)
                    continue;
                if (early && late) {
                    fprintf(stderr, "2K column %d must be early and late in layer %d\n", c, l);
                    exit(1);
                }
                if (want != 2 && group_of[l][c] != want) {
                    group_of[l][c] = want;
                    changed = 1;
                }
            }
    }

    m->max_layer_pairs = 0;
    for (l = 0; l < m->rows; l++) {
        int list[2][COLS], count[2] = {0, 0}, tail[2] = {0, 0};
        int pairs, group, p;
        for (group = 0; group < 5; group++)
            for (c = 0; c < m->cols; c++)
                if (group_of[l][c] == group) {
                    list[col_bank[c]][count[col_bank[c]]++] = c;
                    tail[col_bank[c]] += group >= 3;
                }
        pairs = count[0] > count[1] ? count[0] : count[1];
        if (pairs > m->max_layer_pairs)
            m->max_layer_pairs = pairs;
        for (side = 0; side < 2; side++) {
            int pad = pairs - count[side];
            for (p = count[side] - 1; p >= count[side] - tail[side]; p--)
                list[side][p + pad] = list[side][p];
            for (p = 0; p < pad; p++)
                list[side][count[side] - tail[side] + p] = -1;
        }
        emit_layer(m, l, list, pairs, seen, &n);
    }
    m->sched_len = n;
    check_all_scheduled(m, seen);
}

/* 2 KIB STRUCTURE CHECKS */
static void prove_structure_2k(const code_def *m)
{
    int c, k, l, bad = 0;
    for (c = 0; c < m->info_cols; c++)
        if (m->col_weight[c] != 4)
            bad++;

    /* consecutive layers share LINK_COLS_2K information columns and one parity column */
    for (l = 0; l < m->rows; l++) {
        int shared_info = 0, shared_parity = 0, degree = 0;
        for (c = 0; c < m->cols; c++) {
            int both = in_row_2k(m, c, l) && in_row_2k(m, c, l + 1);
            if (c < m->info_cols) {
                shared_info += both;
                degree += in_row_2k(m, c, l);
            } else {
                shared_parity += both;
            }
        }
        if (shared_info != LINK_COLS_2K || shared_parity != 1 || degree < 32 || degree > 33)
            bad++;
    }

    /* every entry takes its A column from bank A and its B column from bank B */
    for (k = 0; k < m->sched_len; k++) {
        int side;
        for (side = 0; side < 2; side++)
            if (m->sched_valid[k][side] && col_bank[m->sched_col[k][side]] != side)
                bad++;
    }
    if (bad) {
        fprintf(stderr, "2K structure check failed (%d)\n", bad);
        exit(1);
    }
}

/* Hazard proof on the core's timing: one pair issues per cycle unless a column is pending;
 * phase 2 writes pair p of a layer latency + p cycles after the layer's last issue, and no
 * sooner than the cycle after the previous layer's last write; a column written in one cycle
 * can be read from the next. Three iterations from an idle start reach the steady state.
 * Returns the stall cycles of the last iteration and sets *gap to the smallest distance from
 * a write to the read that follows it. */
static int hazard_stalls(const code_def *m, int latency, int *gap)
{
    long written[COLS], time = 0, last_write = -1;
    int iteration, l, c, n, side, stalls = 0;
    for (c = 0; c < COLS; c++)
        written[c] = -1000;
    *gap = 1 << 30;
    for (iteration = 0; iteration < 3; iteration++)
        for (l = 0; l < m->rows; l++) {
            int first = -1, pairs = 0, p;
            long start;
            for (n = 0; n < m->sched_len; n++) {
                if (m->sched_layer[n] != l)
                    continue;
                if (first < 0)
                    first = n;
                pairs++;
                for (side = 0; side < 2; side++)
                    if (m->sched_valid[n][side] && written[m->sched_col[n][side]] >= time) {
                        if (iteration == 2)
                            stalls += (int)(written[m->sched_col[n][side]] + 1 - time);
                        time = written[m->sched_col[n][side]] + 1;
                    }
                for (side = 0; side < 2; side++)
                    if (m->sched_valid[n][side] && iteration > 0 && time - written[m->sched_col[n][side]] < *gap)
                        *gap = (int)(time - written[m->sched_col[n][side]]);
                time++;
            }
            start = time - 1 + latency;
            if (start <= last_write)
                start = last_write + 1;
            for (p = 0; p < pairs; p++)
                for (side = 0; side < 2; side++)
                    if (m->sched_valid[first + p][side])
                        written[m->sched_col[first + p][side]] = start + p;
            last_write = start + pairs - 1;
        }
    return stalls;
}

static int prove_no_stall_2k(const code_def *m)
{
    int latency, gap, gap_nominal = 0;
    for (latency = 1; latency <= WRITE_LATENCY_MAX_2K; latency++) {
        if (hazard_stalls(m, latency, &gap) != 0) {
            fprintf(stderr, "2K schedule stalls at write latency %d\n", latency);
            exit(1);
        }
        if (latency == WRITE_LATENCY_2K)
            gap_nominal = gap;
    }
    return gap_nominal;
}

/* ENCODER AND CRC, written apart from the model for cross-checking */
static uint32_t crc32c_bits(const uint64_t *stream, long nbits)
{
    uint32_t crc = 0xFFFFFFFFu;
    long i;
    for (i = 0; i < nbits; i++) {
        crc ^= (uint32_t)((stream[i >> 6] >> (i & 63)) & 1u);
        crc = (crc >> 1) ^ ((crc & 1u) ? 0x82F63B78u : 0u);
    }
    return crc ^ 0xFFFFFFFFu;
}

static int get_bit(const uint64_t *col, int j)
{
    return (int)((col[j >> 6] >> (j & 63)) & 1u);
}

static void set_bit(uint64_t *col, int j, int v)
{
    if (v)
        col[j >> 6] |= 1ull << (j & 63);
    else
        col[j >> 6] &= ~(1ull << (j & 63));
}

static void xor_aligned(uint64_t *acc, const uint64_t *x, int shift, int z)
{
    int j;
    for (j = 0; j < z; j++)
        if (get_bit(x, (j + shift) % z))
            acc[j >> 6] ^= 1ull << (j & 63);
}

static void encode_codeword(const code_def *m, uint64_t cw[COLS][WORDS_MAX], int zi, int z)
{
    uint64_t lambda[ROWS][WORDS_MAX];
    int r, c, k, w, words = z / 64, first = m->info_cols;
    memset(lambda, 0, sizeof lambda);
    for (c = 0; c < m->info_cols; c++)
        for (k = 0; k < m->col_weight[c]; k++)
            xor_aligned(lambda[m->col_rows[c][k]], cw[c], m->col_shift[zi][c][k], z);
    memset(cw[first], 0, sizeof cw[first]);
    for (r = 0; r < m->rows; r++)
        for (w = 0; w < words; w++)
            cw[first][w] ^= lambda[r][w];
    /* q_0 = lambda_0 ^ first parity column aligned with shift 1 */
    memcpy(cw[first + 1], lambda[0], sizeof cw[first + 1]);
    xor_aligned(cw[first + 1], cw[first], 1, z);
    for (r = 1; r < m->rows - 1; r++) {
        for (w = 0; w < words; w++)
            cw[first + 1 + r][w] = lambda[r][w] ^ cw[first + r][w];
        if (r == m->rows / 2)
            for (w = 0; w < words; w++)
                cw[first + 1 + r][w] ^= cw[first][w];
    }
}

static int syndrome_weight(const code_def *m, uint64_t cw[COLS][WORDS_MAX], int zi, int z)
{
    uint64_t acc[ROWS][WORDS_MAX];
    int c, k, r, j, weight = 0;
    memset(acc, 0, sizeof acc);
    for (c = 0; c < m->cols; c++)
        for (k = 0; k < m->col_weight[c]; k++)
            xor_aligned(acc[m->col_rows[c][k]], cw[c], m->col_shift[zi][c][k], z);
    for (r = 0; r < m->rows; r++)
        for (j = 0; j < z; j++)
            weight += get_bit(acc[r], j);
    return weight;
}

/* The CRC field is the last 32 bits of the last information column. */
static void build_rebuild_init(code_def *m, int zi, int z)
{
    uint64_t cw[COLS][WORDS_MAX];
    uint64_t stream[(INFO_COLS * ZMAX) / 64];
    long nbits = (long)m->info_cols * z - 32;
    int c, j, w, words = z / 64, crc_col = m->info_cols - 1;
    memset(cw, 0, sizeof cw);
    memset(stream, 0, sizeof stream);
    m->rebuild_crc[zi] = crc32c_bits(stream, nbits);
    for (j = 0; j < 32; j++)
        set_bit(cw[crc_col], z - 32 + j, (int)((m->rebuild_crc[zi] >> j) & 1u));
    encode_codeword(m, cw, zi, z);
    if (syndrome_weight(m, cw, zi, z) != 0) {
        fprintf(stderr, "rebuild start codeword has nonzero syndrome\n");
        exit(1);
    }
    /* random words must encode to zero syndrome as well */
    for (c = 0; c < m->info_cols; c++)
        for (w = 0; w < words; w++)
            cw[c][w] = rng_next();
    encode_codeword(m, cw, zi, z);
    if (syndrome_weight(m, cw, zi, z) != 0) {
        fprintf(stderr, "encoder self-check failed at Z=%d\n", z);
        exit(1);
    }
    memset(cw, 0, sizeof cw);
    for (j = 0; j < 32; j++)
        set_bit(cw[crc_col], z - 32 + j, (int)((m->rebuild_crc[zi] >> j) & 1u));
    encode_codeword(m, cw, zi, z);
    memcpy(m->rebuild_init[zi], cw, sizeof cw);
}

/* OUTPUT */
static void hex_column(FILE *f, const uint64_t *col, int z)
{
    int w;
    fprintf(f, "256'h");
    for (w = WORDS_MAX - 1; w >= 0; w--)
        fprintf(f, "%016llx", (unsigned long long)(w < z / 64 ? col[w] : 0));
}

static void write_sched_bit(FILE *f, const code_def *m, const char *name, const int *values, int stride)
{
    int n;
    fprintf(f, "  function automatic %s;\n    input [8:0] tab_idx;\n    begin\n      case (tab_idx)\n", name);
    for (n = 0; n < m->sched_len; n++)
        if (values[n * stride])
            fprintf(f, "        9'd%d: %s = 1'b1;\n", n, name);
    fprintf(f, "        default: %s = 1'b0;\n      endcase\n    end\n  endfunction\n\n", name);
}

/* Functions of one code; sfx is appended to every name. */
static void write_code_functions(FILE *f, const code_def *m, const char *sfx, int with_banks)
{
    int n, c, k, side;
    static const char side_name[2] = {'a', 'b'};
    int first[SCHED_MAX], last[SCHED_MAX];
    char name[64];

    fprintf(f, "  function automatic [3:0] pls_sched_layer%s;\n    input [8:0] tab_idx;\n    begin\n      case (tab_idx)\n",
            sfx);
    for (n = 0; n < m->sched_len; n++)
        fprintf(f, "        9'd%d: pls_sched_layer%s = 4'd%d;\n", n, sfx, m->sched_layer[n]);
    fprintf(f, "        default: pls_sched_layer%s = 4'd0;\n      endcase\n    end\n  endfunction\n\n", sfx);

    for (n = 0; n < m->sched_len; n++) {
        first[n] = m->sched_first[n];
        last[n] = m->sched_last[n];
    }
    snprintf(name, sizeof name, "pls_sched_first_pair%s", sfx);
    write_sched_bit(f, m, name, first, 1);
    snprintf(name, sizeof name, "pls_sched_last_pair%s", sfx);
    write_sched_bit(f, m, name, last, 1);
    for (side = 0; side < 2; side++) {
        snprintf(name, sizeof name, "pls_sched_valid_%c%s", side_name[side], sfx);
        write_sched_bit(f, m, name, &m->sched_valid[0][side], 2);
    }
    for (side = 0; side < 2; side++) {
        fprintf(f, "  function automatic [7:0] pls_sched_col_%c%s;\n    input [8:0] tab_idx;\n    begin\n      case (tab_idx)\n",
                side_name[side], sfx);
        for (n = 0; n < m->sched_len; n++)
            fprintf(f, "        9'd%d: pls_sched_col_%c%s = 8'd%d;\n", n, side_name[side], sfx, m->sched_col[n][side]);
        fprintf(f, "        default: pls_sched_col_%c%s = 8'd0;\n      endcase\n    end\n  endfunction\n\n",
                side_name[side], sfx);
    }
    for (side = 0; side < 2; side++) {
        snprintf(name, sizeof name, "pls_sched_init_%c%s", side_name[side], sfx);
        write_sched_bit(f, m, name, &m->sched_init[0][side], 2);
    }
    for (side = 0; side < 2; side++) {
        fprintf(f, "  function automatic [7:0] pls_sched_shift_%c%s;\n    input [8:0] tab_idx;\n    input tab_z64;\n"
                   "    begin\n      case (tab_idx)\n",
                side_name[side], sfx);
        for (n = 0; n < m->sched_len; n++)
            fprintf(f, "        9'd%d: pls_sched_shift_%c%s = tab_z64 ? 8'd%d : 8'd%d;\n", n, side_name[side], sfx,
                    m->sched_shift[1][n][side], m->sched_shift[0][n][side]);
        fprintf(f, "        default: pls_sched_shift_%c%s = 8'd0;\n      endcase\n    end\n  endfunction\n\n",
                side_name[side], sfx);
    }

    fprintf(f, "  function automatic [2:0] pls_col_weight%s;\n    input [7:0] tab_col;\n    begin\n      case (tab_col)\n",
            sfx);
    for (c = 0; c < m->cols; c++)
        fprintf(f, "        8'd%d: pls_col_weight%s = 3'd%d;\n", c, sfx, m->col_weight[c]);
    fprintf(f, "        default: pls_col_weight%s = 3'd0;\n      endcase\n    end\n  endfunction\n\n", sfx);

    fprintf(f, "  function automatic [3:0] pls_col_row%s;\n    input [7:0] tab_col;\n    input [1:0] tab_k;\n"
               "    begin\n      case ({tab_col, tab_k})\n",
            sfx);
    for (c = 0; c < m->cols; c++)
        for (k = 0; k < m->col_weight[c]; k++)
            if (m->col_rows[c][k] != 0)
                fprintf(f, "        {8'd%d, 2'd%d}: pls_col_row%s = 4'd%d;\n", c, k, sfx, m->col_rows[c][k]);
    fprintf(f, "        default: pls_col_row%s = 4'd0;\n      endcase\n    end\n  endfunction\n\n", sfx);

    fprintf(f, "  function automatic [7:0] pls_col_shift%s;\n    input [7:0] tab_col;\n    input [1:0] tab_k;\n"
               "    input tab_z64;\n    begin\n      case ({tab_col, tab_k})\n",
            sfx);
    for (c = 0; c < m->cols; c++)
        for (k = 0; k < m->col_weight[c]; k++)
            if (m->col_shift[0][c][k] != 0 || m->col_shift[1][c][k] != 0)
                fprintf(f, "        {8'd%d, 2'd%d}: pls_col_shift%s = tab_z64 ? 8'd%d : 8'd%d;\n", c, k, sfx,
                        m->col_shift[1][c][k], m->col_shift[0][c][k]);
    fprintf(f, "        default: pls_col_shift%s = 8'd0;\n      endcase\n    end\n  endfunction\n\n", sfx);

    if (with_banks) {
        fprintf(f, "  function automatic pls_col_bank;\n    input [7:0] tab_col;\n    begin\n      case (tab_col)\n");
        for (c = 0; c < COLS; c++)
            if (col_bank[c])
                fprintf(f, "        8'd%d: pls_col_bank = 1'b1;\n", c);
        fprintf(f, "        default: pls_col_bank = 1'b0;\n      endcase\n    end\n  endfunction\n\n");

        fprintf(f, "  function automatic [6:0] pls_col_addr;\n    input [7:0] tab_col;\n    begin\n      case (tab_col)\n");
        for (c = 0; c < COLS; c++)
            fprintf(f, "        8'd%d: pls_col_addr = 7'd%d;\n", c, col_addr[c]);
        fprintf(f, "        default: pls_col_addr = 7'd0;\n      endcase\n    end\n  endfunction\n\n");
    }

    fprintf(f, "  function automatic [255:0] pls_rebuild_init_col%s;\n    input [7:0] tab_col;\n    input tab_z64;\n"
               "    begin\n      case ({tab_z64, tab_col})\n",
            sfx);
    for (k = 0; k < 2; k++)
        for (c = 0; c < m->cols; c++) {
            int w, any = 0;
            for (w = 0; w < WORDS_MAX; w++)
                any |= m->rebuild_init[k][c][w] != 0;
            if (!any)
                continue;
            fprintf(f, "        {1'b%d, 8'd%d}: pls_rebuild_init_col%s = ", k, c, sfx);
            hex_column(f, m->rebuild_init[k][c], k ? 64 : 256);
            fprintf(f, ";\n");
        }
    fprintf(f, "        default: pls_rebuild_init_col%s = 256'd0;\n      endcase\n    end\n  endfunction\n", sfx);
}

static void write_vh(const char *path)
{
    FILE *f = fopen(path, "w");
    if (!f) {
        perror(path);
        exit(1);
    }
    fprintf(f, "// Generated by %s (make code-table); do not edit.\n", generator_name);
    fprintf(f, "// LDPC base matrix, layer schedule and rebuild start codeword for Z = 256 and Z = 64.\n\n");
    fprintf(f, "  localparam integer PLS_SCHED_LEN = %d;\n", code_4k.sched_len);
    fprintf(f, "  localparam integer PLS_MAX_LAYER_PAIRS = %d;\n\n", code_4k.max_layer_pairs);
    write_code_functions(f, &code_4k, "", 1);

    fprintf(f, "\n  // 2 KIB CODE\n  // A column keeps the bank and address of the 4 KiB column of the same index.\n\n");
    fprintf(f, "  localparam integer PLS_SCHED_LEN_2K = %d;\n", code_2k.sched_len);
    fprintf(f, "  localparam integer PLS_MAX_LAYER_PAIRS_2K = %d;\n\n", code_2k.max_layer_pairs);
    write_code_functions(f, &code_2k, "_2k", 0);
    fclose(f);
}

static void write_int_array(FILE *f, const char *type, const char *name, const int *values, int count)
{
    int i;
    fprintf(f, "static const %s %s[%d] = {", type, name, count);
    for (i = 0; i < count; i++)
        fprintf(f, "%s%s%d", i ? "," : "", (i % 16) ? " " : "\n    ", values[i]);
    fprintf(f, "\n};\n\n");
}

/* C arrays of one code; sfx is appended to every name. */
static void write_code_arrays(FILE *f, const code_def *m, const char *sfx, int with_banks)
{
    int flat[SCHED_MAX * 2], n, c, k, zi;
    int colflat[COLS * MAX_WEIGHT];
    char name[64];

    /* columns */
    snprintf(name, sizeof name, "pls_tab_col_weight%s", sfx);
    write_int_array(f, "uint8_t", name, m->col_weight, m->cols);
    for (c = 0; c < m->cols; c++)
        for (k = 0; k < MAX_WEIGHT; k++)
            colflat[c * MAX_WEIGHT + k] = k < m->col_weight[c] ? m->col_rows[c][k] : 0;
    snprintf(name, sizeof name, "pls_tab_col_row%s", sfx);
    write_int_array(f, "uint8_t", name, colflat, m->cols * MAX_WEIGHT);
    for (zi = 0; zi < 2; zi++) {
        for (c = 0; c < m->cols; c++)
            for (k = 0; k < MAX_WEIGHT; k++)
                colflat[c * MAX_WEIGHT + k] = k < m->col_weight[c] ? m->col_shift[zi][c][k] : 0;
        snprintf(name, sizeof name, "%s%s", zi ? "pls_tab_col_shift64" : "pls_tab_col_shift256", sfx);
        write_int_array(f, "uint16_t", name, colflat, m->cols * MAX_WEIGHT);
    }
    if (with_banks) {
        write_int_array(f, "uint8_t", "pls_tab_col_bank", col_bank, COLS);
        write_int_array(f, "uint8_t", "pls_tab_col_addr", col_addr, COLS);
    }

    /* schedule */
    snprintf(name, sizeof name, "pls_tab_sched_layer%s", sfx);
    write_int_array(f, "uint8_t", name, m->sched_layer, m->sched_len);
    snprintf(name, sizeof name, "pls_tab_sched_first_pair%s", sfx);
    write_int_array(f, "uint8_t", name, m->sched_first, m->sched_len);
    snprintf(name, sizeof name, "pls_tab_sched_last_pair%s", sfx);
    write_int_array(f, "uint8_t", name, m->sched_last, m->sched_len);
    for (n = 0; n < m->sched_len * 2; n++)
        flat[n] = m->sched_valid[n / 2][n % 2];
    snprintf(name, sizeof name, "pls_tab_sched_valid%s", sfx);
    write_int_array(f, "uint8_t", name, flat, m->sched_len * 2);
    for (n = 0; n < m->sched_len * 2; n++)
        flat[n] = m->sched_col[n / 2][n % 2];
    snprintf(name, sizeof name, "pls_tab_sched_col%s", sfx);
    write_int_array(f, "uint8_t", name, flat, m->sched_len * 2);
    for (n = 0; n < m->sched_len * 2; n++)
        flat[n] = m->sched_init[n / 2][n % 2];
    snprintf(name, sizeof name, "pls_tab_sched_init%s", sfx);
    write_int_array(f, "uint8_t", name, flat, m->sched_len * 2);
    for (zi = 0; zi < 2; zi++) {
        for (n = 0; n < m->sched_len * 2; n++)
            flat[n] = m->sched_shift[zi][n / 2][n % 2];
        snprintf(name, sizeof name, "%s%s", zi ? "pls_tab_sched_shift64" : "pls_tab_sched_shift256", sfx);
        write_int_array(f, "uint16_t", name, flat, m->sched_len * 2);
    }

    /* rebuild start codeword, 64-bit words, word 0 holds bits 63:0 */
    for (zi = 0; zi < 2; zi++) {
        int words = zi ? 1 : 4;
        fprintf(f, "static const uint64_t %s%s[%d] = {", zi ? "pls_tab_rebuild_init64" : "pls_tab_rebuild_init256", sfx,
                m->cols * words);
        for (c = 0; c < m->cols; c++)
            for (k = 0; k < words; k++)
                fprintf(f, "%s%s0x%016llxull", (c || k) ? "," : "", ((c * words + k) % 4) ? " " : "\n    ",
                        (unsigned long long)m->rebuild_init[zi][c][k]);
        fprintf(f, "\n};\n\n");
    }
}

static void write_h(const char *path)
{
    FILE *f = fopen(path, "w");
    if (!f) {
        perror(path);
        exit(1);
    }
    fprintf(f, "/* Generated by %s (make code-table); do not edit. */\n", generator_name);
    fprintf(f, "#ifndef PLS_CODE_TABLE_H\n#define PLS_CODE_TABLE_H\n\n#include <stdint.h>\n\n");
    fprintf(f, "#define PLS_ROWS %d\n#define PLS_COLS %d\n#define PLS_INFO_COLS %d\n", ROWS, COLS, INFO_COLS);
    fprintf(f, "#define PLS_SCHED_LEN %d\n#define PLS_MAX_LAYER_PAIRS %d\n", code_4k.sched_len, code_4k.max_layer_pairs);
    fprintf(f, "#define PLS_REBUILD_K256 0x%08Xu\n#define PLS_REBUILD_K64 0x%08Xu\n\n", code_4k.rebuild_crc[0],
            code_4k.rebuild_crc[1]);
    write_code_arrays(f, &code_4k, "", 1);

    fprintf(f, "/* 2 KiB code, whose column keeps the bank and address of the 4 KiB column of the same index */\n");
    fprintf(f, "#define PLS_ROWS_2K %d\n#define PLS_COLS_2K %d\n#define PLS_INFO_COLS_2K %d\n", ROWS_2K, COLS_2K,
            INFO_COLS_2K);
    fprintf(f, "#define PLS_SCHED_LEN_2K %d\n#define PLS_MAX_LAYER_PAIRS_2K %d\n", code_2k.sched_len,
            code_2k.max_layer_pairs);
    fprintf(f, "#define PLS_REBUILD_K256_2K 0x%08Xu\n#define PLS_REBUILD_K64_2K 0x%08Xu\n\n", code_2k.rebuild_crc[0],
            code_2k.rebuild_crc[1]);
    write_code_arrays(f, &code_2k, "_2k", 0);
    fprintf(f, "#endif\n");
    fclose(f);
}

static void prove_girth(const code_def *m)
{
    int zi;
    for (zi = 0; zi < 2; zi++)
        if (prove_girth6(m, zi, zi ? 64 : 256) != 0)
            exit(1);
}

int main(int argc, char **argv)
{
    int gap;
    if (argc != 3) {
        fprintf(stderr, "usage: %s VH_FILE H_FILE\n", argv[0]);
        return 2;
    }

    /* 4 KIB CODE */
    choose_row_patterns(&code_4k);
    set_parity_structure(&code_4k);
    build_row_members(&code_4k);
    choose_shifts(&code_4k, 0, 256, 50000);
    choose_shifts(&code_4k, 1, 64, 50000);
    prove_girth(&code_4k);
    choose_banks(&code_4k);
    build_schedule(&code_4k);
    build_rebuild_init(&code_4k, 0, 256);
    build_rebuild_init(&code_4k, 1, 64);

    /* 2 KIB CODE, its own random stream so the 4 KiB code never moves */
    rng_state = SEED_2K;
    set_parity_structure(&code_2k);
    choose_rows_2k(&code_2k);
    build_row_members(&code_2k);
    choose_shifts(&code_2k, 0, 256, 50000);
    choose_shifts(&code_2k, 1, 64, 50000);
    prove_girth(&code_2k);
    build_schedule_2k(&code_2k);
    prove_structure_2k(&code_2k);
    gap = prove_no_stall_2k(&code_2k);
    build_rebuild_init(&code_2k, 0, 256);
    build_rebuild_init(&code_2k, 1, 64);

    write_vh(argv[1]);
    write_h(argv[2]);
    fprintf(stderr, "4K schedule %d pairs, largest layer %d pairs, K256 %08X, K64 %08X\n", code_4k.sched_len,
            code_4k.max_layer_pairs, code_4k.rebuild_crc[0], code_4k.rebuild_crc[1]);
    fprintf(stderr, "2K schedule %d pairs, largest layer %d pairs, K256 %08X, K64 %08X, no stall at write latency 1 to %d, "
                    "read %d cycles after write at latency %d\n",
            code_2k.sched_len, code_2k.max_layer_pairs, code_2k.rebuild_crc[0], code_2k.rebuild_crc[1],
            WRITE_LATENCY_MAX_2K, gap, WRITE_LATENCY_2K);
    return 0;
}
