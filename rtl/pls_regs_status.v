// ERROR bits, interrupt and event counters of the register file.

`include "pls_defs.vh"

module pls_regs_status #(
    parameter integer STRAY_W = 16
) (
    input wire clk,
    input wire rst_n,

    // HELD WRITE
    // Only the low fields of the write reach these registers.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] wr_data,
    input wire [31:0] wr_mask,
    input wire [31:0] wr_merged,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        wr_error,
    input wire        wr_irq_enable,
    input wire        wr_stray_count,
    input wire        wr_bf_decodes,
    input wire        wr_bf_fallbacks,

    // EVENTS
    input wire                  err_dup_tag,
    input wire [`PLS_TAG_W-1:0] err_dup_tag_value,
    input wire                  err_stray,
    input wire                  err_write_framing,
    input wire                  err_no_read_id,
    input wire                  bf_decode_inc,
    input wire [           1:0] bf_fallback_inc,

    // STORED VALUES
    output wire                     irq,
    output wire [`PLS_ERR_BITS-1:0] error_value,
    output wire [`PLS_ERR_BITS-1:0] irq_enable_value,
    output wire [      STRAY_W-1:0] stray_count_value,
    output wire [   `PLS_TAG_W-1:0] dup_tag_value,
    output wire [             31:0] bf_decodes_value,
    output wire [             31:0] bf_fallbacks_value
);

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
  assign error_clear = wr_error ? (wr_data[`PLS_ERR_BITS-1:0] & wr_mask[`PLS_ERR_BITS-1:0]) :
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

  // STORED VALUES
  assign error_value = error_reg;
  assign irq_enable_value = irq_enable_reg;
  assign stray_count_value = stray_count_reg;
  assign dup_tag_value = dup_tag_reg;
  assign bf_decodes_value = bf_decodes_reg;
  assign bf_fallbacks_value = bf_fallbacks_reg;

endmodule
