// Abstract check engine for the release proof: free verdicts in request order.

`include "pls_defs.vh"

// The real engine's syndrome and CRC are replaced by a free pass bit, and its column walk by a
// free delay. It may also refuse a request at any time. Every behaviour of the real engine at
// its ports is one of these, so a property proved with it holds for the real engine too.
module pls_release_check #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4,
    parameter integer BF_ENGINES = 2
) (
    input wire clk,
    input wire rst_n,

    // REQUESTS
    input  wire                   req_push,
    output wire                   req_can_take,
    input  wire [ `PLS_TAG_W-1:0] req_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PLS_SLOT_W-1:0] req_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`PLS_CORE_W+`PLS_BF_BUF_W:0] req_decoder,
    input  wire                   req_member,
    input  wire                   req_final,
    input  wire                   req_fmt,

    // RAW SLOT READ
    output wire                   raw_rd_en,
    output wire [`PLS_SLOT_W-1:0] raw_rd_slot,
    output wire [ `PLS_COL_W-1:0] raw_rd_col,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          Z-1:0] raw_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // HARD-DECISION READ
    output wire [  NUM_CORES-1:0] hd_rd_en,
    output wire                   hd_rd_half,
    output wire [ `PLS_COL_W-1:0] hd_rd_col,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [Z*NUM_CORES-1:0] hd_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // BF RESULT READ
    output wire [ BF_ENGINES-1:0] bf_rd_en,
    output wire [`PLS_BF_BUF_W-1:0] bf_rd_buffer,
    output wire [ `PLS_COL_W-1:0] bf_rd_col,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [Z*BF_ENGINES-1:0] bf_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // ACCUMULATOR READ
    output wire                  acc_rd_en,
    output wire [`PLS_COL_W-1:0] acc_rd_col,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         Z-1:0] acc_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // VERDICT
    output wire                    verdict_valid,
    input  wire                    verdict_ready,
    output wire                    verdict_pass,
    output wire [  `PLS_TAG_W-1:0] verdict_tag,
    output wire [`PLS_CORE_W+`PLS_BF_BUF_W:0] verdict_decoder,
    output wire                    verdict_member,
    output wire                    verdict_final,
    output wire                    verdict_fmt,
    output wire [`PLS_FLIPS_W-1:0] verdict_flips
);

  localparam integer DECODER_W = 1 + `PLS_CORE_W + `PLS_BF_BUF_W;
  localparam integer CTX_W = 1 + `PLS_TAG_W + DECODER_W + 2;  // format, tag, decoder, member, final

  // FREE CHOICES
  // Left undriven, so the proof takes them as free in every cycle.
  wire                    take_allowed;
  wire                    verdict_now;
  wire                    pass_value;
  wire [`PLS_FLIPS_W-1:0] flips_value;

  // REQUEST QUEUE
  reg  [     2*CTX_W-1:0] queue_reg;
  reg  [             1:0] count_reg;
  reg                     held_reg;
  reg  [       CTX_W-1:0] held_ctx_reg;
  reg                     pass_reg;
  reg  [`PLS_FLIPS_W-1:0] flips_reg;

  wire [       CTX_W-1:0] entry = {req_fmt, req_tag, req_decoder, req_member, req_final};
  wire                    verdict_take = held_reg && verdict_ready;
  wire                    load = count_reg != 2'd0 && (!held_reg || verdict_take) && verdict_now;

  assign req_can_take = rst_n && count_reg != 2'd2 && take_allowed;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 2'd0;
      held_reg  <= 1'b0;
    end else begin
      count_reg <= count_reg + {1'b0, req_push} - {1'b0, load};
      if (load) begin
        held_reg <= 1'b1;
      end else if (verdict_take) begin
        held_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      queue_reg[0+:CTX_W] <= queue_reg[CTX_W+:CTX_W];
      held_ctx_reg <= queue_reg[0+:CTX_W];
      pass_reg <= pass_value;
      flips_reg <= flips_value;
    end
    if (req_push) begin
      if (count_reg == 2'd0 || (count_reg == 2'd1 && load)) begin
        queue_reg[0+:CTX_W] <= entry;
      end else begin
        queue_reg[CTX_W+:CTX_W] <= entry;
      end
    end
  end

  // OUTPUTS
  assign raw_rd_en = 1'b0;
  assign raw_rd_slot = {`PLS_SLOT_W{1'b0}};
  assign raw_rd_col = {`PLS_COL_W{1'b0}};
  assign hd_rd_en = {NUM_CORES{1'b0}};
  assign hd_rd_half = 1'b0;
  assign hd_rd_col = {`PLS_COL_W{1'b0}};
  assign bf_rd_en = {BF_ENGINES{1'b0}};
  assign bf_rd_buffer = {`PLS_BF_BUF_W{1'b0}};
  assign bf_rd_col = {`PLS_COL_W{1'b0}};
  assign acc_rd_en = 1'b0;
  assign acc_rd_col = {`PLS_COL_W{1'b0}};

  assign verdict_valid = held_reg && rst_n;
  assign verdict_pass = pass_reg;
  assign verdict_tag = held_ctx_reg[DECODER_W+2+:`PLS_TAG_W];
  assign verdict_decoder = held_ctx_reg[2+:DECODER_W];
  assign verdict_member = held_ctx_reg[1];
  assign verdict_final = held_ctx_reg[0];
  assign verdict_fmt = held_ctx_reg[CTX_W-1];
  assign verdict_flips = flips_reg;

endmodule
