// Shared widths, codes and register map.

`ifndef PLS_DEFS_VH
`define PLS_DEFS_VH

// CODE GEOMETRY
`define PLS_COLS 146
`define PLS_INFO_COLS 130
`define PLS_LAYERS 16
`define PLS_BANK_COLS 73
`define PLS_MAX_Z 256
`define PLS_COL_W 8  // column index
`define PLS_NIBBLE_HOT_W 16  // one-hot nibble of a column index
`define PLS_BANK_ADDR_W 7  // column address inside a bank
`define PLS_BIN_W 3  // soft bin per bit

// CODEWORD FORMATS
// A 2 KiB codeword holds columns 0 to 72 at the bank and address of the same column of the
// 4 KiB map, so slots, soft planes and decoder memories need no second map.
`define PLS_FMT_4K 1'b0
`define PLS_FMT_2K 1'b1
`define PLS_COLS_2K 73
`define PLS_INFO_COLS_2K 65
`define PLS_LAYERS_2K 8
`define PLS_NS_W 5  // namespace index
`define PLS_NAMESPACES 32
`define PLS_WR_USER_W 2  // write output TUSER
`define PLS_WR_USER_FMT 0  // sampled format, every beat
`define PLS_WR_USER_FRAMING 1  // framing error, TLAST beat only

// JOBS AND READS
`define PLS_TAG_W 6
`define PLS_TAGS 64
`define PLS_GEN_W 2
`define PLS_RID_W (`PLS_TAG_W + `PLS_GEN_W)  // {generation, tag}
`define PLS_DIE_W 5
`define PLS_DIES 32
`define PLS_BLOCK_W 16
`define PLS_PAGE_W 12
`define PLS_CW_W 3  // codeword index in the page
`define PLS_CLASS_W 2
`define PLS_ENTRY_W 5  // retry table entry
`define PLS_ENTRIES 32
`define PLS_OFFSET_W 8
`define PLS_LEVELS 15  // read levels of a QLC page set
`define PLS_TLC_LEVELS 7
`define PLS_OFFSETS_W (`PLS_LEVELS * `PLS_OFFSET_W)
`define PLS_TLC_OFFSETS_W (`PLS_TLC_LEVELS * `PLS_OFFSET_W)
`define PLS_RT_ENTRY_W (`PLS_CLASS_W + `PLS_OFFSETS_W)  // stored retry entry
`define PLS_RT_INDEX_W (`PLS_CLASS_W + `PLS_ENTRY_W)  // {block class, entry}
`define PLS_RT_CLASS_LSB `PLS_OFFSETS_W  // retry class above the offsets of levels 1 to 15
`define PLS_RT_WORD_W 32  // register word of a retry entry
`define PLS_RT_WORD1_LEVELS_W (`PLS_TLC_OFFSETS_W - `PLS_RT_WORD_W)  // levels 5 to 7 in word 1
`define PLS_RT_WORD1_W (`PLS_RT_WORD1_LEVELS_W + `PLS_CLASS_W)  // fields of word 1
`define PLS_CLASSES 4
`define PLS_MODE_TLC 1'b0
`define PLS_MODE_QLC 1'b1
`define PLS_SENSE_W 3
`define PLS_SENSE_USER_W (`PLS_SENSE_W + `PLS_RID_W)  // {sense, read id}
`define PLS_SLOT_W 3
`define PLS_SLOTS 8
`define PLS_MEMBER_SLOT 7
`define PLS_SOFT_SETS 2
`define PLS_CORE_W 2
`define PLS_MAX_CORES 4
`define PLS_BF_ENGINE_W 1  // bit-flipping engine index
`define PLS_MAX_BF_ENGINES 2
`define PLS_BF_BUFFERS 3  // result buffers per engine
`define PLS_BF_BUF_W 2
`define PLS_BF_ITER_W 5
`define PLS_BF_THRESHOLD_W 24  // eight 3-bit thresholds, iteration 1 in bits 2:0
`define PLS_BF_GROUPS 37  // four columns per group
`define PLS_BF_GROUP_W 6

