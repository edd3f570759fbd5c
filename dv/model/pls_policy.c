#include <limits.h>
#include <string.h>

#include "pls_model_internal.h"
#include "pls_stats.h"

pls_word *pls_model_word(int h);

#define BLOCK_CLASSES 4
#define LLR_TABLES 4
#define READS_MAX 4096

/* CONFIGURATION MIRROR */
static int config[PLS_CFG_FIELDS];
#define OFFSET_WORDS 4
#define MODES 2

static uint32_t retry_offsets[BLOCK_CLASSES][PLS_MODEL_RETRY_ENTRIES][OFFSET_WORDS];
static int retry_class[BLOCK_CLASSES][PLS_MODEL_RETRY_ENTRIES];
static int llr_table[LLR_TABLES][8];
static int sticky[MODES][PLS_MODEL_DIES];
static int bf_config[PLS_BF_CFG_FIELDS];

/* READ LOG OF THE LAST JOB */
typedef struct {
    int die;
    int entry;
    int kind;
    int syndrome_weight;
    int outcome;
    int soft_delta;
    int format;
    int cw_index;
    uint32_t offsets[OFFSET_WORDS];
} read_record;

static read_record read_log[READS_MAX];
static int read_count;
static int read_flips[READS_MAX]; /* corrected bits of a used codeword, -1 for none */
static int read_engine[READS_MAX];
static int read_fallback[READS_MAX];
static int read_bf_iterations[READS_MAX];

void pls_cfg_reset(void)
{
    memcpy(config, pls_default_config, sizeof config);
    memset(retry_offsets, 0, sizeof retry_offsets);
    memset(retry_class, 0, sizeof retry_class);
    memcpy(llr_table, pls_default_llr_table, sizeof llr_table);
    memset(sticky, 0, sizeof sticky);
    memcpy(bf_config, pls_bf_default_config, sizeof bf_config);
}

void pls_policy_clear(void)
{
    pls_cfg_reset();
    read_count = 0;
}

int pls_cfg_set(int field, int value)
{
    if (field < 0 || field >= PLS_CFG_FIELDS)
        return -1;
    config[field] = value;
    return 0;
}

int pls_cfg_get(int field)
{
    if (field < 0 || field >= PLS_CFG_FIELDS)
        return -1;
    return config[field];
}

int pls_bf_cfg_set(int field, int value)
{
    if (field < 0 || field >= PLS_BF_CFG_FIELDS)
        return -1;
    bf_config[field] = value;
    return 0;
}

int pls_bf_cfg_get(int field)
{
    if (field < 0 || field >= PLS_BF_CFG_FIELDS)
        return -1;
    return bf_config[field];
}

/* Every decode setting at the request, as the register fields hold them. */
void pls_settings_sample(pls_decode_settings *settings, int table_index)
{
    int field;
    memcpy(settings->minsum.llr, llr_table[table_index & 3], sizeof settings->minsum.llr);
    settings->minsum.max_iter = config[PLS_CFG_MAX_ITER] & 63;
    settings->minsum.stall_iters = config[PLS_CFG_STALL_ITERS] & 15;
    settings->minsum.offset = config[PLS_CFG_OFFSET] & 3;
    for (field = 0; field < PLS_BF_CFG_FIELDS; field++)
        settings->bf[field] = bf_config[field];
    settings->bf[PLS_BF_CFG_ENABLE] &= 1;
    settings->bf[PLS_BF_CFG_WEIGHT_LIMIT] &= 0xFFFF;
    settings->bf[PLS_BF_CFG_MAX_ITER] &= 31;
    for (field = PLS_BF_CFG_THRESHOLD_W4; field <= PLS_BF_CFG_THRESHOLD_W2; field++)
        settings->bf[field] &= 0xFFFFFF;
}

int pls_cfg_set_retry(int block_class, int entry, const uint32_t *offsets, int retry_class_value)
{
    if (block_class < 0 || block_class >= BLOCK_CLASSES || entry < 0 || entry >= PLS_MODEL_RETRY_ENTRIES ||
        retry_class_value < 0 || retry_class_value >= LLR_TABLES)
        return -1;
    retry_offsets[block_class][entry][0] = offsets[0];
    retry_offsets[block_class][entry][1] = offsets[1];
    retry_offsets[block_class][entry][2] = offsets[2];
    retry_offsets[block_class][entry][3] = offsets[3] & 0xFFFFFFu;
    retry_class[block_class][entry] = retry_class_value;
    return 0;
}

int pls_cfg_set_llr(int table_index, int bin, int value)
{
    if (table_index < 0 || table_index >= LLR_TABLES || bin < 0 || bin > 7 || value < -15 || value > 15)
        return -1;
    llr_table[table_index][bin] = value;
    return 0;
}

