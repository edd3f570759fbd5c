#include <math.h>
#include <pthread.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#include "pls_model_internal.h"

pls_word *pls_model_word(int h);

/* code of the decoder figures, 4 KiB unless the 2 KiB section runs */
static const pls_code *fer_code = &pls_code_active;

typedef struct {
    int soft;
    double raw_ber;
    int soft_delta;
    int count;
    uint64_t seed;
    pls_decoder_config config;
    int run_real;
    double real_llr[8];
    double real_offset;
} point_setup;

typedef struct {
    long layers;
    int fixed_fail;
    int fixed_wrong;   /* converged to another codeword */
    int real_fail;
    long real_layers;
    long raw_errors;
} point_result;

typedef struct {
    const point_setup *setup;
    point_result result;
    int first;
    int step;
} worker_job;

static void *worker(void *argument)
{
    worker_job *job = (worker_job *)argument;
    const point_setup *setup = job->setup;
    const pls_code *code = fer_code;
    pls_binset *bins = (pls_binset *)malloc(sizeof *bins);
    pls_word *data = (pls_word *)malloc(sizeof *data), *hd = (pls_word *)malloc(sizeof *hd);
    pls_word *read = (pls_word *)malloc(sizeof *read);
    int i;
    memset(&job->result, 0, sizeof job->result);
    for (i = job->first; i < setup->count; i += job->step) {
        pls_rng rng;
        pls_decoder_result result;
        pls_rng_seed(&rng, setup->seed * 1000003ull + (uint64_t)i);
        pls_word_random_info(code, data, &rng);
        pls_word_encode(code, data, 1);
        if (setup->soft) {
            pls_bins_soft(code, bins, data, setup->raw_ber, setup->soft_delta, &rng);
        } else {
            *read = *data;
            pls_word_flip_ber(code, read, setup->raw_ber, &rng);
            pls_bins_hard(code, bins, read);
        }
        job->result.raw_errors += pls_word_diff(code, &bins->sense[0], data);
        pls_decode_fixed(code, bins, &setup->config, hd, &result);
        job->result.layers += result.layers;
        if (result.stop_reason != PLS_STOP_CONVERGED || pls_word_diff(code, hd, data) != 0) {
            job->result.fixed_fail++;
            if (result.stop_reason == PLS_STOP_CONVERGED)
                job->result.fixed_wrong++;
        }
        if (setup->run_real) {
            pls_decode_real(code, bins, setup->real_llr, setup->config.max_iter, setup->config.stall_iters,
                            setup->real_offset, hd, &result);
            job->result.real_layers += result.layers;
            if (result.stop_reason != PLS_STOP_CONVERGED || pls_word_diff(code, hd, data) != 0)
                job->result.real_fail++;
        }
    }
    free(bins);
    free(data);
    free(hd);
    free(read);
    return NULL;
}

static int thread_count = 8;

/* REQUIRED POINTS
 * Every figure with a target of the requirements or a budget of the design notes is counted
 * here, and the run fails at its end if one was missed, after every figure has been printed.
 * The harder points beyond the required ones are printed for the record and not counted. */
#define MISSED_NAMES 64
static int required_met, required_missed;
static char missed_names[MISSED_NAMES][96];

static const char *required(int met, const char *format, ...)
{
    va_list arguments;
    if (met) {
        required_met++;
        return "met";
    }
    if (required_missed < MISSED_NAMES) {
        va_start(arguments, format);
        vsnprintf(missed_names[required_missed], sizeof missed_names[0], format, arguments);
        va_end(arguments);
    }
    required_missed++;
    return "MISSED";
}

static int required_verdict(void)
{
    int k;
    printf("required points: %d met, %d missed\n", required_met, required_missed);
    for (k = 0; k < required_missed && k < MISSED_NAMES; k++)
        printf("  MISSED %s\n", missed_names[k]);
    fflush(stdout);
    return required_missed ? 1 : 0;
}

static point_result run_point(const point_setup *setup)
{
    pthread_t threads[64];
    worker_job jobs[64];
    point_result total;
    int t;
    memset(&total, 0, sizeof total);
    for (t = 0; t < thread_count; t++) {
        jobs[t].setup = setup;
        jobs[t].first = t;
        jobs[t].step = thread_count;
        pthread_create(&threads[t], NULL, worker, &jobs[t]);
    }
    for (t = 0; t < thread_count; t++) {
        pthread_join(threads[t], NULL);
        total.layers += jobs[t].result.layers;
        total.fixed_fail += jobs[t].result.fixed_fail;
        total.fixed_wrong += jobs[t].result.fixed_wrong;
        total.real_fail += jobs[t].result.real_fail;
        total.real_layers += jobs[t].result.real_layers;
        total.raw_errors += jobs[t].result.raw_errors;
    }
    return total;
}

/* Settings under test; -1 keeps the model's register defaults. */
static int tune_magnitude = -1, tune_offset = -1, tune_stall = -1, tune_delta = -1, tune_cap = 15;

/* A soft table is the channel's bin LLRs at the operating point, scaled so that bin 0 gets the
 * magnitude, then clipped to the cap, which is also the hard read's magnitude. */
static void scaled_table(double raw_ber, int magnitude, int soft_delta, int table[8])
{
    double llr[8];
    int b;
    pls_soft_llr_table(raw_ber, soft_delta, llr);
    for (b = 0; b < 8; b++) {
        int v = (int)lround(llr[b] * magnitude / llr[0]);
        table[b] = v > tune_cap ? tune_cap : (v < -tune_cap ? -tune_cap : v);
    }
}

/* DEFAULT DECODER SETTINGS, mirrored from the model's register defaults */
static void setup_point(point_setup *setup, int soft, double raw_ber, int count, uint64_t seed)
{
    double llr[8];
    int b;
    memset(setup, 0, sizeof *setup);
    setup->soft = soft;
    setup->raw_ber = raw_ber;
    setup->count = count;
    setup->seed = seed;
    setup->soft_delta = pls_default_config[PLS_CFG_SOFT_DELTA];
    setup->config.max_iter = pls_default_config[PLS_CFG_MAX_ITER];
    setup->config.stall_iters = pls_default_config[PLS_CFG_STALL_ITERS];
    setup->config.offset = pls_default_config[PLS_CFG_OFFSET];
    memcpy(setup->config.llr, pls_default_llr_table[0], sizeof setup->config.llr);
    if (tune_delta >= 0)
        setup->soft_delta = tune_delta;
    if (tune_offset >= 0)
        setup->config.offset = tune_offset;
    if (tune_stall >= 0)
        setup->config.stall_iters = tune_stall;
    if (tune_magnitude >= 0)
        scaled_table(soft ? raw_ber : 8e-3, tune_magnitude, setup->soft_delta, setup->config.llr);
    if (soft)
        pls_soft_llr_table(raw_ber, setup->soft_delta, llr);
    for (b = 0; b < 8; b++)
        setup->real_llr[b] = soft ? llr[b] : (b < 4 ? pls_hard_llr(raw_ber) : -pls_hard_llr(raw_ber));
}

static void print_point(const char *name, const point_setup *setup, const point_result *r)
{
    double bits = (double)setup->count * fer_code->cols * 256, layers = fer_code->rows;
    printf("%-26s raw BER %.2e (measured %.3e), %d codewords: fixed fail %d (converged wrong %d), mean iter %.3f",
           name, setup->raw_ber, r->raw_errors / bits, setup->count, r->fixed_fail, r->fixed_wrong,
           r->layers / layers / setup->count);
    if (setup->run_real) {
        printf(", float fail %d (offset %.2f), float mean iter %.3f", r->real_fail, setup->real_offset,
               r->real_layers / layers / setup->count);
        if (r->real_fail)
            printf(", ratio %.2f", (double)r->fixed_fail / r->real_fail);
        else
            printf(", ratio undefined (float 0)");
    }
    printf("\n");
    fflush(stdout);
}

/* The float reference gets its own best offset, from the candidates below on separate codewords. */
static double fixed_real_offset = -1.0;
static int skip_real;

