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
#define SEED 0x5ee0c0de2026ull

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

/* MATRIX */
static int col_weight[COLS];
static int col_rows[COLS][MAX_WEIGHT];
static int col_shift[2][COLS][MAX_WEIGHT]; /* [0] Z = 256, [1] Z = 64 */
static int col_bank[COLS];
static int col_addr[COLS];
static int row_member[ROWS][COLS];         /* index k into col_rows, or -1 */

/* SCHEDULE */
static int sched_len;
static int max_layer_pairs;
static int sched_layer[SCHED_MAX];
static int sched_first[SCHED_MAX];
static int sched_last[SCHED_MAX];
static int sched_valid[SCHED_MAX][2];
static int sched_col[SCHED_MAX][2];
static int sched_init[SCHED_MAX][2];
static int sched_shift[2][SCHED_MAX][2];

/* REBUILD START CODEWORD */
static uint64_t rebuild_init[2][COLS][WORDS_MAX];
static uint32_t rebuild_crc[2];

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

static void choose_row_patterns(void)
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
        col_weight[c] = 4;
        memcpy(col_rows[c], pattern_rows[column_pattern[c]], sizeof col_rows[c]);
    }
}

/* PARITY STRUCTURE */
static void set_parity_structure(void)
{
    int j, z;
    col_weight[130] = 3;
    col_rows[130][0] = 0;
    col_rows[130][1] = 8;
    col_rows[130][2] = 15;
    col_rows[130][3] = 0;
    for (z = 0; z < 2; z++) {
        col_shift[z][130][0] = 1;
        col_shift[z][130][1] = 0;
        col_shift[z][130][2] = 1;
        col_shift[z][130][3] = 0;
    }
    for (j = 0; j < 15; j++) {
        int c = 131 + j;
        col_weight[c] = 2;
        col_rows[c][0] = j;
        col_rows[c][1] = j + 1;
        col_rows[c][2] = 0;
        col_rows[c][3] = 0;
        for (z = 0; z < 2; z++)
            memset(col_shift[z][c], 0, sizeof col_shift[z][c]);
    }
}

