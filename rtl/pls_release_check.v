// Release check engine: syndrome, CRC and flipped bits of a decoded codeword.

`include "pls_defs.vh"

module pls_release_check #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4,
    parameter integer BF_ENGINES = 2
) (
    input wire clk,
    input wire rst_n,

    // REQUESTS
    input  wire                               req_push,
    output wire                               req_can_take,
    input  wire [             `PLS_TAG_W-1:0] req_tag,
    input  wire [            `PLS_SLOT_W-1:0] req_slot,
    input  wire [`PLS_CORE_W+`PLS_BF_BUF_W:0] req_decoder,   // bf, core or engine, half or buffer
    input  wire                               req_member,
    input  wire                               req_final,     // rebuilt codeword in the accumulator
    input  wire                               req_fmt,

    // RAW SLOT READ
    output wire                   raw_rd_en,
    output wire [`PLS_SLOT_W-1:0] raw_rd_slot,
    output wire [ `PLS_COL_W-1:0] raw_rd_col,
    input  wire [          Z-1:0] raw_rd_data,

    // HARD-DECISION READ
    output wire [  NUM_CORES-1:0] hd_rd_en,
    output wire                   hd_rd_half,
    output wire [ `PLS_COL_W-1:0] hd_rd_col,
    input  wire [Z*NUM_CORES-1:0] hd_rd_data,

    // BF RESULT READ
    output wire [BF_ENGINES-1:0] bf_rd_en,
    output wire [`PLS_BF_BUF_W-1:0] bf_rd_buffer,
    output wire [`PLS_COL_W-1:0] bf_rd_col,
    input wire [Z*BF_ENGINES-1:0] bf_rd_data,

    // ACCUMULATOR READ
    output wire                  acc_rd_en,
    output wire [`PLS_COL_W-1:0] acc_rd_col,
    input  wire [         Z-1:0] acc_rd_data,

    // VERDICT
    output wire                               verdict_valid,
    input  wire                               verdict_ready,
    output wire                               verdict_pass,
    output wire [             `PLS_TAG_W-1:0] verdict_tag,
    output wire [`PLS_CORE_W+`PLS_BF_BUF_W:0] verdict_decoder,
    output wire                               verdict_member,
    output wire                               verdict_final,
    output wire                               verdict_fmt,
    output wire [           `PLS_FLIPS_W-1:0] verdict_flips
);

  localparam integer QUEUE_DEPTH = 2;
  localparam integer STORE_W = `PLS_BF_BUF_W;  // core half or BF result buffer
  localparam integer DECODER_W = 1 + `PLS_CORE_W + STORE_W;
  localparam integer REQ_W = `PLS_TAG_W + `PLS_SLOT_W + DECODER_W + 3;
  localparam integer CTX_W = `PLS_TAG_W + DECODER_W + 3;
  localparam [`PLS_COL_W-1:0] LAST_COL = `PLS_COLS - 1;
  localparam [`PLS_COL_W-1:0] CRC_LAST_COL = `PLS_INFO_COLS - 1;
  localparam [`PLS_COL_W-1:0] LAST_COL_2K = `PLS_COLS_2K - 1;
  localparam [`PLS_COL_W-1:0] CRC_LAST_COL_2K = `PLS_INFO_COLS_2K - 1;
  localparam integer COL_FLIPS_W = $clog2(Z + 1);
  localparam [`PLS_NIBBLE_HOT_W-1:0] NIBBLE_ONE = 1;

  // REQUEST QUEUE
  reg [REQ_W*QUEUE_DEPTH-1:0] queue_reg;
  reg [1:0] queue_count_reg;
  wire queue_pop;

  // Entry: tag, slot, decoder, member, final, format
  wire [REQ_W-1:0] queue_head = queue_reg[REQ_W-1:0];
  wire [`PLS_TAG_W-1:0] head_tag = queue_head[`PLS_SLOT_W+DECODER_W+3+:`PLS_TAG_W];
  wire [`PLS_SLOT_W-1:0] head_slot = queue_head[DECODER_W+3+:`PLS_SLOT_W];
  wire [DECODER_W-1:0] head_decoder = queue_head[3+:DECODER_W];
  wire head_member = queue_head[2];
  wire head_final = queue_head[1];
  wire head_fmt = queue_head[0];
  wire [REQ_W-1:0] req_entry = {req_tag, req_slot, req_decoder, req_member, req_final, req_fmt};

  assign req_can_take = rst_n && queue_count_reg != QUEUE_DEPTH[1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg <= 2'd0;
    end else begin
      queue_count_reg <= queue_count_reg + {1'b0, req_push} - {1'b0, queue_pop};
    end
  end

  // Entry 0 is the head; a push lands behind the entries left after a pop.
  always @(posedge clk) begin
    if (queue_pop) begin
      queue_reg[REQ_W-1:0] <= queue_reg[2*REQ_W-1:REQ_W];
    end
    if (req_push) begin
      if (queue_count_reg == 2'd0 || (queue_count_reg == 2'd1 && queue_pop)) begin
        queue_reg[REQ_W-1:0] <= req_entry;
      end else begin
        queue_reg[2*REQ_W-1:REQ_W] <= req_entry;
      end
    end
  end

  // COLUMN ISSUE
  // The last column waits while the previous verdict is held, so one verdict register serves.
  reg                    active_reg;
  reg  [ `PLS_COL_W-1:0] col_reg;
  reg  [ `PLS_TAG_W-1:0] tag_reg;
  reg  [`PLS_SLOT_W-1:0] slot_reg;
  reg  [  DECODER_W-1:0] decoder_reg;
  reg                    member_reg;
  reg                    final_reg;
  reg                    fmt_reg;
  reg                    held_reg;  // verdict context occupied
  reg  [      CTX_W-1:0] held_ctx_reg;
  wire                   verdict_take;

  wire                   at_last = col_reg == (fmt_reg ? LAST_COL_2K : LAST_COL);
  wire                   issue = active_reg && (!at_last || !held_reg);
  wire                   issue_last = issue && at_last;

  assign queue_pop = !active_reg && queue_count_reg != 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      col_reg <= {`PLS_COL_W{1'b0}};
      held_reg <= 1'b0;
    end else begin
      if (queue_pop) begin
        active_reg <= 1'b1;
        col_reg <= {`PLS_COL_W{1'b0}};
      end else if (issue_last) begin
        active_reg <= 1'b0;
      end else if (issue) begin
        col_reg <= col_reg + 1'b1;
      end

      if (issue_last) begin
        held_reg <= 1'b1;
      end else if (verdict_take) begin
        held_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      tag_reg <= head_tag;
      slot_reg <= head_slot;
      decoder_reg <= head_decoder;
      member_reg <= head_member;
      final_reg <= head_final;
      fmt_reg <= head_fmt;
    end
    if (issue_last) begin
      held_ctx_reg <= {tag_reg, decoder_reg, member_reg, final_reg, fmt_reg};
    end
  end

  // A rebuilt codeword is read from the accumulator. No slot is read for it, and its flip count
  // is discarded.
  wire                   from_bf = decoder_reg[DECODER_W-1];
  wire [`PLS_CORE_W-1:0] unit = decoder_reg[STORE_W+:`PLS_CORE_W];

  assign raw_rd_en   = issue && !final_reg;
  assign raw_rd_slot = slot_reg;
  assign raw_rd_col  = col_reg;

  genvar core;
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core_en
      assign hd_rd_en[core] = issue && !final_reg && !from_bf && unit == core;
    end
  endgenerate
  assign hd_rd_half = decoder_reg[0];
  assign hd_rd_col  = col_reg;

  genvar engine;
  generate
    for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin : g_engine_en
      assign bf_rd_en[engine] = issue && !final_reg && from_bf && unit == engine;
    end
  endgenerate
  assign bf_rd_buffer = decoder_reg[0+:STORE_W];
  assign bf_rd_col    = col_reg;

  assign acc_rd_en    = issue && final_reg;
  assign acc_rd_col   = col_reg;

  // READ DATA ALIGNMENT
  reg [                  1:0] read_valid_reg;
  reg [     2*`PLS_COL_W-1:0] read_col_reg;
  reg [      2*DECODER_W-1:0] read_decoder_reg;
  reg [                  1:0] read_final_reg;
  reg [                  1:0] read_fmt_reg;
  reg                         data_valid_reg;
  reg                         data_fmt_reg;
  reg [       `PLS_COL_W-1:0] data_col_reg;
  reg [`PLS_NIBBLE_HOT_W-1:0] data_col_low_reg;
  reg [`PLS_NIBBLE_HOT_W-1:0] data_col_high_reg;
  reg [                Z-1:0] hd_data_reg;
  reg [                Z-1:0] raw_data_reg;
  reg [                Z-1:0] arrive_hd_data;


  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 2'b00;
      data_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= {read_valid_reg[0], issue};
      data_valid_reg <= read_valid_reg[1];
    end
  end

  always @(posedge clk) begin
    read_col_reg <= {read_col_reg[0+:`PLS_COL_W], col_reg};
    read_decoder_reg <= {read_decoder_reg[0+:DECODER_W], decoder_reg};
    read_final_reg <= {read_final_reg[0], final_reg};
    read_fmt_reg <= {read_fmt_reg[0], fmt_reg};
    data_fmt_reg <= read_fmt_reg[1];
    data_col_reg <= read_col_reg[`PLS_COL_W+:`PLS_COL_W];
    data_col_low_reg <= NIBBLE_ONE << read_col_reg[`PLS_COL_W+:4];
    data_col_high_reg <= NIBBLE_ONE << read_col_reg[`PLS_COL_W+4+:4];
    hd_data_reg <= read_final_reg[1] ? acc_rd_data : arrive_hd_data;
    raw_data_reg <= raw_rd_data;
  end

  wire                     data_first = data_col_reg == {`PLS_COL_W{1'b0}};
  wire                     data_last = data_col_reg == (data_fmt_reg ? LAST_COL_2K : LAST_COL);
  wire [   `PLS_COL_W-1:0] data_crc_last = data_fmt_reg ? CRC_LAST_COL_2K : CRC_LAST_COL;

  // SYNDROME
  wire                     synd_valid;
  wire [`PLS_WEIGHT_W-1:0] synd_weight;

  pls_synd_acc #(
      .Z(Z)
  ) u_synd_acc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_valid_reg),
      .in_first(data_first),
      .in_fmt(data_fmt_reg),
      .in_last(data_last),
      .in_col_low(data_col_low_reg),
      .in_col_high(data_col_high_reg),
      .in_data(hd_data_reg),
      .out_valid(synd_valid),
      .out_weight(synd_weight)
  );

  // CRC
  wire crc_valid;
  wire crc_ok;
  reg  crc_ok_reg;

  pls_crc32c #(
      .Z(Z)
  ) u_crc32c (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_valid_reg && data_col_reg <= data_crc_last),
      .in_first(data_first),
      .in_last(data_col_reg == data_crc_last),
      .in_data(hd_data_reg),
      .out_valid(crc_valid),
      .out_ok(crc_ok)
  );

  always @(posedge clk) begin
    if (crc_valid) begin
      crc_ok_reg <= crc_ok;
    end
  end

  // FLIPPED BITS
  wire [ COL_FLIPS_W-1:0] col_flips;
  reg  [             1:0] diff_valid_reg;
  reg  [             1:0] diff_first_reg;
  reg  [             1:0] diff_last_reg;
  reg  [`PLS_FLIPS_W-1:0] flips_sum_reg;
  reg  [`PLS_FLIPS_W-1:0] flips_reg;

  pls_popcount #(
      .WIDTH(Z)
  ) u_diff_count (
      .clk(clk),
      .in_bits(hd_data_reg ^ raw_data_reg),
      .out_count(col_flips)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= 2'b00;
    end else begin
      diff_valid_reg <= {diff_valid_reg[0], data_valid_reg};
    end
  end

  wire [`PLS_FLIPS_W-1:0] col_flips_wide = {{(`PLS_FLIPS_W - COL_FLIPS_W) {1'b0}}, col_flips};
  wire [`PLS_FLIPS_W-1:0] flips_sum_next = diff_first_reg[1] ? col_flips_wide
      : flips_sum_reg + col_flips_wide;

  always @(posedge clk) begin
    diff_first_reg <= {diff_first_reg[0], data_first};
    diff_last_reg  <= {diff_last_reg[0], data_last};
    if (diff_valid_reg[1]) begin
      flips_sum_reg <= flips_sum_next;
      if (diff_last_reg[1]) begin
        flips_reg <= flips_sum_next;
      end
    end
  end

  // VERDICT
  reg                    verdict_valid_reg;
  reg                    verdict_pass_reg;
  reg [`PLS_FLIPS_W-1:0] verdict_flips_reg;

  assign verdict_take = verdict_valid_reg && verdict_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_reg <= 1'b0;
    end else if (synd_valid) begin
      verdict_valid_reg <= 1'b1;
    end else if (verdict_take) begin
      verdict_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (synd_valid) begin
      verdict_pass_reg  <= synd_weight == {`PLS_WEIGHT_W{1'b0}} && crc_ok_reg;
      verdict_flips_reg <= flips_reg;
    end
  end

  assign verdict_valid = verdict_valid_reg && rst_n;
  assign verdict_pass = verdict_pass_reg;
  assign verdict_tag = held_ctx_reg[DECODER_W+3+:`PLS_TAG_W];
  assign verdict_decoder = held_ctx_reg[3+:DECODER_W];
  assign verdict_member = held_ctx_reg[2];
  assign verdict_final = held_ctx_reg[1];
  assign verdict_fmt = held_ctx_reg[0];
  assign verdict_flips = verdict_flips_reg;

  // HARD-DECISION SELECT
  // An AND-OR select over the cores and engines that exist, so that an index past NUM_CORES or
  // BF_ENGINES reads zero instead of indexing past the end of the bus.
  wire [DECODER_W-1:0] arrive_decoder = read_decoder_reg[DECODER_W+:DECODER_W];
  wire arrive_bf = arrive_decoder[DECODER_W-1];
  wire [`PLS_CORE_W-1:0] arrive_unit = arrive_decoder[STORE_W+:`PLS_CORE_W];
  integer source;

  always @(*) begin
    arrive_hd_data = {Z{1'b0}};
    for (source = 0; source < NUM_CORES; source = source + 1) begin
      arrive_hd_data = arrive_hd_data |
          ({Z{!arrive_bf && arrive_unit == source[`PLS_CORE_W-1:0]}} & hd_rd_data[source*Z+:Z]);
    end
    for (source = 0; source < BF_ENGINES; source = source + 1) begin
      arrive_hd_data = arrive_hd_data |
          ({Z{arrive_bf && arrive_unit == source[`PLS_CORE_W-1:0]}} & bf_rd_data[source*Z+:Z]);
    end
  end

endmodule