static double tune_real_offset(int soft, double raw_ber, int count)
{
    static const double candidates[] = {0.25, 0.5, 0.75, 1.0};
    double best = 0.0;
    int best_fail = -1, k;
    if (fixed_real_offset >= 0.0)
        return fixed_real_offset;
    for (k = 0; k < (int)(sizeof candidates / sizeof candidates[0]); k++) {
        point_setup setup;
        point_result r;
        setup_point(&setup, soft, raw_ber, count, 99);
        setup.run_real = 1;
        setup.real_offset = candidates[k];
        r = run_point(&setup);
        if (best_fail < 0 || r.real_fail < best_fail) {
            best_fail = r.real_fail;
            best = candidates[k];
        }
    }
    return best;
}

/* Bin LLRs of the TLC channel around the suggested read levels, every page type,
 * symmetrized and scaled so that bin 0 gets the hard read's magnitude. */
static void derive_tables(void)
{
    static const int shifts[4] = {20, 40, 60, 80};
    int data, sense, bins, k;
    pls_model_init(256, 5);
    data = pls_cw_alloc();
    sense = pls_cw_alloc();
    bins = pls_bins_alloc();
    for (k = 0; k < 4; k++) {
        long histogram[2][8], errors = 0, total = 0;
        double llr[8];
        int page, cw, level, s, c, j, b;
        memset(histogram, 0, sizeof histogram);
        pls_nand_reset();
        pls_nand_set_retention(0, -1, shifts[k]);
        for (page = 0; page < 3; page++)
            for (cw = 0; cw < 6; cw++) {
                uint32_t offsets[2] = {0, 0};
                uint32_t column[PLS_MODEL_BIN_WORDS];
                pls_cw_random(data, 1);
                pls_nand_program(0, 1, page, cw, data);
                for (level = 1; level <= 7; level++)
                    offsets[(level - 1) >> 2] |= (uint32_t)(pls_nand_suggested_offset(0, 1, level) & 0xFF)
                                                 << (8 * ((level - 1) & 3));
                for (s = 0; s < PLS_MODEL_SENSES; s++) {
                    pls_nand_read(sense, 0, 1, page, cw, offsets, s, pls_default_config[PLS_CFG_SOFT_DELTA]);
                    pls_bins_set_sense(bins, s, sense);
                }
                pls_bins_get_sense(bins, 0, sense);
                errors += pls_cw_diff(sense, data);
                total += PLS_MODEL_COLS * 256;
                for (c = 0; c < PLS_MODEL_COLS; c++) {
                    pls_bins_get_col(bins, c, column);
                    for (j = 0; j < 256; j++) {
                        int value = 0, bit;
                        for (bit = 0; bit < 3; bit++)
                            value |= (int)((column[(3 * j + bit) >> 5] >> ((3 * j + bit) & 31)) & 1u) << bit;
                        histogram[pls_cw_get_bit(data, c, j)][value]++;
                    }
                }
            }
        for (b = 0; b < 8; b++)
            llr[b] = log((histogram[0][b] + 0.5) / (histogram[1][b] + 0.5));
        printf("retention %d, centre raw BER %.2e, table:", shifts[k], (double)errors / total);
        for (b = 0; b < 8; b++) {
            double magnitude = 0.5 * (fabs(llr[b]) + fabs(llr[7 - b]));
            long value = lround(magnitude * 8.0 / (0.5 * (fabs(llr[0]) + fabs(llr[7]))));
            printf(" %ld", b < 4 ? value : -value);
        }
        printf("   (LLR");
        for (b = 0; b < 8; b++)
            printf(" %.2f", llr[b]);
        printf(")\n");
    }
}

/* BIT-FLIPPING TIER
 * BF alone runs the engine on every codeword. The tier runs the decode request of the ladder,
 * so eligibility, the release check and the fallback to min-sum are those of the model. */
#define WEIGHT_BANDS 64
#define WEIGHT_BAND 16

static int bf_settings[PLS_BF_CFG_FIELDS];

typedef struct {
    int tier;
    int bf_off;
    int soft;
    double raw_ber;
    int count;
    uint64_t seed;
} bf_setup;

typedef struct {
    int success;       /* the sent codeword */
    int wrong;         /* converged to another codeword */
    long iterations;   /* over every decode, a failure counting its last iteration */
    int max_iterations; /* of a successful decode */
    long cycles;
    int band_total[WEIGHT_BANDS];
    int band_success[WEIGHT_BANDS];
    int eligible;
    int fallback_converge;
    int fallback_check;
    int core_decodes;
    long core_layers;
    int fail;          /* tier: not released, or released data that is not the sent codeword */
} bf_point;

typedef struct {
    const bf_setup *setup;
    bf_point result;
    int first;
    int step;
} bf_job;

static void *bf_worker(void *argument)
{
    bf_job *job = (bf_job *)argument;
    const bf_setup *setup = job->setup;
    const pls_code *code = fer_code;
    pls_binset *bins = (pls_binset *)malloc(sizeof *bins);
    pls_word *data = (pls_word *)malloc(sizeof *data), *out = (pls_word *)malloc(sizeof *out);
    pls_word *read = (pls_word *)malloc(sizeof *read);
    pls_decode_settings settings;
    int i;
    memset(&job->result, 0, sizeof job->result);
    memset(&settings, 0, sizeof settings);
    settings.minsum.max_iter = pls_default_config[PLS_CFG_MAX_ITER];
    settings.minsum.stall_iters = pls_default_config[PLS_CFG_STALL_ITERS];
    settings.minsum.offset = pls_default_config[PLS_CFG_OFFSET];
    memcpy(settings.minsum.llr, pls_default_llr_table[0], sizeof settings.minsum.llr);
    memcpy(settings.bf, bf_settings, sizeof settings.bf);
    settings.bf[PLS_BF_CFG_ENABLE] = !setup->bf_off;
    for (i = job->first; i < setup->count; i += job->step) {
        pls_rng rng;
        int weight, band;
        pls_rng_seed(&rng, setup->seed * 1000003ull + (uint64_t)i);
        pls_word_random_info(code, data, &rng);
        pls_word_encode(code, data, 1);
        if (setup->soft) {
            pls_bins_soft(code, bins, data, setup->raw_ber, pls_default_config[PLS_CFG_SOFT_DELTA], &rng);
        } else {
            *read = *data;
            pls_word_flip_ber(code, read, setup->raw_ber, &rng);
            pls_bins_hard(code, bins, read);
        }
        weight = pls_word_syndrome(code, &bins->sense[0], NULL);
        band = weight / WEIGHT_BAND < WEIGHT_BANDS ? weight / WEIGHT_BAND : WEIGHT_BANDS - 1;
        if (!setup->tier) {
            pls_bf_result result;
            int good;
            pls_bf_run(code, &bins->sense[0], settings.bf, out, &result, NULL);
            good = result.converged && pls_word_diff(code, out, data) == 0;
            job->result.success += good;
            job->result.wrong += result.converged && !good;
            job->result.iterations += result.iterations;
            job->result.cycles += result.cycles;
            if (good && result.iterations > job->result.max_iterations)
                job->result.max_iterations = result.iterations;
            job->result.band_total[band]++;
            job->result.band_success[band] += good;
        } else if (weight == 0) {
            /* bypass at the ingest */
            job->result.fail += pls_word_crc_pass(code, &bins->sense[0]) ? pls_word_diff(code, &bins->sense[0], data) != 0 : 1;
        } else {
            pls_request_result result;
            int kind = setup->soft ? PLS_READ_SOFT : PLS_READ_HARD;
            pls_request_run(code, bins, kind, 0, weight, &settings, out, &result);
            if (pls_bf_eligible(code, &settings, kind, 0, weight)) {
                job->result.eligible++;
                job->result.iterations += result.bf.iterations;
                job->result.cycles += result.bf.cycles;
                job->result.fallback_converge += result.fallback == PLS_FALLBACK_NOT_CONVERGED;
                job->result.fallback_check += result.fallback == PLS_FALLBACK_CHECK_FAIL;
            }
            if (result.engine == PLS_ENGINE_BF)
                job->result.success++;
            if (result.engine == PLS_ENGINE_CORE) {
                job->result.core_decodes++;
                job->result.core_layers += result.minsum.layers;
            }
            if (result.outcome != PLS_OUTCOME_DECODED || pls_word_diff(code, out, data) != 0)
                job->result.fail++;
        }
    }
    free(bins);
    free(data);
    free(out);
    free(read);
    return NULL;
}

