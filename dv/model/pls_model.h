#ifndef PLS_MODEL_H
#define PLS_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* SIZES */
#define PLS_MODEL_COLS 146
#define PLS_MODEL_INFO_COLS 130
#define PLS_MODEL_ROWS 16
#define PLS_MODEL_COL_WORDS 8
#define PLS_MODEL_BIN_WORDS 24
#define PLS_MODEL_SENSES 7
#define PLS_MODEL_RETRY_ENTRIES 32
#define PLS_MODEL_DIES 32
#define PLS_MODEL_COLS_2K 73
#define PLS_MODEL_INFO_COLS_2K 65
#define PLS_MODEL_ROWS_2K 8
#define PLS_MODEL_NAMESPACES 32
#define PLS_MODEL_CW_INDEX_MASK 7 /* codeword index field of a read request */

/* CODEWORD FORMATS */
#define PLS_FMT_4K 0
#define PLS_FMT_2K 1

/* CELL MODES */
#define PLS_MODE_TLC 0
#define PLS_MODE_QLC 1

/* QLC ENTRIES
 * In the model's recommended setting, QLC retry entries use retry class PLS_MODEL_QLC_RETRY_CLASS,
 * whose LLR table holds pls_model_qlc_llr, and TLC entries keep the other classes. */
#define PLS_MODEL_QLC_RETRY_CLASS 1

/* STOP REASONS */
#define PLS_STOP_CONVERGED 0
#define PLS_STOP_MAX_ITER 1
#define PLS_STOP_STALL 2

/* COMPLETION STATUS */
#define PLS_STATUS_OK 0
#define PLS_STATUS_ERASED 1
#define PLS_STATUS_UNCORRECTABLE 2
#define PLS_STATUS_READ_ERROR 3

/* FINAL STEP */
#define PLS_STEP_STICKY 0
#define PLS_STEP_RETRY 1
#define PLS_STEP_SOFT 2
#define PLS_STEP_REBUILD 3

/* READ KIND */
#define PLS_READ_HARD 0
#define PLS_READ_SOFT 1

/* OUTCOME OF ONE READ IN THE LADDER */
#define PLS_OUTCOME_ERASED 0       /* zero count at or below ERASED_THRESHOLD */
#define PLS_OUTCOME_BYPASS 1       /* zero syndrome, CRC passes, released as read */
#define PLS_OUTCOME_CRC_FAIL 2     /* zero syndrome, CRC fails */
#define PLS_OUTCOME_CEILING 3      /* hard read above SYN_CEILING, not decoded */
#define PLS_OUTCOME_NOT_CONVERGED 4
#define PLS_OUTCOME_RELEASE_FAIL 5 /* converged, release check failed */
#define PLS_OUTCOME_DECODED 6      /* converged and released */

/* CONFIGURATION FIELDS */
#define PLS_CFG_MAX_ITER 0
#define PLS_CFG_STALL_ITERS 1
#define PLS_CFG_OFFSET 2
#define PLS_CFG_SYN_CEILING 3
#define PLS_CFG_ERASED_THRESHOLD 4
#define PLS_CFG_RETRY_LIMIT 5
#define PLS_CFG_SOFT_DELTA 6
#define PLS_CFG_STRIPE_MASK 7
#define PLS_CFG_SOFT_EN 8
#define PLS_CFG_REBUILD_EN 9
#define PLS_CFG_SOFT_DELTA_QLC 10
#define PLS_CFG_NS_FORMAT 11 /* bit n is the format of namespace n */
#define PLS_CFG_FIELDS 12

/* BIT-FLIPPING FIELDS */
#define PLS_BF_CFG_ENABLE 0
#define PLS_BF_CFG_WEIGHT_LIMIT 1
#define PLS_BF_CFG_MAX_ITER 2
#define PLS_BF_CFG_THRESHOLD_W4 3 /* 3 bits per iteration, iteration 1 in bits 2:0 */
#define PLS_BF_CFG_THRESHOLD_W3 4
#define PLS_BF_CFG_THRESHOLD_W2 5
#define PLS_BF_CFG_FIELDS 6

