// AXI4-Lite register file with the decoder settings, tables, errors and status.

`include "pls_defs.vh"

module pls_regs #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4,
    parameter integer BF_ENGINES = 2
) (
    input wire clk,
    input wire rst_n,

    // REGISTER PORT
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    // Address bits 1:0 are ignored, as every register is one aligned word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PLS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`PLS_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        irq,

    // CONFIGURATION
    output wire                                        cfg_enable,
    output wire                                        cfg_soft_en,
    output wire                                        cfg_rebuild_en,
    output wire                                        cfg_crc_insert,
    output wire [                     `PLS_ITER_W-1:0] cfg_max_iter,
    output wire [                    `PLS_STALL_W-1:0] cfg_stall_iters,
    output wire [               `PLS_DEC_OFFSET_W-1:0] cfg_offset,
    output wire [                   `PLS_WEIGHT_W-1:0] cfg_syn_ceiling,
    output wire [                    `PLS_COUNT_W-1:0] cfg_erased_threshold,
    output wire [                    `PLS_ENTRY_W-1:0] cfg_retry_limit,
    output reg  [                   `PLS_OFFSET_W-1:0] cfg_soft_delta,
    output reg  [                                31:0] cfg_read_timeout,
    output wire [                       `PLS_DIES-1:0] cfg_stripe_mask,
    output wire [`PLS_LLR_TABLES*`PLS_LLR_TABLE_W-1:0] cfg_llr_tables,
    output wire [                    `PLS_CLASSES-1:0] cfg_class_mode,

    // BIT-FLIPPING TIER
    output wire                           cfg_bf_enable,
    output wire [      `PLS_WEIGHT_W-1:0] cfg_bf_weight_limit,
    output wire [     `PLS_BF_ITER_W-1:0] cfg_bf_max_iter,
    output wire [`PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w4,
    output wire [`PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w3,
    output wire [`PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w2,
    input  wire                           bf_decode_inc,
    input  wire [                    1:0] bf_fallback_inc,

    // RETRY TABLE
    input  wire                      rt_rd_en,
    input  wire [  `PLS_CLASS_W-1:0] rt_rd_class,
    input  wire [  `PLS_ENTRY_W-1:0] rt_rd_entry,
    output wire [`PLS_OFFSETS_W-1:0] rt_rd_offsets,
    output wire [  `PLS_CLASS_W-1:0] rt_rd_rclass,

    // STICKY TABLES
    output wire [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_table,
    output wire [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_qlc_table,
    input  wire                              sticky_wr_en,
    input  wire                              sticky_wr_mode,
    input  wire [            `PLS_DIE_W-1:0] sticky_wr_die,
    input  wire [          `PLS_ENTRY_W-1:0] sticky_wr_entry,

    // READ ID RETIREMENT
    output reg                  retire_valid,
    output reg [`PLS_TAG_W-1:0] retire_tag,

    // ERRORS AND STATUS
    input wire                    err_dup_tag,
    input wire [  `PLS_TAG_W-1:0] err_dup_tag_value,
    input wire                    err_stray,
    input wire                    err_write_framing,
    input wire                    err_no_read_id,
    input wire [    `PLS_TAG_W:0] active_jobs,
    input wire [`PLS_CLASSES-1:0] class_active,

    // STATISTICS
    output wire                                   stats_ctl_wr_en,
    output wire [     `PLS_STATS_BIN_SHIFT_W-1:0] stats_ctl_wr_bin_shift,
    output wire [`PLS_STATS_INTERVAL_SHIFT_W-1:0] stats_ctl_wr_interval_shift,
    input  wire [                           31:0] stats_ctl_value,
    output wire                                   stats_rd_en,
    output wire [          `PLS_STATS_WORD_W-1:0] stats_rd_word,
    input  wire [                           31:0] stats_rd_data
);

  // DECODE SETTINGS
  reg [                     `PLS_ITER_W-1:0] max_iter_reg;
  reg [                    `PLS_STALL_W-1:0] stall_iters_reg;
  reg [               `PLS_DEC_OFFSET_W-1:0] offset_reg;
  reg [`PLS_LLR_TABLES*`PLS_LLR_TABLE_W-1:0] llr_tables_reg;
  reg                                        bf_enable_reg;
  reg [                   `PLS_WEIGHT_W-1:0] bf_weight_limit_reg;
  reg [                  `PLS_BF_ITER_W-1:0] bf_max_iter_reg;
  reg [             `PLS_BF_THRESHOLD_W-1:0] bf_threshold_w4_reg;
  reg [             `PLS_BF_THRESHOLD_W-1:0] bf_threshold_w3_reg;
  reg [             `PLS_BF_THRESHOLD_W-1:0] bf_threshold_w2_reg;

  // LADDER SETTINGS
  reg [                   `PLS_WEIGHT_W-1:0] syn_ceiling_reg;
  reg [                    `PLS_COUNT_W-1:0] erased_threshold_reg;
  reg [                    `PLS_ENTRY_W-1:0] retry_limit_reg;
  reg [                       `PLS_DIES-1:0] stripe_mask_reg;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam integer STRAY_W = 16;
  localparam [31:0] Z_VALUE = Z;
  localparam [31:0] CORES_VALUE = NUM_CORES;
  localparam [31:0] BF_ENGINES_VALUE = BF_ENGINES;
  localparam integer WORD_W = `PLS_AXIL_ADDR_W - 2;
  localparam integer CTRL_WORDS = `PLS_REG_CTRL_WORDS;
  localparam [WORD_W-1:0] CTRL_END = CTRL_WORDS[WORD_W-1:0];

`ifdef PLS_NO_SOFT
  localparam SOFT_BUILT = 1'b0;
`else
  localparam SOFT_BUILT = 1'b1;
`endif
`ifdef PLS_NO_REBUILD
  localparam REBUILD_BUILT = 1'b0;
`else
  localparam REBUILD_BUILT = 1'b1;
`endif

  // WRITE CHANNEL
  reg               aw_full_reg;
  reg  [WORD_W-1:0] aw_word_reg;
  reg               w_full_reg;
  reg  [      31:0] w_data_reg;
  reg  [       3:0] w_strb_reg;
  reg               b_valid_reg;
  reg  [       1:0] b_resp_reg;
  wire [WORD_W-1:0] aw_word;
  wire              write_go;

  assign s_axil_awready = rst_n && !aw_full_reg && !b_valid_reg;
  assign s_axil_wready = rst_n && !w_full_reg && !b_valid_reg;
  assign s_axil_bvalid = rst_n && b_valid_reg;
  assign s_axil_bresp = b_resp_reg;
  assign aw_word = s_axil_awaddr[`PLS_AXIL_ADDR_W-1:2];
  assign write_go = aw_full_reg && w_full_reg;

  // WRITE DECODE
  // The write is decoded from the registered address in the cycle after both halves are in.
  wire [WORD_W-1:0] wr_word;
  wire [31:0] wr_mask;
  wire wr_full_strobe;
  wire wr_ctrl_space;
  wire wr_sticky;
  wire wr_llr;
  wire wr_retry;
  wire wr_retry_ext;
  wire wr_stats;
  wire wr_mapped;
  reg [31:0] wr_current;  // value of the addressed register before the write
  wire [31:0] wr_merged;

  assign wr_word = aw_word_reg;
  assign wr_mask = {{8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}};
  assign wr_full_strobe = &w_strb_reg;
  assign wr_ctrl_space = wr_word < CTRL_END;
  // Both sticky tables, as STICKY_QLC lies directly above STICKY
  assign wr_sticky = in_window(`PLS_REG_STICKY_BASE, `PLS_REG_STICKY_WORD_W + 1, wr_word);
  assign wr_llr = in_window(`PLS_REG_LLR_BASE, `PLS_REG_LLR_WORD_W, wr_word);
  assign wr_retry = in_window(`PLS_REG_RETRY_BASE, `PLS_REG_RETRY_WORD_W, wr_word);
  assign wr_retry_ext = in_window(`PLS_REG_RETRY_EXT_BASE, `PLS_REG_RETRY_WORD_W, wr_word);
  assign wr_stats = in_window(`PLS_REG_STATS_BASE, `PLS_STATS_WORD_W, wr_word);
  assign wr_mapped = wr_ctrl_space || wr_sticky || wr_llr ||
      ((wr_retry || wr_retry_ext) && wr_full_strobe) || wr_stats;

  // Register addresses are word aligned, so the byte offset is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic is_ctrl;
    input [`PLS_AXIL_ADDR_W-1:0] address;
    input [WORD_W-1:0] word;
    begin
      is_ctrl = (word == address[`PLS_AXIL_ADDR_W-1:2]);
    end
  endfunction

  // A table window is aligned to its size, so the word bits above its offset select it.
  function automatic in_window;
    input [`PLS_AXIL_ADDR_W-1:0] base;
    input integer offset_w;
    input [WORD_W-1:0] word;
    begin
      in_window = (word >> offset_w) == (base[`PLS_AXIL_ADDR_W-1:2] >> offset_w);
    end
  endfunction

  // First bit of a register in the control space
  function automatic integer ctrl_lsb;
    input [`PLS_AXIL_ADDR_W-1:0] address;
    begin
      ctrl_lsb = 32 * address[`PLS_AXIL_ADDR_W-1:2];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Merge the enabled bytes of the write into a register's current value.
  function automatic [31:0] merge;
    input [31:0] current;
    input [31:0] data;
    input [31:0] mask;
    begin
      merge = (current & ~mask) | (data & mask);
    end
  endfunction

  wire wr_control;
  wire wr_error;
  wire wr_irq_enable;
  wire wr_stray_count;
  wire wr_decode;
  wire wr_syn_ceiling;
  wire wr_erased_threshold;
  wire wr_retry_settings;
  wire wr_read_timeout;
  wire wr_stripe_mask;
  wire wr_id_retire;
  wire wr_bf_config;
  wire wr_bf_threshold_w4;
  wire wr_bf_threshold_w3;
  wire wr_bf_threshold_w2;
  wire wr_bf_decodes;
  wire wr_bf_fallbacks;
  wire wr_class_mode;

  assign wr_control = write_go && is_ctrl(`PLS_REG_CONTROL, wr_word);
  assign wr_error = write_go && is_ctrl(`PLS_REG_ERROR, wr_word);
  assign wr_irq_enable = write_go && is_ctrl(`PLS_REG_IRQ_ENABLE, wr_word);
  assign wr_stray_count = write_go && is_ctrl(`PLS_REG_STRAY_COUNT, wr_word);
  assign wr_decode = write_go && is_ctrl(`PLS_REG_DECODE, wr_word);
  assign wr_syn_ceiling = write_go && is_ctrl(`PLS_REG_SYN_CEILING, wr_word);
  assign wr_erased_threshold = write_go && is_ctrl(`PLS_REG_ERASED_THRESHOLD, wr_word);
  assign wr_retry_settings = write_go && is_ctrl(`PLS_REG_RETRY, wr_word);
  assign wr_read_timeout = write_go && is_ctrl(`PLS_REG_READ_TIMEOUT, wr_word);
  assign wr_stripe_mask = write_go && is_ctrl(`PLS_REG_STRIPE_MASK, wr_word);
  assign wr_id_retire = write_go && is_ctrl(`PLS_REG_ID_RETIRE, wr_word);
  assign wr_bf_config = write_go && is_ctrl(`PLS_REG_BF_CONFIG, wr_word);
  assign wr_bf_threshold_w4 = write_go && is_ctrl(`PLS_REG_BF_THRESHOLD_W4, wr_word);
  assign wr_bf_threshold_w3 = write_go && is_ctrl(`PLS_REG_BF_THRESHOLD_W3, wr_word);
  assign wr_bf_threshold_w2 = write_go && is_ctrl(`PLS_REG_BF_THRESHOLD_W2, wr_word);
  assign wr_bf_decodes = write_go && is_ctrl(`PLS_REG_BF_DECODES, wr_word);
  assign wr_bf_fallbacks = write_go && is_ctrl(`PLS_REG_BF_FALLBACKS, wr_word);
  assign wr_class_mode = write_go && is_ctrl(`PLS_REG_CLASS_MODE, wr_word);
  assign stats_ctl_wr_en = write_go && is_ctrl(`PLS_REG_STATS_CONTROL, wr_word);

  // WRITE CHANNEL STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
      b_resp_reg  <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_reg <= 1'b1;
      end else if (write_go) begin
        aw_full_reg <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_reg <= 1'b1;
      end else if (write_go) begin
        w_full_reg <= 1'b0;
      end
      if (write_go) begin
        b_valid_reg <= 1'b1;
        b_resp_reg  <= wr_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_word_reg <= aw_word;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // CONTROL
  reg        enable_reg;
  reg        soft_en_reg;
  reg        rebuild_en_reg;
  reg        crc_insert_reg;
  reg [31:0] control_value;

  always @(*) begin
    control_value = 32'd0;
    control_value[`PLS_CTRL_ENABLE] = enable_reg;
    control_value[`PLS_CTRL_SOFT_EN] = soft_en_reg;
    control_value[`PLS_CTRL_REBUILD_EN] = rebuild_en_reg;
    control_value[`PLS_CTRL_CRC_INSERT] = crc_insert_reg;
  end

  // The enables of a path that is not built read as zero and ignore writes.
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
      soft_en_reg <= SOFT_BUILT;
      rebuild_en_reg <= REBUILD_BUILT;
      crc_insert_reg <= 1'b1;
    end else if (wr_control) begin
      enable_reg <= wr_merged[`PLS_CTRL_ENABLE];
      soft_en_reg <= wr_merged[`PLS_CTRL_SOFT_EN] && SOFT_BUILT;
      rebuild_en_reg <= wr_merged[`PLS_CTRL_REBUILD_EN] && REBUILD_BUILT;
      crc_insert_reg <= wr_merged[`PLS_CTRL_CRC_INSERT];
    end
  end

  assign cfg_crc_insert = crc_insert_reg;

  // ERRORS AND INTERRUPT
  // A hardware event in the cycle of a clearing write stays set to avoid losing it.
  reg  [`PLS_ERR_BITS-1:0] error_reg;
  reg  [`PLS_ERR_BITS-1:0] irq_enable_reg;
  reg  [      STRAY_W-1:0] stray_count_reg;
  reg  [   `PLS_TAG_W-1:0] dup_tag_reg;
  wire [`PLS_ERR_BITS-1:0] error_set;
  wire [`PLS_ERR_BITS-1:0] error_clear;

  assign error_set[`PLS_ERR_DUP_TAG] = err_dup_tag;
  assign error_set[`PLS_ERR_STRAY] = err_stray;
  assign error_set[`PLS_ERR_WRITE_FRAMING] = err_write_framing;
  assign error_set[`PLS_ERR_NO_READ_ID] = err_no_read_id;
  assign error_clear = wr_error ? (w_data_reg[`PLS_ERR_BITS-1:0] & wr_mask[`PLS_ERR_BITS-1:0]) :
      {`PLS_ERR_BITS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      error_reg <= {`PLS_ERR_BITS{1'b0}};
      irq_enable_reg <= {`PLS_ERR_BITS{1'b0}};
      stray_count_reg <= {STRAY_W{1'b0}};
      dup_tag_reg <= {`PLS_TAG_W{1'b0}};
    end else begin
      error_reg <= (error_reg & ~error_clear) | error_set;
      if (wr_irq_enable) begin
        irq_enable_reg <= wr_merged[`PLS_ERR_BITS-1:0];
      end
      if (wr_stray_count) begin
        stray_count_reg <= {{(STRAY_W - 1) {1'b0}}, err_stray};
      end else if (err_stray && !(&stray_count_reg)) begin
        stray_count_reg <= stray_count_reg + 1'b1;
      end
      if (err_dup_tag) begin
        dup_tag_reg <= err_dup_tag_value;
      end
    end
  end

  assign irq = rst_n && |(error_reg & irq_enable_reg);

  // DECODER AND LADDER SETTINGS
  wire [31:0] decode_value;
  wire [31:0] retry_value;

  assign decode_value = {14'd0, offset_reg, 4'd0, stall_iters_reg, 2'd0, max_iter_reg};
  assign retry_value  = {16'd0, cfg_soft_delta, 3'd0, retry_limit_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      max_iter_reg <= `PLS_DEF_MAX_ITER;
      stall_iters_reg <= `PLS_DEF_STALL_ITERS;
      offset_reg <= `PLS_DEF_OFFSET;
      syn_ceiling_reg <= `PLS_DEF_SYN_CEILING;
      erased_threshold_reg <= `PLS_DEF_ERASED_THRESHOLD;
      retry_limit_reg <= `PLS_DEF_RETRY_LIMIT;
      cfg_soft_delta <= `PLS_DEF_SOFT_DELTA;
      cfg_read_timeout <= `PLS_DEF_READ_TIMEOUT;
      stripe_mask_reg <= `PLS_DEF_STRIPE_MASK;
    end else begin
      if (wr_decode) begin
        max_iter_reg <= wr_merged[5:0];
        stall_iters_reg <= wr_merged[11:8];
        offset_reg <= wr_merged[17:16];
      end
      if (wr_syn_ceiling) begin
        syn_ceiling_reg <= wr_merged[15:0];
      end
      if (wr_erased_threshold) begin
        erased_threshold_reg <= wr_merged[15:0];
      end
      if (wr_retry_settings) begin
        retry_limit_reg <= wr_merged[4:0];
        cfg_soft_delta  <= wr_merged[15:8];
      end
      if (wr_read_timeout) begin
        cfg_read_timeout <= wr_merged;
      end
      if (wr_stripe_mask) begin
        stripe_mask_reg <= wr_merged;
      end
    end
  end

  // CELL MODE PER CLASS
  reg [`PLS_CLASSES-1:0] class_mode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      class_mode_reg <= {`PLS_CLASSES{1'b0}};
    end else if (wr_class_mode) begin
      class_mode_reg <= wr_merged[`PLS_CLASSES-1:0];
    end
  end

  // BIT-FLIPPING SETTINGS
  wire [31:0] bf_config_value;
  wire [31:0] bf_threshold_w4_value;
  wire [31:0] bf_threshold_w3_value;
  wire [31:0] bf_threshold_w2_value;

  assign bf_config_value = {bf_weight_limit_reg, 3'd0, bf_max_iter_reg, 7'd0, bf_enable_reg};
  assign bf_threshold_w4_value = {{(32 - `PLS_BF_THRESHOLD_W) {1'b0}}, bf_threshold_w4_reg};
  assign bf_threshold_w3_value = {{(32 - `PLS_BF_THRESHOLD_W) {1'b0}}, bf_threshold_w3_reg};
  assign bf_threshold_w2_value = {{(32 - `PLS_BF_THRESHOLD_W) {1'b0}}, bf_threshold_w2_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      bf_enable_reg <= `PLS_DEF_BF_ENABLE;
      bf_weight_limit_reg <= `PLS_DEF_BF_WEIGHT_LIMIT;
      bf_max_iter_reg <= `PLS_DEF_BF_MAX_ITER;
      bf_threshold_w4_reg <= `PLS_DEF_BF_THRESHOLD_W4;
      bf_threshold_w3_reg <= `PLS_DEF_BF_THRESHOLD_W3;
      bf_threshold_w2_reg <= `PLS_DEF_BF_THRESHOLD_W2;
    end else begin
      if (wr_bf_config) begin
        bf_enable_reg <= wr_merged[0];
        bf_max_iter_reg <= wr_merged[12:8];
        bf_weight_limit_reg <= wr_merged[31:16];
      end
      if (wr_bf_threshold_w4) begin
        bf_threshold_w4_reg <= wr_merged[`PLS_BF_THRESHOLD_W-1:0];
      end
      if (wr_bf_threshold_w3) begin
        bf_threshold_w3_reg <= wr_merged[`PLS_BF_THRESHOLD_W-1:0];
      end
      if (wr_bf_threshold_w2) begin
        bf_threshold_w2_reg <= wr_merged[`PLS_BF_THRESHOLD_W-1:0];
      end
    end
  end

  // BIT-FLIPPING COUNTERS
  // A clearing write keeps the events of its own cycle, as STRAY_COUNT does.
  reg  [31:0] bf_decodes_reg;
  reg  [31:0] bf_fallbacks_reg;
  wire [31:0] bf_decodes_base;
  wire [31:0] bf_fallbacks_base;
  wire [32:0] bf_decodes_sum;
  wire [32:0] bf_fallbacks_sum;

  assign bf_decodes_base = wr_bf_decodes ? 32'd0 : bf_decodes_reg;
  assign bf_fallbacks_base = wr_bf_fallbacks ? 32'd0 : bf_fallbacks_reg;
  assign bf_decodes_sum = {1'b0, bf_decodes_base} + {32'd0, bf_decode_inc};
  assign bf_fallbacks_sum = {1'b0, bf_fallbacks_base} + {31'd0, bf_fallback_inc};

  always @(posedge clk) begin
    if (!rst_n) begin
      bf_decodes_reg   <= 32'd0;
      bf_fallbacks_reg <= 32'd0;
    end else begin
      bf_decodes_reg   <= bf_decodes_sum[32] ? 32'hFFFF_FFFF : bf_decodes_sum[31:0];
      bf_fallbacks_reg <= bf_fallbacks_sum[32] ? 32'hFFFF_FFFF : bf_fallbacks_sum[31:0];
    end
  end

  // READ ID RETIREMENT
  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
      retire_tag   <= {`PLS_TAG_W{1'b0}};
    end else begin
      retire_valid <= wr_id_retire && w_strb_reg[0];
      if (wr_id_retire && w_strb_reg[0]) begin
        retire_tag <= w_data_reg[`PLS_TAG_W-1:0];
      end
    end
  end

  // TABLE WRITES
  // A sticky or LLR entry sits in byte 0, so a write without WSTRB[0] leaves it unchanged and
  // the entry takes the write data without the read-modify-write merge. The table flags are
  // decoded when the address is taken, which keeps the address decode off the table enables.
  reg aw_sticky_reg;
  reg aw_sticky_qlc_reg;
  reg aw_llr_reg;

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_sticky_reg <= in_window(`PLS_REG_STICKY_BASE, `PLS_REG_STICKY_WORD_W, aw_word);
      aw_sticky_qlc_reg <= in_window(`PLS_REG_STICKY_QLC_BASE, `PLS_REG_STICKY_WORD_W, aw_word);
      aw_llr_reg <= in_window(`PLS_REG_LLR_BASE, `PLS_REG_LLR_WORD_W, aw_word);
    end
  end

  // STICKY TABLES
  wire [            `PLS_DIE_W-1:0] wr_die;
  wire                              sticky_write;
  wire [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_tlc_stored;
  wire [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_qlc_stored;

  assign wr_die = wr_word[`PLS_DIE_W-1:0];
  assign sticky_write = write_go && (aw_sticky_reg || aw_sticky_qlc_reg) && w_strb_reg[0];

  pls_regs_sticky u_sticky (
      .clk(clk),
      .rst_n(rst_n),
      .fw_wr_en(sticky_write),
      .fw_wr_mode(aw_sticky_qlc_reg),
      .fw_wr_die(wr_die),
      .fw_wr_entry(w_data_reg[`PLS_ENTRY_W-1:0]),
      .hw_wr_en(sticky_wr_en),
      .hw_wr_mode(sticky_wr_mode),
      .hw_wr_die(sticky_wr_die),
      .hw_wr_entry(sticky_wr_entry),
      .tlc_table_stored(sticky_tlc_stored),
      .qlc_table_stored(sticky_qlc_stored),
      .tlc_table_written(sticky_table),
      .qlc_table_written(sticky_qlc_table)
  );

  // LLR TABLES
  wire [`PLS_REG_LLR_WORD_W-1:0] wr_llr_index;
  wire                           llr_write;
  wire [         `PLS_LLR_W-1:0] llr_value;

  assign wr_llr_index = wr_word[`PLS_REG_LLR_WORD_W-1:0];
  assign llr_write = write_go && aw_llr_reg && w_strb_reg[0];
  // The decoder takes channel values in -15..+15, so -16 is stored as -15.
  assign llr_value = (w_data_reg[`PLS_LLR_W-1:0] == 5'b10000) ? 5'b10001 :
      w_data_reg[`PLS_LLR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      llr_tables_reg <= {`PLS_LLR_TABLES{`PLS_DEF_LLR_TABLE}};
    end else if (llr_write) begin
      llr_tables_reg[wr_llr_index*`PLS_LLR_W+:`PLS_LLR_W] <= llr_value;
    end
  end

  // CONTROL SPACE
  // Every word below CTRL_END is a register, so reads and write merges take a word of this
  // vector by its index. Bits that no field covers read as zero.
  reg [32*CTRL_WORDS-1:0] ctrl_space;
  wire [31:0] capability_value;

  assign capability_value = {
    10'd0, BF_ENGINES_VALUE[3:0], Z_VALUE[9:0], CORES_VALUE[3:0], 2'd0, REBUILD_BUILT, SOFT_BUILT
  };

  always @(*) begin
    ctrl_space = {(32 * CTRL_WORDS) {1'b0}};
    ctrl_space[ctrl_lsb(`PLS_REG_ID)+:32] = `PLS_ID_VALUE;
    ctrl_space[ctrl_lsb(`PLS_REG_CAPABILITY)+:32] = capability_value;
    ctrl_space[ctrl_lsb(`PLS_REG_CONTROL)+:32] = control_value;
    ctrl_space[ctrl_lsb(`PLS_REG_STATUS)+`PLS_STATUS_ACTIVE_LSB+:(`PLS_TAG_W+1)] = active_jobs;
    ctrl_space[ctrl_lsb(`PLS_REG_STATUS)+`PLS_STATUS_CLASS_ACTIVE_LSB+:`PLS_CLASSES] = class_active;
    ctrl_space[ctrl_lsb(`PLS_REG_ERROR)+:`PLS_ERR_BITS] = error_reg;
    ctrl_space[ctrl_lsb(`PLS_REG_IRQ_ENABLE)+:`PLS_ERR_BITS] = irq_enable_reg;
    ctrl_space[ctrl_lsb(`PLS_REG_STRAY_COUNT)+:STRAY_W] = stray_count_reg;
    ctrl_space[ctrl_lsb(`PLS_REG_DUP_TAG)+:`PLS_TAG_W] = dup_tag_reg;
    ctrl_space[ctrl_lsb(`PLS_REG_DECODE)+:32] = decode_value;
    ctrl_space[ctrl_lsb(`PLS_REG_SYN_CEILING)+:`PLS_WEIGHT_W] = syn_ceiling_reg;
    ctrl_space[ctrl_lsb(`PLS_REG_ERASED_THRESHOLD)+:`PLS_COUNT_W] = erased_threshold_reg;
    ctrl_space[ctrl_lsb(`PLS_REG_RETRY)+:32] = retry_value;
    ctrl_space[ctrl_lsb(`PLS_REG_READ_TIMEOUT)+:32] = cfg_read_timeout;
    ctrl_space[ctrl_lsb(`PLS_REG_STRIPE_MASK)+:`PLS_DIES] = stripe_mask_reg;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_CONFIG)+:32] = bf_config_value;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_THRESHOLD_W4)+:32] = bf_threshold_w4_value;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_THRESHOLD_W3)+:32] = bf_threshold_w3_value;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_THRESHOLD_W2)+:32] = bf_threshold_w2_value;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_DECODES)+:32] = bf_decodes_reg;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_FALLBACKS)+:32] = bf_fallbacks_reg;
    ctrl_space[ctrl_lsb(`PLS_REG_CLASS_MODE)+:`PLS_CLASSES] = class_mode_reg;
  end

  // WRITE MERGE
  // Only the registers that keep written bits take the merged value.
  integer ctrl_word;

  always @(*) begin
    wr_current = 32'd0;
    for (ctrl_word = 0; ctrl_word < CTRL_WORDS; ctrl_word = ctrl_word + 1) begin
      if (wr_word == ctrl_word[WORD_W-1:0]) begin
        wr_current = ctrl_space[ctrl_word*32+:32];
      end
    end
  end

  assign wr_merged = merge(wr_current, w_data_reg, wr_mask);
  // Each STATS_CONTROL field lies in one byte, so it is merged from its own strobe without
  // the register mux, which would put the whole write decode in front of the statistics unit.
  assign stats_ctl_wr_bin_shift = w_strb_reg[`PLS_STATS_BIN_SHIFT_LSB/8] ?
      w_data_reg[`PLS_STATS_BIN_SHIFT_LSB+:`PLS_STATS_BIN_SHIFT_W] :
      stats_ctl_value[`PLS_STATS_BIN_SHIFT_LSB+:`PLS_STATS_BIN_SHIFT_W];
  assign stats_ctl_wr_interval_shift = w_strb_reg[`PLS_STATS_INTERVAL_SHIFT_LSB/8] ?
      w_data_reg[`PLS_STATS_INTERVAL_SHIFT_LSB+:`PLS_STATS_INTERVAL_SHIFT_W] :
      stats_ctl_value[`PLS_STATS_INTERVAL_SHIFT_LSB+:`PLS_STATS_INTERVAL_SHIFT_W];

  // RETRY TABLE
  // Word 0 and the two extension words of an entry are staged and word 1 writes the whole
  // entry. A retry table write must have every strobe set, because a partial entry cannot be
  // merged without a read.
  wire                       rt_stage_en;
  wire                       rt_ext_stage_en;
  wire                       rt_commit_en;
  wire                       rt_axi_rd_req;
  wire [`PLS_RT_INDEX_W-1:0] rt_axi_rd_index;
  wire                       rt_axi_rd_grant;
  wire [`PLS_RT_ENTRY_W-1:0] rt_axi_rd_data;

  assign rt_stage_en = write_go && wr_retry && wr_full_strobe && !wr_word[0];
  assign rt_ext_stage_en = write_go && wr_retry_ext && wr_full_strobe;
  assign rt_commit_en = write_go && wr_retry && wr_full_strobe && wr_word[0];

  pls_regs_retry_table u_retry_table (
      .clk(clk),
      .rst_n(rst_n),
      .stage_en(rt_stage_en),
      .stage_data(w_data_reg),
      .ext_stage_en(rt_ext_stage_en),
      .ext_stage_word(wr_word[0]),
      .commit_en(rt_commit_en),
      .commit_index(wr_word[`PLS_RT_INDEX_W:1]),
      .commit_data(w_data_reg[`PLS_RT_WORD1_W-1:0]),
      .axi_rd_req(rt_axi_rd_req),
      .axi_rd_index(rt_axi_rd_index),
      .axi_rd_grant(rt_axi_rd_grant),
      .axi_rd_data(rt_axi_rd_data),
      .rt_rd_en(rt_rd_en),
      .rt_rd_class(rt_rd_class),
      .rt_rd_entry(rt_rd_entry),
      .rt_rd_offsets(rt_rd_offsets),
      .rt_rd_rclass(rt_rd_rclass)
  );

  // READ CHANNEL
  pls_regs_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .ctrl_space(ctrl_space),
      .sticky_tlc_stored(sticky_tlc_stored),
      .sticky_qlc_stored(sticky_qlc_stored),
      .llr_tables(llr_tables_reg),
      .rt_axi_rd_req(rt_axi_rd_req),
      .rt_axi_rd_index(rt_axi_rd_index),
      .rt_axi_rd_grant(rt_axi_rd_grant),
      .rt_axi_rd_data(rt_axi_rd_data),
      .stats_rd_en(stats_rd_en),
      .stats_rd_word(stats_rd_word),
      .stats_ctl_value(stats_ctl_value),
      .stats_rd_data(stats_rd_data)
  );

  // SETTING FLAGS
  // The registers passed on as written are also decoded when the address is taken, so the
  // select in front of the units is a gate on registers and not the address compare.
  reg aw_control_reg;
  reg aw_syn_ceiling_reg;
  reg aw_erased_threshold_reg;
  reg aw_retry_reg;
  reg aw_stripe_mask_reg;
  reg aw_decode_reg;
  reg aw_bf_config_reg;
  reg aw_bf_threshold_w4_reg;
  reg aw_bf_threshold_w3_reg;
  reg aw_bf_threshold_w2_reg;
  reg aw_class_mode_reg;

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_control_reg <= is_ctrl(`PLS_REG_CONTROL, aw_word);
      aw_syn_ceiling_reg <= is_ctrl(`PLS_REG_SYN_CEILING, aw_word);
      aw_erased_threshold_reg <= is_ctrl(`PLS_REG_ERASED_THRESHOLD, aw_word);
      aw_retry_reg <= is_ctrl(`PLS_REG_RETRY, aw_word);
      aw_stripe_mask_reg <= is_ctrl(`PLS_REG_STRIPE_MASK, aw_word);
      aw_decode_reg <= is_ctrl(`PLS_REG_DECODE, aw_word);
      aw_bf_config_reg <= is_ctrl(`PLS_REG_BF_CONFIG, aw_word);
      aw_bf_threshold_w4_reg <= is_ctrl(`PLS_REG_BF_THRESHOLD_W4, aw_word);
      aw_bf_threshold_w3_reg <= is_ctrl(`PLS_REG_BF_THRESHOLD_W3, aw_word);
      aw_bf_threshold_w2_reg <= is_ctrl(`PLS_REG_BF_THRESHOLD_W2, aw_word);
      aw_class_mode_reg <= is_ctrl(`PLS_REG_CLASS_MODE, aw_word);
    end
  end

  // SETTINGS AS WRITTEN
  // A unit that samples a setting must see a write that takes effect in the sampling cycle, so
  // these outputs show the value being written in that cycle, one cycle ahead of the registers.
  // Each is merged from its own register by the strobes, which keeps the register mux off the
  // path. CRC_INSERT, SOFT_DELTA and READ_TIMEOUT stay registered, because their units take
  // them a cycle after the event that samples them.
  wire [              2:0] control_written;
  wire [`PLS_WEIGHT_W-1:0] syn_ceiling_written;
  wire [ `PLS_COUNT_W-1:0] erased_threshold_written;
  wire [ `PLS_ENTRY_W-1:0] retry_limit_written;
  wire [    `PLS_DIES-1:0] stripe_mask_written;
  wire [ `PLS_CLASSES-1:0] class_mode_written;

  assign control_written = (control_value[2:0] & ~wr_mask[2:0]) | (w_data_reg[2:0] & wr_mask[2:0]);
  assign syn_ceiling_written = (syn_ceiling_reg & ~wr_mask[15:0]) |
      (w_data_reg[15:0] & wr_mask[15:0]);
  assign erased_threshold_written = (erased_threshold_reg & ~wr_mask[15:0]) |
      (w_data_reg[15:0] & wr_mask[15:0]);
  assign retry_limit_written = (retry_limit_reg & ~wr_mask[4:0]) | (w_data_reg[4:0] & wr_mask[4:0]);
  assign stripe_mask_written = merge(stripe_mask_reg, w_data_reg, wr_mask);

  assign class_mode_written = (class_mode_reg & ~wr_mask[`PLS_CLASSES-1:0]) |
      (w_data_reg[`PLS_CLASSES-1:0] & wr_mask[`PLS_CLASSES-1:0]);

  assign cfg_enable = write_go && aw_control_reg ? control_written[`PLS_CTRL_ENABLE] : enable_reg;
  assign cfg_soft_en = write_go && aw_control_reg ? control_written[`PLS_CTRL_SOFT_EN] && SOFT_BUILT : soft_en_reg;
  assign cfg_rebuild_en = write_go && aw_control_reg ? control_written[`PLS_CTRL_REBUILD_EN] && REBUILD_BUILT :
      rebuild_en_reg;
  assign cfg_syn_ceiling = write_go && aw_syn_ceiling_reg ? syn_ceiling_written : syn_ceiling_reg;
  assign cfg_erased_threshold = write_go && aw_erased_threshold_reg ? erased_threshold_written :
      erased_threshold_reg;
  assign cfg_retry_limit = write_go && aw_retry_reg ? retry_limit_written : retry_limit_reg;
  assign cfg_stripe_mask = write_go && aw_stripe_mask_reg ? stripe_mask_written : stripe_mask_reg;
  // The job tracker takes the mode of a class at the descriptor handshake, so a descriptor in
  // the cycle in which the write takes effect gets the new mode.
  assign cfg_class_mode = write_go && aw_class_mode_reg ? class_mode_written : class_mode_reg;

  // The decode settings go to the dispatcher, which samples them as it takes a request.
  reg [`PLS_LLR_TABLES*`PLS_LLR_TABLE_W-1:0] llr_tables_written;

  always @(*) begin
    llr_tables_written = llr_tables_reg;
    if (llr_write) begin
      llr_tables_written[wr_llr_index*`PLS_LLR_W+:`PLS_LLR_W] = llr_value;
    end
  end

  // Only the fields of each register are passed on.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] decode_written;
  wire [31:0] bf_config_written;
  wire [31:0] bf_threshold_w4_written;
  wire [31:0] bf_threshold_w3_written;
  wire [31:0] bf_threshold_w2_written;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        decode_go;
  wire        bf_config_go;

  assign decode_written = merge(decode_value, w_data_reg, wr_mask);
  assign bf_config_written = merge(bf_config_value, w_data_reg, wr_mask);
  assign bf_threshold_w4_written = merge(bf_threshold_w4_value, w_data_reg, wr_mask);
  assign bf_threshold_w3_written = merge(bf_threshold_w3_value, w_data_reg, wr_mask);
  assign bf_threshold_w2_written = merge(bf_threshold_w2_value, w_data_reg, wr_mask);
  assign decode_go = write_go && aw_decode_reg;
  assign bf_config_go = write_go && aw_bf_config_reg;

  assign cfg_max_iter = decode_go ? decode_written[5:0] : max_iter_reg;
  assign cfg_stall_iters = decode_go ? decode_written[11:8] : stall_iters_reg;
  assign cfg_offset = decode_go ? decode_written[17:16] : offset_reg;
  assign cfg_llr_tables = llr_tables_written;
  assign cfg_bf_enable = bf_config_go ? bf_config_written[0] : bf_enable_reg;
  assign cfg_bf_max_iter = bf_config_go ? bf_config_written[12:8] : bf_max_iter_reg;
  assign cfg_bf_weight_limit = bf_config_go ? bf_config_written[31:16] : bf_weight_limit_reg;
  assign cfg_bf_threshold_w4 = write_go && aw_bf_threshold_w4_reg ?
      bf_threshold_w4_written[`PLS_BF_THRESHOLD_W-1:0] : bf_threshold_w4_reg;
  assign cfg_bf_threshold_w3 = write_go && aw_bf_threshold_w3_reg ?
      bf_threshold_w3_written[`PLS_BF_THRESHOLD_W-1:0] : bf_threshold_w3_reg;
  assign cfg_bf_threshold_w2 = write_go && aw_bf_threshold_w2_reg ?
      bf_threshold_w2_written[`PLS_BF_THRESHOLD_W-1:0] : bf_threshold_w2_reg;

endmodule
