`ifndef PLS_MODEL_DPI_SVH
`define PLS_MODEL_DPI_SVH

// MODEL CONSTANTS
/* verilator lint_off UNUSEDPARAM */
localparam int PLS_MODEL_COLS = 146;
localparam int PLS_MODEL_INFO_COLS = 130;
localparam int PLS_MODEL_ROWS = 16;
localparam int PLS_MODEL_COL_WORDS = 8;
localparam int PLS_MODEL_BIN_WORDS = 24;
localparam int PLS_MODEL_SENSES = 7;
localparam int PLS_MODEL_RETRY_ENTRIES = 32;
localparam int PLS_MODEL_DIES = 32;
localparam int PLS_MODEL_COLS_2K = 73;
localparam int PLS_MODEL_INFO_COLS_2K = 65;
localparam int PLS_MODEL_ROWS_2K = 8;
localparam int PLS_MODEL_NAMESPACES = 32;
localparam int PLS_MODEL_CW_INDEX_MASK = 7;
localparam int PLS_FMT_4K = 0;
localparam int PLS_FMT_2K = 1;
localparam int PLS_MODE_TLC = 0;
localparam int PLS_MODE_QLC = 1;
localparam int PLS_STOP_CONVERGED = 0;
localparam int PLS_STOP_MAX_ITER = 1;
localparam int PLS_STOP_STALL = 2;
localparam int PLS_STATUS_OK = 0;
localparam int PLS_STATUS_ERASED = 1;
localparam int PLS_STATUS_UNCORRECTABLE = 2;
localparam int PLS_STATUS_READ_ERROR = 3;
localparam int PLS_STEP_STICKY = 0;
localparam int PLS_STEP_RETRY = 1;
localparam int PLS_STEP_SOFT = 2;
localparam int PLS_STEP_REBUILD = 3;
localparam int PLS_READ_HARD = 0;
localparam int PLS_READ_SOFT = 1;
localparam int PLS_OUTCOME_ERASED = 0;
localparam int PLS_OUTCOME_BYPASS = 1;
localparam int PLS_OUTCOME_CRC_FAIL = 2;
localparam int PLS_OUTCOME_CEILING = 3;
localparam int PLS_OUTCOME_NOT_CONVERGED = 4;
localparam int PLS_OUTCOME_RELEASE_FAIL = 5;
localparam int PLS_OUTCOME_DECODED = 6;
localparam int PLS_CFG_MAX_ITER = 0;
localparam int PLS_CFG_STALL_ITERS = 1;
localparam int PLS_CFG_OFFSET = 2;
localparam int PLS_CFG_SYN_CEILING = 3;
localparam int PLS_CFG_ERASED_THRESHOLD = 4;
localparam int PLS_CFG_RETRY_LIMIT = 5;
localparam int PLS_CFG_SOFT_DELTA = 6;
localparam int PLS_CFG_STRIPE_MASK = 7;
localparam int PLS_CFG_SOFT_EN = 8;
localparam int PLS_CFG_REBUILD_EN = 9;
localparam int PLS_CFG_SOFT_DELTA_QLC = 10;
localparam int PLS_CFG_NS_FORMAT = 11;
localparam int PLS_CFG_FIELDS = 12;
localparam int PLS_MODEL_QLC_RETRY_CLASS = 1;
localparam int PLS_BF_CFG_ENABLE = 0;
localparam int PLS_BF_CFG_WEIGHT_LIMIT = 1;
localparam int PLS_BF_CFG_MAX_ITER = 2;
localparam int PLS_BF_CFG_THRESHOLD_W4 = 3;
localparam int PLS_BF_CFG_THRESHOLD_W3 = 4;
localparam int PLS_BF_CFG_THRESHOLD_W2 = 5;
localparam int PLS_BF_CFG_FIELDS = 6;
localparam int PLS_ENGINE_NONE = 0;
localparam int PLS_ENGINE_BF = 1;
localparam int PLS_ENGINE_CORE = 2;
localparam int PLS_FALLBACK_NONE = 0;
localparam int PLS_FALLBACK_NOT_CONVERGED = 1;
localparam int PLS_FALLBACK_CHECK_FAIL = 2;
localparam int PLS_WR_BEAT = 0;
localparam int PLS_WR_GOOD = 1;
localparam int PLS_WR_SHORT = 2;
localparam int PLS_WR_UNENDED = 3;
localparam int PLS_WR_DROPPED = 4;
localparam int PLS_WR_USER_FMT = 0;
localparam int PLS_WR_USER_FRAMING = 1;
/* verilator lint_on UNUSEDPARAM */