static bf_point bf_run_point(const bf_setup *setup)
{
    pthread_t threads[64];
    bf_job jobs[64];
    bf_point total;
    int t, b;
    memset(&total, 0, sizeof total);
    for (t = 0; t < thread_count; t++) {
        jobs[t].setup = setup;
        jobs[t].first = t;
        jobs[t].step = thread_count;
        pthread_create(&threads[t], NULL, bf_worker, &jobs[t]);
    }
    for (t = 0; t < thread_count; t++) {
        const bf_point *r = &jobs[t].result;
        pthread_join(threads[t], NULL);
        total.success += r->success;
        total.wrong += r->wrong;
        total.iterations += r->iterations;
        total.cycles += r->cycles;
        if (r->max_iterations > total.max_iterations)
            total.max_iterations = r->max_iterations;
        for (b = 0; b < WEIGHT_BANDS; b++) {
            total.band_total[b] += r->band_total[b];
            total.band_success[b] += r->band_success[b];
        }
        total.eligible += r->eligible;
        total.fallback_converge += r->fallback_converge;
        total.fallback_check += r->fallback_check;
        total.core_decodes += r->core_decodes;
        total.core_layers += r->core_layers;
        total.fail += r->fail;
    }
    return total;
}

static void threshold_text(int packed, char text[9])
{
    int k;
    for (k = 0; k < 8; k++)
        text[k] = (char)('0' + ((packed >> (3 * k)) & 7));
    text[8] = 0;
}

static void bf_print_settings(void)
{
    char w4[9], w3[9], w2[9];
    threshold_text(bf_settings[PLS_BF_CFG_THRESHOLD_W4], w4);
    threshold_text(bf_settings[PLS_BF_CFG_THRESHOLD_W3], w3);
    threshold_text(bf_settings[PLS_BF_CFG_THRESHOLD_W2], w2);
    printf("BF settings: BF_MAX_ITER %d, BF_WEIGHT_LIMIT %d, thresholds of iterations 1 to 8 for column weight 4 %s, "
           "weight 3 %s, weight 2 %s\n",
           bf_settings[PLS_BF_CFG_MAX_ITER], bf_settings[PLS_BF_CFG_WEIGHT_LIMIT], w4, w3, w2);
}

static void bf_figures(int count, int bands)
{
    static const double points[] = {5e-4, 1e-3, 2e-3, 3e-3, 4e-3};
    bf_point pooled;
    int k, b;
    memset(&pooled, 0, sizeof pooled);
    bf_print_settings();
    for (k = 0; k < (int)(sizeof points / sizeof points[0]); k++) {
        bf_setup setup = {0, 0, 0, points[k], count, 20 + (uint64_t)k};
        bf_point r = bf_run_point(&setup);
        double mean_cycles = (double)r.cycles / count;
        printf("BF alone, hard %.1e, %d codewords: decoded %.2f%% (%d), converged wrong %d, iterations mean %.3f "
               "max %d, engine cycles mean %.1f\n",
               points[k], count, 100.0 * r.success / count, r.success, r.wrong, (double)r.iterations / count,
               r.max_iterations, mean_cycles);
        if (points[k] == 1e-3)
            printf("  BF alone at 1e-3, target 99%%: %s; mean engine cycles, target at most 300: %s\n",
                   required(r.success >= 0.99 * count, "BF alone at 1e-3, 99%% decoded"),
                   required(mean_cycles <= 300.0, "BF alone at 1e-3, mean engine cycles at most 300"));
        for (b = 0; b < WEIGHT_BANDS; b++) {
            pooled.band_total[b] += r.band_total[b];
            pooled.band_success[b] += r.band_success[b];
        }
    }
    if (bands) {
        printf("BF alone by ingest syndrome weight, pooled over the points above:\n");
        for (b = 0; b < WEIGHT_BANDS; b++)
            if (pooled.band_total[b])
                printf("  weight %4d to %4d: %5d codewords, decoded %.2f%%\n", b * WEIGHT_BAND,
                       b == WEIGHT_BANDS - 1 ? 4096 : b * WEIGHT_BAND + WEIGHT_BAND - 1, pooled.band_total[b],
                       100.0 * pooled.band_success[b] / pooled.band_total[b]);
    }
}

static void tier_figure(int soft, double raw_ber, int count, uint64_t seed)
{
    bf_setup setup = {1, 0, soft, raw_ber, count, seed}, off = {1, 1, soft, raw_ber, count, seed};
    bf_point r = bf_run_point(&setup), without = bf_run_point(&off);
    printf("%s, %s %.1e, %d codewords: BF eligible %d, decoded by BF %d, fallbacks %d not converged and %d check "
           "failed, core decodes %d, failures %d, decoded within %d iterations %.2f%%",
           fer_code->format == PLS_FMT_2K ? "2K tier" : "tier", soft ? "soft" : "hard", raw_ber, count, r.eligible, r.success, r.fallback_converge, r.fallback_check,
           r.core_decodes, r.fail, pls_default_config[PLS_CFG_MAX_ITER], 100.0 * (count - r.fail) / count);
    if (r.eligible)
        printf(", BF engine cycles mean %.1f per eligible codeword", (double)r.cycles / r.eligible);
    printf("\n  target 99%%: %s; core iterations per codeword %.3f with BF, %.3f without (%d failures)\n",
           required(count - r.fail >= 0.99 * count, "%s, %s %.1e, 99%% decoded",
                    fer_code->format == PLS_FMT_2K ? "2K tier" : "tier", soft ? "soft" : "hard", raw_ber),
           r.core_layers / (double)fer_code->rows / count,
           without.core_layers / (double)fer_code->rows / count, without.fail);
}

static void tier_figures(int count)
{
    tier_figure(0, 1e-3, count, 31);
    tier_figure(0, 4e-3, count, 32);
    tier_figure(1, 8e-3, count, 33);
}

/* Three rows of eight digits, iteration 1 first, for column weights 4, 3 and 2. */
static int bf_option(const char *text)
{
    int row = 0, k = 0, packed[3] = {0, 0, 0};
    for (; *text; text++) {
        if (*text == ',' && k == 8 && row < 2) {
            row++;
            k = 0;
        } else if (*text >= '0' && *text <= '7' && k < 8) {
            packed[row] |= (*text - '0') << (3 * k++);
        } else {
            return -1;
        }
    }
    if (row != 2 || k != 8)
        return -1;
    bf_settings[PLS_BF_CFG_THRESHOLD_W4] = packed[0];
    bf_settings[PLS_BF_CFG_THRESHOLD_W3] = packed[1];
    bf_settings[PLS_BF_CFG_THRESHOLD_W2] = packed[2];
    return 0;
}

/* QLC LADDER
 * Every page of a wordline is programmed, and each job starts at entry 0 of the QLC table with
 * rebuild off. Pages are shared among worker processes, since the model's channel and policy
 * state is global. A page's outcome depends on its location alone, so the figure does not
 * depend on the worker count. */
#define QLC_WORDLINE_DIES 32

typedef struct {
    int pages;
    int sticky_fail;      /* the read at entry 0 is not released */
    int recovered;        /* released with the written data, without rebuild */
    int wrong;            /* released with other data */
    int step[4];          /* final step of the recovered pages */
    long reads;
    long sticky_errors;   /* raw errors of the read at entry 0 */
    long best_errors;     /* raw errors of the read at the end-of-life entry */
    int soft_reads;       /* walks that ended in a soft read */
    int uncorrectable;
    int soft_entry[PLS_MODEL_RETRY_ENTRIES];
    long rescued_errors;  /* raw errors of the soft read's centre sense, rescued pages */
    int rescued_most;
    long lost_errors;     /* the same for the pages that the soft read did not rescue */
} qlc_point;

static int qlc_spread;        /* block shifts spread around the end-of-life shift */
static int qlc_soft_delta = -1;
static int qlc_noise = 100;

static int qlc_block_shift(int block)
{
    return pls_model_qlc_eol_shift() + (qlc_spread ? block % 13 - 6 : 0);
}