// COMPLETION REPORT
`define PLS_STATUS_W 2
`define PLS_STEP_W 2
`define PLS_READS_W 11
`define PLS_FLIPS_W 16

`define PLS_ST_OK 2'd0
`define PLS_ST_ERASED 2'd1
`define PLS_ST_UNCORRECTABLE 2'd2
`define PLS_ST_READ_ERROR 2'd3

`define PLS_STEP_STICKY 2'd0
`define PLS_STEP_RETRY 2'd1
`define PLS_STEP_SOFT 2'd2
`define PLS_STEP_REBUILD 2'd3

// DECODER
`define PLS_LLR_W 5
`define PLS_APP_W 7
`define PLS_MAG_W 5  // check message magnitude
`define PLS_LLR_TABLE_W (8 * `PLS_LLR_W)
`define PLS_LLR_TABLES 4
`define PLS_ITER_W 6
`define PLS_STALL_W 4
`define PLS_DEC_OFFSET_W 2
`define PLS_LAYERS_RUN_W 10
`define PLS_REASON_W 2

`define PLS_STOP_CONVERGED 2'd0
`define PLS_STOP_MAX_ITER 2'd1
`define PLS_STOP_STALL 2'd2

// INGEST RESULTS
`define PLS_WEIGHT_W 16
`define PLS_COUNT_W 16

// Header lookup answers
`define PLS_HDR_ACCEPT 2'd0
`define PLS_HDR_DROP 2'd1
`define PLS_HDR_FAIL 2'd2
`define PLS_HDR_RETRY 2'd3

// FIXED LATENCIES
`define PLS_BUF_RD_LAT 2  // codeword buffer read, request to data
`define PLS_HD_RD_LAT 2  // core hard-decision read, request to data

// REGISTER MAP (byte addresses)
`define PLS_AXIL_ADDR_W 13
`define PLS_REG_ID 13'h0000
`define PLS_REG_CAPABILITY 13'h0004
`define PLS_REG_CONTROL 13'h0008
`define PLS_REG_STATUS 13'h000C
`define PLS_REG_ERROR 13'h0010
`define PLS_REG_IRQ_ENABLE 13'h0014
`define PLS_REG_STRAY_COUNT 13'h0018
`define PLS_REG_DUP_TAG 13'h001C
`define PLS_REG_DECODE 13'h0020
`define PLS_REG_SYN_CEILING 13'h0024
`define PLS_REG_ERASED_THRESHOLD 13'h0028
`define PLS_REG_RETRY 13'h002C
`define PLS_REG_READ_TIMEOUT 13'h0030
`define PLS_REG_STRIPE_MASK 13'h0034
`define PLS_REG_ID_RETIRE 13'h0038
`define PLS_REG_BF_CONFIG 13'h003C
`define PLS_REG_BF_THRESHOLD_W4 13'h0040
`define PLS_REG_BF_THRESHOLD_W3 13'h0044
`define PLS_REG_BF_THRESHOLD_W2 13'h0048
`define PLS_REG_BF_DECODES 13'h004C
`define PLS_REG_BF_FALLBACKS 13'h0050
`define PLS_REG_CLASS_MODE 13'h0054
`define PLS_REG_SOFT_QLC 13'h0058
`define PLS_REG_NS_FORMAT 13'h005C
`define PLS_REG_STICKY_BASE 13'h0100  // + 4 * die, TLC jobs
`define PLS_REG_STICKY_QLC_BASE 13'h0180  // + 4 * die, QLC jobs
`define PLS_REG_LLR_BASE 13'h0200  // + 4 * (8 * table + bin)
`define PLS_REG_RETRY_BASE 13'h0400  // + 8 * (32 * class + entry), two words
`define PLS_REG_STATS_BASE 13'h0800
`define PLS_REG_STATS_CONTROL 13'h0800
`define PLS_REG_STATS_SEQUENCE 13'h0804
`define PLS_REG_STATS_COUNT 13'h0808
`define PLS_REG_STATS_MIN 13'h080C
`define PLS_REG_STATS_MAX 13'h0810
`define PLS_REG_STATS_SUM 13'h0814
`define PLS_REG_STATS_MEAN 13'h0818
`define PLS_REG_STATS_RAW_BER 13'h081C
`define PLS_REG_STATS_HIST_BASE 13'h0840  // + 4 * bin
`define PLS_REG_RETRY_EXT_BASE 13'h1000  // + 8 * (32 * class + entry), levels 8 to 15

// Words of the control space, 0x000 up to NS_FORMAT, as a 32-bit value
`define PLS_REG_CTRL_WORDS (({{(32 - `PLS_AXIL_ADDR_W) {1'b0}}, `PLS_REG_NS_FORMAT} >> 2) + 1)

// Table windows, each aligned to its size: word-address bits inside one window
`define PLS_REG_STICKY_WORD_W `PLS_DIE_W  // STICKY or STICKY_QLC, a word per die
`define PLS_REG_LLR_WORD_W (`PLS_CLASS_W + `PLS_BIN_W)  // a table per retry class, a word per bin
`define PLS_REG_RETRY_WORD_W (`PLS_RT_INDEX_W + 1)  // RETRY_ENTRY or RETRY_EXT, two words each

`define PLS_ID_VALUE 32'h504C_5312  // "PLS", version 1.2

// STATUS fields
`define PLS_STATUS_ACTIVE_LSB 0
`define PLS_STATUS_CLASS_ACTIVE_LSB 8  // one bit per block class

// CONTROL fields
`define PLS_CTRL_ENABLE 0
`define PLS_CTRL_SOFT_EN 1
`define PLS_CTRL_REBUILD_EN 2
`define PLS_CTRL_CRC_INSERT 3

// ERROR fields (write one to clear)
`define PLS_ERR_DUP_TAG 0
`define PLS_ERR_STRAY 1
`define PLS_ERR_WRITE_FRAMING 2
`define PLS_ERR_NO_READ_ID 3
`define PLS_ERR_BITS 4

// STATS_CONTROL fields
`define PLS_STATS_BIN_SHIFT_LSB 0
`define PLS_STATS_BIN_SHIFT_W 4
`define PLS_STATS_INTERVAL_SHIFT_LSB 8
`define PLS_STATS_INTERVAL_SHIFT_W 5
`define PLS_STATS_BINS 16
`define PLS_STATS_BIN_W 4  // histogram bin index
`define PLS_STATS_WORD_W 9  // word offset inside the statistics space

// Configuration defaults
`define PLS_DEF_MAX_ITER 6'd20
`define PLS_DEF_STALL_ITERS 4'd3
`define PLS_DEF_OFFSET 2'd1
`define PLS_DEF_SYN_CEILING 16'd1024
`define PLS_DEF_ERASED_THRESHOLD 16'd256
`define PLS_DEF_RETRY_LIMIT 5'd31
`define PLS_DEF_SOFT_DELTA 8'd6
`define PLS_DEF_SOFT_DELTA_QLC 8'd2
`define PLS_DEF_READ_TIMEOUT 32'h0010_0000
`define PLS_DEF_STRIPE_MASK 32'hFFFF_FFFF
`define PLS_DEF_BF_ENABLE 1'b1
`define PLS_DEF_BF_WEIGHT_LIMIT 16'd431
`define PLS_DEF_BF_MAX_ITER 5'd8
`define PLS_DEF_BF_THRESHOLD_W4 24'h6DB6DC  // 4 3 3 3 3 3 3 3
`define PLS_DEF_BF_THRESHOLD_W3 24'h6DB6DB  // 3 throughout
`define PLS_DEF_BF_THRESHOLD_W2 24'h499493  // 3 2 2 2 1 3 2 2
`define PLS_DEF_STATS_BIN_SHIFT 4'd2
`define PLS_DEF_STATS_INTERVAL_SHIFT 5'd10
// LLR per bin, bin 0 in the low five bits, two's complement
`define PLS_DEF_LLR_TABLE {5'b11000, 5'b11011, 5'b11101, 5'b11111, 5'b00001, 5'b00011, 5'b00101, 5'b01000}  // bins 7 down to 0: -8, -5, -3, -1, +1, +3, +5, +8

`endif