// SETUP
import "DPI-C" function int pls_model_init(input int z, input int seed);
import "DPI-C" function int pls_model_z();
import "DPI-C" function int pls_model_sched_len();
import "DPI-C" function int pls_model_default(input int field);
import "DPI-C" function int pls_model_default_llr(input int table_index, input int bin);
import "DPI-C" function int pls_model_qlc_llr(input int bin);

// FORMATS
import "DPI-C" function int pls_model_cols(input int format);
import "DPI-C" function int pls_model_info_cols(input int format);
import "DPI-C" function int pls_model_rows(input int format);
import "DPI-C" function int pls_model_sched_len_format(input int format);
import "DPI-C" function int pls_cw_set_format(input int h, input int format);
import "DPI-C" function int pls_cw_get_format(input int h);
import "DPI-C" function int pls_bins_set_format(input int b, input int format);
import "DPI-C" function int pls_bins_get_format(input int b);

// CODEWORD HANDLES
import "DPI-C" function int pls_cw_alloc();
import "DPI-C" function void pls_cw_free(input int h);
import "DPI-C" function int pls_cw_random(input int h, input int crc_insert);
import "DPI-C" function int pls_cw_zero(input int h);
import "DPI-C" function int pls_cw_all_ones(input int h);
import "DPI-C" function int pls_cw_copy(input int dst, input int src);
import "DPI-C" function int pls_cw_xor(input int dst, input int src);
import "DPI-C" function int pls_cw_get_col(input int h, input int col, output bit [255:0] bits);
import "DPI-C" function int pls_cw_set_col(input int h, input int col, input bit [255:0] bits);
import "DPI-C" function int pls_cw_get_bit(input int h, input int col, input int bit_index);
import "DPI-C" function int pls_cw_flip_bit(input int h, input int col, input int bit_index);
import "DPI-C" function int pls_cw_flip_ber(input int h, input real p);
import "DPI-C" function int pls_cw_flip_n(
    input int h,
    input int n,
    input int col_first,
    input int col_last
);
import "DPI-C" function int pls_cw_syndrome_weight(input int h);
import "DPI-C" function int pls_cw_get_syndrome_row(
    input int h,
    input int row,
    output bit [255:0] bits
);
import "DPI-C" function int pls_cw_zero_count(input int h);
import "DPI-C" function int pls_cw_crc_pass(input int h);
import "DPI-C" function int pls_cw_crc_value(input int h);
import "DPI-C" function int pls_cw_diff(input int a, input int b);

// ENCODER AND CRC
import "DPI-C" function int pls_cw_encode(input int h, input int crc_insert);
import "DPI-C" function int pls_cw_rebuild_init(input int h);
import "DPI-C" function int pls_crc32c_add(input int state, input int value);
// Fixed-size arrays only, dynamic arrays are not passed to open arrays by every simulator
import "DPI-C" function int pls_dpi_crc32c(input byte unsigned data[], input int length);

