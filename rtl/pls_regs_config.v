// Configuration registers of the register file and the settings passed on as written.

`include "pls_defs.vh"

module pls_regs_config (
    input wire clk,
    input wire rst_n,

    // HELD WRITE
    input wire                           write_go,
    input wire [                   31:0] wr_data,
    input wire [                   31:0] wr_mask,
    input wire [                   31:0] wr_merged,
    input wire                           llr_write,
    input wire [`PLS_REG_LLR_WORD_W-1:0] wr_llr_index,

    // REGISTER STROBES
    input wire wr_control,
    input wire wr_decode,
    input wire wr_syn_ceiling,
    input wire wr_erased_threshold,
    input wire wr_retry_settings,
    input wire wr_read_timeout,
    input wire wr_stripe_mask,
    input wire wr_bf_config,
    input wire wr_bf_threshold_w4,
    input wire wr_bf_threshold_w3,
    input wire wr_bf_threshold_w2,
    input wire wr_class_mode,
    input wire wr_soft_qlc,
    input wire wr_ns_format,

    // FLAGS TAKEN WITH THE ADDRESS
    input wire flag_control,
    input wire flag_syn_ceiling,
    input wire flag_erased_threshold,
    input wire flag_retry,
    input wire flag_stripe_mask,
    input wire flag_decode,
    input wire flag_bf_config,
    input wire flag_bf_threshold_w4,
    input wire flag_bf_threshold_w3,
    input wire flag_bf_threshold_w2,
    input wire flag_class_mode,
    input wire flag_ns_format,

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
    output reg  [                   `PLS_OFFSET_W-1:0] cfg_soft_delta_qlc,
    output reg  [                                31:0] cfg_read_timeout,
    output wire [                       `PLS_DIES-1:0] cfg_stripe_mask,
    output wire [`PLS_LLR_TABLES*`PLS_LLR_TABLE_W-1:0] cfg_llr_tables,
    output wire [                    `PLS_CLASSES-1:0] cfg_class_mode,
    output wire [                 `PLS_NAMESPACES-1:0] cfg_ns_format,

    // BIT-FLIPPING TIER
    output wire                           cfg_bf_enable,
    output wire [      `PLS_WEIGHT_W-1:0] cfg_bf_weight_limit,
    output wire [     `PLS_BF_ITER_W-1:0] cfg_bf_max_iter,
    output wire [`PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w4,
    output wire [`PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w3,
    output wire [`PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w2,

    // STORED VALUES
    output reg  [                                31:0] control_value,
    output wire [                                31:0] decode_value,
    output wire [                   `PLS_WEIGHT_W-1:0] syn_ceiling_value,
    output wire [                    `PLS_COUNT_W-1:0] erased_threshold_value,
    output wire [                                31:0] retry_value,
    output wire [                       `PLS_DIES-1:0] stripe_mask_value,
    output wire [                                31:0] bf_config_value,
    output wire [                                31:0] bf_threshold_w4_value,
    output wire [                                31:0] bf_threshold_w3_value,
    output wire [                                31:0] bf_threshold_w2_value,
    output wire [                    `PLS_CLASSES-1:0] class_mode_value,
    output wire [                                31:0] soft_qlc_value,
    output wire [                 `PLS_NAMESPACES-1:0] ns_format_value,
    output wire [`PLS_LLR_TABLES*`PLS_LLR_TABLE_W-1:0] llr_tables_stored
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

  // Merge the enabled bytes of the write into a register's current value.
  function automatic [31:0] merge;
    input [31:0] current;
    input [31:0] data;
    input [31:0] mask;
    begin
      merge = (current & ~mask) | (data & mask);
    end
  endfunction

  // CONTROL
  reg enable_reg;
  reg soft_en_reg;
  reg rebuild_en_reg;
  reg crc_insert_reg;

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

  // DECODER AND LADDER SETTINGS
  assign decode_value = {14'd0, offset_reg, 4'd0, stall_iters_reg, 2'd0, max_iter_reg};
  assign retry_value = {16'd0, cfg_soft_delta, 3'd0, retry_limit_reg};
  assign soft_qlc_value = {{(32 - `PLS_OFFSET_W) {1'b0}}, cfg_soft_delta_qlc};

  always @(posedge clk) begin
    if (!rst_n) begin
      max_iter_reg <= `PLS_DEF_MAX_ITER;
      stall_iters_reg <= `PLS_DEF_STALL_ITERS;
      offset_reg <= `PLS_DEF_OFFSET;
      syn_ceiling_reg <= `PLS_DEF_SYN_CEILING;
      erased_threshold_reg <= `PLS_DEF_ERASED_THRESHOLD;
      retry_limit_reg <= `PLS_DEF_RETRY_LIMIT;
      cfg_soft_delta <= `PLS_DEF_SOFT_DELTA;
      cfg_soft_delta_qlc <= `PLS_DEF_SOFT_DELTA_QLC;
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
      if (wr_soft_qlc) begin
        cfg_soft_delta_qlc <= wr_merged[`PLS_OFFSET_W-1:0];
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

  // CODEWORD FORMAT PER NAMESPACE
  reg [`PLS_NAMESPACES-1:0] ns_format_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ns_format_reg <= {`PLS_NAMESPACES{`PLS_FMT_4K}};
    end else if (wr_ns_format) begin
      ns_format_reg <= wr_merged[`PLS_NAMESPACES-1:0];
    end
  end

  // BIT-FLIPPING SETTINGS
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

  // LLR TABLES
  wire [`PLS_LLR_W-1:0] llr_value;

  // The decoder takes channel values in -15..+15, so -16 is stored as -15.
  assign llr_value = (wr_data[`PLS_LLR_W-1:0] == 5'b10000) ? 5'b10001 : wr_data[`PLS_LLR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      llr_tables_reg <= {`PLS_LLR_TABLES{`PLS_DEF_LLR_TABLE}};
    end else if (llr_write) begin
      llr_tables_reg[wr_llr_index*`PLS_LLR_W+:`PLS_LLR_W] <= llr_value;
    end
  end

  // SETTINGS AS WRITTEN
  // A unit that samples a setting must see a write that takes effect in the sampling cycle, so
  // these outputs show the value being written in that cycle, one cycle ahead of the registers.
  // Each is merged from its own register by the strobes, which keeps the register mux off the
  // path. CRC_INSERT, SOFT_DELTA, SOFT_DELTA_QLC and READ_TIMEOUT stay registered, because their units take
  // them a cycle after the event that samples them.
  wire [                2:0] control_written;
  wire [  `PLS_WEIGHT_W-1:0] syn_ceiling_written;
  wire [   `PLS_COUNT_W-1:0] erased_threshold_written;
  wire [   `PLS_ENTRY_W-1:0] retry_limit_written;
  wire [      `PLS_DIES-1:0] stripe_mask_written;
  wire [   `PLS_CLASSES-1:0] class_mode_written;
  wire [`PLS_NAMESPACES-1:0] ns_format_written;

  assign control_written = (control_value[2:0] & ~wr_mask[2:0]) | (wr_data[2:0] & wr_mask[2:0]);
  assign syn_ceiling_written = (syn_ceiling_reg & ~wr_mask[15:0]) | (wr_data[15:0] & wr_mask[15:0]);
  assign erased_threshold_written = (erased_threshold_reg & ~wr_mask[15:0]) |
      (wr_data[15:0] & wr_mask[15:0]);
  assign retry_limit_written = (retry_limit_reg & ~wr_mask[4:0]) | (wr_data[4:0] & wr_mask[4:0]);
  assign stripe_mask_written = merge(stripe_mask_reg, wr_data, wr_mask);

  assign class_mode_written = (class_mode_reg & ~wr_mask[`PLS_CLASSES-1:0]) |
      (wr_data[`PLS_CLASSES-1:0] & wr_mask[`PLS_CLASSES-1:0]);

  assign cfg_enable = write_go && flag_control ? control_written[`PLS_CTRL_ENABLE] : enable_reg;
  assign cfg_soft_en = write_go && flag_control ? control_written[`PLS_CTRL_SOFT_EN] && SOFT_BUILT : soft_en_reg;
  assign cfg_rebuild_en = write_go && flag_control ? control_written[`PLS_CTRL_REBUILD_EN] && REBUILD_BUILT :
      rebuild_en_reg;
  assign cfg_syn_ceiling = write_go && flag_syn_ceiling ? syn_ceiling_written : syn_ceiling_reg;
  assign cfg_erased_threshold = write_go && flag_erased_threshold ? erased_threshold_written :
      erased_threshold_reg;
  assign cfg_retry_limit = write_go && flag_retry ? retry_limit_written : retry_limit_reg;
  assign cfg_stripe_mask = write_go && flag_stripe_mask ? stripe_mask_written : stripe_mask_reg;
  // The job tracker takes the mode of a class at the descriptor handshake, so a descriptor in
  // the cycle in which the write takes effect gets the new mode.
  assign cfg_class_mode = write_go && flag_class_mode ? class_mode_written : class_mode_reg;
  // The format of a namespace is taken at the descriptor handshake in the same way.
  assign ns_format_written = merge(ns_format_reg, wr_data, wr_mask);
  assign cfg_ns_format = write_go && flag_ns_format ? ns_format_written : ns_format_reg;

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

  assign decode_written = merge(decode_value, wr_data, wr_mask);
  assign bf_config_written = merge(bf_config_value, wr_data, wr_mask);
  assign bf_threshold_w4_written = merge(bf_threshold_w4_value, wr_data, wr_mask);
  assign bf_threshold_w3_written = merge(bf_threshold_w3_value, wr_data, wr_mask);
  assign bf_threshold_w2_written = merge(bf_threshold_w2_value, wr_data, wr_mask);
  assign decode_go = write_go && flag_decode;
  assign bf_config_go = write_go && flag_bf_config;

  assign cfg_max_iter = decode_go ? decode_written[5:0] : max_iter_reg;
  assign cfg_stall_iters = decode_go ? decode_written[11:8] : stall_iters_reg;
  assign cfg_offset = decode_go ? decode_written[17:16] : offset_reg;
  assign cfg_llr_tables = llr_tables_written;
  assign cfg_bf_enable = bf_config_go ? bf_config_written[0] : bf_enable_reg;
  assign cfg_bf_max_iter = bf_config_go ? bf_config_written[12:8] : bf_max_iter_reg;
  assign cfg_bf_weight_limit = bf_config_go ? bf_config_written[31:16] : bf_weight_limit_reg;
  assign cfg_bf_threshold_w4 = write_go && flag_bf_threshold_w4 ?
      bf_threshold_w4_written[`PLS_BF_THRESHOLD_W-1:0] : bf_threshold_w4_reg;
  assign cfg_bf_threshold_w3 = write_go && flag_bf_threshold_w3 ?
      bf_threshold_w3_written[`PLS_BF_THRESHOLD_W-1:0] : bf_threshold_w3_reg;
  assign cfg_bf_threshold_w2 = write_go && flag_bf_threshold_w2 ?
      bf_threshold_w2_written[`PLS_BF_THRESHOLD_W-1:0] : bf_threshold_w2_reg;

  // STORED VALUES
  assign syn_ceiling_value = syn_ceiling_reg;
  assign erased_threshold_value = erased_threshold_reg;
  assign stripe_mask_value = stripe_mask_reg;
  assign class_mode_value = class_mode_reg;
  assign ns_format_value = ns_format_reg;
  assign llr_tables_stored = llr_tables_reg;

endmodule