/* ENGINE THAT ENDED A DECODE */
#define PLS_ENGINE_NONE 0
#define PLS_ENGINE_BF 1
#define PLS_ENGINE_CORE 2

/* WHY A BF DECODE FELL BACK TO A CORE */
#define PLS_FALLBACK_NONE 0
#define PLS_FALLBACK_NOT_CONVERGED 1
#define PLS_FALLBACK_CHECK_FAIL 2

/* WRITE-PATH INPUT BEAT */
#define PLS_WR_BEAT 0     /* taken into the codeword in progress */
#define PLS_WR_GOOD 1     /* TLAST on the format's last information beat, codeword encoded */
#define PLS_WR_SHORT 2    /* TLAST before the last information beat, framing error */
#define PLS_WR_UNENDED 3  /* no TLAST on the last information beat, framing error */
#define PLS_WR_DROPPED 4  /* consumed and dropped after an unended codeword */

/* WRITE-PATH OUTPUT TUSER */
#define PLS_WR_USER_FMT 0     /* bit: sampled format, every beat */
#define PLS_WR_USER_FRAMING 1 /* bit: framing error, TLAST beat only */

/* SETUP
 * Every function takes plain C types, so the testbench imports it directly
 * over DPI-C. A packed vector is an array of 32-bit words with word 0 holding
 * bits 31:0, the layout of svBitVecVal. A column of bits is 256 bits (8 words)
 * with the low Z bits used, a column of bins 768 bits (24 words) with bits
 * 3j+2..3j holding the bin of bit j, and an offset set 120 bits (4 words) with
 * the signed offset of read level k+1 in bits 8k+7..8k. A TLC read takes words 0
 * and 1 alone, so a 56-bit set of 2 words serves it. Handles are small
 * non-negative integers, and a bad one gives a negative return value. */
int pls_model_init(int z, int seed);        /* z is 256 or 64; clears every handle, NAND and config */
int pls_model_z(void);
int pls_model_sched_len(void);
int pls_model_default(int field);           /* reset value of a PLS_CFG_ field */
int pls_model_default_llr(int table_index, int bin); /* table_index 0..3, bin 0..7 */
int pls_model_qlc_llr(int bin);             /* LLR table of the QLC retry class, bin 0..7 */

/* FORMATS
 * Every codeword and bin handle has a format, 4 KiB from allocation. The functions below on a
 * handle use its format: its columns, rows, information columns, CRC field and schedule. A
 * function given two handles uses the format of the first, and its result takes that format. */
int pls_model_cols(int format);             /* -1 for a bad format */
int pls_model_info_cols(int format);
int pls_model_rows(int format);
int pls_model_sched_len_format(int format);
int pls_cw_set_format(int h, int format);   /* clears the columns past the format's last */
int pls_cw_get_format(int h);
int pls_bins_set_format(int b, int format);
int pls_bins_get_format(int b);

/* CODEWORD HANDLES */
int pls_cw_alloc(void);                     /* -1 when the pool is empty */
void pls_cw_free(int h);
int pls_cw_random(int h, int crc_insert);   /* random information, then encode */
int pls_cw_zero(int h);
int pls_cw_all_ones(int h);                 /* erased page */
int pls_cw_copy(int dst, int src);
int pls_cw_xor(int dst, int src);           /* dst ^= src, all 146 columns */
int pls_cw_get_col(int h, int col, uint32_t *bits);
int pls_cw_set_col(int h, int col, const uint32_t *bits);
int pls_cw_get_bit(int h, int col, int bit_index);
int pls_cw_flip_bit(int h, int col, int bit_index);
int pls_cw_flip_ber(int h, double p);       /* binary symmetric channel, returns bits flipped */
int pls_cw_flip_n(int h, int n, int col_first, int col_last); /* exactly n distinct bits in the range */
int pls_cw_syndrome_weight(int h);
int pls_cw_get_syndrome_row(int h, int row, uint32_t *bits);
int pls_cw_zero_count(int h);
int pls_cw_crc_pass(int h);
int pls_cw_crc_value(int h);                /* CRC-32C over the first 130*Z-32 bits */
int pls_cw_diff(int a, int b);