// BINS
import "DPI-C" function int pls_bins_alloc();
import "DPI-C" function void pls_bins_free(input int b);
import "DPI-C" function int pls_bins_from_hard(input int b, input int h);
import "DPI-C" function int pls_bins_from_soft(
    input int b,
    input int h,
    input real raw_ber,
    input int soft_delta
);
import "DPI-C" function int pls_bins_get_col(
    input int b,
    input int col,
    output bit [767:0] bin_bits
);
import "DPI-C" function int pls_bins_set_col(
    input int b,
    input int col,
    input bit [767:0] bin_bits
);
import "DPI-C" function int pls_bins_get_sense(input int b, input int sense, input int h);
import "DPI-C" function int pls_bins_set_sense(input int b, input int sense, input int h);
import "DPI-C" function real pls_soft_bin_llr(
    input real raw_ber,
    input int soft_delta,
    input int bin
);
import "DPI-C" function real pls_hard_llr(input real raw_ber);

// DECODERS
import "DPI-C" function int pls_decode(
    input int b,
    input int out_h,
    input int llr0,
    input int llr1,
    input int llr2,
    input int llr3,
    input int llr4,
    input int llr5,
    input int llr6,
    input int llr7,
    input int max_iter,
    input int stall_iters,
    input int offset,
    output int layers,
    output int stop_reason,
    output int flipped
);
import "DPI-C" function int pls_decode_float(
    input int b,
    input int out_h,
    input real llr0,
    input real llr1,
    input real llr2,
    input real llr3,
    input real llr4,
    input real llr5,
    input real llr6,
    input real llr7,
    input int max_iter,
    input int stall_iters,
    input real offset,
    output int layers,
    output int stop_reason,
    output int flipped
);

// BIT-FLIPPING ENGINE AND DECODE REQUESTS
import "DPI-C" function int pls_bf_default(input int field);
import "DPI-C" function int pls_bf_cfg_set(input int field, input int value);
import "DPI-C" function int pls_bf_cfg_get(input int field);
import "DPI-C" function int pls_bf_decode(
    input int h,
    input int out_h,
    input int max_iter,
    input int threshold_w4,
    input int threshold_w3,
    input int threshold_w2,
    output int iterations,
    output int converged,
    output int cycles
);
import "DPI-C" function int pls_bf_trace_count();
import "DPI-C" function int pls_bf_trace_get(
    input int index,
    output int iteration,
    output int col,
    output int cycle,
    output bit [255:0] bits
);
import "DPI-C" function int pls_request_sample(input int table_index);
import "DPI-C" function int pls_request_get(input int r, input int field);
import "DPI-C" function int pls_request_get_bf(input int r, input int field);
import "DPI-C" function void pls_request_free(input int r);
import "DPI-C" function int pls_request_decode(
    input int r,
    input int b,
    input int out_h,
    input int kind,
    input int member,
    input int ingest_weight,
    output int engine,
    output int fallback,
    output int bf_iterations,
    output int bf_cycles,
    output int layers,
    output int stop_reason,
    output int outcome,
    output int corrected
);

// NAND CHANNEL
import "DPI-C" function void pls_nand_reset();
import "DPI-C" function int pls_nand_program(
    input int die,
    input int block,
    input int page,
    input int cw_index,
    input int h
);
import "DPI-C" function int pls_nand_set_retention(input int die, input int block, input int shift);
import "DPI-C" function int pls_nand_set_noise(input int die, input int block, input int percent);
import "DPI-C" function int pls_nand_set_mode(input int die, input int block, input int mode);
import "DPI-C" function int pls_nand_read(
    input int out_h,
    input int die,
    input int block,
    input int page,
    input int cw_index,
    input bit [55:0] offsets,
    input int sense,
    input int soft_delta
);
import "DPI-C" function int pls_nand_read_mode(
    input int out_h,
    input int die,
    input int block,
    input int page,
    input int cw_index,
    input bit [119:0] offsets,
    input int sense,
    input int soft_delta,
    input int mode
);
import "DPI-C" function int pls_nand_read_format(
    input int out_h,
    input int die,
    input int block,
    input int page,
    input int cw_index,
    input bit [119:0] offsets,
    input int sense,
    input int soft_delta,
    input int mode,
    input int format
);
import "DPI-C" function int pls_nand_suggested_offset(
    input int die,
    input int block,
    input int level
);
import "DPI-C" function int pls_nand_suggested_offset_mode(
    input int die,
    input int block,
    input int level,
    input int mode
);
import "DPI-C" function int pls_model_qlc_retry_offsets(
    input int entry,
    output bit [119:0] offsets
);
import "DPI-C" function int pls_model_qlc_eol_shift();