/* Raw errors of the centre sense of the job's soft read, if it had one */
static void qlc_soft_centre(int die, int block, int page, int written, int sense, int released, qlc_point *point)
{
    uint32_t offsets[4];
    int index, read_die, entry, kind, weight, outcome, errors;
    for (index = 0; index < pls_policy_read_count(); index++) {
        pls_policy_get_read(index, &read_die, &entry, &kind, &weight, &outcome);
        if (kind != PLS_READ_SOFT)
            continue;
        pls_policy_get_read_offsets(index, offsets);
        pls_nand_read_mode(sense, die, block, page, 0, offsets, 0, 0, PLS_MODE_QLC);
        errors = pls_cw_diff(sense, written);
        point->soft_reads++;
        point->soft_entry[entry]++;
        if (released) {
            point->rescued_errors += errors;
            point->rescued_most = errors > point->rescued_most ? errors : point->rescued_most;
        } else {
            point->lost_errors += errors;
        }
    }
}

static void qlc_worker(int first, int step, int pages, qlc_point *point)
{
    int data[4], out, sense, wordline, entry, die, block, t, status, final_step, reads, corrected;
    uint32_t offsets[4], eol_offsets[4];
    memset(point, 0, sizeof *point);
    pls_model_init(256, 1);
    data[0] = pls_cw_alloc();
    data[1] = pls_cw_alloc();
    data[2] = pls_cw_alloc();
    data[3] = pls_cw_alloc();
    out = pls_cw_alloc();
    sense = pls_cw_alloc();
    for (entry = 0; entry < PLS_MODEL_RETRY_ENTRIES; entry++) {
        int retry_class = pls_model_qlc_retry_offsets(entry, offsets);
        pls_cfg_set_retry(0, entry, offsets, retry_class);
    }
    for (t = 0; t < 8; t++)
        pls_cfg_set_llr(PLS_MODEL_QLC_RETRY_CLASS, t, pls_model_qlc_llr(t));
    pls_model_qlc_retry_offsets(16, eol_offsets);
    pls_cfg_set(PLS_CFG_REBUILD_EN, 0);
    if (qlc_soft_delta >= 0)
        pls_cfg_set(PLS_CFG_SOFT_DELTA_QLC, qlc_soft_delta);
    for (wordline = first; wordline * 4 < pages; wordline += step) {
        die = wordline % QLC_WORDLINE_DIES;
        block = 1 + wordline / QLC_WORDLINE_DIES % 64;
        pls_nand_set_mode(die, block, PLS_MODE_QLC);
        pls_nand_set_retention(die, block, qlc_block_shift(block));
        pls_nand_set_noise(die, block, qlc_noise);
        for (t = 0; t < 4; t++) {
            pls_rng rng;
            pls_rng_seed(&rng, 0x9c1ull * 1000003ull + (uint64_t)(4 * wordline + t));
            pls_word_random_info(&pls_code_active, pls_model_word(data[t]), &rng);
            pls_word_encode(&pls_code_active, pls_model_word(data[t]), 1);
            pls_nand_program(die, block, 4 * (wordline / (QLC_WORDLINE_DIES * 64)) + t, 0, data[t]);
        }
        for (t = 0; t < 4 && 4 * wordline + t < pages; t++) {
            int page = 4 * (wordline / (QLC_WORDLINE_DIES * 64)) + t;
            memset(offsets, 0, sizeof offsets);
            pls_nand_read_mode(sense, die, block, page, 0, offsets, 0, 0, PLS_MODE_QLC);
            point->sticky_errors += pls_cw_diff(sense, data[t]);
            pls_nand_read_mode(sense, die, block, page, 0, eol_offsets, 0, 0, PLS_MODE_QLC);
            point->best_errors += pls_cw_diff(sense, data[t]);
            pls_cfg_set_sticky_mode(die, PLS_MODE_QLC, 0);
            pls_policy_run_mode(1, die, block, page, 0, 0, PLS_MODE_QLC, out, &status, &final_step, &reads,
                                &corrected);
            point->pages++;
            point->reads += reads;
            point->sticky_fail += status != PLS_STATUS_OK || final_step != PLS_STEP_STICKY;
            if (status == PLS_STATUS_OK && pls_cw_diff(out, data[t]) == 0) {
                point->recovered++;
                point->step[final_step & 3]++;
            } else if (status == PLS_STATUS_OK) {
                point->wrong++;
            }
            point->uncorrectable += status == PLS_STATUS_UNCORRECTABLE;
            qlc_soft_centre(die, block, page, data[t], sense, status == PLS_STATUS_OK, point);
        }
    }
}

/* Runs a worker in each of thread_count processes and collects their results in parts */
static void run_processes(int pages, void (*work)(int first, int step, int pages, void *part), void *parts,
                          size_t size, const char *name)
{
    pid_t children[64];
    int pipes[64][2], w;
    for (w = 0; w < thread_count; w++) {
        if (pipe(pipes[w]) != 0)
            abort();
        children[w] = fork();
        if (children[w] == 0) {
            void *part = calloc(1, size);
            close(pipes[w][0]);
            if (!part)
                _exit(1);
            work(w, thread_count, pages, part);
            if (write(pipes[w][1], part, size) != (ssize_t)size)
                _exit(1);
            _exit(0);
        }
        close(pipes[w][1]);
    }
    for (w = 0; w < thread_count; w++) {
        int status;
        if (read(pipes[w][0], (char *)parts + (size_t)w * size, size) != (ssize_t)size) {
            fprintf(stderr, "%s worker %d gave no result\n", name, w);
            exit(1);
        }
        close(pipes[w][0]);
        waitpid(children[w], &status, 0);
    }
}

static void qlc_work(int first, int step, int pages, void *part)
{
    qlc_worker(first, step, pages, (qlc_point *)part);
}

static qlc_point qlc_run(int pages)
{
    qlc_point total, *parts = calloc(64, sizeof *parts);
    int w, k;
    if (!parts)
        abort();
    memset(&total, 0, sizeof total);
    run_processes(pages, qlc_work, parts, sizeof *parts, "QLC");
    for (w = 0; w < thread_count; w++) {
        const qlc_point part = parts[w];
        total.pages += part.pages;
        total.sticky_fail += part.sticky_fail;
        total.recovered += part.recovered;
        total.wrong += part.wrong;
        for (k = 0; k < 4; k++)
            total.step[k] += part.step[k];
        total.reads += part.reads;
        total.sticky_errors += part.sticky_errors;
        total.best_errors += part.best_errors;
        total.soft_reads += part.soft_reads;
        total.uncorrectable += part.uncorrectable;
        for (k = 0; k < PLS_MODEL_RETRY_ENTRIES; k++)
            total.soft_entry[k] += part.soft_entry[k];
        total.rescued_errors += part.rescued_errors;
        total.rescued_most = part.rescued_most > total.rescued_most ? part.rescued_most : total.rescued_most;
        total.lost_errors += part.lost_errors;
    }
    free(parts);
    return total;
}

static void qlc_figure(int pages)
{
    struct timespec start, end;
    double bits = (double)pages * PLS_MODEL_COLS * 256, seconds;
    qlc_point r;
    uint32_t offsets[4];
    int level;
    printf("QLC table, shift per entry %.1f, end-of-life shift %d at entry 16, offsets of levels 1 to 15 at entry 16:",
           pls_model_qlc_eol_shift() / 16.0, pls_model_qlc_eol_shift());
    pls_model_qlc_retry_offsets(16, offsets);
    for (level = 1; level <= 15; level++)
        printf(" %d", (int8_t)(offsets[(level - 1) >> 2] >> (8 * ((level - 1) & 3))));
    printf("\n");
    clock_gettime(CLOCK_MONOTONIC, &start);
    r = qlc_run(pages);
    clock_gettime(CLOCK_MONOTONIC, &end);
    seconds = (double)(end.tv_sec - start.tv_sec) + 1e-9 * (double)(end.tv_nsec - start.tv_nsec);
    printf("QLC ladder, shift %s, %d pages: raw BER %.3e at entry 0, %.3e at entry 16; sticky read at entry 0 fails "
           "%d (%.2f%%); recovered without rebuild %d (%.2f%%): retry %d, soft %d; released wrong %d; mean reads "
           "%.2f; %.1f s on %d workers\n",
           qlc_spread ? "spread 26 to 38" : "at end of life", r.pages, r.sticky_errors / bits, r.best_errors / bits,
           r.sticky_fail, 100.0 * r.sticky_fail / r.pages, r.recovered, 100.0 * r.recovered / r.pages, r.step[1],
           r.step[2], r.wrong, (double)r.reads / r.pages, seconds, thread_count);
    printf("  sticky read fails on most pages: %s; recovered without rebuild, target 99%%: %s\n",
           required(2 * r.sticky_fail > r.pages, "QLC ladder, sticky read fails on most pages"),
           required(r.recovered >= 0.99 * r.pages, "QLC ladder, 99%% recovered without rebuild"));
    fflush(stdout);
}