/* ENCODER AND CRC */
int pls_cw_encode(int h, int crc_insert);   /* parity from columns 0..129 */
int pls_cw_rebuild_init(int h);             /* start codeword of an even member count */
int pls_crc32c(const uint8_t *data, int length);
uint32_t pls_crc32c_update(uint32_t state, const uint8_t *data, int length); /* no init or final XOR */
int pls_crc32c_add(int state, int value);   /* one byte; start from -1, the CRC is ~state */

/* BINS */
int pls_bins_alloc(void);
void pls_bins_free(int b);
int pls_bins_from_hard(int b, int h);       /* bins 0 and 7, sense 0 = h */
int pls_bins_from_soft(int b, int h, double raw_ber, int soft_delta); /* two-level Gaussian channel */
int pls_bins_get_col(int b, int col, uint32_t *bin_bits);
int pls_bins_set_col(int b, int col, const uint32_t *bin_bits);
int pls_bins_get_sense(int b, int sense, int h); /* copy one sense plane into h */
int pls_bins_set_sense(int b, int sense, int h); /* store a sense plane, bins follow */
double pls_soft_bin_llr(double raw_ber, int soft_delta, int bin); /* true LLR of a bin */
double pls_hard_llr(double raw_ber);

/* DECODERS */
int pls_decode(int b, int out_h, int llr0, int llr1, int llr2, int llr3, int llr4, int llr5, int llr6, int llr7,
               int max_iter, int stall_iters, int offset, int *layers, int *stop_reason, int *flipped);
int pls_decode_float(int b, int out_h, double llr0, double llr1, double llr2, double llr3, double llr4,
                     double llr5, double llr6, double llr7, int max_iter, int stall_iters, double offset,
                     int *layers, int *stop_reason, int *flipped);

/* BIT-FLIPPING ENGINE AND DECODE REQUESTS
 * pls_bf_decode runs one engine decode of the hard word h and keeps its commits for
 * pls_bf_trace_get (iteration, column, commit cycle and the column's flip vector). A request
 * samples every decode setting from the mirror, LLR table table_index included, and
 * pls_request_decode runs it through eligibility, BF, the release check and the fallback. */
int pls_bf_default(int field);
int pls_bf_cfg_set(int field, int value);
int pls_bf_cfg_get(int field);
int pls_bf_decode(int h, int out_h, int max_iter, int threshold_w4, int threshold_w3, int threshold_w2, int *iterations,
                  int *converged, int *cycles);
int pls_bf_trace_count(void);
int pls_bf_trace_get(int index, int *iteration, int *col, int *cycle, uint32_t *bits);
int pls_request_sample(int table_index);    /* -1 when every request handle is taken */
int pls_request_get(int r, int field);      /* PLS_CFG_MAX_ITER, STALL_ITERS or OFFSET as sampled */
int pls_request_get_bf(int r, int field);
void pls_request_free(int r);
int pls_request_decode(int r, int b, int out_h, int kind, int member, int ingest_weight, int *engine, int *fallback,
                       int *bf_iterations, int *bf_cycles, int *layers, int *stop_reason, int *outcome, int *corrected);

/* NAND CHANNEL
 * A TLC wordline w holds pages 3w..3w+2 (lower, middle, upper) and a QLC wordline pages 4w..4w+3
 * (lower, middle, upper, top). Mode 0 is TLC, 1 QLC. */
void pls_nand_reset(void);
int pls_nand_program(int die, int block, int page, int cw_index, int h);
int pls_nand_set_retention(int die, int block, int shift); /* block -1: every block of the die */
int pls_nand_set_noise(int die, int block, int percent);    /* cell and read noise, 100 nominal, 0 none */
int pls_nand_set_mode(int die, int block, int mode);        /* programmed cell mode, block -1: every block */
int pls_nand_read(int out_h, int die, int block, int page, int cw_index, const uint32_t *offsets, int sense,
                  int soft_delta);                          /* TLC read, levels 1 to 7 */