static void build_row_members(void)
{
    int r, c, k;
    for (r = 0; r < ROWS; r++)
        for (c = 0; c < COLS; c++)
            row_member[r][c] = -1;
    for (c = 0; c < COLS; c++)
        for (k = 0; k < col_weight[c]; k++)
            row_member[col_rows[c][k]][c] = k;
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

static void place_column(int c, const int *shift, int z)
{
    int i, j, b, v, w = col_weight[c];
    for (i = 0; i < w; i++)
        for (j = 0; j < w; j++) {
            int a, x, e;
            if (i == j)
                continue;
            a = col_rows[c][i];
            x = col_rows[c][j];
            e = mod_z(shift[i] - shift[j], z);
            for (b = 0; b < ROWS; b++) {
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
                diff_count[col_rows[c][i]][col_rows[c][j]][mod_z(shift[i] - shift[j], z)]++;
}

static long four_cycles(int c, const int *shift, int z)
{
    int i, j, w = col_weight[c];
    long n = 0;
    for (i = 0; i < w; i++)
        for (j = i + 1; j < w; j++)
            n += diff_count[col_rows[c][i]][col_rows[c][j]][mod_z(shift[i] - shift[j], z)];
    return n;
}

static long six_cycles(int c, const int *shift, int z)
{
    int i, j, w = col_weight[c];
    long n = 0;
    for (i = 0; i < w; i++)
        for (j = 0; j < w; j++) {
            if (i == j)
                continue;
            /* new column r1 -> r2, then a path r2 -> r1 closing to zero */
            n += path_count[col_rows[c][j]][col_rows[c][i]][mod_z(shift[j] - shift[i], z)];
        }
    return n;
}

static void choose_shifts(int zi, int z, int trials)
{
    int order[INFO_COLS];
    int c, i, k, t;
    long total_six = 0;
    memset(diff_count, 0, sizeof diff_count);
    memset(path_count, 0, sizeof path_count);
    for (c = PARITY_FIRST; c < COLS; c++)
        place_column(c, col_shift[zi][c], z);
    for (i = 0; i < INFO_COLS; i++)
        order[i] = i;
    for (i = INFO_COLS - 1; i > 0; i--) {
        int j = rng_below(i + 1), tmp = order[i];
        order[i] = order[j];
        order[j] = tmp;
    }
    for (i = 0; i < INFO_COLS; i++) {
        int best[MAX_WEIGHT];
        long best_six = -1;
        c = order[i];
        for (t = 0; t < trials; t++) {
            int shift[MAX_WEIGHT];
            long six;
            for (k = 0; k < MAX_WEIGHT; k++)
                shift[k] = rng_below(z);
            if (four_cycles(c, shift, z) != 0)
                continue;
            six = six_cycles(c, shift, z);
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
        memcpy(col_shift[zi][c], best, sizeof best);
        total_six += best_six;
        place_column(c, best, z);
    }
    fprintf(stderr, "Z=%d: %ld directed 6-cycle closures at placement\n", z, total_six);
}

/* Girth proof: every pair of columns, every pair of shared rows. */
static int prove_girth6(int zi, int z)
{
    int c1, c2, a, b, bad = 0;
    for (c1 = 0; c1 < COLS; c1++)
        for (c2 = c1 + 1; c2 < COLS; c2++)
            for (a = 0; a < col_weight[c1]; a++)
                for (b = a + 1; b < col_weight[c1]; b++) {
                    int r1 = col_rows[c1][a], r2 = col_rows[c1][b];
                    int k1 = row_member[r1][c2], k2 = row_member[r2][c2];
                    if (k1 < 0 || k2 < 0)
                        continue;
                    if (mod_z(col_shift[zi][c1][a] - col_shift[zi][c1][b], z) ==
                        mod_z(col_shift[zi][c2][k1] - col_shift[zi][c2][k2], z)) {
                        fprintf(stderr, "4-cycle Z=%d columns %d %d rows %d %d\n", z, c1, c2, r1, r2);
                        bad++;
                    }
                }
    return bad;
}

/* BANKS */
static int bank_cost(void)
{
    int r, c, cost = 0;
    for (r = 0; r < ROWS; r++) {
        int diff = 0;
        for (c = 0; c < COLS; c++)
            if (row_member[r][c] >= 0)
                diff += col_bank[c] ? -1 : 1;
        if (abs(diff) > 1)
            cost += abs(diff) - 1;
    }
    return cost;
}

static void choose_banks(void)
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
    cost = bank_cost();
    for (iter = 0; iter < 2000000 && cost > 0; iter++) {
        int x = rng_below(COLS), y = rng_below(COLS), next;
        if (col_bank[x] == col_bank[y])
            continue;
        col_bank[x] ^= 1;
        col_bank[y] ^= 1;
        next = bank_cost();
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
static void build_schedule(void)
{
    int seen[COLS];
    int l, c, side, n = 0;
    memset(seen, 0, sizeof seen);
    max_layer_pairs = 0;
    for (l = 0; l < ROWS; l++) {
        int list[2][COLS], count[2] = {0, 0};
        int next_shared = l < 15 ? 131 + l : 130;
        int prev_shared = l == 0 ? 130 : 130 + l;
        int pairs, p;
        /* shared with next layer first, shared with previous layer last */
        list[col_bank[next_shared]][count[col_bank[next_shared]]++] = next_shared;
        for (c = 0; c < COLS; c++)
            if (row_member[l][c] >= 0 && c != next_shared && c != prev_shared)
                list[col_bank[c]][count[col_bank[c]]++] = c;
        list[col_bank[prev_shared]][count[col_bank[prev_shared]]++] = prev_shared;
        pairs = count[0] > count[1] ? count[0] : count[1];
        if (pairs > max_layer_pairs)
            max_layer_pairs = pairs;
        /* the short side gets its empty slot in the middle pair */
        for (side = 0; side < 2; side++)
            if (count[side] < pairs) {
                int mid = pairs / 2;
                for (p = count[side]; p > mid; p--)
                    list[side][p] = list[side][p - 1];
                list[side][mid] = -1;
                count[side]++;
            }
        for (p = 0; p < pairs; p++) {
            sched_layer[n] = l;
            sched_first[n] = p == 0;
            sched_last[n] = p == pairs - 1;
            for (side = 0; side < 2; side++) {
                int col = list[side][p];
                sched_valid[n][side] = col >= 0;
                sched_col[n][side] = col >= 0 ? col : 0;
                sched_init[n][side] = 0;
                sched_shift[0][n][side] = 0;
                sched_shift[1][n][side] = 0;
                if (col >= 0) {
                    int k = row_member[l][col];
                    sched_init[n][side] = !seen[col];
                    seen[col] = 1;
                    sched_shift[0][n][side] = col_shift[0][col][k];
                    sched_shift[1][n][side] = col_shift[1][col][k];
                }
            }
            n++;
        }
    }
    sched_len = n;
    for (c = 0; c < COLS; c++)
        if (!seen[c]) {
            fprintf(stderr, "column %d never scheduled\n", c);
            exit(1);
        }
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

static void encode_codeword(uint64_t cw[COLS][WORDS_MAX], int zi, int z)
{
    uint64_t lambda[ROWS][WORDS_MAX];
    int r, c, k, w, words = z / 64;
    memset(lambda, 0, sizeof lambda);
    for (c = 0; c < INFO_COLS; c++)
        for (k = 0; k < col_weight[c]; k++)
            xor_aligned(lambda[col_rows[c][k]], cw[c], col_shift[zi][c][k], z);
    memset(cw[130], 0, sizeof cw[130]);
    for (r = 0; r < ROWS; r++)
        for (w = 0; w < words; w++)
            cw[130][w] ^= lambda[r][w];
    /* q_0 = lambda_0 ^ p130 aligned with shift 1 */
    memcpy(cw[131], lambda[0], sizeof cw[131]);
    xor_aligned(cw[131], cw[130], 1, z);
    for (r = 1; r < 15; r++) {
        for (w = 0; w < words; w++)
            cw[131 + r][w] = lambda[r][w] ^ cw[130 + r][w];
        if (r == 8)
            for (w = 0; w < words; w++)
                cw[131 + r][w] ^= cw[130][w];
    }
}

static int syndrome_weight(uint64_t cw[COLS][WORDS_MAX], int zi, int z)
{
    uint64_t acc[ROWS][WORDS_MAX];
    int c, k, r, j, weight = 0;
    memset(acc, 0, sizeof acc);
    for (c = 0; c < COLS; c++)
        for (k = 0; k < col_weight[c]; k++)
            xor_aligned(acc[col_rows[c][k]], cw[c], col_shift[zi][c][k], z);
    for (r = 0; r < ROWS; r++)
        for (j = 0; j < z; j++)
            weight += get_bit(acc[r], j);
    return weight;
}

static void build_rebuild_init(int zi, int z)
{
    uint64_t cw[COLS][WORDS_MAX];
    uint64_t stream[(INFO_COLS * ZMAX) / 64];
    long nbits = (long)INFO_COLS * z - 32;
    int c, j, w, words = z / 64;
    memset(cw, 0, sizeof cw);
    memset(stream, 0, sizeof stream);
    rebuild_crc[zi] = crc32c_bits(stream, nbits);
    for (j = 0; j < 32; j++)
        set_bit(cw[129], z - 32 + j, (int)((rebuild_crc[zi] >> j) & 1u));
    encode_codeword(cw, zi, z);
    if (syndrome_weight(cw, zi, z) != 0) {
        fprintf(stderr, "rebuild start codeword has nonzero syndrome\n");
        exit(1);
    }
    /* random words must encode to zero syndrome as well */
    for (c = 0; c < INFO_COLS; c++)
        for (w = 0; w < words; w++)
            cw[c][w] = rng_next();
    encode_codeword(cw, zi, z);
    if (syndrome_weight(cw, zi, z) != 0) {
        fprintf(stderr, "encoder self-check failed at Z=%d\n", z);
        exit(1);
    }
    memset(cw, 0, sizeof cw);
    for (j = 0; j < 32; j++)
        set_bit(cw[129], z - 32 + j, (int)((rebuild_crc[zi] >> j) & 1u));
    encode_codeword(cw, zi, z);
    memcpy(rebuild_init[zi], cw, sizeof cw);
}

/* OUTPUT */
static void hex_column(FILE *f, const uint64_t *col, int z)
{
    int w;
    fprintf(f, "256'h");
    for (w = WORDS_MAX - 1; w >= 0; w--)
        fprintf(f, "%016llx", (unsigned long long)(w < z / 64 ? col[w] : 0));
}

static void write_sched_bit(FILE *f, const char *name, const int *values, int stride)
{
    int n;
    fprintf(f, "  function automatic %s;\n    input [8:0] tab_idx;\n    begin\n      case (tab_idx)\n", name);
    for (n = 0; n < sched_len; n++)
        if (values[n * stride])
            fprintf(f, "        9'd%d: %s = 1'b1;\n", n, name);
    fprintf(f, "        default: %s = 1'b0;\n      endcase\n    end\n  endfunction\n\n", name);
}

static void write_vh(const char *path)
{
    FILE *f = fopen(path, "w");
    int n, c, k, side;
    static const char side_name[2] = {'a', 'b'};
    int first[SCHED_MAX], last[SCHED_MAX];
    if (!f) {
        perror(path);
        exit(1);
    }
    fprintf(f, "// Generated by %s (make code-table); do not edit.\n", generator_name);
    fprintf(f, "// LDPC base matrix, layer schedule and rebuild start codeword for Z = 256 and Z = 64.\n\n");
    fprintf(f, "  localparam integer PLS_SCHED_LEN = %d;\n", sched_len);
    fprintf(f, "  localparam integer PLS_MAX_LAYER_PAIRS = %d;\n\n", max_layer_pairs);

    fprintf(f, "  function automatic [3:0] pls_sched_layer;\n    input [8:0] tab_idx;\n    begin\n      case (tab_idx)\n");
    for (n = 0; n < sched_len; n++)
        fprintf(f, "        9'd%d: pls_sched_layer = 4'd%d;\n", n, sched_layer[n]);
    fprintf(f, "        default: pls_sched_layer = 4'd0;\n      endcase\n    end\n  endfunction\n\n");

    for (n = 0; n < sched_len; n++) {
        first[n] = sched_first[n];
        last[n] = sched_last[n];
    }
    write_sched_bit(f, "pls_sched_first_pair", first, 1);
    write_sched_bit(f, "pls_sched_last_pair", last, 1);
    for (side = 0; side < 2; side++) {
        char name[64];
        snprintf(name, sizeof name, "pls_sched_valid_%c", side_name[side]);
        write_sched_bit(f, name, &sched_valid[0][side], 2);
    }
    for (side = 0; side < 2; side++) {
        fprintf(f, "  function automatic [7:0] pls_sched_col_%c;\n    input [8:0] tab_idx;\n    begin\n      case (tab_idx)\n",
                side_name[side]);
        for (n = 0; n < sched_len; n++)
            fprintf(f, "        9'd%d: pls_sched_col_%c = 8'd%d;\n", n, side_name[side], sched_col[n][side]);
        fprintf(f, "        default: pls_sched_col_%c = 8'd0;\n      endcase\n    end\n  endfunction\n\n",
                side_name[side]);
    }
    for (side = 0; side < 2; side++) {
        char name[64];
        snprintf(name, sizeof name, "pls_sched_init_%c", side_name[side]);
        write_sched_bit(f, name, &sched_init[0][side], 2);
    }
    for (side = 0; side < 2; side++) {
        fprintf(f, "  function automatic [7:0] pls_sched_shift_%c;\n    input [8:0] tab_idx;\n    input tab_z64;\n"
                   "    begin\n      case (tab_idx)\n",
                side_name[side]);
        for (n = 0; n < sched_len; n++)
            fprintf(f, "        9'd%d: pls_sched_shift_%c = tab_z64 ? 8'd%d : 8'd%d;\n", n, side_name[side],
                    sched_shift[1][n][side], sched_shift[0][n][side]);
        fprintf(f, "        default: pls_sched_shift_%c = 8'd0;\n      endcase\n    end\n  endfunction\n\n",
                side_name[side]);
    }

    fprintf(f, "  function automatic [2:0] pls_col_weight;\n    input [7:0] tab_col;\n    begin\n      case (tab_col)\n");
    for (c = 0; c < COLS; c++)
        fprintf(f, "        8'd%d: pls_col_weight = 3'd%d;\n", c, col_weight[c]);
    fprintf(f, "        default: pls_col_weight = 3'd0;\n      endcase\n    end\n  endfunction\n\n");

    fprintf(f, "  function automatic [3:0] pls_col_row;\n    input [7:0] tab_col;\n    input [1:0] tab_k;\n"
               "    begin\n      case ({tab_col, tab_k})\n");
    for (c = 0; c < COLS; c++)
        for (k = 0; k < col_weight[c]; k++)
            if (col_rows[c][k] != 0)
                fprintf(f, "        {8'd%d, 2'd%d}: pls_col_row = 4'd%d;\n", c, k, col_rows[c][k]);
    fprintf(f, "        default: pls_col_row = 4'd0;\n      endcase\n    end\n  endfunction\n\n");

    fprintf(f, "  function automatic [7:0] pls_col_shift;\n    input [7:0] tab_col;\n    input [1:0] tab_k;\n    input tab_z64;\n"
               "    begin\n      case ({tab_col, tab_k})\n");
    for (c = 0; c < COLS; c++)
        for (k = 0; k < col_weight[c]; k++)
            if (col_shift[0][c][k] != 0 || col_shift[1][c][k] != 0)
                fprintf(f, "        {8'd%d, 2'd%d}: pls_col_shift = tab_z64 ? 8'd%d : 8'd%d;\n", c, k,
                        col_shift[1][c][k], col_shift[0][c][k]);
    fprintf(f, "        default: pls_col_shift = 8'd0;\n      endcase\n    end\n  endfunction\n\n");

    fprintf(f, "  function automatic pls_col_bank;\n    input [7:0] tab_col;\n    begin\n      case (tab_col)\n");
    for (c = 0; c < COLS; c++)
        if (col_bank[c])
            fprintf(f, "        8'd%d: pls_col_bank = 1'b1;\n", c);
    fprintf(f, "        default: pls_col_bank = 1'b0;\n      endcase\n    end\n  endfunction\n\n");

    fprintf(f, "  function automatic [6:0] pls_col_addr;\n    input [7:0] tab_col;\n    begin\n      case (tab_col)\n");
    for (c = 0; c < COLS; c++)
        fprintf(f, "        8'd%d: pls_col_addr = 7'd%d;\n", c, col_addr[c]);
    fprintf(f, "        default: pls_col_addr = 7'd0;\n      endcase\n    end\n  endfunction\n\n");

    fprintf(f, "  function automatic [255:0] pls_rebuild_init_col;\n    input [7:0] tab_col;\n    input tab_z64;\n"
               "    begin\n      case ({tab_z64, tab_col})\n");
    for (k = 0; k < 2; k++)
        for (c = 0; c < COLS; c++) {
            int w, any = 0;
            for (w = 0; w < WORDS_MAX; w++)
                any |= rebuild_init[k][c][w] != 0;
            if (!any)
                continue;
            fprintf(f, "        {1'b%d, 8'd%d}: pls_rebuild_init_col = ", k, c);
            hex_column(f, rebuild_init[k][c], k ? 64 : 256);
            fprintf(f, ";\n");
        }
    fprintf(f, "        default: pls_rebuild_init_col = 256'd0;\n      endcase\n    end\n  endfunction\n");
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

static void write_h(const char *path)
{
    FILE *f = fopen(path, "w");
    int flat[SCHED_MAX * 2], n, c, k, zi;
    int colflat[COLS * MAX_WEIGHT];
    if (!f) {
        perror(path);
        exit(1);
    }
    fprintf(f, "/* Generated by %s (make code-table); do not edit. */\n", generator_name);
    fprintf(f, "#ifndef PLS_CODE_TABLE_H\n#define PLS_CODE_TABLE_H\n\n#include <stdint.h>\n\n");
    fprintf(f, "#define PLS_ROWS %d\n#define PLS_COLS %d\n#define PLS_INFO_COLS %d\n", ROWS, COLS, INFO_COLS);
    fprintf(f, "#define PLS_SCHED_LEN %d\n#define PLS_MAX_LAYER_PAIRS %d\n", sched_len, max_layer_pairs);
    fprintf(f, "#define PLS_REBUILD_K256 0x%08Xu\n#define PLS_REBUILD_K64 0x%08Xu\n\n", rebuild_crc[0],
            rebuild_crc[1]);

    /* columns */
    write_int_array(f, "uint8_t", "pls_tab_col_weight", col_weight, COLS);
    for (c = 0; c < COLS; c++)
        for (k = 0; k < MAX_WEIGHT; k++)
            colflat[c * MAX_WEIGHT + k] = k < col_weight[c] ? col_rows[c][k] : 0;
    write_int_array(f, "uint8_t", "pls_tab_col_row", colflat, COLS * MAX_WEIGHT);
    for (zi = 0; zi < 2; zi++) {
        for (c = 0; c < COLS; c++)
            for (k = 0; k < MAX_WEIGHT; k++)
                colflat[c * MAX_WEIGHT + k] = k < col_weight[c] ? col_shift[zi][c][k] : 0;
        write_int_array(f, "uint16_t", zi ? "pls_tab_col_shift64" : "pls_tab_col_shift256", colflat,
                        COLS * MAX_WEIGHT);
    }
    write_int_array(f, "uint8_t", "pls_tab_col_bank", col_bank, COLS);
    write_int_array(f, "uint8_t", "pls_tab_col_addr", col_addr, COLS);

    /* schedule */
    write_int_array(f, "uint8_t", "pls_tab_sched_layer", sched_layer, sched_len);
    write_int_array(f, "uint8_t", "pls_tab_sched_first_pair", sched_first, sched_len);
    write_int_array(f, "uint8_t", "pls_tab_sched_last_pair", sched_last, sched_len);
    for (n = 0; n < sched_len * 2; n++)
        flat[n] = sched_valid[n / 2][n % 2];
    write_int_array(f, "uint8_t", "pls_tab_sched_valid", flat, sched_len * 2);
    for (n = 0; n < sched_len * 2; n++)
        flat[n] = sched_col[n / 2][n % 2];
    write_int_array(f, "uint8_t", "pls_tab_sched_col", flat, sched_len * 2);
    for (n = 0; n < sched_len * 2; n++)
        flat[n] = sched_init[n / 2][n % 2];
    write_int_array(f, "uint8_t", "pls_tab_sched_init", flat, sched_len * 2);
    for (zi = 0; zi < 2; zi++) {
        for (n = 0; n < sched_len * 2; n++)
            flat[n] = sched_shift[zi][n / 2][n % 2];
        write_int_array(f, "uint16_t", zi ? "pls_tab_sched_shift64" : "pls_tab_sched_shift256", flat,
                        sched_len * 2);
    }

    /* rebuild start codeword, 64-bit words, word 0 holds bits 63:0 */
    for (zi = 0; zi < 2; zi++) {
        int words = zi ? 1 : 4;
        fprintf(f, "static const uint64_t %s[%d] = {", zi ? "pls_tab_rebuild_init64" : "pls_tab_rebuild_init256",
                COLS * words);
        for (c = 0; c < COLS; c++)
            for (k = 0; k < words; k++)
                fprintf(f, "%s%s0x%016llxull", (c || k) ? "," : "", ((c * words + k) % 4) ? " " : "\n    ",
                        (unsigned long long)rebuild_init[zi][c][k]);
        fprintf(f, "\n};\n\n");
    }
    fprintf(f, "#endif\n");
    fclose(f);
}

int main(int argc, char **argv)
{
    int zi;
    if (argc != 3) {
        fprintf(stderr, "usage: %s VH_FILE H_FILE\n", argv[0]);
        return 2;
    }
    choose_row_patterns();
    set_parity_structure();
    build_row_members();
    choose_shifts(0, 256, 50000);
    choose_shifts(1, 64, 50000);
    for (zi = 0; zi < 2; zi++)
        if (prove_girth6(zi, zi ? 64 : 256) != 0)
            return 1;
    choose_banks();
    build_schedule();
    build_rebuild_init(0, 256);
    build_rebuild_init(1, 64);
    write_vh(argv[1]);
    write_h(argv[2]);
    fprintf(stderr, "schedule %d pairs, largest layer %d pairs, K256 %08X, K64 %08X\n", sched_len, max_layer_pairs,
            rebuild_crc[0], rebuild_crc[1]);
    return 0;
}
