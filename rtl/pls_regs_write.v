// AXI4-Lite write channel of the register file with its decode and byte merge.

`include "pls_defs.vh"

module pls_regs_write (
    input wire clk,
    input wire rst_n,

    // REGISTER WRITE PORT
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

    // REGISTERS
    input wire [32*`PLS_REG_CTRL_WORDS-1:0] ctrl_space,

    // HELD WRITE
    output wire                        write_go,
    output wire [`PLS_AXIL_ADDR_W-3:0] wr_word,
    output wire [                31:0] wr_data,
    output wire [                 3:0] wr_strb,
    output wire [                31:0] wr_mask,
    output wire [                31:0] wr_merged,
    output wire                        wr_full_strobe,
    output wire                        wr_retry,
    output wire                        wr_retry_ext,

    // REGISTER STROBES
    output wire wr_control,
    output wire wr_error,
    output wire wr_irq_enable,
    output wire wr_stray_count,
    output wire wr_decode,
    output wire wr_syn_ceiling,
    output wire wr_erased_threshold,
    output wire wr_retry_settings,
    output wire wr_read_timeout,
    output wire wr_stripe_mask,
    output wire wr_id_retire,
    output wire wr_bf_config,
    output wire wr_bf_threshold_w4,
    output wire wr_bf_threshold_w3,
    output wire wr_bf_threshold_w2,
    output wire wr_bf_decodes,
    output wire wr_bf_fallbacks,
    output wire wr_class_mode,
    output wire wr_soft_qlc,
    output wire wr_ns_format,
    output wire stats_ctl_wr_en,

    // FLAGS TAKEN WITH THE ADDRESS
    output wire flag_control,
    output wire flag_syn_ceiling,
    output wire flag_erased_threshold,
    output wire flag_retry,
    output wire flag_stripe_mask,
    output wire flag_decode,
    output wire flag_bf_config,
    output wire flag_bf_threshold_w4,
    output wire flag_bf_threshold_w3,
    output wire flag_bf_threshold_w2,
    output wire flag_class_mode,
    output wire flag_ns_format,
    output wire flag_sticky,
    output wire flag_sticky_qlc,
    output wire flag_llr
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam integer WORD_W = `PLS_AXIL_ADDR_W - 2;
  localparam integer CTRL_WORDS = `PLS_REG_CTRL_WORDS;
  localparam [WORD_W-1:0] CTRL_END = CTRL_WORDS[WORD_W-1:0];

  // WRITE CHANNEL
  reg               aw_full_reg;
  reg  [WORD_W-1:0] aw_word_reg;
  reg               w_full_reg;
  reg  [      31:0] w_data_reg;
  reg  [       3:0] w_strb_reg;
  reg               b_valid_reg;
  reg  [       1:0] b_resp_reg;
  wire [WORD_W-1:0] aw_word;

  assign s_axil_awready = rst_n && !aw_full_reg && !b_valid_reg;
  assign s_axil_wready = rst_n && !w_full_reg && !b_valid_reg;
  assign s_axil_bvalid = rst_n && b_valid_reg;
  assign s_axil_bresp = b_resp_reg;
  assign aw_word = s_axil_awaddr[`PLS_AXIL_ADDR_W-1:2];
  assign write_go = aw_full_reg && w_full_reg;

  // WRITE DECODE
  // The write is decoded from the registered address in the cycle after both halves are in.
  wire wr_ctrl_space;
  wire wr_sticky;
  wire wr_llr;
  wire wr_stats;
  wire wr_mapped;
  reg [31:0] wr_current;  // value of the addressed register before the write

  assign wr_word = aw_word_reg;
  assign wr_data = w_data_reg;
  assign wr_strb = w_strb_reg;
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
  assign wr_soft_qlc = write_go && is_ctrl(`PLS_REG_SOFT_QLC, wr_word);
  assign wr_ns_format = write_go && is_ctrl(`PLS_REG_NS_FORMAT, wr_word);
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

  // TABLE FLAGS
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

  assign flag_sticky = aw_sticky_reg;
  assign flag_sticky_qlc = aw_sticky_qlc_reg;
  assign flag_llr = aw_llr_reg;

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
  reg aw_ns_format_reg;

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
      aw_ns_format_reg <= is_ctrl(`PLS_REG_NS_FORMAT, aw_word);
    end
  end

  assign flag_control = aw_control_reg;
  assign flag_syn_ceiling = aw_syn_ceiling_reg;
  assign flag_erased_threshold = aw_erased_threshold_reg;
  assign flag_retry = aw_retry_reg;
  assign flag_stripe_mask = aw_stripe_mask_reg;
  assign flag_decode = aw_decode_reg;
  assign flag_bf_config = aw_bf_config_reg;
  assign flag_bf_threshold_w4 = aw_bf_threshold_w4_reg;
  assign flag_bf_threshold_w3 = aw_bf_threshold_w3_reg;
  assign flag_bf_threshold_w2 = aw_bf_threshold_w2_reg;
  assign flag_class_mode = aw_class_mode_reg;
  assign flag_ns_format = aw_ns_format_reg;

  // WRITE MERGE
  // Every word below CTRL_END is a register, so a write merge takes a word of the control
  // space by its index. Only the registers that keep written bits take the merged value.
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

endmodule