int pls_nand_read_mode(int out_h, int die, int block, int page, int cw_index, const uint32_t *offsets, int sense,
                       int soft_delta, int mode);
int pls_nand_read_format(int out_h, int die, int block, int page, int cw_index, const uint32_t *offsets, int sense,
                         int soft_delta, int mode, int format); /* out_h takes the format */
int pls_nand_suggested_offset(int die, int block, int level); /* centre of the valley, DAC steps */
int pls_nand_suggested_offset_mode(int die, int block, int level, int mode); /* level 1..15 for QLC */
int pls_model_qlc_retry_offsets(int entry, uint32_t *offsets); /* PLS_MODEL_QLC_RETRY_CLASS, -1 bad entry */
int pls_model_qlc_eol_shift(void);

/* CONFIGURATION MIRROR */
void pls_cfg_reset(void);
int pls_cfg_set(int field, int value);
int pls_cfg_get(int field);
int pls_cfg_set_retry(int block_class, int entry, const uint32_t *offsets, int retry_class);
int pls_cfg_set_llr(int table_index, int bin, int value);
int pls_cfg_get_llr(int table_index, int bin);
int pls_cfg_set_sticky(int die, int entry);               /* TLC */
int pls_cfg_get_sticky(int die);
int pls_cfg_set_sticky_mode(int die, int mode, int entry);
int pls_cfg_get_sticky_mode(int die, int mode);

/* ESCALATION POLICY */
int pls_policy_run(int tag, int die, int block, int page, int cw_index, int block_class, int out_h, int *status,
                   int *final_step, int *reads, int *corrected); /* TLC */
int pls_policy_run_mode(int tag, int die, int block, int page, int cw_index, int block_class, int mode, int out_h,
                        int *status, int *final_step, int *reads, int *corrected);
int pls_policy_run_format(int tag, int die, int block, int page, int cw_index, int block_class, int mode, int format,
                          int out_h, int *status, int *final_step, int *reads, int *corrected);
int pls_policy_run_ns(int tag, int die, int block, int page, int cw_index, int block_class, int mode, int ns,
                      int out_h, int *status, int *final_step, int *reads, int *corrected);
int pls_policy_job_format(int ns);          /* NS_FORMAT bit of the namespace in the mirror, -1 bad ns */
int pls_policy_read_count(void);
int pls_policy_get_read(int index, int *die, int *entry, int *kind, int *syndrome_weight, int *outcome);
int pls_policy_get_read_engine(int index, int *engine, int *fallback, int *bf_iterations);
int pls_policy_get_read_offsets(int index, uint32_t *offsets); /* 4 words as sent */
int pls_policy_get_read_soft_delta(int index); /* soft step as sent, 0 for a hard read, -1 bad index */
int pls_policy_get_read_format(int index);     /* format as sent, -1 bad index */
int pls_policy_get_read_cw_index(int index);   /* 3-bit codeword index as sent, -1 bad index */

/* WRITE-PATH ENCODER
 * Input beats in the order the encoder takes them. The format and CRC_INSERT are sampled at a
 * codeword's first beat (pls_wr_input_ns samples the namespace's NS_FORMAT bit of the mirror).
 * Output beats queue in the order the encoder sends them, user holding the PLS_WR_USER_ bits. */
void pls_wr_reset(void);
int pls_wr_input(const uint32_t *bits, int last, int format, int crc_insert); /* a PLS_WR_ kind */
int pls_wr_input_ns(const uint32_t *bits, int last, int ns, int crc_insert);
int pls_wr_output_count(void);
int pls_wr_output(uint32_t *bits, int *last, int *user); /* pops one beat, -1 when none */

#ifdef __cplusplus
}
#endif

#endif
