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
    output wire [                   `PLS_OFFSET_W-1:0] cfg_soft_delta,
    output wire [                   `PLS_OFFSET_W-1:0] cfg_soft_delta_qlc,
    output wire [                                31:0] cfg_read_timeout,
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

  localparam integer STRAY_W = 16;
  localparam [31:0] Z_VALUE = Z;
  localparam [31:0] CORES_VALUE = NUM_CORES;
  localparam [31:0] BF_ENGINES_VALUE = BF_ENGINES;
  localparam integer WORD_W = `PLS_AXIL_ADDR_W - 2;
  localparam integer CTRL_WORDS = `PLS_REG_CTRL_WORDS;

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
  localparam SOFT_QLC_BUILT = 1'b1;
  localparam FORMAT_2K_BUILT = 1'b1;

  // First bit of a register in the control space
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic integer ctrl_lsb;
    input [`PLS_AXIL_ADDR_W-1:0] address;
    begin
      ctrl_lsb = 32 * address[`PLS_AXIL_ADDR_W-1:2];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE CHANNEL
  reg  [32*CTRL_WORDS-1:0] ctrl_space;  // control registers, one word each
  wire                     write_go;
  wire [             31:0] wr_data;
  // The table fields of the address and the strobes of byte 0 and 1 are taken here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       WORD_W-1:0] wr_word;
  wire [              3:0] wr_strb;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             31:0] wr_mask;
  wire [             31:0] wr_merged;
  wire                     wr_full_strobe;
  wire                     wr_retry;
  wire                     wr_retry_ext;
  wire                     wr_control;
  wire                     wr_error;
  wire                     wr_irq_enable;
  wire                     wr_stray_count;
  wire                     wr_decode;
  wire                     wr_syn_ceiling;
  wire                     wr_erased_threshold;
  wire                     wr_retry_settings;
  wire                     wr_read_timeout;
  wire                     wr_stripe_mask;
  wire                     wr_id_retire;
  wire                     wr_bf_config;
  wire                     wr_bf_threshold_w4;
  wire                     wr_bf_threshold_w3;
  wire                     wr_bf_threshold_w2;
  wire                     wr_bf_decodes;
  wire                     wr_bf_fallbacks;
  wire                     wr_class_mode;
  wire                     wr_soft_qlc;
  wire                     wr_ns_format;
  wire                     flag_control;
  wire                     flag_syn_ceiling;
  wire                     flag_erased_threshold;
  wire                     flag_retry;
  wire                     flag_stripe_mask;
  wire                     flag_decode;
  wire                     flag_bf_config;
  wire                     flag_bf_threshold_w4;
  wire                     flag_bf_threshold_w3;
  wire                     flag_bf_threshold_w2;
  wire                     flag_class_mode;
  wire                     flag_ns_format;
  wire                     flag_sticky;
  wire                     flag_sticky_qlc;
  wire                     flag_llr;

  pls_regs_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .ctrl_space(ctrl_space),
      .write_go(write_go),
      .wr_word(wr_word),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .wr_mask(wr_mask),
      .wr_merged(wr_merged),
      .wr_full_strobe(wr_full_strobe),
      .wr_retry(wr_retry),
      .wr_retry_ext(wr_retry_ext),
      .wr_control(wr_control),
      .wr_error(wr_error),
      .wr_irq_enable(wr_irq_enable),
      .wr_stray_count(wr_stray_count),
      .wr_decode(wr_decode),
      .wr_syn_ceiling(wr_syn_ceiling),
      .wr_erased_threshold(wr_erased_threshold),
      .wr_retry_settings(wr_retry_settings),
      .wr_read_timeout(wr_read_timeout),
      .wr_stripe_mask(wr_stripe_mask),
      .wr_id_retire(wr_id_retire),
      .wr_bf_config(wr_bf_config),
      .wr_bf_threshold_w4(wr_bf_threshold_w4),
      .wr_bf_threshold_w3(wr_bf_threshold_w3),
      .wr_bf_threshold_w2(wr_bf_threshold_w2),
      .wr_bf_decodes(wr_bf_decodes),
      .wr_bf_fallbacks(wr_bf_fallbacks),
      .wr_class_mode(wr_class_mode),
      .wr_soft_qlc(wr_soft_qlc),
      .wr_ns_format(wr_ns_format),
      .stats_ctl_wr_en(stats_ctl_wr_en),
      .flag_control(flag_control),
      .flag_syn_ceiling(flag_syn_ceiling),
      .flag_erased_threshold(flag_erased_threshold),
      .flag_retry(flag_retry),
      .flag_stripe_mask(flag_stripe_mask),
      .flag_decode(flag_decode),
      .flag_bf_config(flag_bf_config),
      .flag_bf_threshold_w4(flag_bf_threshold_w4),
      .flag_bf_threshold_w3(flag_bf_threshold_w3),
      .flag_bf_threshold_w2(flag_bf_threshold_w2),
      .flag_class_mode(flag_class_mode),
      .flag_ns_format(flag_ns_format),
      .flag_sticky(flag_sticky),
      .flag_sticky_qlc(flag_sticky_qlc),
      .flag_llr(flag_llr)
  );

  // CONFIGURATION REGISTERS
  wire [                                31:0] control_value;
  wire [                                31:0] decode_value;
  wire [                   `PLS_WEIGHT_W-1:0] syn_ceiling_value;
  wire [                    `PLS_COUNT_W-1:0] erased_threshold_value;
  wire [                                31:0] retry_value;
  wire [                       `PLS_DIES-1:0] stripe_mask_value;
  wire [                                31:0] bf_config_value;
  wire [                                31:0] bf_threshold_w4_value;
  wire [                                31:0] bf_threshold_w3_value;
  wire [                                31:0] bf_threshold_w2_value;
  wire [                    `PLS_CLASSES-1:0] class_mode_value;
  wire [                                31:0] soft_qlc_value;
  wire [                 `PLS_NAMESPACES-1:0] ns_format_value;
  wire [`PLS_LLR_TABLES*`PLS_LLR_TABLE_W-1:0] llr_tables_stored;
  wire [             `PLS_REG_LLR_WORD_W-1:0] wr_llr_index;
  wire                                        llr_write;

  // A sticky or LLR entry sits in byte 0, so a write without WSTRB[0] leaves it unchanged and
  // the entry takes the write data without the read-modify-write merge.
  assign wr_llr_index = wr_word[`PLS_REG_LLR_WORD_W-1:0];
  assign llr_write = write_go && flag_llr && wr_strb[0];

  pls_regs_config u_config (
      .clk(clk),
      .rst_n(rst_n),
      .write_go(write_go),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .wr_merged(wr_merged),
      .llr_write(llr_write),
      .wr_llr_index(wr_llr_index),
      .wr_control(wr_control),
      .wr_decode(wr_decode),
      .wr_syn_ceiling(wr_syn_ceiling),
      .wr_erased_threshold(wr_erased_threshold),
      .wr_retry_settings(wr_retry_settings),
      .wr_read_timeout(wr_read_timeout),
      .wr_stripe_mask(wr_stripe_mask),
      .wr_bf_config(wr_bf_config),
      .wr_bf_threshold_w4(wr_bf_threshold_w4),
      .wr_bf_threshold_w3(wr_bf_threshold_w3),
      .wr_bf_threshold_w2(wr_bf_threshold_w2),
      .wr_class_mode(wr_class_mode),
      .wr_soft_qlc(wr_soft_qlc),
      .wr_ns_format(wr_ns_format),
      .flag_control(flag_control),
      .flag_syn_ceiling(flag_syn_ceiling),
      .flag_erased_threshold(flag_erased_threshold),
      .flag_retry(flag_retry),
      .flag_stripe_mask(flag_stripe_mask),
      .flag_decode(flag_decode),
      .flag_bf_config(flag_bf_config),
      .flag_bf_threshold_w4(flag_bf_threshold_w4),
      .flag_bf_threshold_w3(flag_bf_threshold_w3),
      .flag_bf_threshold_w2(flag_bf_threshold_w2),
      .flag_class_mode(flag_class_mode),
      .flag_ns_format(flag_ns_format),
      .cfg_enable(cfg_enable),
      .cfg_soft_en(cfg_soft_en),
      .cfg_rebuild_en(cfg_rebuild_en),
      .cfg_crc_insert(cfg_crc_insert),
      .cfg_max_iter(cfg_max_iter),
      .cfg_stall_iters(cfg_stall_iters),
      .cfg_offset(cfg_offset),
      .cfg_syn_ceiling(cfg_syn_ceiling),
      .cfg_erased_threshold(cfg_erased_threshold),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_soft_delta(cfg_soft_delta),
      .cfg_soft_delta_qlc(cfg_soft_delta_qlc),
      .cfg_read_timeout(cfg_read_timeout),
      .cfg_stripe_mask(cfg_stripe_mask),
      .cfg_llr_tables(cfg_llr_tables),
      .cfg_class_mode(cfg_class_mode),
      .cfg_ns_format(cfg_ns_format),
      .cfg_bf_enable(cfg_bf_enable),
      .cfg_bf_weight_limit(cfg_bf_weight_limit),
      .cfg_bf_max_iter(cfg_bf_max_iter),
      .cfg_bf_threshold_w4(cfg_bf_threshold_w4),
      .cfg_bf_threshold_w3(cfg_bf_threshold_w3),
      .cfg_bf_threshold_w2(cfg_bf_threshold_w2),
      .control_value(control_value),
      .decode_value(decode_value),
      .syn_ceiling_value(syn_ceiling_value),
      .erased_threshold_value(erased_threshold_value),
      .retry_value(retry_value),
      .stripe_mask_value(stripe_mask_value),
      .bf_config_value(bf_config_value),
      .bf_threshold_w4_value(bf_threshold_w4_value),
      .bf_threshold_w3_value(bf_threshold_w3_value),
      .bf_threshold_w2_value(bf_threshold_w2_value),
      .class_mode_value(class_mode_value),
      .soft_qlc_value(soft_qlc_value),
      .ns_format_value(ns_format_value),
      .llr_tables_stored(llr_tables_stored)
  );

  // ERRORS AND COUNTERS
  wire [`PLS_ERR_BITS-1:0] error_value;
  wire [`PLS_ERR_BITS-1:0] irq_enable_value;
  wire [      STRAY_W-1:0] stray_count_value;
  wire [   `PLS_TAG_W-1:0] dup_tag_value;
  wire [             31:0] bf_decodes_value;
  wire [             31:0] bf_fallbacks_value;

  pls_regs_status #(
      .STRAY_W(STRAY_W)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .wr_merged(wr_merged),
      .wr_error(wr_error),
      .wr_irq_enable(wr_irq_enable),
      .wr_stray_count(wr_stray_count),
      .wr_bf_decodes(wr_bf_decodes),
      .wr_bf_fallbacks(wr_bf_fallbacks),
      .err_dup_tag(err_dup_tag),
      .err_dup_tag_value(err_dup_tag_value),
      .err_stray(err_stray),
      .err_write_framing(err_write_framing),
      .err_no_read_id(err_no_read_id),
      .bf_decode_inc(bf_decode_inc),
      .bf_fallback_inc(bf_fallback_inc),
      .irq(irq),
      .error_value(error_value),
      .irq_enable_value(irq_enable_value),
      .stray_count_value(stray_count_value),
      .dup_tag_value(dup_tag_value),
      .bf_decodes_value(bf_decodes_value),
      .bf_fallbacks_value(bf_fallbacks_value)
  );

  // READ ID RETIREMENT
  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
      retire_tag   <= {`PLS_TAG_W{1'b0}};
    end else begin
      retire_valid <= wr_id_retire && wr_strb[0];
      if (wr_id_retire && wr_strb[0]) begin
        retire_tag <= wr_data[`PLS_TAG_W-1:0];
      end
    end
  end

  // STICKY TABLES
  wire [            `PLS_DIE_W-1:0] wr_die;
  wire                              sticky_write;
  wire [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_tlc_stored;
  wire [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_qlc_stored;

  assign wr_die = wr_word[`PLS_DIE_W-1:0];
  assign sticky_write = write_go && (flag_sticky || flag_sticky_qlc) && wr_strb[0];

  pls_regs_sticky u_sticky (
      .clk(clk),
      .rst_n(rst_n),
      .fw_wr_en(sticky_write),
      .fw_wr_mode(flag_sticky_qlc),
      .fw_wr_die(wr_die),
      .fw_wr_entry(wr_data[`PLS_ENTRY_W-1:0]),
      .hw_wr_en(sticky_wr_en),
      .hw_wr_mode(sticky_wr_mode),
      .hw_wr_die(sticky_wr_die),
      .hw_wr_entry(sticky_wr_entry),
      .tlc_table_stored(sticky_tlc_stored),
      .qlc_table_stored(sticky_qlc_stored),
      .tlc_table_written(sticky_table),
      .qlc_table_written(sticky_qlc_table)
  );

  // CONTROL SPACE
  // Every word of the control space is a register, so reads and write merges take a word of this
  // vector by its index. Bits that no field covers read as zero.
  wire [31:0] capability_value;

  assign capability_value = {
    8'd0,
    FORMAT_2K_BUILT,
    SOFT_QLC_BUILT,
    BF_ENGINES_VALUE[3:0],
    Z_VALUE[9:0],
    CORES_VALUE[3:0],
    2'd0,
    REBUILD_BUILT,
    SOFT_BUILT
  };

  always @(*) begin
    ctrl_space = {(32 * CTRL_WORDS) {1'b0}};
    ctrl_space[ctrl_lsb(`PLS_REG_ID)+:32] = `PLS_ID_VALUE;
    ctrl_space[ctrl_lsb(`PLS_REG_CAPABILITY)+:32] = capability_value;
    ctrl_space[ctrl_lsb(`PLS_REG_CONTROL)+:32] = control_value;
    ctrl_space[ctrl_lsb(`PLS_REG_STATUS)+`PLS_STATUS_ACTIVE_LSB+:(`PLS_TAG_W+1)] = active_jobs;
    ctrl_space[ctrl_lsb(`PLS_REG_STATUS)+`PLS_STATUS_CLASS_ACTIVE_LSB+:`PLS_CLASSES] = class_active;
    ctrl_space[ctrl_lsb(`PLS_REG_ERROR)+:`PLS_ERR_BITS] = error_value;
    ctrl_space[ctrl_lsb(`PLS_REG_IRQ_ENABLE)+:`PLS_ERR_BITS] = irq_enable_value;
    ctrl_space[ctrl_lsb(`PLS_REG_STRAY_COUNT)+:STRAY_W] = stray_count_value;
    ctrl_space[ctrl_lsb(`PLS_REG_DUP_TAG)+:`PLS_TAG_W] = dup_tag_value;
    ctrl_space[ctrl_lsb(`PLS_REG_DECODE)+:32] = decode_value;
    ctrl_space[ctrl_lsb(`PLS_REG_SYN_CEILING)+:`PLS_WEIGHT_W] = syn_ceiling_value;
    ctrl_space[ctrl_lsb(`PLS_REG_ERASED_THRESHOLD)+:`PLS_COUNT_W] = erased_threshold_value;
    ctrl_space[ctrl_lsb(`PLS_REG_RETRY)+:32] = retry_value;
    ctrl_space[ctrl_lsb(`PLS_REG_READ_TIMEOUT)+:32] = cfg_read_timeout;
    ctrl_space[ctrl_lsb(`PLS_REG_STRIPE_MASK)+:`PLS_DIES] = stripe_mask_value;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_CONFIG)+:32] = bf_config_value;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_THRESHOLD_W4)+:32] = bf_threshold_w4_value;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_THRESHOLD_W3)+:32] = bf_threshold_w3_value;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_THRESHOLD_W2)+:32] = bf_threshold_w2_value;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_DECODES)+:32] = bf_decodes_value;
    ctrl_space[ctrl_lsb(`PLS_REG_BF_FALLBACKS)+:32] = bf_fallbacks_value;
    ctrl_space[ctrl_lsb(`PLS_REG_CLASS_MODE)+:`PLS_CLASSES] = class_mode_value;
    ctrl_space[ctrl_lsb(`PLS_REG_SOFT_QLC)+:32] = soft_qlc_value;
    ctrl_space[ctrl_lsb(`PLS_REG_NS_FORMAT)+:`PLS_NAMESPACES] = ns_format_value;
  end

  // Each STATS_CONTROL field lies in one byte, so it is merged from its own strobe without
  // the register mux, which would put the whole write decode in front of the statistics unit.
  assign stats_ctl_wr_bin_shift = wr_strb[`PLS_STATS_BIN_SHIFT_LSB/8] ?
      wr_data[`PLS_STATS_BIN_SHIFT_LSB+:`PLS_STATS_BIN_SHIFT_W] :
      stats_ctl_value[`PLS_STATS_BIN_SHIFT_LSB+:`PLS_STATS_BIN_SHIFT_W];
  assign stats_ctl_wr_interval_shift = wr_strb[`PLS_STATS_INTERVAL_SHIFT_LSB/8] ?
      wr_data[`PLS_STATS_INTERVAL_SHIFT_LSB+:`PLS_STATS_INTERVAL_SHIFT_W] :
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
      .stage_data(wr_data),
      .ext_stage_en(rt_ext_stage_en),
      .ext_stage_word(wr_word[0]),
      .commit_en(rt_commit_en),
      .commit_index(wr_word[`PLS_RT_INDEX_W:1]),
      .commit_data(wr_data[`PLS_RT_WORD1_W-1:0]),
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
      .llr_tables(llr_tables_stored),
      .rt_axi_rd_req(rt_axi_rd_req),
      .rt_axi_rd_index(rt_axi_rd_index),
      .rt_axi_rd_grant(rt_axi_rd_grant),
      .rt_axi_rd_data(rt_axi_rd_data),
      .stats_rd_en(stats_rd_en),
      .stats_rd_word(stats_rd_word),
      .stats_ctl_value(stats_ctl_value),
      .stats_rd_data(stats_rd_data)
  );

endmodule