// CONFIGURATION MIRROR
import "DPI-C" function void pls_cfg_reset();
import "DPI-C" function int pls_cfg_set(input int field, input int value);
import "DPI-C" function int pls_cfg_get(input int field);
import "DPI-C" function int pls_cfg_set_retry(
    input int block_class,
    input int entry,
    input bit [119:0] offsets,
    input int retry_class
);
import "DPI-C" function int pls_cfg_set_llr(input int table_index, input int bin, input int value);
import "DPI-C" function int pls_cfg_get_llr(input int table_index, input int bin);
import "DPI-C" function int pls_cfg_set_sticky(input int die, input int entry);
import "DPI-C" function int pls_cfg_get_sticky(input int die);
import "DPI-C" function int pls_cfg_set_sticky_mode(input int die, input int mode, input int entry);
import "DPI-C" function int pls_cfg_get_sticky_mode(input int die, input int mode);

// ESCALATION POLICY
import "DPI-C" function int pls_policy_run(
    input int tag,
    input int die,
    input int block,
    input int page,
    input int cw_index,
    input int block_class,
    input int out_h,
    output int status,
    output int final_step,
    output int reads,
    output int corrected
);
import "DPI-C" function int pls_policy_run_mode(
    input int tag,
    input int die,
    input int block,
    input int page,
    input int cw_index,
    input int block_class,
    input int mode,
    input int out_h,
    output int status,
    output int final_step,
    output int reads,
    output int corrected
);
import "DPI-C" function int pls_policy_run_format(
    input int tag,
    input int die,
    input int block,
    input int page,
    input int cw_index,
    input int block_class,
    input int mode,
    input int format,
    input int out_h,
    output int status,
    output int final_step,
    output int reads,
    output int corrected
);
import "DPI-C" function int pls_policy_run_ns(
    input int tag,
    input int die,
    input int block,
    input int page,
    input int cw_index,
    input int block_class,
    input int mode,
    input int ns,
    input int out_h,
    output int status,
    output int final_step,
    output int reads,
    output int corrected
);
import "DPI-C" function int pls_policy_job_format(input int ns);
import "DPI-C" function int pls_policy_read_count();
import "DPI-C" function int pls_policy_get_read_engine(
    input int index,
    output int engine,
    output int fallback,
    output int bf_iterations
);
import "DPI-C" function int pls_policy_get_read_offsets(
    input int index,
    output bit [119:0] offsets
);
import "DPI-C" function int pls_policy_get_read_soft_delta(input int index);
import "DPI-C" function int pls_policy_get_read_format(input int index);
import "DPI-C" function int pls_policy_get_read_cw_index(input int index);
import "DPI-C" function int pls_policy_get_read(
    input int index,
    output int die,
    output int entry,
    output int kind,
    output int syndrome_weight,
    output int outcome
);

// WRITE-PATH ENCODER
import "DPI-C" function void pls_wr_reset();
import "DPI-C" function int pls_wr_input(
    input bit [255:0] bits,
    input int last,
    input int format,
    input int crc_insert
);
import "DPI-C" function int pls_wr_input_ns(
    input bit [255:0] bits,
    input int last,
    input int ns,
    input int crc_insert
);
import "DPI-C" function int pls_wr_output_count();
import "DPI-C" function int pls_wr_output(
    output bit [255:0] bits,
    output int last,
    output int user
);

`endif