/* QLC SOFT READS
 * Whole wordlines of fresh QLC blocks, read soft at the default levels, with the cell and read
 * noise raised until the centre sense has the raw BER of the soft target by the state
 * distributions. Each step is read once and decoded with every table of that step. */
#define QLC_SOFT_STEPS 8
#define QLC_SOFT_TABLES 6

typedef struct {
    int steps;
    int step[QLC_SOFT_STEPS];
    int tables;
    int table[QLC_SOFT_STEPS][QLC_SOFT_TABLES][8];
    int real_offsets;
    double real_offset[4];
    double real_llr[QLC_SOFT_STEPS][8];
    int noise;
} qlc_soft_setup;

typedef struct {
    int pages;
    long raw_errors;
    long type_errors[4];
    int fixed_fail[QLC_SOFT_STEPS][QLC_SOFT_TABLES];
    int fixed_wrong[QLC_SOFT_STEPS][QLC_SOFT_TABLES];
    long fixed_layers[QLC_SOFT_STEPS][QLC_SOFT_TABLES];
    int real_fail[QLC_SOFT_STEPS][4];
    long real_layers[QLC_SOFT_STEPS][4];
} qlc_soft_point;

static qlc_soft_setup qlc_soft;
static double qlc_soft_target = 8e-3;

/* At the end-of-life shift this noise leaves about 40% of the pages to the soft read */
#define QLC_LADDER_NOISE 115

static void qlc_soft_worker(int first, int step, int pages, qlc_soft_point *point)
{
    const pls_code *code = &pls_code_active;
    pls_binset *bins = (pls_binset *)malloc(sizeof *bins);
    pls_word *hd = (pls_word *)malloc(sizeof *hd);
    pls_decoder_config config;
    int data[4], sense, wordline, die, block, t, k, m, s;
    uint32_t offsets[4] = {0, 0, 0, 0};
    memset(point, 0, sizeof *point);
    pls_model_init(256, 1);
    for (t = 0; t < 4; t++)
        data[t] = pls_cw_alloc();
    sense = pls_cw_alloc();
    config.max_iter = pls_default_config[PLS_CFG_MAX_ITER];
    config.stall_iters = pls_default_config[PLS_CFG_STALL_ITERS];
    config.offset = pls_default_config[PLS_CFG_OFFSET];
    for (wordline = first; wordline * 4 < pages; wordline += step) {
        die = wordline % QLC_WORDLINE_DIES;
        block = 1 + wordline / QLC_WORDLINE_DIES % 64;
        pls_nand_set_mode(die, block, PLS_MODE_QLC);
        pls_nand_set_noise(die, block, qlc_soft.noise);
        for (t = 0; t < 4; t++) {
            pls_rng rng;
            pls_rng_seed(&rng, 0x50f7ull * 1000003ull + (uint64_t)(4 * wordline + t));
            pls_word_random_info(code, pls_model_word(data[t]), &rng);
            pls_word_encode(code, pls_model_word(data[t]), 1);
            pls_nand_program(die, block, 4 * (wordline / (QLC_WORDLINE_DIES * 64)) + t, 0, data[t]);
        }
        for (t = 0; t < 4 && 4 * wordline + t < pages; t++) {
            int page = 4 * (wordline / (QLC_WORDLINE_DIES * 64)) + t;
            const pls_word *written = pls_model_word(data[t]);
            point->pages++;
            for (k = 0; k < qlc_soft.steps; k++) {
                for (s = 0; s < PLS_MODEL_SENSES; s++) {
                    pls_nand_read_mode(sense, die, block, page, 0, offsets, s, qlc_soft.step[k], PLS_MODE_QLC);
                    bins->sense[s] = *pls_model_word(sense);
                }
                pls_bins_build(code, bins);
                if (k == 0) {
                    int errors = pls_word_diff(code, &bins->sense[0], written);
                    point->raw_errors += errors;
                    point->type_errors[t] += errors;
                }
                for (m = 0; m < qlc_soft.tables; m++) {
                    pls_decoder_result result;
                    memcpy(config.llr, qlc_soft.table[k][m], sizeof config.llr);
                    pls_decode_fixed(code, bins, &config, hd, &result);
                    point->fixed_layers[k][m] += result.layers;
                    if (result.stop_reason != PLS_STOP_CONVERGED || pls_word_diff(code, hd, written) != 0) {
                        point->fixed_fail[k][m]++;
                        point->fixed_wrong[k][m] += result.stop_reason == PLS_STOP_CONVERGED;
                    }
                }
                for (m = 0; m < qlc_soft.real_offsets; m++) {
                    pls_decoder_result result;
                    pls_decode_real(code, bins, qlc_soft.real_llr[k], config.max_iter, config.stall_iters,
                                    qlc_soft.real_offset[m], hd, &result);
                    point->real_layers[k][m] += result.layers;
                    point->real_fail[k][m] +=
                        result.stop_reason != PLS_STOP_CONVERGED || pls_word_diff(code, hd, written) != 0;
                }
            }
        }
    }
    free(bins);
    free(hd);
}

static void qlc_soft_work(int first, int step, int pages, void *part)
{
    qlc_soft_worker(first, step, pages, (qlc_soft_point *)part);
}

static qlc_soft_point qlc_soft_run(int pages)
{
    qlc_soft_point total, *parts = calloc(64, sizeof *parts);
    int w, k, m;
    if (!parts)
        abort();
    memset(&total, 0, sizeof total);
    run_processes(pages, qlc_soft_work, parts, sizeof *parts, "QLC soft");
    for (w = 0; w < thread_count; w++) {
        const qlc_soft_point part = parts[w];
        total.pages += part.pages;
        total.raw_errors += part.raw_errors;
        for (k = 0; k < 4; k++)
            total.type_errors[k] += part.type_errors[k];
        for (k = 0; k < QLC_SOFT_STEPS; k++) {
            for (m = 0; m < QLC_SOFT_TABLES; m++) {
                total.fixed_fail[k][m] += part.fixed_fail[k][m];
                total.fixed_wrong[k][m] += part.fixed_wrong[k][m];
                total.fixed_layers[k][m] += part.fixed_layers[k][m];
            }
            for (m = 0; m < 4; m++) {
                total.real_fail[k][m] += part.real_fail[k][m];
                total.real_layers[k][m] += part.real_layers[k][m];
            }
        }
    }
    free(parts);
    return total;
}

/* Lowest noise whose centre raw BER reaches the target, by the state distributions */
static int qlc_soft_noise(double *raw_ber)
{
    double llr[8];
    int noise;
    for (noise = 100; noise < 400; noise++) {
        pls_qlc_soft_channel(0, noise, 0, raw_ber, llr);
        if (*raw_ber >= qlc_soft_target)
            break;
    }
    return noise;
}

/* The channel's bin LLRs at the step, symmetrized and scaled so that bins 0 and 7 get the magnitude */
static void qlc_scaled_table(const double llr[8], int magnitude, int table[8])
{
    double outer = 0.5 * (fabs(llr[0]) + fabs(llr[7]));
    int b;
    for (b = 0; b < 8; b++) {
        long value = lround(0.5 * (fabs(llr[b]) + fabs(llr[7 - b])) * magnitude / outer);
        value = value > 15 ? 15 : value;
        table[b] = (int)(b < 4 ? value : -value);
    }
}