int pls_cfg_get_llr(int table_index, int bin)
{
    if (table_index < 0 || table_index >= LLR_TABLES || bin < 0 || bin > 7)
        return 0;
    return llr_table[table_index][bin];
}

int pls_cfg_set_sticky_mode(int die, int mode, int entry)
{
    if (die < 0 || die >= PLS_MODEL_DIES || mode < 0 || mode >= MODES || entry < 0 ||
        entry >= PLS_MODEL_RETRY_ENTRIES)
        return -1;
    sticky[mode][die] = entry;
    return 0;
}

int pls_cfg_get_sticky_mode(int die, int mode)
{
    if (die < 0 || die >= PLS_MODEL_DIES || mode < 0 || mode >= MODES)
        return -1;
    return sticky[mode][die];
}

int pls_cfg_set_sticky(int die, int entry)
{
    return pls_cfg_set_sticky_mode(die, 0, entry);
}

int pls_cfg_get_sticky(int die)
{
    return pls_cfg_get_sticky_mode(die, 0);
}

int pls_policy_read_count(void)
{
    return read_count;
}

int pls_policy_get_read_engine(int index, int *engine, int *fallback, int *bf_iterations)
{
    if (index < 0 || index >= read_count || index >= READS_MAX)
        return -1;
    *engine = read_engine[index];
    *fallback = read_fallback[index];
    *bf_iterations = read_bf_iterations[index];
    return 0;
}

int pls_policy_get_read_offsets(int index, uint32_t *offsets)
{
    if (index < 0 || index >= read_count || index >= READS_MAX)
        return -1;
    memcpy(offsets, read_log[index].offsets, sizeof read_log[index].offsets);
    return 0;
}

int pls_policy_get_read_soft_delta(int index)
{
    if (index < 0 || index >= read_count || index >= READS_MAX)
        return -1;
    return read_log[index].soft_delta;
}

int pls_policy_get_read_format(int index)
{
    if (index < 0 || index >= read_count || index >= READS_MAX)
        return -1;
    return read_log[index].format;
}

int pls_policy_get_read_cw_index(int index)
{
    if (index < 0 || index >= read_count || index >= READS_MAX)
        return -1;
    return read_log[index].cw_index;
}

int pls_policy_job_format(int ns)
{
    if (ns < 0 || ns >= PLS_MODEL_NAMESPACES)
        return -1;
    return (int)(((uint32_t)config[PLS_CFG_NS_FORMAT] >> ns) & 1u);
}

int pls_policy_get_read(int index, int *die, int *entry, int *kind, int *syndrome_weight, int *outcome)
{
    if (index < 0 || index >= read_count)
        return -1;
    *die = read_log[index].die;
    *entry = read_log[index].entry;
    *kind = read_log[index].kind;
    *syndrome_weight = read_log[index].syndrome_weight;
    *outcome = read_log[index].outcome;
    return 0;
}

/* LADDER */
typedef struct {
    int block;
    int page;
    int cw_index;
    int block_class;
    int mode;
    int format;
    int scratch; /* handle for one sense plane */
    int member;
} job_location;

typedef struct {
    int status;
    int step;
    int corrected;
    pls_word data;
} walk_result;

static pls_binset soft_bins;
static pls_binset hard_bins;
static walk_result member_result;

static void log_read(const job_location *where, int die, int entry, int kind, int weight, int outcome,
                     const uint32_t *offsets, int soft_delta)
{
    if (read_count < READS_MAX) {
        read_log[read_count].format = where->format;
        read_log[read_count].cw_index = where->cw_index & PLS_MODEL_CW_INDEX_MASK;
        read_log[read_count].soft_delta = soft_delta;
        memcpy(read_log[read_count].offsets, offsets, sizeof read_log[read_count].offsets);
        read_log[read_count].die = die;
        read_log[read_count].entry = entry;
        read_log[read_count].kind = kind;
        read_log[read_count].syndrome_weight = weight;
        read_log[read_count].outcome = outcome;
    }
    read_count++;
}

/* One read and the ingest decision, then decode and release check. Returns the outcome. The
 * thresholds count bits or checks over the whole codeword, so a 2 KiB read compares with half. */
