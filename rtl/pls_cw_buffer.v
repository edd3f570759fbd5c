// Codeword buffer slots with their write and read crossbar.

`include "pls_defs.vh"

module pls_cw_buffer #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4,
    parameter integer BF_ENGINES = 2
) (
    input wire clk,
    input wire rst_n,

    // INGEST WRITE
    input wire                   wr_en,
    input wire [`PLS_SLOT_W-1:0] wr_slot,
    input wire [ `PLS_COL_W-1:0] wr_col,
    input wire [          Z-1:0] wr_data,

    // SOFT PLANE WRITE
    input wire                    plane_wr_en,
    input wire                    plane_wr_set,
    input wire [`PLS_SENSE_W-1:0] plane_wr_sense,
    input wire [  `PLS_COL_W-1:0] plane_wr_col,
    input wire [           Z-1:0] plane_wr_data,

    // CORE CHANNEL READS
    input  wire [                 NUM_CORES-1:0] core_rd_en,
    input  wire [     `PLS_SLOT_W*NUM_CORES-1:0] core_rd_slot,
    input  wire [                 NUM_CORES-1:0] core_rd_soft,
    input  wire [                 NUM_CORES-1:0] core_rd_set,
    input  wire [`PLS_BANK_ADDR_W*NUM_CORES-1:0] core_rd_addr_a,
    input  wire [`PLS_BANK_ADDR_W*NUM_CORES-1:0] core_rd_addr_b,
    output wire [    `PLS_BIN_W*Z*NUM_CORES-1:0] core_rd_bins_a,
    output wire [    `PLS_BIN_W*Z*NUM_CORES-1:0] core_rd_bins_b,

    // BF ENGINE READS, hard bits of both banks at one address
    input  wire [                 BF_ENGINES-1:0] bf_rd_en,
    input  wire [     `PLS_SLOT_W*BF_ENGINES-1:0] bf_rd_slot,
    input  wire [`PLS_BANK_ADDR_W*BF_ENGINES-1:0] bf_rd_addr,
    output wire [               Z*BF_ENGINES-1:0] bf_rd_bits_a,
    output wire [               Z*BF_ENGINES-1:0] bf_rd_bits_b,

    // CHECK ENGINE READ
    input  wire                   chk_rd_en,
    input  wire [`PLS_SLOT_W-1:0] chk_rd_slot,
    input  wire [ `PLS_COL_W-1:0] chk_rd_col,
    output wire [          Z-1:0] chk_rd_data,

    // OUTPUT ENGINE READ
    input  wire                   out_rd_en,
    input  wire [`PLS_SLOT_W-1:0] out_rd_slot,
    input  wire [ `PLS_COL_W-1:0] out_rd_col,
    output wire [          Z-1:0] out_rd_data
);

  // The schedule constants of the table are not needed here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = 2;
  localparam integer RAMS = `PLS_SLOTS * BANKS;

  // REQUEST STAGE
  // Requests are registered and the RAM is accessed one cycle later. The column lookup runs in
  // the access cycle to keep it off the request inputs.
  reg                                   wr_en_reg;
  reg [                `PLS_SLOT_W-1:0] wr_slot_reg;
  reg [                 `PLS_COL_W-1:0] wr_col_reg;
  reg [                          Z-1:0] wr_data_reg;
  reg [                  NUM_CORES-1:0] core_en_reg;
  reg [      `PLS_SLOT_W*NUM_CORES-1:0] core_slot_reg;
  reg [ `PLS_BANK_ADDR_W*NUM_CORES-1:0] core_addr_a_reg;
  reg [ `PLS_BANK_ADDR_W*NUM_CORES-1:0] core_addr_b_reg;
  reg [                 BF_ENGINES-1:0] bf_en_reg;
  reg [     `PLS_SLOT_W*BF_ENGINES-1:0] bf_slot_reg;
  reg [`PLS_BANK_ADDR_W*BF_ENGINES-1:0] bf_addr_reg;
  reg                                   chk_en_reg;
  reg [                `PLS_SLOT_W-1:0] chk_slot_reg;
  reg [                 `PLS_COL_W-1:0] chk_col_reg;
  reg                                   out_en_reg;
  reg [                `PLS_SLOT_W-1:0] out_slot_reg;
  reg [                 `PLS_COL_W-1:0] out_col_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en_reg   <= 1'b0;
      core_en_reg <= {NUM_CORES{1'b0}};
      bf_en_reg   <= {BF_ENGINES{1'b0}};
      chk_en_reg  <= 1'b0;
      out_en_reg  <= 1'b0;
    end else begin
      wr_en_reg   <= wr_en;
      core_en_reg <= core_rd_en;
      bf_en_reg   <= bf_rd_en;
      chk_en_reg  <= chk_rd_en;
      out_en_reg  <= out_rd_en;
    end
  end

  always @(posedge clk) begin
    wr_slot_reg <= wr_slot;
    wr_col_reg <= wr_col;
    wr_data_reg <= wr_data;
    core_slot_reg <= core_rd_slot;
    core_addr_a_reg <= core_rd_addr_a;
    core_addr_b_reg <= core_rd_addr_b;
    bf_slot_reg <= bf_rd_slot;
    bf_addr_reg <= bf_rd_addr;
    chk_slot_reg <= chk_rd_slot;
    chk_col_reg <= chk_rd_col;
    out_slot_reg <= out_rd_slot;
    out_col_reg <= out_rd_col;
  end

  // COLUMN TO BANK AND ADDRESS
  wire                        wr_bank;
  wire [`PLS_BANK_ADDR_W-1:0] wr_addr;
  wire                        chk_bank;
  wire [`PLS_BANK_ADDR_W-1:0] chk_addr;
  wire                        out_bank;
  wire [`PLS_BANK_ADDR_W-1:0] out_addr;

  assign wr_bank  = pls_col_bank(wr_col_reg);
  assign wr_addr  = pls_col_addr(wr_col_reg);
  assign chk_bank = pls_col_bank(chk_col_reg);
  assign chk_addr = pls_col_addr(chk_col_reg);
  assign out_bank = pls_col_bank(out_col_reg);
  assign out_addr = pls_col_addr(out_col_reg);

  // A soft read takes its bins from the planes and leaves the slot banks alone.
  wire [NUM_CORES-1:0] core_slot_en;

`ifdef PLS_NO_SOFT
  assign core_slot_en = core_en_reg;
`else
  reg [NUM_CORES-1:0] core_soft_reg;
  reg [NUM_CORES-1:0] core_set_reg;

  always @(posedge clk) begin
    core_soft_reg <= core_rd_soft;
    core_set_reg  <= core_rd_set;
  end

  assign core_slot_en = core_en_reg & ~core_soft_reg;
`endif

  // SLOT BANKS
  // The address is an AND-OR of the agents that select the bank. At most one agent uses a slot
  // bank in a cycle, and the bound checker flags any cycle with two.
  wire [Z-1:0] bank_rd_data[0:RAMS-1];

  genvar ram_index;
  genvar core_index;
  genvar engine_index;
  generate
    for (ram_index = 0; ram_index < RAMS; ram_index = ram_index + 1) begin : g_ram
      localparam [31:0] SLOT_INDEX = ram_index / BANKS;
      localparam [31:0] BANK_INDEX = ram_index % BANKS;
      localparam [`PLS_SLOT_W-1:0] SLOT = SLOT_INDEX[`PLS_SLOT_W-1:0];
      localparam BANK = BANK_INDEX[0];

      wire [NUM_CORES-1:0] core_hit;
      wire [`PLS_BANK_ADDR_W*NUM_CORES-1:0] core_addr_term;
      reg [`PLS_BANK_ADDR_W-1:0] core_addr;
      wire [BF_ENGINES-1:0] bf_hit;
      wire [`PLS_BANK_ADDR_W*BF_ENGINES-1:0] bf_addr_term;
      reg [`PLS_BANK_ADDR_W-1:0] bf_addr;
      wire wr_hit;
      wire chk_hit;
      wire out_hit;
      wire ram_en;
      wire [`PLS_BANK_ADDR_W-1:0] ram_addr;
      integer core;
      integer engine;

      assign wr_hit  = wr_en_reg && (wr_slot_reg == SLOT) && (wr_bank == BANK);
      assign chk_hit = chk_en_reg && (chk_slot_reg == SLOT) && (chk_bank == BANK);
      assign out_hit = out_en_reg && (out_slot_reg == SLOT) && (out_bank == BANK);

      for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin : g_core
        assign core_hit[core_index] = core_slot_en[core_index] &&
            (core_slot_reg[core_index*`PLS_SLOT_W+:`PLS_SLOT_W] == SLOT);
        if (BANK == 0) begin : g_bank_a
          assign core_addr_term[core_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W] =
              {`PLS_BANK_ADDR_W{core_hit[core_index]}} &
              core_addr_a_reg[core_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W];
        end else begin : g_bank_b
          assign core_addr_term[core_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W] =
              {`PLS_BANK_ADDR_W{core_hit[core_index]}} &
              core_addr_b_reg[core_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W];
        end
      end

      always @(*) begin
        core_addr = {`PLS_BANK_ADDR_W{1'b0}};
        for (core = 0; core < NUM_CORES; core = core + 1) begin
          core_addr = core_addr | core_addr_term[core*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W];
        end
      end

      // A BF engine reads the same address of both banks.
      for (
          engine_index = 0; engine_index < BF_ENGINES; engine_index = engine_index + 1
      ) begin : g_engine
        assign bf_hit[engine_index] = bf_en_reg[engine_index] &&
            (bf_slot_reg[engine_index*`PLS_SLOT_W+:`PLS_SLOT_W] == SLOT);
        assign bf_addr_term[engine_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W] =
            {`PLS_BANK_ADDR_W{bf_hit[engine_index]}} &
            bf_addr_reg[engine_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W];
      end

      always @(*) begin
        bf_addr = {`PLS_BANK_ADDR_W{1'b0}};
        for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
          bf_addr = bf_addr | bf_addr_term[engine*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W];
        end
      end

      // Banks stay idle in reset, because the request registers hold their power-up values
      // until the first reset edge.
      assign ram_en = rst_n && (wr_hit || chk_hit || out_hit || (|core_hit) || (|bf_hit));
      assign ram_addr = ({`PLS_BANK_ADDR_W{wr_hit}} & wr_addr) |
          ({`PLS_BANK_ADDR_W{chk_hit}} & chk_addr) |
          ({`PLS_BANK_ADDR_W{out_hit}} & out_addr) | core_addr | bf_addr;

      pls_ram_1p #(
          .WIDTH (Z),
          .DEPTH (`PLS_BANK_COLS),
          .ADDR_W(`PLS_BANK_ADDR_W)
      ) u_ram (
          .clk(clk),
          .en(ram_en),
          .wr(wr_hit),
          .addr(ram_addr),
          .wr_data(wr_data_reg),
          .rd_data(bank_rd_data[ram_index])
      );
    end
  endgenerate

  // READ SELECT
  // The RAM output is taken in the cycle after its access, two cycles after the request.
  reg [`PLS_SLOT_W:0] chk_sel_reg;
  reg [`PLS_SLOT_W:0] out_sel_reg;

  always @(posedge clk) begin
    chk_sel_reg <= {chk_slot_reg, chk_bank};
    out_sel_reg <= {out_slot_reg, out_bank};
  end

  assign chk_rd_data = bank_rd_data[chk_sel_reg];
  assign out_rd_data = bank_rd_data[out_sel_reg];

`ifdef PLS_NO_SOFT
  localparam integer SETS = 0;

  // The hard-only build has no planes, so every read returns hard bins.
  wire unused_soft = ^{
    plane_wr_en,
    plane_wr_set,
    plane_wr_sense,
    plane_wr_col,
    plane_wr_data,
    core_rd_soft,
    core_rd_set
  };
`else
  localparam integer SETS = `PLS_SOFT_SETS;

  // SOFT PLANES
  localparam integer WORD_W = `PLS_BIN_W * Z;

  wire                                         asm_rd_en;
  wire                                         asm_rd_set;
  wire                                         asm_rd_bank;
  wire [                 `PLS_BANK_ADDR_W-1:0] asm_rd_addr;
  wire [                     `PLS_BIN_W*Z-1:0] asm_rd_bins;
  wire                                         asm_wr_en;
  wire                                         asm_wr_set;
  wire                                         asm_wr_bank;
  wire [                     `PLS_BIN_W*Z-1:0] asm_wr_bins;
  wire [`PLS_BIN_W*Z*BANKS*`PLS_SOFT_SETS-1:0] plane_words;
  wire [                        NUM_CORES-1:0] core_plane_en = core_en_reg & core_soft_reg;

  // Write address copies, one per group of plane tiles
  localparam integer PLANE_ADDR_COPIES = 8;
  wire [`PLS_BANK_ADDR_W*PLANE_ADDR_COPIES-1:0] asm_wr_addr;

  pls_soft_assembler #(
      .Z(Z),
      .ADDR_COPIES(PLANE_ADDR_COPIES)
  ) u_soft_assembler (
      .clk(clk),
      .rst_n(rst_n),
      .s_beat_valid(plane_wr_en),
      .s_beat_set(plane_wr_set),
      .s_beat_sense(plane_wr_sense),
      .s_beat_col(plane_wr_col),
      .s_beat_data(plane_wr_data),
      .plane_rd_en(asm_rd_en),
      .plane_rd_set(asm_rd_set),
      .plane_rd_bank(asm_rd_bank),
      .plane_rd_addr(asm_rd_addr),
      .plane_rd_bins(asm_rd_bins),
      .plane_wr_en(asm_wr_en),
      .plane_wr_set(asm_wr_set),
      .plane_wr_bank(asm_wr_bank),
      .plane_wr_addr(asm_wr_addr),
      .plane_wr_bins(asm_wr_bins)
  );

  pls_soft_planes #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .ADDR_COPIES(PLANE_ADDR_COPIES)
  ) u_soft_planes (
      .clk(clk),
      .rst_n(rst_n),
      .asm_rd_en(asm_rd_en),
      .asm_rd_set(asm_rd_set),
      .asm_rd_bank(asm_rd_bank),
      .asm_rd_addr(asm_rd_addr),
      .asm_rd_bins(asm_rd_bins),
      .asm_wr_en(asm_wr_en),
      .asm_wr_set(asm_wr_set),
      .asm_wr_bank(asm_wr_bank),
      .asm_wr_addr(asm_wr_addr),
      .asm_wr_bins(asm_wr_bins),
      .core_rd_en(core_plane_en),
      .core_rd_set(core_set_reg),
      .core_rd_addr_a(core_addr_a_reg),
      .core_rd_addr_b(core_addr_b_reg),
      .core_rd_words(plane_words)
  );
`endif

  // CORE BIN SELECT
  // Each core read's source (a slot, or a plane set) is decoded one-hot in the access cycle and
  // registered once per group of lanes, because a single select net across a whole column was
  // the latest path into the cores. A hard bit reads as bin 7 for a 1 and bin 0 for a 0.
  localparam integer GROUP_LANES = (Z < 32) ? Z : 32;
  localparam integer GROUPS = Z / GROUP_LANES;
  localparam integer SOURCES = `PLS_SLOTS + SETS;

  genvar group_index;
  genvar lane_index;
  genvar source_index;
  generate
    for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin : g_core_out
      wire [SOURCES-1:0] source;

      for (
          source_index = 0; source_index < `PLS_SLOTS; source_index = source_index + 1
      ) begin : g_slot_source
        localparam [31:0] SLOT_INDEX = source_index;

        assign source[source_index] = core_slot_en[core_index] &&
            core_slot_reg[core_index*`PLS_SLOT_W+:`PLS_SLOT_W] == SLOT_INDEX[`PLS_SLOT_W-1:0];
      end

`ifndef PLS_NO_SOFT
      for (
          source_index = 0; source_index < SETS; source_index = source_index + 1
      ) begin : g_set_source
        localparam [31:0] SET_INDEX = source_index;

        assign source[`PLS_SLOTS+source_index] = core_plane_en[core_index] &&
            core_set_reg[core_index] == SET_INDEX[0];
      end
`endif

      for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin : g_group
        reg [SOURCES-1:0] source_reg;

        always @(posedge clk) begin
          source_reg <= source;
        end

        for (lane_index = 0; lane_index < GROUP_LANES; lane_index = lane_index + 1) begin : g_lane
          localparam integer LANE = group_index * GROUP_LANES + lane_index;
          localparam integer OUT_BIT = (core_index * Z + LANE) * `PLS_BIN_W;

          wire [`PLS_SLOTS-1:0] slot_bits_a;
          wire [`PLS_SLOTS-1:0] slot_bits_b;
          wire                  hard_a;
          wire                  hard_b;

          for (
              source_index = 0; source_index < `PLS_SLOTS; source_index = source_index + 1
          ) begin : g_slot_bit
            assign slot_bits_a[source_index] = bank_rd_data[source_index*BANKS][LANE];
            assign slot_bits_b[source_index] = bank_rd_data[source_index*BANKS+1][LANE];
          end

          assign hard_a = |(slot_bits_a & source_reg[`PLS_SLOTS-1:0]);
          assign hard_b = |(slot_bits_b & source_reg[`PLS_SLOTS-1:0]);

`ifdef PLS_NO_SOFT
          assign core_rd_bins_a[OUT_BIT+:`PLS_BIN_W] = {`PLS_BIN_W{hard_a}};
          assign core_rd_bins_b[OUT_BIT+:`PLS_BIN_W] = {`PLS_BIN_W{hard_b}};
`else
          localparam integer SET0_A = LANE * `PLS_BIN_W;
          localparam integer SET0_B = WORD_W + LANE * `PLS_BIN_W;
          localparam integer SET1_A = 2 * WORD_W + LANE * `PLS_BIN_W;
          localparam integer SET1_B = 3 * WORD_W + LANE * `PLS_BIN_W;

          assign core_rd_bins_a[OUT_BIT+:`PLS_BIN_W] = {`PLS_BIN_W{hard_a}} |
              ({`PLS_BIN_W{source_reg[`PLS_SLOTS]}} & plane_words[SET0_A+:`PLS_BIN_W]) |
              ({`PLS_BIN_W{source_reg[`PLS_SLOTS+1]}} & plane_words[SET1_A+:`PLS_BIN_W]);
          assign core_rd_bins_b[OUT_BIT+:`PLS_BIN_W] = {`PLS_BIN_W{hard_b}} |
              ({`PLS_BIN_W{source_reg[`PLS_SLOTS]}} & plane_words[SET0_B+:`PLS_BIN_W]) |
              ({`PLS_BIN_W{source_reg[`PLS_SLOTS+1]}} & plane_words[SET1_B+:`PLS_BIN_W]);
`endif
        end
      end
    end
  endgenerate

  // BF BIT SELECT
  // The slot of each engine read is decoded one-hot in the access cycle and registered once per
  // group of lanes, as for the cores.
  generate
    for (
        engine_index = 0; engine_index < BF_ENGINES; engine_index = engine_index + 1
    ) begin : g_engine_out
      wire [`PLS_SLOTS-1:0] slot_hit;

      for (
          source_index = 0; source_index < `PLS_SLOTS; source_index = source_index + 1
      ) begin : g_slot_source
        localparam [31:0] SLOT_INDEX = source_index;

        assign slot_hit[source_index] = bf_en_reg[engine_index] &&
            bf_slot_reg[engine_index*`PLS_SLOT_W+:`PLS_SLOT_W] == SLOT_INDEX[`PLS_SLOT_W-1:0];
      end

      for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin : g_group
        reg [`PLS_SLOTS-1:0] slot_hit_reg;

        always @(posedge clk) begin
          slot_hit_reg <= slot_hit;
        end

        for (lane_index = 0; lane_index < GROUP_LANES; lane_index = lane_index + 1) begin : g_lane
          localparam integer LANE = group_index * GROUP_LANES + lane_index;

          wire [`PLS_SLOTS-1:0] slot_bits_a;
          wire [`PLS_SLOTS-1:0] slot_bits_b;

          for (
              source_index = 0; source_index < `PLS_SLOTS; source_index = source_index + 1
          ) begin : g_slot_bit
            assign slot_bits_a[source_index] = bank_rd_data[source_index*BANKS][LANE];
            assign slot_bits_b[source_index] = bank_rd_data[source_index*BANKS+1][LANE];
          end

          assign bf_rd_bits_a[engine_index*Z+LANE] = |(slot_bits_a & slot_hit_reg);
          assign bf_rd_bits_b[engine_index*Z+LANE] = |(slot_bits_b & slot_hit_reg);
        end
      end
    end
  endgenerate

endmodule
