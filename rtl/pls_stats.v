// Error-weight histogram, minimum, maximum and sum over intervals of counted codewords.

`include "pls_defs.vh"

module pls_stats (
    input wire clk,
    input wire rst_n,

    // COUNTED CODEWORDS
    input wire                    s_st_valid,
    input wire [`PLS_FLIPS_W-1:0] s_st_weight,

    // STATS_CONTROL
    input  wire                                   ctl_wr_en,
    input  wire [     `PLS_STATS_BIN_SHIFT_W-1:0] ctl_wr_bin_shift,
    input  wire [`PLS_STATS_INTERVAL_SHIFT_W-1:0] ctl_wr_interval_shift,
    output wire [                           31:0] ctl_value,

    // SNAPSHOT READ
    input  wire                         rd_en,
    input  wire [`PLS_STATS_WORD_W-1:0] rd_word,
    output reg  [                 31:0] rd_data
);

  localparam integer WEIGHT_W = `PLS_FLIPS_W;
  localparam integer BINS = `PLS_STATS_BINS;
  localparam integer BIN_W = `PLS_STATS_BIN_W;
  localparam integer SHIFT_W = `PLS_STATS_BIN_SHIFT_W;
  localparam integer INTERVAL_W = `PLS_STATS_INTERVAL_SHIFT_W;
  localparam integer COUNT_W = 32;
  localparam [WEIGHT_W-1:0] WEIGHT_MAX = {WEIGHT_W{1'b1}};
  localparam [COUNT_W-1:0] SUM_MAX = {COUNT_W{1'b1}};
  localparam [BIN_W-1:0] BIN_LAST = {BIN_W{1'b1}};
  localparam COUNT_AT_LAST_RESET = (`PLS_DEF_STATS_INTERVAL_SHIFT == 0) ? 1'b1 : 1'b0;
  localparam integer HALF_W = COUNT_W / 2;
  localparam [HALF_W-1:0] HALF_BEFORE_FULL = {{(HALF_W - 1) {1'b1}}, 1'b0};
  localparam integer WORD_W = `PLS_STATS_WORD_W;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_SEQUENCE = `PLS_REG_STATS_SEQUENCE;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_COUNT = `PLS_REG_STATS_COUNT;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_MIN = `PLS_REG_STATS_MIN;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_MAX = `PLS_REG_STATS_MAX;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_SUM = `PLS_REG_STATS_SUM;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_HIST = `PLS_REG_STATS_HIST_BASE;
  localparam [WORD_W-1:0] WORD_SEQUENCE = ADDR_SEQUENCE[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_COUNT = ADDR_COUNT[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_MIN = ADDR_MIN[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_MAX = ADDR_MAX[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_SUM = ADDR_SUM[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_HIST = ADDR_HIST[2+:WORD_W];

  // CONTROL REGISTER
  reg [   SHIFT_W-1:0] bin_shift_reg;
  reg [INTERVAL_W-1:0] interval_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bin_shift_reg <= `PLS_DEF_STATS_BIN_SHIFT;
      interval_shift_reg <= `PLS_DEF_STATS_INTERVAL_SHIFT;
    end else if (ctl_wr_en) begin
      bin_shift_reg <= ctl_wr_bin_shift;
      interval_shift_reg <= ctl_wr_interval_shift;
    end
  end

  assign ctl_value = ({{(32 - SHIFT_W) {1'b0}}, bin_shift_reg} << `PLS_STATS_BIN_SHIFT_LSB) |
      ({{(32 - INTERVAL_W) {1'b0}}, interval_shift_reg} << `PLS_STATS_INTERVAL_SHIFT_LSB);

  // STAGE 1, INPUT REGISTER
  // The settings register and this stage load on the same edge, so a codeword that arrives
  // with a STATS_CONTROL write is binned and closed with the new settings.
  reg                p1_valid_reg;
  reg                p1_clear_reg;
  reg [WEIGHT_W-1:0] p1_weight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p1_clear_reg <= 1'b0;
    end else begin
      p1_valid_reg <= s_st_valid;
      p1_clear_reg <= ctl_wr_en;
    end
  end

  always @(posedge clk) begin
    p1_weight_reg <= s_st_weight;
  end

  // STAGE 2, BIN AND INTERVAL LENGTH
  wire [WEIGHT_W-1:0] shifted_weight;
  wire [   BIN_W-1:0] bin_index;
  reg                 p2_valid_reg;
  reg  [    BINS-1:0] p2_hit_reg;
  reg  [WEIGHT_W-1:0] p2_weight_reg;
  reg  [ COUNT_W-1:0] p2_last_count_reg;  // 2^INTERVAL_SHIFT - 1

  assign shifted_weight = p1_weight_reg >> bin_shift_reg;
  assign bin_index = (|shifted_weight[WEIGHT_W-1:BIN_W]) ? BIN_LAST : shifted_weight[BIN_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
      p2_last_count_reg <= ~({COUNT_W{1'b1}} << `PLS_DEF_STATS_INTERVAL_SHIFT);
    end else begin
      p2_valid_reg <= p1_valid_reg;
      p2_last_count_reg <= ~({COUNT_W{1'b1}} << interval_shift_reg);
    end
  end

  always @(posedge clk) begin
    p2_hit_reg <= {{(BINS - 1) {1'b0}}, 1'b1} << bin_index;
    p2_weight_reg <= p1_weight_reg;
  end

  // STAGE 3, RUNNING INTERVAL
  // Bins and the count never pass 2^31 because an interval closes at 2^INTERVAL_SHIFT
  // codewords, so only the sum needs a saturating add. Every 32-bit count steps in two halves
  // with a registered carry, because synthesis builds a plain increment as a ripple chain that
  // missed the clock behind the stage-3 enables.
  reg                 count_at_last_reg;
  reg  [  HALF_W-1:0] count_low_reg;
  reg  [  HALF_W-1:0] count_high_reg;
  reg                 count_low_full_reg;
  reg  [ COUNT_W-1:0] sum_reg;
  reg  [WEIGHT_W-1:0] min_reg;
  reg  [WEIGHT_W-1:0] max_reg;
  wire                interval_last;
  wire                interval_empty;
  wire [ COUNT_W-1:0] count_next;
  wire [   COUNT_W:0] sum_wide;
  wire [ COUNT_W-1:0] sum_next;
  wire [WEIGHT_W-1:0] min_next;
  wire [WEIGHT_W-1:0] max_next;
  wire [ COUNT_W-1:0] hist_next          [0:BINS-1];

  assign interval_last = p2_valid_reg && count_at_last_reg;
  // A write in stage 1 empties the interval behind the codeword now in stage 3, which came
  // before it.
  assign interval_empty = interval_last || p1_clear_reg;
  assign count_next = {count_high_reg + count_low_full_reg, count_low_reg + 1'b1};
  assign sum_wide = {1'b0, sum_reg} + {{(COUNT_W + 1 - WEIGHT_W) {1'b0}}, p2_weight_reg};
  assign sum_next = sum_wide[COUNT_W] ? SUM_MAX : sum_wide[COUNT_W-1:0];
  assign min_next = (p2_weight_reg < min_reg) ? p2_weight_reg : min_reg;
  assign max_next = (p2_weight_reg > max_reg) ? p2_weight_reg : max_reg;

  genvar bin;
  generate
    for (bin = 0; bin < BINS; bin = bin + 1) begin : g_hist
      reg [HALF_W-1:0] low_reg;
      reg [HALF_W-1:0] high_reg;
      reg              low_full_reg;

      assign hist_next[bin] = {
        high_reg + (p2_hit_reg[bin] && low_full_reg), low_reg + p2_hit_reg[bin]
      };

      always @(posedge clk) begin
        if (!rst_n) begin
          low_reg <= {HALF_W{1'b0}};
          high_reg <= {HALF_W{1'b0}};
          low_full_reg <= 1'b0;
        end else if (interval_empty) begin
          low_reg <= {HALF_W{1'b0}};
          high_reg <= {HALF_W{1'b0}};
          low_full_reg <= 1'b0;
        end else if (p2_valid_reg && p2_hit_reg[bin]) begin
          {high_reg, low_reg} <= hist_next[bin];
          low_full_reg <= low_reg == HALF_BEFORE_FULL;
        end
      end
    end
  endgenerate

  // The interval end is decided one codeword ahead, because the snapshot and clear enables
  // reach some 1,300 flops and a 32-bit compare in front of them missed the clock. An emptied
  // interval is already full when the new length is 1 (INTERVAL_SHIFT = 0).
  always @(posedge clk) begin
    if (!rst_n) begin
      count_at_last_reg <= COUNT_AT_LAST_RESET;
    end else if (interval_empty) begin
      count_at_last_reg <= interval_shift_reg == {INTERVAL_W{1'b0}};
    end else if (p2_valid_reg) begin
      count_at_last_reg <= count_next == p2_last_count_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_low_reg <= {HALF_W{1'b0}};
      count_high_reg <= {HALF_W{1'b0}};
      count_low_full_reg <= 1'b0;
      sum_reg <= {COUNT_W{1'b0}};
      min_reg <= WEIGHT_MAX;
      max_reg <= {WEIGHT_W{1'b0}};
    end else if (interval_empty) begin
      count_low_reg <= {HALF_W{1'b0}};
      count_high_reg <= {HALF_W{1'b0}};
      count_low_full_reg <= 1'b0;
      sum_reg <= {COUNT_W{1'b0}};
      min_reg <= WEIGHT_MAX;
      max_reg <= {WEIGHT_W{1'b0}};
    end else if (p2_valid_reg) begin
      {count_high_reg, count_low_reg} <= count_next;
      count_low_full_reg <= count_low_reg == HALF_BEFORE_FULL;
      sum_reg <= sum_next;
      min_reg <= min_next;
      max_reg <= max_next;
    end
  end

  // SNAPSHOT
  reg [ COUNT_W-1:0] snap_count_reg;
  reg [ COUNT_W-1:0] snap_sum_reg;
  reg [WEIGHT_W-1:0] snap_min_reg;
  reg [WEIGHT_W-1:0] snap_max_reg;
  reg [ COUNT_W-1:0] snap_hist_reg  [0:BINS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_count_reg <= {COUNT_W{1'b0}};
      snap_sum_reg   <= {COUNT_W{1'b0}};
      snap_min_reg   <= {WEIGHT_W{1'b0}};
      snap_max_reg   <= {WEIGHT_W{1'b0}};
    end else if (interval_last) begin
      snap_count_reg <= count_next;
      snap_sum_reg   <= sum_next;
      snap_min_reg   <= min_next;
      snap_max_reg   <= max_next;
    end
  end

  generate
    for (bin = 0; bin < BINS; bin = bin + 1) begin : g_snap_hist
      always @(posedge clk) begin
        if (!rst_n) begin
          snap_hist_reg[bin] <= {COUNT_W{1'b0}};
        end else if (interval_last) begin
          snap_hist_reg[bin] <= hist_next[bin];
        end
      end
    end
  endgenerate

  // SEQUENCE COUNT
  // STATS_SEQUENCE steps in two halves like the interval counts. Both halves load on the same
  // edge, so a read never sees a half-carried value.
  reg  [ HALF_W-1:0] sequence_low_reg;
  reg  [ HALF_W-1:0] sequence_high_reg;
  reg                sequence_low_full_reg;
  wire [COUNT_W-1:0] sequence_value = {sequence_high_reg, sequence_low_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      sequence_low_reg <= {HALF_W{1'b0}};
      sequence_high_reg <= {HALF_W{1'b0}};
      sequence_low_full_reg <= 1'b0;
    end else if (interval_last) begin
      sequence_low_reg <= sequence_low_reg + 1'b1;
      sequence_low_full_reg <= sequence_low_reg == HALF_BEFORE_FULL;
      if (sequence_low_full_reg) begin
        sequence_high_reg <= sequence_high_reg + 1'b1;
      end
    end
  end

  // SNAPSHOT READ
  // The value is taken on the AR handshake edge, so a read that meets a snapshot update in the
  // same cycle returns the snapshot from before it.
  reg [31:0] rd_value;

  always @(*) begin
    rd_value = 32'd0;
    if (rd_word[WORD_W-1:BIN_W] == WORD_HIST[WORD_W-1:BIN_W]) begin
      rd_value = snap_hist_reg[rd_word[BIN_W-1:0]];
    end else begin
      case (rd_word)
        WORD_SEQUENCE: rd_value = sequence_value;
        WORD_COUNT: rd_value = snap_count_reg;
        WORD_MIN: rd_value = {{(32 - WEIGHT_W) {1'b0}}, snap_min_reg};
        WORD_MAX: rd_value = {{(32 - WEIGHT_W) {1'b0}}, snap_max_reg};
        WORD_SUM: rd_value = snap_sum_reg;
        default: rd_value = 32'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= rd_value;
    end
  end

endmodule