static int read_step(const job_location *where, int die, int entry, int kind, int *weight_out, walk_result *result)
{
    const pls_code *code = pls_code_of(where->format);
    const int halve = where->format == PLS_FMT_2K;
    const int erased_threshold = config[PLS_CFG_ERASED_THRESHOLD] >> halve;
    const int syndrome_ceiling = config[PLS_CFG_SYN_CEILING] >> halve;
    pls_binset *bins = kind == PLS_READ_SOFT ? &soft_bins : &hard_bins;
    const uint32_t *stored = retry_offsets[where->block_class][entry];
    const int table = retry_class[where->block_class][entry];
    pls_word *sense_word = pls_model_word(where->scratch);
    pls_decode_settings settings;
    pls_request_result decoded;
    int weight, zeros, outcome, s, engine = PLS_ENGINE_NONE, fallback = PLS_FALLBACK_NONE, bf_iterations = 0;
    int soft_field = where->mode ? PLS_CFG_SOFT_DELTA_QLC : PLS_CFG_SOFT_DELTA;
    int soft_delta = kind == PLS_READ_SOFT ? config[soft_field] & 0xFF : 0;
    uint32_t offsets[OFFSET_WORDS];

    /* a TLC job sends zero levels 8 to 15 */
    offsets[0] = stored[0];
    offsets[1] = where->mode ? stored[1] : stored[1] & 0xFFFFFFu;
    offsets[2] = where->mode ? stored[2] : 0;
    offsets[3] = where->mode ? stored[3] : 0;

    if (kind == PLS_READ_SOFT) {
        for (s = 0; s < PLS_MODEL_SENSES; s++) {
            pls_nand_read_format(where->scratch, die, where->block, where->page, where->cw_index, offsets, s,
                                 soft_delta, where->mode, where->format);
            bins->sense[s] = *sense_word;
        }
        pls_bins_build(code, bins);
    } else {
        pls_nand_read_format(where->scratch, die, where->block, where->page, where->cw_index, offsets, 0, 0,
                             where->mode, where->format);
        pls_bins_hard(code, bins, sense_word);
    }

    weight = pls_word_syndrome(code, &bins->sense[0], NULL);
    zeros = pls_word_zero_count(code, &bins->sense[0]);
    *weight_out = weight;
    result->corrected = 0;
    if (zeros <= erased_threshold) {
        outcome = PLS_OUTCOME_ERASED;
    } else if (weight == 0) {
        outcome = pls_word_crc_pass(code, &bins->sense[0]) ? PLS_OUTCOME_BYPASS : PLS_OUTCOME_CRC_FAIL;
        if (outcome == PLS_OUTCOME_BYPASS)
            result->data = bins->sense[0];
    } else if (kind == PLS_READ_HARD && weight > syndrome_ceiling) {
        outcome = PLS_OUTCOME_CEILING;
    } else {
        pls_settings_sample(&settings, table);
        pls_request_run(code, bins, kind, where->member, weight, &settings, &result->data, &decoded);
        outcome = decoded.outcome;
        result->corrected = decoded.corrected;
        engine = decoded.engine;
        fallback = decoded.fallback;
        bf_iterations = decoded.bf.iterations;
    }
    if (read_count < READS_MAX) {
        read_flips[read_count] =
            outcome == PLS_OUTCOME_DECODED ? result->corrected : outcome == PLS_OUTCOME_BYPASS ? 0 : -1;
        read_engine[read_count] = engine;
        read_fallback[read_count] = fallback;
        read_bf_iterations[read_count] = bf_iterations;
    }
    log_read(where, die, entry, kind, weight, outcome, offsets, soft_delta);
    return outcome;
}

/* Steps 1 to 3 at one die. */
static void walk_die(const job_location *where, int die, walk_result *result)
{
    int *die_sticky = &sticky[where->mode][die];
    int start = *die_sticky, limit = config[PLS_CFG_RETRY_LIMIT];
    int best_entry = start, best_weight = INT_MAX, k, outcome, weight;
    if (limit > PLS_MODEL_RETRY_ENTRIES - 1)
        limit = PLS_MODEL_RETRY_ENTRIES - 1;
    if (limit < 0)
        limit = 0;

    for (k = 0; k <= limit; k++) {
        int entry = (start + k) % PLS_MODEL_RETRY_ENTRIES;
        result->step = k == 0 ? PLS_STEP_STICKY : PLS_STEP_RETRY;
        outcome = read_step(where, die, entry, PLS_READ_HARD, &weight, result);
        if (outcome == PLS_OUTCOME_ERASED) {
            result->status = PLS_STATUS_ERASED;
            return;
        }
        if (outcome == PLS_OUTCOME_BYPASS || outcome == PLS_OUTCOME_DECODED) {
            *die_sticky = entry;
            result->status = PLS_STATUS_OK;
            return;
        }
        if (weight < best_weight) {
            best_weight = weight;
            best_entry = entry;
        }
    }

    if (config[PLS_CFG_SOFT_EN]) {
        result->step = PLS_STEP_SOFT;
        outcome = read_step(where, die, best_entry, PLS_READ_SOFT, &weight, result);
        if (outcome == PLS_OUTCOME_ERASED) {
            result->status = PLS_STATUS_ERASED;
            return;
        }
        if (outcome == PLS_OUTCOME_BYPASS || outcome == PLS_OUTCOME_DECODED) {
            *die_sticky = best_entry;
            result->status = PLS_STATUS_OK;
            return;
        }
    }
    result->status = PLS_STATUS_UNCORRECTABLE;
}