static void qlc_soft_prepare(int steps, const int *step, int real_offsets)
{
    static const double candidates[4] = {0.25, 0.5, 0.75, 1.0};
    double raw_ber;
    int k;
    memset(&qlc_soft, 0, sizeof qlc_soft);
    qlc_soft.noise = qlc_soft_noise(&raw_ber);
    qlc_soft.steps = steps;
    qlc_soft.real_offsets = real_offsets;
    memcpy(qlc_soft.real_offset, candidates, sizeof candidates);
    for (k = 0; k < steps; k++) {
        qlc_soft.step[k] = step[k];
        pls_qlc_soft_channel(0, qlc_soft.noise, step[k], &raw_ber, qlc_soft.real_llr[k]);
    }
}

static void qlc_print_table(const int table[8])
{
    int b;
    for (b = 0; b < 8; b++)
        printf("%s%d", b ? " " : "", table[b]);
}

static int qlc_best_real(const qlc_soft_point *r, int k)
{
    int m, best = 0;
    for (m = 1; m < qlc_soft.real_offsets; m++)
        if (r->real_fail[k][m] < r->real_fail[k][best])
            best = m;
    return best;
}

/* Steps 1 to 6 against the default table and the channel's tables scaled to 8, 10 and 12. */
static void qlc_soft_sweep(int pages)
{
    static const int steps[6] = {1, 2, 3, 4, 5, 6};
    static const int magnitudes[3] = {8, 10, 12};
    double raw_ber, llr[8];
    qlc_soft_point r;
    int k, m;
    qlc_soft_prepare(6, steps, 4);
    qlc_soft.tables = 4;
    for (k = 0; k < 6; k++) {
        memcpy(qlc_soft.table[k][0], pls_default_llr_table[0], sizeof qlc_soft.table[k][0]);
        for (m = 0; m < 3; m++)
            qlc_scaled_table(qlc_soft.real_llr[k], magnitudes[m], qlc_soft.table[k][m + 1]);
    }
    pls_qlc_soft_channel(0, qlc_soft.noise, 0, &raw_ber, llr);
    r = qlc_soft_run(pages);
    printf("QLC soft sweep, noise %d%%, %d pages, centre raw BER %.3e by the state distributions, measured %.3e\n",
           qlc_soft.noise, r.pages, raw_ber, r.raw_errors / ((double)r.pages * PLS_MODEL_COLS * 256));
    for (k = 0; k < 6; k++) {
        int best = qlc_best_real(&r, k);
        printf("  step %d: channel LLR", steps[k]);
        for (m = 0; m < 8; m++)
            printf(" %.2f", qlc_soft.real_llr[k][m]);
        printf("; float fail %d (offset %.2f), mean iter %.3f\n", r.real_fail[k][best], qlc_soft.real_offset[best],
               r.real_layers[k][best] / 16.0 / r.pages);
        for (m = 0; m < qlc_soft.tables; m++) {
            printf("    table ");
            qlc_print_table(qlc_soft.table[k][m]);
            printf(": within %d iterations %.2f%%, mean iter %.3f, fixed fail %d (converged wrong %d)\n",
                   pls_default_config[PLS_CFG_MAX_ITER], 100.0 * (r.pages - r.fixed_fail[k][m]) / r.pages,
                   r.fixed_layers[k][m] / 16.0 / r.pages, r.fixed_fail[k][m], r.fixed_wrong[k][m]);
        }
    }
    fflush(stdout);
}

/* One step against a fixed list of tables, for the choice of the QLC table */
static void qlc_soft_compare(int pages, int step)
{
    static const int tables[QLC_SOFT_TABLES][8] = {
        {8, 5, 3, 1, -1, -3, -5, -8}, {8, 4, 3, 1, -1, -3, -4, -8}, {8, 4, 2, 1, -1, -2, -4, -8},
        {10, 5, 3, 1, -1, -3, -5, -10}, {12, 6, 4, 1, -1, -4, -6, -12}, {12, 7, 4, 1, -1, -4, -7, -12},
    };
    double raw_ber, llr[8];
    qlc_soft_point r;
    int m, best;
    qlc_soft_prepare(1, &step, 4);
    qlc_soft.tables = QLC_SOFT_TABLES;
    memcpy(qlc_soft.table[0], tables, sizeof tables);
    pls_qlc_soft_channel(0, qlc_soft.noise, 0, &raw_ber, llr);
    r = qlc_soft_run(pages);
    best = qlc_best_real(&r, 0);
    printf("QLC soft tables, step %d, noise %d%%, %d pages, centre raw BER %.3e by the state distributions, measured "
           "%.3e; float fail %d (offset %.2f), mean iter %.3f\n",
           step, qlc_soft.noise, r.pages, raw_ber, r.raw_errors / ((double)r.pages * PLS_MODEL_COLS * 256),
           r.real_fail[0][best], qlc_soft.real_offset[best], r.real_layers[0][best] / 16.0 / r.pages);
    for (m = 0; m < QLC_SOFT_TABLES; m++) {
        printf("    table ");
        qlc_print_table(qlc_soft.table[0][m]);
        printf(": within %d iterations %.2f%%, mean iter %.3f, fixed fail %d (converged wrong %d)\n",
               pls_default_config[PLS_CFG_MAX_ITER], 100.0 * (r.pages - r.fixed_fail[0][m]) / r.pages,
               r.fixed_layers[0][m] / 16.0 / r.pages, r.fixed_fail[0][m], r.fixed_wrong[0][m]);
    }
    fflush(stdout);
}

/* The required soft figure on QLC pages at the default step and the QLC table, and the same pages
 * at the TLC step for the record. The float reference takes the better of offsets 0.25 and 0.5 on
 * the same pages, because 0.75 and 1.0 won no point of the QLC sweeps at steps 2 to 6. */
static void qlc_soft_figure(int pages)
{
    struct timespec start, end;
    int steps[2] = {pls_default_config[PLS_CFG_SOFT_DELTA_QLC], pls_default_config[PLS_CFG_SOFT_DELTA]};
    double raw_ber, llr[8], bits, seconds;
    qlc_soft_point r;
    int k;
    qlc_soft_target = 8e-3;
    qlc_soft_prepare(2, steps, 2);
    qlc_soft.tables = 1;
    for (k = 0; k < 2; k++)
        memcpy(qlc_soft.table[k][0], pls_qlc_llr_table, sizeof qlc_soft.table[k][0]);
    pls_qlc_soft_channel(0, qlc_soft.noise, 0, &raw_ber, llr);
    clock_gettime(CLOCK_MONOTONIC, &start);
    r = qlc_soft_run(pages);
    clock_gettime(CLOCK_MONOTONIC, &end);
    seconds = (double)(end.tv_sec - start.tv_sec) + 1e-9 * (double)(end.tv_nsec - start.tv_nsec);
    bits = (double)r.pages * PLS_MODEL_COLS * 256;
    for (k = 0; k < 2; k++) {
        int best = qlc_best_real(&r, k), fail = r.fixed_fail[k][0], real = r.real_fail[k][best];
        printf("QLC soft %s, SOFT_DELTA_QLC %d, LLR ", k ? "at the TLC step" : "8e-3", steps[k]);
        qlc_print_table(qlc_soft.table[k][0]);
        printf(", noise %d%% fresh, %d pages: raw BER %.3e by the state distributions (measured %.3e; lower %.2e, "
               "middle %.2e, upper %.2e, top %.2e): fixed fail %d (converged wrong %d), mean iter %.3f, float fail "
               "%d (offset %.2f), float mean iter %.3f",
               qlc_soft.noise, r.pages, raw_ber, r.raw_errors / bits, 4 * r.type_errors[0] / bits,
               4 * r.type_errors[1] / bits, 4 * r.type_errors[2] / bits, 4 * r.type_errors[3] / bits, fail,
               r.fixed_wrong[k][0], r.fixed_layers[k][0] / 16.0 / r.pages, real, qlc_soft.real_offset[best],
               r.real_layers[k][best] / 16.0 / r.pages);
        if (real)
            printf(", ratio %.2f\n", (double)fail / real);
        else
            printf(", ratio undefined (float 0)\n");
        if (k == 0)
            printf("  decoded within %d iterations %.2f%%, target 99%%: %s; fixed %d <= 1.5 x float %d: %s; %.1f s "
                   "for both steps on %d workers\n",
                   pls_default_config[PLS_CFG_MAX_ITER], 100.0 * (r.pages - fail) / r.pages,
                   required(r.pages - fail >= 0.99 * r.pages, "QLC soft 8e-3, 99%% within the iteration limit"),
                   fail, real, required(fail <= 1.5 * real, "QLC soft 8e-3, fixed at most 1.5 x float"), seconds,
                   thread_count);
        else
            printf("  decoded within %d iterations %.2f%%, for the record\n", pls_default_config[PLS_CFG_MAX_ITER],
                   100.0 * (r.pages - fail) / r.pages);
    }
    fflush(stdout);
}

