// Error-weight histogram and figures over intervals of counted codewords.

`include "pls_defs.vh"

module pls_stats #(
    parameter integer Z = 256
) (
    input wire clk,
    input wire rst_n,

    // COUNTED CODEWORDS
    input wire                    s_st_valid,
    input wire [`PLS_FLIPS_W-1:0] s_st_weight,
    input wire                    s_st_fmt,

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
  localparam integer BER_WEIGHT_W = WEIGHT_W + 1;  // a 2 KiB weight counts twice
  localparam integer BER_LOW_W = BER_WEIGHT_W;  // low part of the raw BER sum's add
  localparam [HALF_W-1:0] HALF_BEFORE_FULL = {{(HALF_W - 1) {1'b1}}, 1'b0};
  localparam integer WORD_W = `PLS_STATS_WORD_W;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_SEQUENCE = `PLS_REG_STATS_SEQUENCE;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_COUNT = `PLS_REG_STATS_COUNT;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_MIN = `PLS_REG_STATS_MIN;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_MAX = `PLS_REG_STATS_MAX;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_SUM = `PLS_REG_STATS_SUM;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_MEAN = `PLS_REG_STATS_MEAN;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_RAW_BER = `PLS_REG_STATS_RAW_BER;
  localparam [`PLS_AXIL_ADDR_W-1:0] ADDR_HIST = `PLS_REG_STATS_HIST_BASE;
  localparam [WORD_W-1:0] WORD_SEQUENCE = ADDR_SEQUENCE[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_COUNT = ADDR_COUNT[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_MIN = ADDR_MIN[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_MAX = ADDR_MAX[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_SUM = ADDR_SUM[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_MEAN = ADDR_MEAN[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_RAW_BER = ADDR_RAW_BER[2+:WORD_W];
  localparam [WORD_W-1:0] WORD_HIST = ADDR_HIST[2+:WORD_W];

  // Raw BER scale: 2^32 / (146 x Z) = 2^BER_SCALE / 146 for a power-of-two Z
  localparam integer BER_SCALE = 32 - $clog2(Z);
  localparam integer MEAN_FRACTION_W = 8;
  localparam integer MEAN_W = COUNT_W + MEAN_FRACTION_W;
  localparam integer RECIP_FRACTION_W = 23;
  localparam integer CHUNKS = 3;  // 16-bit chunks of the reciprocal
  localparam integer BYTES = COUNT_W / 8;  // 8-bit parts of the sum
  localparam integer PART_W = 8 + HALF_W;  // sum byte x reciprocal chunk
  localparam integer PRODUCT_W = 80;  // sum x reciprocal, of which 74 bits at most are used
  localparam integer SPLIT_W = 40;  // low part of the final add
  localparam integer QUOTIENT_W = PRODUCT_W - RECIP_FRACTION_W;
  localparam integer HIGH_W = BER_SCALE + 8;  // the product is below 2^(BER_SCALE + 48)
  localparam integer SEGMENTS = 2;  // carry-select segments of the high add
  localparam integer SEGMENT_W = (HIGH_W + 1) / SEGMENTS;
  localparam integer HIGH_ADD_W = SEGMENTS * SEGMENT_W;
  localparam integer LATE_STAGES = 4;  // the four figure stages below
  localparam [63:0] CODEWORD_COLS_WIDE = `PLS_COLS;
  localparam [63:0] RECIP_WIDE = ((64'd1 << (BER_SCALE + RECIP_FRACTION_W)) + CODEWORD_COLS_WIDE -
      64'd1) / CODEWORD_COLS_WIDE;
  localparam [CHUNKS*HALF_W-1:0] RECIP = RECIP_WIDE[CHUNKS*HALF_W-1:0];
  localparam [7:0] CODEWORD_COLS = `PLS_COLS;
  localparam integer MEAN_HELD_BASE = COUNT_W - MEAN_FRACTION_W;
  localparam integer BER_HELD_BASE = COUNT_W - BER_SCALE;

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
  reg                p1_fmt_reg;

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
    p1_fmt_reg    <= s_st_fmt;
  end

  // STAGE 2, BIN AND INTERVAL LENGTH
  wire [    WEIGHT_W-1:0] shifted_weight;
  wire [       BIN_W-1:0] bin_index;
  reg                     p2_valid_reg;
  reg  [        BINS-1:0] p2_hit_reg;
  reg  [    WEIGHT_W-1:0] p2_weight_reg;
  reg  [     COUNT_W-1:0] p2_last_count_reg;  // 2^INTERVAL_SHIFT - 1
  reg  [  INTERVAL_W-1:0] p2_interval_shift_reg;
  reg  [BER_WEIGHT_W-1:0] p2_ber_weight_reg;

  assign shifted_weight = p1_weight_reg >> bin_shift_reg;
  assign bin_index = (|shifted_weight[WEIGHT_W-1:BIN_W]) ? BIN_LAST : shifted_weight[BIN_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
      p2_last_count_reg <= ~({COUNT_W{1'b1}} << `PLS_DEF_STATS_INTERVAL_SHIFT);
      p2_interval_shift_reg <= `PLS_DEF_STATS_INTERVAL_SHIFT;
    end else begin
      p2_valid_reg <= p1_valid_reg;
      p2_last_count_reg <= ~({COUNT_W{1'b1}} << interval_shift_reg);
      p2_interval_shift_reg <= interval_shift_reg;
    end
  end

  always @(posedge clk) begin
    p2_hit_reg <= {{(BINS - 1) {1'b0}}, 1'b1} << bin_index;
    p2_weight_reg <= p1_weight_reg;
    p2_ber_weight_reg <= (p1_fmt_reg == `PLS_FMT_2K) ? {p1_weight_reg, 1'b0} :
        {1'b0, p1_weight_reg};
  end

  // STAGE 3, COUNT, SUM AND INTERVAL END
  // The count never passes 2^31 because an interval closes at 2^INTERVAL_SHIFT codewords, so
  // only the sum needs a saturating add. Every 32-bit count steps in two halves with a
  // registered carry, because synthesis builds a plain increment as a ripple chain that missed
  // the clock behind the stage-3 enables.
  reg                count_at_last_reg;
  reg  [ HALF_W-1:0] count_low_reg;
  reg  [ HALF_W-1:0] count_high_reg;
  reg                count_low_full_reg;
  reg  [COUNT_W-1:0] sum_reg;
  wire               interval_last;
  wire               interval_empty;
  wire [COUNT_W-1:0] count_next;
  wire [  COUNT_W:0] sum_wide;
  wire [COUNT_W-1:0] sum_next;

  assign interval_last = p2_valid_reg && count_at_last_reg;
  // A write in stage 1 empties the interval behind the codeword now in stage 3, which came
  // before it.
  assign interval_empty = interval_last || p1_clear_reg;
  assign count_next = {count_high_reg + count_low_full_reg, count_low_reg + 1'b1};

  // The sum is a carry-select add: the weight enters the low half, and the high half is
  // incremented beside it and picked by the low carry.
  wire [HALF_W:0] sum_low_wide;
  wire [HALF_W:0] sum_high_plus;

  assign sum_low_wide = {1'b0, sum_reg[HALF_W-1:0]} +
      {{(HALF_W + 1 - WEIGHT_W) {1'b0}}, p2_weight_reg};
  assign sum_high_plus = {1'b0, sum_reg[COUNT_W-1:HALF_W]} + 1'b1;
  assign sum_wide = sum_low_wide[HALF_W] ?
      {sum_high_plus, sum_low_wide[HALF_W-1:0]} :
      {1'b0, sum_reg[COUNT_W-1:HALF_W], sum_low_wide[HALF_W-1:0]};
  assign sum_next = sum_wide[COUNT_W] ? SUM_MAX : sum_wide[COUNT_W-1:0];

  // The interval end is decided one codeword ahead, because a 32-bit compare in front of the
  // clear enables missed the clock. An emptied interval is already full when the new length is
  // 1 (INTERVAL_SHIFT = 0).
  always @(posedge clk) begin
    if (!rst_n) begin
      count_at_last_reg <= COUNT_AT_LAST_RESET;
    end else if (interval_empty) begin
      count_at_last_reg <= interval_shift_reg == {INTERVAL_W{1'b0}};
    end else if (p2_valid_reg) begin
      count_at_last_reg <= count_next == p2_last_count_reg;
    end
  end

  // RAW BER SUM
  // The raw BER divides by the bits of a 4 KiB codeword, so a 2 KiB codeword, which has half
  // as many, adds its weight twice. The weight is one bit wider here, so the low part of the
  // carry-select add is one bit wider too, and its carry is still one bit.
  reg  [        COUNT_W-1:0] ber_sum_reg;
  wire [        BER_LOW_W:0] ber_low_wide;
  wire [COUNT_W-BER_LOW_W:0] ber_high_plus;
  wire [          COUNT_W:0] ber_sum_wide;
  wire [        COUNT_W-1:0] ber_sum_next;

  assign ber_low_wide = {1'b0, ber_sum_reg[BER_LOW_W-1:0]} + {1'b0, p2_ber_weight_reg};
  assign ber_high_plus = {1'b0, ber_sum_reg[COUNT_W-1:BER_LOW_W]} + 1'b1;
  assign ber_sum_wide = ber_low_wide[BER_LOW_W] ?
      {ber_high_plus, ber_low_wide[BER_LOW_W-1:0]} :
      {1'b0, ber_sum_reg[COUNT_W-1:BER_LOW_W], ber_low_wide[BER_LOW_W-1:0]};
  assign ber_sum_next = ber_sum_wide[COUNT_W] ? SUM_MAX : ber_sum_wide[COUNT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      count_low_reg <= {HALF_W{1'b0}};
      count_high_reg <= {HALF_W{1'b0}};
      count_low_full_reg <= 1'b0;
      sum_reg <= {COUNT_W{1'b0}};
      ber_sum_reg <= {COUNT_W{1'b0}};
    end else if (interval_empty) begin
      count_low_reg <= {HALF_W{1'b0}};
      count_high_reg <= {HALF_W{1'b0}};
      count_low_full_reg <= 1'b0;
      sum_reg <= {COUNT_W{1'b0}};
      ber_sum_reg <= {COUNT_W{1'b0}};
    end else if (p2_valid_reg) begin
      {count_high_reg, count_low_reg} <= count_next;
      count_low_full_reg <= count_low_reg == HALF_BEFORE_FULL;
      sum_reg <= sum_next;
      ber_sum_reg <= ber_sum_next;
    end
  end

  // LATE STAGE DELAY
  // The histogram, minimum and maximum replay stage 3 four cycles later, so that the closed
  // interval's mean and raw BER are ready when the whole snapshot is copied.
  reg [   LATE_STAGES-1:0] late_valid_reg;
  reg [   LATE_STAGES-1:0] late_last_reg;
  reg [   LATE_STAGES-1:0] late_empty_reg;
  reg [LATE_STAGES*BINS-1:0] late_hit_reg;
  reg [LATE_STAGES*WEIGHT_W-1:0] late_weight_reg;
  wire late_valid;
  wire late_last;
  wire late_empty;
  wire [BINS-1:0] late_hit;
  wire [WEIGHT_W-1:0] late_weight;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_valid_reg <= {LATE_STAGES{1'b0}};
      late_last_reg  <= {LATE_STAGES{1'b0}};
      late_empty_reg <= {LATE_STAGES{1'b0}};
    end else begin
      late_valid_reg <= {late_valid_reg[LATE_STAGES-2:0], p2_valid_reg};
      late_last_reg  <= {late_last_reg[LATE_STAGES-2:0], interval_last};
      late_empty_reg <= {late_empty_reg[LATE_STAGES-2:0], interval_empty};
    end
  end

  always @(posedge clk) begin
    late_hit_reg <= {late_hit_reg[(LATE_STAGES-1)*BINS-1:0], p2_hit_reg};
    late_weight_reg <= {late_weight_reg[(LATE_STAGES-1)*WEIGHT_W-1:0], p2_weight_reg};
  end

  assign late_valid = late_valid_reg[LATE_STAGES-1];
  assign late_last = late_last_reg[LATE_STAGES-1];
  assign late_empty = late_empty_reg[LATE_STAGES-1];
  assign late_hit = late_hit_reg[(LATE_STAGES-1)*BINS+:BINS];
  assign late_weight = late_weight_reg[(LATE_STAGES-1)*WEIGHT_W+:WEIGHT_W];

  // LATE STAGE, HISTOGRAM, MINIMUM AND MAXIMUM
  reg  [WEIGHT_W-1:0] min_reg;
  reg  [WEIGHT_W-1:0] max_reg;
  wire [WEIGHT_W-1:0] min_next;
  wire [WEIGHT_W-1:0] max_next;
  wire [ COUNT_W-1:0] hist_next[0:BINS-1];

  assign min_next = (late_weight < min_reg) ? late_weight : min_reg;
  assign max_next = (late_weight > max_reg) ? late_weight : max_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      min_reg <= WEIGHT_MAX;
      max_reg <= {WEIGHT_W{1'b0}};
    end else if (late_empty) begin
      min_reg <= WEIGHT_MAX;
      max_reg <= {WEIGHT_W{1'b0}};
    end else if (late_valid) begin
      min_reg <= min_next;
      max_reg <= max_next;
    end
  end

  genvar bin;
  generate
    for (bin = 0; bin < BINS; bin = bin + 1) begin : g_hist
      reg [HALF_W-1:0] low_reg;
      reg [HALF_W-1:0] high_reg;
      reg              low_full_reg;

      assign hist_next[bin] = {high_reg + (late_hit[bin] && low_full_reg), low_reg + late_hit[bin]};

      always @(posedge clk) begin
        if (!rst_n) begin
          low_reg <= {HALF_W{1'b0}};
          high_reg <= {HALF_W{1'b0}};
          low_full_reg <= 1'b0;
        end else if (late_empty) begin
          low_reg <= {HALF_W{1'b0}};
          high_reg <= {HALF_W{1'b0}};
          low_full_reg <= 1'b0;
        end else if (late_valid && late_hit[bin]) begin
          {high_reg, low_reg} <= hist_next[bin];
          low_full_reg <= low_reg == HALF_BEFORE_FULL;
        end
      end
    end
  endgenerate

  // FIGURE STAGE 1, PARTIAL PRODUCTS AND HOLD FLAGS
  // The raw BER is floor(sum x 2^BER_SCALE / 146 / 2^INTERVAL_SHIFT) of the raw BER sum, held
  // at all ones when it reaches 2^32, which is decided exactly from that sum here. The reciprocal
  // ceil(2^(BER_SCALE + 23) / 146) is too large by less than 1, so the quotient before the
  // floor is too large by e < sum / 2^(23 + INTERVAL_SHIFT). While INTERVAL_SHIFT <= BER_SCALE
  // the exact quotient is a multiple of 1/146, and a figure that is not held has
  // sum < 146 x 2^(32 + INTERVAL_SHIFT - BER_SCALE), so e < 146 x 2^(9 - BER_SCALE) < 1/146 for
  // Z <= 256. Past that the quotient is a multiple of 2^(BER_SCALE - INTERVAL_SHIFT) / 146,
  // which e < 2^(9 - INTERVAL_SHIFT) stays below. The floor is therefore exact for every
  // 32-bit sum and every INTERVAL_SHIFT.
  reg  [            COUNT_W-1:0] f1_sum_reg;
  reg  [            COUNT_W-1:0] f1_ber_sum_reg;
  reg  [         INTERVAL_W-1:0] f1_shift_reg;
  reg  [            COUNT_W-1:0] f2_sum_reg;
  reg  [         INTERVAL_W-1:0] f2_shift_reg;
  reg                            f2_mean_held_reg;
  reg                            f2_ber_held_reg;
  reg  [BYTES*CHUNKS*PART_W-1:0] f2_product_reg;  // sum byte b x chunk c at CHUNKS x b + c
  wire [                   31:0] f1_shift_wide;
  wire [            COUNT_W-1:0] mean_limit;
  wire [            COUNT_W-1:0] ber_scaled_sum;

  // Loaded in every cycle, so that it holds the closing sum in the cycle after interval_last.
  always @(posedge clk) begin
    f1_sum_reg     <= sum_next;
    f1_ber_sum_reg <= ber_sum_next;
    f1_shift_reg   <= p2_interval_shift_reg;
  end

  genvar part;
  genvar chunk;
  generate
    for (part = 0; part < BYTES; part = part + 1) begin : g_part
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
        always @(posedge clk) begin
          f2_product_reg[(CHUNKS*part+chunk)*PART_W+:PART_W] <=
              {{HALF_W{1'b0}}, f1_ber_sum_reg[part*8+:8]} *
              {8'd0, RECIP[chunk*HALF_W+:HALF_W]};
        end
      end
    end
  endgenerate

  // The mean is held when sum >= 2^(24 + INTERVAL_SHIFT) and the raw BER when its sum is at
  // least 146 x 2^(32 - BER_SCALE + INTERVAL_SHIFT).
  assign f1_shift_wide = {{(32 - INTERVAL_W) {1'b0}}, f1_shift_reg};
  assign mean_limit = {COUNT_W{1'b1}} << (MEAN_HELD_BASE + f1_shift_wide);
  assign ber_scaled_sum = f1_ber_sum_reg >> (BER_HELD_BASE + f1_shift_wide);

  always @(posedge clk) begin
    f2_sum_reg <= f1_sum_reg;
    f2_shift_reg <= f1_shift_reg;
    f2_mean_held_reg <= |(f1_sum_reg & mean_limit);
    f2_ber_held_reg <= ber_scaled_sum >= {{(COUNT_W - 8) {1'b0}}, CODEWORD_COLS};
  end

  // FIGURE STAGE 2, CARRY-SAVE SUM AND LOW ADD
  // Three 3:2 levels take the six rows to a sum and a carry vector. No carry leaves the top
  // bit, because the product is below 2^74.
  function automatic [2*PRODUCT_W-1:0] carry_save;
    input [PRODUCT_W-1:0] first;
    input [PRODUCT_W-1:0] second;
    input [PRODUCT_W-1:0] third;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [PRODUCT_W-1:0] majority;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      majority   = (first & second) | (first & third) | (second & third);
      carry_save = {majority[PRODUCT_W-2:0], 1'b0, first ^ second ^ third};
    end
  endfunction

  function automatic [PART_W-1:0] part_product;
    input [BYTES*CHUNKS*PART_W-1:0] products;
    input integer byte_index;
    input integer chunk_index;
    begin
      part_product = products[(CHUNKS*byte_index+chunk_index)*PART_W+:PART_W];
    end
  endfunction

  wire [               PRODUCT_W-1:0] row              [0:5];
  wire [               PRODUCT_W-1:0] save_sum         [0:3];
  wire [               PRODUCT_W-1:0] save_carry       [0:3];
  wire [                   SPLIT_W:0] low_total;
  reg  [                 COUNT_W-1:0] f3_sum_reg;
  reg  [              INTERVAL_W-1:0] f3_shift_reg;
  reg                                 f3_mean_held_reg;
  reg                                 f3_ber_held_reg;
  reg                                 f3_low_carry_reg;
  reg  [SPLIT_W-RECIP_FRACTION_W-1:0] f3_low_reg;

  // Segment totals for a carry in of 0 and of 1
  reg  [  SEGMENTS*(SEGMENT_W+1)-1:0] f3_without_reg;
  reg  [  SEGMENTS*(SEGMENT_W+1)-1:0] f3_with_reg;

  // Byte b and chunk c weigh 2^(8 x b + 16 x c), and the products of a row do not overlap.
  assign row[0] = {
    8'd0,
    part_product(f2_product_reg, 2, 2),
    part_product(f2_product_reg, 3, 0),
    part_product(f2_product_reg, 0, 0)
  };
  assign row[1] = {
    part_product(f2_product_reg, 3, 2),
    part_product(f2_product_reg, 2, 1),
    part_product(f2_product_reg, 1, 0),
    8'd0
  };
  assign row[2] = {
    16'd0, part_product(f2_product_reg, 1, 2), part_product(f2_product_reg, 2, 0), 16'd0
  };
  assign row[3] = {
    16'd0, part_product(f2_product_reg, 3, 1), part_product(f2_product_reg, 0, 1), 16'd0
  };
  assign row[4] = {32'd0, part_product(f2_product_reg, 1, 1), 24'd0};
  assign row[5] = {24'd0, part_product(f2_product_reg, 0, 2), 32'd0};

  assign {save_carry[0], save_sum[0]} = carry_save(row[0], row[1], row[2]);
  assign {save_carry[1], save_sum[1]} = carry_save(row[3], row[4], row[5]);
  assign {save_carry[2], save_sum[2]} = carry_save(save_sum[0], save_carry[0], save_sum[1]);
  assign {save_carry[3], save_sum[3]} = carry_save(save_sum[2], save_carry[2], save_carry[1]);
  assign low_total = {1'b0, save_sum[3][SPLIT_W-1:0]} + {1'b0, save_carry[3][SPLIT_W-1:0]};

  always @(posedge clk) begin
    f3_sum_reg <= f2_sum_reg;
    f3_shift_reg <= f2_shift_reg;
    f3_mean_held_reg <= f2_mean_held_reg;
    f3_ber_held_reg <= f2_ber_held_reg;
    f3_low_carry_reg <= low_total[SPLIT_W];
    f3_low_reg <= low_total[SPLIT_W-1:RECIP_FRACTION_W];
  end

  // The high add is split into two carry-select segments. Both segments are added here for
  // both carries in, beside the low add, and the carries pick them in turn in the next stage.
  // The reciprocal is below 2^(BER_SCALE + 16), so both high vectors and their total are below
  // 2^HIGH_W.
  function automatic [SEGMENT_W:0] segment_add;
    input [SEGMENT_W-1:0] first;
    input [SEGMENT_W-1:0] second;
    input carry;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SEGMENT_W+1:0] total;  // bit 0 is the carry doubled
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      // The carry enters below bit 0 of both operands, so that the add has two operands.
      total = {1'b0, first, carry} + {1'b0, second, carry};
      segment_add = total[SEGMENT_W+1:1];
    end
  endfunction

  wire [HIGH_ADD_W-1:0] high_total;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    SEGMENTS:0] segment_carry;  // no carry leaves the top segment
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   COUNT_W-1:0] f4_sum_reg;
  reg  [INTERVAL_W-1:0] f4_shift_reg;
  reg                   f4_mean_held_reg;
  reg                   f4_ber_held_reg;
  reg  [QUOTIENT_W-1:0] f4_quotient_reg;  // about sum x 2^BER_SCALE / 146

  assign segment_carry[0] = f3_low_carry_reg;

  genvar segment;
  generate
    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin : g_segment
      wire [SEGMENT_W-1:0] high_sum = save_sum[3][SPLIT_W+segment*SEGMENT_W+:SEGMENT_W];
      wire [SEGMENT_W-1:0] high_carry = save_carry[3][SPLIT_W+segment*SEGMENT_W+:SEGMENT_W];

      always @(posedge clk) begin
        f3_without_reg[segment*(SEGMENT_W+1)+:SEGMENT_W+1] <= segment_add(
            high_sum, high_carry, 1'b0
        );
        f3_with_reg[segment*(SEGMENT_W+1)+:SEGMENT_W+1] <= segment_add(high_sum, high_carry, 1'b1);
      end

      // carry select in stage 3
      assign {segment_carry[segment+1], high_total[segment*SEGMENT_W+:SEGMENT_W]} =
          segment_carry[segment] ? f3_with_reg[segment*(SEGMENT_W+1)+:SEGMENT_W+1]
          : f3_without_reg[segment*(SEGMENT_W+1)+:SEGMENT_W+1];
    end
  endgenerate

  always @(posedge clk) begin
    f4_sum_reg <= f3_sum_reg;
    f4_shift_reg <= f3_shift_reg;
    f4_mean_held_reg <= f3_mean_held_reg;
    f4_ber_held_reg <= f3_ber_held_reg;
    f4_quotient_reg <= {{(PRODUCT_W - SPLIT_W - HIGH_ADD_W) {1'b0}}, high_total, f3_low_reg};
  end

  // FIGURE STAGE 4, INTERVAL SHIFT
  // The bits above 31 are covered by the hold flags.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    MEAN_W-1:0] mean_wide;
  wire [QUOTIENT_W-1:0] ber_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   COUNT_W-1:0] mean_value;
  wire [   COUNT_W-1:0] ber_value;

  assign mean_wide  = {f4_sum_reg, {MEAN_FRACTION_W{1'b0}}} >> f4_shift_reg;
  assign ber_wide   = f4_quotient_reg >> f4_shift_reg;
  assign mean_value = f4_mean_held_reg ? SUM_MAX : mean_wide[COUNT_W-1:0];
  assign ber_value  = f4_ber_held_reg ? SUM_MAX : ber_wide[COUNT_W-1:0];

  // SNAPSHOT
  reg [ COUNT_W-1:0] snap_count_reg;
  reg [ COUNT_W-1:0] snap_sum_reg;
  reg [ COUNT_W-1:0] snap_mean_reg;
  reg [ COUNT_W-1:0] snap_ber_reg;
  reg [WEIGHT_W-1:0] snap_min_reg;
  reg [WEIGHT_W-1:0] snap_max_reg;
  reg [ COUNT_W-1:0] snap_hist_reg  [0:BINS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_count_reg <= {COUNT_W{1'b0}};
      snap_sum_reg   <= {COUNT_W{1'b0}};
      snap_mean_reg  <= {COUNT_W{1'b0}};
      snap_ber_reg   <= {COUNT_W{1'b0}};
      snap_min_reg   <= {WEIGHT_W{1'b0}};
      snap_max_reg   <= {WEIGHT_W{1'b0}};
    end else if (late_last) begin
      snap_count_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1} << f4_shift_reg;
      snap_sum_reg   <= f4_sum_reg;
      snap_mean_reg  <= mean_value;
      snap_ber_reg   <= ber_value;
      snap_min_reg   <= min_next;
      snap_max_reg   <= max_next;
    end
  end

  generate
    for (bin = 0; bin < BINS; bin = bin + 1) begin : g_snap_hist
      always @(posedge clk) begin
        if (!rst_n) begin
          snap_hist_reg[bin] <= {COUNT_W{1'b0}};
        end else if (late_last) begin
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
    end else if (late_last) begin
      sequence_low_reg <= sequence_low_reg + 1'b1;
      sequence_low_full_reg <= sequence_low_reg == HALF_BEFORE_FULL;
      if (sequence_low_full_reg) begin
        sequence_high_reg <= sequence_high_reg + 1'b1;
      end
    end
  end

  // SNAPSHOT READ
  // The word is taken on the AR handshake edge and the value is muxed from it in the next
  // cycle, when the register file copies it to RDATA.
  reg [WORD_W-1:0] rd_word_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_word_reg <= rd_word;
    end
  end

  always @(*) begin
    rd_data = 32'd0;
    if (rd_word_reg[WORD_W-1:BIN_W] == WORD_HIST[WORD_W-1:BIN_W]) begin
      rd_data = snap_hist_reg[rd_word_reg[BIN_W-1:0]];
    end else begin
      case (rd_word_reg)
        WORD_SEQUENCE: rd_data = sequence_value;
        WORD_COUNT: rd_data = snap_count_reg;
        WORD_MIN: rd_data = {{(32 - WEIGHT_W) {1'b0}}, snap_min_reg};
        WORD_MAX: rd_data = {{(32 - WEIGHT_W) {1'b0}}, snap_max_reg};
        WORD_SUM: rd_data = snap_sum_reg;
        WORD_MEAN: rd_data = snap_mean_reg;
        WORD_RAW_BER: rd_data = snap_ber_reg;
        default: rd_data = 32'd0;
      endcase
    end
  end

endmodule