static walk_result job_result;

int pls_policy_run_format(int tag, int die, int block, int page, int cw_index, int block_class, int mode, int format,
                          int out_h, int *status, int *final_step, int *reads, int *corrected)
{
    const pls_code *code = pls_code_of(format);
    pls_word *out = pls_model_word(out_h);
    job_location where;
    int mask = config[PLS_CFG_STRIPE_MASK], member, members = 0, c, i;
    (void)tag;
    if (!out || die < 0 || die >= PLS_MODEL_DIES || block < 0 || page < 0 || cw_index < 0 || block_class < 0 ||
        block_class >= BLOCK_CLASSES || mode < 0 || mode >= MODES || format < 0 || format > 1)
        return -1;
    where.block = block;
    where.mode = mode;
    where.format = format;
    where.page = page;
    where.cw_index = cw_index;
    where.block_class = block_class;
    where.scratch = pls_cw_alloc();
    if (where.scratch < 0)
        return -1;
    where.member = 0;
    read_count = 0;

    walk_die(&where, die, &job_result);

    /* rebuild needs the job's die and at least one other die in the stripe */
    if (job_result.status == PLS_STATUS_UNCORRECTABLE && config[PLS_CFG_REBUILD_EN]) {
        int others = mask & ~(1 << die);
        if ((mask >> die) & 1 && others != 0) {
            pls_word accumulator;
            int sum = 0, failed = 0;
            for (member = 0; member < PLS_MODEL_DIES; member++)
                members += (others >> member) & 1;
            memset(&accumulator, 0, sizeof accumulator);
            if (!(members & 1))
                memcpy(accumulator.col, code->rebuild_init, sizeof code->rebuild_init);
            where.member = 1;
            for (member = 0; member < PLS_MODEL_DIES && !failed; member++) {
                if (!((others >> member) & 1))
                    continue;
                walk_die(&where, member, &member_result);
                if (member_result.status != PLS_STATUS_OK) {
                    failed = 1;
                    break;
                }
                sum += member_result.corrected;
                for (c = 0; c < code->cols; c++)
                    for (i = 0; i < PLS_WORDS_MAX; i++)
                        accumulator.col[c][i] ^= member_result.data.col[c][i];
            }
            job_result.step = PLS_STEP_REBUILD;
            job_result.status = PLS_STATUS_UNCORRECTABLE;
            if (!failed && pls_word_syndrome(code, &accumulator, NULL) == 0 &&
                pls_word_crc_pass(code, &accumulator)) {
                job_result.status = PLS_STATUS_OK;
                job_result.corrected = sum;
                job_result.data = accumulator;
            }
        }
        /* a refused rebuild issues no read, so the step of the last read stands */
    }

    pls_cw_free(where.scratch);
    if (job_result.status == PLS_STATUS_OK) {
        pls_cw_set_format(out_h, format);
        *out = job_result.data;
    }
    *status = job_result.status;
    *final_step = job_result.step;
    *reads = read_count;
    *corrected = job_result.status == PLS_STATUS_OK ? job_result.corrected : 0;
    return 0;
}

int pls_policy_run_mode(int tag, int die, int block, int page, int cw_index, int block_class, int mode, int out_h,
                        int *status, int *final_step, int *reads, int *corrected)
{
    return pls_policy_run_format(tag, die, block, page, cw_index, block_class, mode, PLS_FMT_4K, out_h, status,
                                 final_step, reads, corrected);
}

/* The job tracker samples the namespace's format at the descriptor handshake, here at the call. */
int pls_policy_run_ns(int tag, int die, int block, int page, int cw_index, int block_class, int mode, int ns,
                      int out_h, int *status, int *final_step, int *reads, int *corrected)
{
    int format = pls_policy_job_format(ns);
    if (format < 0)
        return -1;
    return pls_policy_run_format(tag, die, block, page, cw_index, block_class, mode, format, out_h, status,
                                 final_step, reads, corrected);
}

int pls_policy_run(int tag, int die, int block, int page, int cw_index, int block_class, int out_h, int *status,
                   int *final_step, int *reads, int *corrected)
{
    return pls_policy_run_mode(tag, die, block, page, cw_index, block_class, 0, out_h, status, final_step, reads,
                               corrected);
}

int pls_policy_get_read_flips(int index)
{
    if (index < 0 || index >= read_count || index >= READS_MAX)
        return -1;
    return read_flips[index];
}