/* The QLC ladder at the end-of-life shift with more noise than the walk's best entry can take */
static void qlc_soft_ladder_figure(int pages, int noise)
{
    struct timespec start, end;
    double bits = (double)pages * PLS_MODEL_COLS * 256, seconds, raw_ber, llr[8];
    qlc_point r;
    int saved = qlc_noise, walk, entry, left;
    qlc_noise = noise;
    pls_qlc_soft_channel(pls_model_qlc_eol_shift(), noise, 0, &raw_ber, llr);
    clock_gettime(CLOCK_MONOTONIC, &start);
    r = qlc_run(pages);
    clock_gettime(CLOCK_MONOTONIC, &end);
    qlc_noise = saved;
    seconds = (double)(end.tv_sec - start.tv_sec) + 1e-9 * (double)(end.tv_nsec - start.tv_nsec);
    walk = r.step[0] + r.step[1];
    left = r.pages - walk;
    printf("QLC ladder with soft reads, end-of-life shift, noise %d%%, %d pages: raw BER %.3e at entry 16 (%.3e by "
           "the state distributions); recovered by the walk %d (%.2f%%), left to the soft read %d, rescued by the soft "
           "read %d, uncorrectable (to rebuild) %d, released wrong %d; SOFT_DELTA_QLC %d, retry class %d, LLR ",
           noise, r.pages, r.best_errors / bits, raw_ber, walk, 100.0 * walk / r.pages, r.soft_reads, r.step[2],
           r.uncorrectable, r.wrong, qlc_soft_delta >= 0 ? qlc_soft_delta : pls_default_config[PLS_CFG_SOFT_DELTA_QLC],
           PLS_MODEL_QLC_RETRY_CLASS);
    qlc_print_table(pls_qlc_llr_table);
    printf("; mean reads %.2f; %.1f s on %d workers\n", (double)r.reads / r.pages, seconds, thread_count);
    printf("  soft reads centred on entries");
    for (entry = 0; entry < PLS_MODEL_RETRY_ENTRIES; entry++)
        if (r.soft_entry[entry])
            printf(" %d (%d)", entry, r.soft_entry[entry]);
    printf("; centre raw BER of the rescued pages %.3e (at most %.3e)",
           r.step[2] ? r.rescued_errors / ((double)r.step[2] * PLS_MODEL_COLS * 256) : 0.0,
           r.rescued_most / ((double)PLS_MODEL_COLS * 256));
    if (r.soft_reads > r.step[2])
        printf(", of the others %.3e\n", r.lost_errors / ((double)(r.soft_reads - r.step[2]) * PLS_MODEL_COLS * 256));
    else
        printf(", no others\n");
    /* The soft read is measured only on pages that the walk leaves undecoded */
    required(left > 0, "QLC ladder with soft reads, walk leaves pages undecoded");
    printf("  walk leaves pages undecoded: %s; soft read rescues %.2f%% of them; released wrong, target 0: %s\n",
           left > 0 ? "yes" : "NO", left ? 100.0 * r.step[2] / left : 0.0,
           required(r.wrong == 0, "QLC ladder with soft reads, none released wrong"));
    fflush(stdout);
}

/* 2 KIB CODEWORDS
 * The same points on the 2 KiB code, with the same register defaults. The float reference takes
 * its offset at the target points themselves, on separate codewords, because at the harder 4 KiB
 * points the 2 KiB decoders fail too often for a useful choice. */
static void target_line(const char *name, const point_setup *setup, const point_result *r, int count)
{
    printf("  decoded within %d iterations %.2f%%, target 99%%: %s; fixed %d <= 1.5 x float %d: %s\n",
           setup->config.max_iter, 100.0 * (count - r->fixed_fail) / count,
           required(count - r->fixed_fail >= 0.99 * count, "%s, 99%% within the iteration limit", name),
           r->fixed_fail, r->real_fail,
           required(r->fixed_fail <= 1.5 * r->real_fail, "%s, fixed at most 1.5 x float", name));
}

static double harder_2k_hard = 8e-3, harder_2k_soft = 1.9e-2;

static void figures_2k(int count)
{
    point_setup setup;
    point_result r;
    bf_setup bf = {0, 0, 0, 1e-3, count, 40};
    bf_point b;
    double hard_offset, soft_offset, mean_iterations, mean_cycles;
    fer_code = &pls_code_active_2k;
    printf("2 KiB codewords (%d columns, %d layers, %d pairs per iteration):\n", fer_code->cols, fer_code->rows,
           fer_code->sched_len);

    setup_point(&setup, 0, 1e-3, count, 41);
    r = run_point(&setup);
    print_point("2K hard 1e-3 (mean iter)", &setup, &r);
    mean_iterations = r.layers / (double)fer_code->rows / count;
    printf("  mean iterations %.3f, budget below 4.2: %s\n", mean_iterations,
           required(mean_iterations < 4.2, "2K hard 1e-3, mean iterations below 4.2"));

    hard_offset = tune_real_offset(0, 4e-3, count / 10 > 50 ? count / 10 : 50);
    soft_offset = tune_real_offset(1, 8e-3, count / 10 > 50 ? count / 10 : 50);

    setup_point(&setup, 0, 4e-3, count, 42);
    setup.run_real = 1;
    setup.real_offset = hard_offset;
    r = run_point(&setup);
    print_point("2K hard 4e-3", &setup, &r);
    target_line("2K hard 4e-3", &setup, &r, count);

    setup_point(&setup, 1, 8e-3, count, 43);
    setup.run_real = 1;
    setup.real_offset = soft_offset;
    r = run_point(&setup);
    print_point("2K soft 8e-3", &setup, &r);
    target_line("2K soft 8e-3", &setup, &r, count);

    b = bf_run_point(&bf);
    mean_cycles = (double)b.cycles / count;
    printf("2K BF alone, hard 1.0e-03, %d codewords: decoded %.2f%% (%d), converged wrong %d, iterations mean %.3f "
           "max %d, engine cycles mean %.1f\n",
           count, 100.0 * b.success / count, b.success, b.wrong, (double)b.iterations / count, b.max_iterations,
           mean_cycles);
    printf("  BF alone at 1e-3, target 99%%: %s\n",
           required(b.success >= 0.99 * count, "2K BF alone at 1e-3, 99%% decoded"));
    tier_figure(0, 1e-3, count, 44);

    /* harder points, where the float reference fails often enough for a ratio */
    setup_point(&setup, 0, harder_2k_hard, count, 45);
    setup.run_real = 1;
    setup.real_offset = tune_real_offset(0, harder_2k_hard, count / 10 > 50 ? count / 10 : 50);
    r = run_point(&setup);
    print_point("2K hard (harder point)", &setup, &r);
    printf("  fixed %d <= 1.5 x float %d: %s\n", r.fixed_fail, r.real_fail,
           r.fixed_fail <= 1.5 * r.real_fail ? "met" : "MISSED");

    setup_point(&setup, 1, harder_2k_soft, count, 46);
    setup.run_real = 1;
    setup.real_offset = tune_real_offset(1, harder_2k_soft, count / 10 > 50 ? count / 10 : 50);
    r = run_point(&setup);
    print_point("2K soft (harder point)", &setup, &r);
    printf("  fixed %d <= 1.5 x float %d: %s\n", r.fixed_fail, r.real_fail,
           r.fixed_fail <= 1.5 * r.real_fail ? "met" : "MISSED");
    fer_code = &pls_code_active;
}

static void usage(const char *name)
{
    fprintf(stderr, "usage: %s [-n CODEWORDS] [-t THREADS] [-m MAGNITUDE] [-c CAP] [-o OFFSET] [-s STALL_ITERS] [-d SOFT_DELTA] [-f FLOAT_OFFSET] [-x] [-T W4,W3,W2 (eight threshold digits each)] [-i BF_MAX_ITER] [-w BF_WEIGHT_LIMIT] [tables] [probe hard|soft BER] [bf] [tier] [qlc] [qlc-spread] [-q SOFT_DELTA_QLC] [qlc-soft] [qlc-soft-ladder NOISE] [qlc-soft-sweep BER] [qlc-soft-tables BER STEP] [2k]...\n", name);
}

int main(int argc, char **argv)
{
    static const double hard_hard_point = 8e-3, soft_hard_point = 1.9e-2;
    int count = 2000, i, b;
    point_setup setup;
    point_result r;
    double hard_offset, soft_offset;
    pls_code_setup(&pls_code_active, 256);
    pls_code_setup_format(&pls_code_active_2k, 256, PLS_FMT_2K);
    memcpy(bf_settings, pls_bf_default_config, sizeof bf_settings);
    for (i = 1; i < argc; i++) {
        if (!strcmp(argv[i], "-n") && i + 1 < argc) {
            count = atoi(argv[++i]);
        } else if (!strcmp(argv[i], "-t") && i + 1 < argc) {
            thread_count = atoi(argv[++i]);
            if (thread_count < 1 || thread_count > 64)
                thread_count = 8;
        } else if (!strcmp(argv[i], "-m") && i + 1 < argc) {
            tune_magnitude = atoi(argv[++i]);
        } else if (!strcmp(argv[i], "tables")) {
            derive_tables();
            return 0;
        } else if (!strcmp(argv[i], "-T") && i + 1 < argc) {
            if (bf_option(argv[++i]) != 0) {
                usage(argv[0]);
                return 2;
            }
        } else if (!strcmp(argv[i], "-i") && i + 1 < argc) {
            bf_settings[PLS_BF_CFG_MAX_ITER] = atoi(argv[++i]);
        } else if (!strcmp(argv[i], "-w") && i + 1 < argc) {
            bf_settings[PLS_BF_CFG_WEIGHT_LIMIT] = atoi(argv[++i]);
        } else if (!strcmp(argv[i], "bf")) {
            bf_figures(count, 1);
            if (i == argc - 1)
                return required_verdict();
        } else if (!strcmp(argv[i], "qlc") || !strcmp(argv[i], "qlc-spread")) {
            qlc_spread = !strcmp(argv[i], "qlc-spread");
            qlc_figure(count);
            if (i == argc - 1)
                return required_verdict();
        } else if (!strcmp(argv[i], "qlc-soft-sweep") && i + 1 < argc) {
            qlc_soft_target = atof(argv[++i]);
            qlc_soft_sweep(count);
            if (i == argc - 1)
                return required_verdict();
        } else if (!strcmp(argv[i], "qlc-soft-tables") && i + 2 < argc) {
            qlc_soft_target = atof(argv[i + 1]);
            qlc_soft_compare(count, atoi(argv[i + 2]));
            i += 2;
            if (i == argc - 1)
                return required_verdict();
        } else if (!strcmp(argv[i], "qlc-soft")) {
            qlc_soft_figure(count);
            if (i == argc - 1)
                return required_verdict();
        } else if (!strcmp(argv[i], "qlc-soft-ladder") && i + 1 < argc) {
            qlc_soft_ladder_figure(count, atoi(argv[++i]));
            if (i == argc - 1)
                return required_verdict();
        } else if (!strcmp(argv[i], "-q") && i + 1 < argc) {
            qlc_soft_delta = atoi(argv[++i]);
        } else if (!strcmp(argv[i], "2k")) {
            figures_2k(count);
            if (i == argc - 1)
                return required_verdict();
        } else if (!strcmp(argv[i], "tier")) {
            bf_print_settings();
            tier_figures(count);
            if (i == argc - 1)
                return required_verdict();
        } else if (!strcmp(argv[i], "-x")) {
            skip_real = 1;
        } else if (!strcmp(argv[i], "-c") && i + 1 < argc) {
            tune_cap = atoi(argv[++i]);
        } else if (!strcmp(argv[i], "-o") && i + 1 < argc) {
            tune_offset = atoi(argv[++i]);
        } else if (!strcmp(argv[i], "-s") && i + 1 < argc) {
            tune_stall = atoi(argv[++i]);
        } else if (!strcmp(argv[i], "-d") && i + 1 < argc) {
            tune_delta = atoi(argv[++i]);
        } else if (!strcmp(argv[i], "-f") && i + 1 < argc) {
            fixed_real_offset = atof(argv[++i]);
        } else if (!strcmp(argv[i], "probe") && i + 2 < argc) {
            int soft = !strcmp(argv[i + 1], "soft");
            double ber = atof(argv[i + 2]);
            double offset = skip_real ? 0.0 : tune_real_offset(soft, ber, count / 10 > 50 ? count / 10 : 50);
            setup_point(&setup, soft, ber, count, 7);
            setup.run_real = !skip_real;
            setup.real_offset = offset;
            r = run_point(&setup);
            print_point(soft ? "probe soft" : "probe hard", &setup, &r);
            i += 2;
            if (i == argc - 1)
                return required_verdict();
        } else {
            usage(argv[0]);
            return 2;
        }
    }

    printf("defaults: OFFSET %d, STALL_ITERS %d, MAX_ITER %d, SOFT_DELTA %d, LLR table 0:",
           pls_default_config[PLS_CFG_OFFSET], pls_default_config[PLS_CFG_STALL_ITERS],
           pls_default_config[PLS_CFG_MAX_ITER], pls_default_config[PLS_CFG_SOFT_DELTA]);
    for (b = 0; b < 8; b++)
        printf(" %d", pls_default_llr_table[0][b]);
    printf("\n");

    /* throughput budget */
    setup_point(&setup, 0, 1e-3, count, 1);
    r = run_point(&setup);
    print_point("hard 1e-3 (mean iter)", &setup, &r);
    printf("  mean iterations %.3f, budget below 4.3: %s\n", r.layers / 16.0 / count,
           required(r.layers / 16.0 / count < 4.3, "hard 1e-3, mean iterations below 4.3"));

    hard_offset = tune_real_offset(0, hard_hard_point, count / 10);
    soft_offset = tune_real_offset(1, soft_hard_point, count / 10);

    /* correction targets */
    setup_point(&setup, 0, 4e-3, count, 2);
    setup.run_real = 1;
    setup.real_offset = hard_offset;
    r = run_point(&setup);
    print_point("hard 4e-3", &setup, &r);
    target_line("hard 4e-3", &setup, &r, count);

    setup_point(&setup, 1, 8e-3, count, 3);
    setup.run_real = 1;
    setup.real_offset = soft_offset;
    r = run_point(&setup);
    print_point("soft 8e-3", &setup, &r);
    target_line("soft 8e-3", &setup, &r, count);

    /* harder points, where the float reference fails often enough for a ratio */
    setup_point(&setup, 0, hard_hard_point, count, 4);
    setup.run_real = 1;
    setup.real_offset = hard_offset;
    r = run_point(&setup);
    print_point("hard (harder point)", &setup, &r);
    printf("  fixed %d <= 1.5 x float %d: %s\n", r.fixed_fail, r.real_fail,
           r.fixed_fail <= 1.5 * r.real_fail ? "met" : "MISSED");

    setup_point(&setup, 1, soft_hard_point, count, 5);
    setup.run_real = 1;
    setup.real_offset = soft_offset;
    r = run_point(&setup);
    print_point("soft (harder point)", &setup, &r);
    printf("  fixed %d <= 1.5 x float %d: %s\n", r.fixed_fail, r.real_fail,
           r.fixed_fail <= 1.5 * r.real_fail ? "met" : "MISSED");

    /* bit-flipping tier */
    bf_figures(count, 1);
    tier_figures(count);

    /* 2 KiB codewords */
    figures_2k(count);

    /* QLC ladder at end of life */
    qlc_figure(count);

    /* QLC soft reads */
    qlc_soft_figure(count);
    qlc_soft_ladder_figure(count, QLC_LADDER_NOISE);
    return required_verdict();
}
