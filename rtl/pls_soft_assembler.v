// Soft-read assembler that counts the senses reading 1 into a 3-bit bin per bit.

`include "pls_defs.vh"

module pls_soft_assembler #(
    parameter integer Z = 256,
    parameter integer ADDR_COPIES = 8  // write address copies, one per group of plane tiles
) (
    input wire clk,
    input wire rst_n,

    // SENSE BEATS
    input wire                    s_beat_valid,
    input wire                    s_beat_set,
    input wire [`PLS_SENSE_W-1:0] s_beat_sense,
    input wire [  `PLS_COL_W-1:0] s_beat_col,
    input wire [           Z-1:0] s_beat_data,

    // PLANE READ, requested in the beat's cycle, answered two cycles later
    output wire                        plane_rd_en,
    output wire                        plane_rd_set,
    output wire                        plane_rd_bank,
    output wire [`PLS_BANK_ADDR_W-1:0] plane_rd_addr,
    input  wire [    `PLS_BIN_W*Z-1:0] plane_rd_bins,

    // PLANE WRITE
    output wire                                    plane_wr_en,
    output wire                                    plane_wr_set,
    output wire                                    plane_wr_bank,
    output wire [`PLS_BANK_ADDR_W*ADDR_COPIES-1:0] plane_wr_addr,
    output wire [                `PLS_BIN_W*Z-1:0] plane_wr_bins
);

  // Only the column map of the table is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  // LOOKUP STAGE
  reg                         lookup_valid_reg;
  reg                         lookup_set_reg;
  reg                         lookup_first_reg;  // sense 0 sets the bins, later senses add
  reg                         lookup_bank_reg;
  reg  [`PLS_BANK_ADDR_W-1:0] lookup_addr_reg;
  reg  [               Z-1:0] lookup_data_reg;
  wire                        beat_bank;
  wire [`PLS_BANK_ADDR_W-1:0] beat_addr;

  // The column lookup runs in the beat's cycle, so that the plane banks can register their
  // read enables and addresses before the access.
  assign beat_bank = pls_col_bank(s_beat_col);
  assign beat_addr = pls_col_addr(s_beat_col);

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg <= 1'b0;
    end else begin
      lookup_valid_reg <= s_beat_valid;
    end
  end

  always @(posedge clk) begin
    if (s_beat_valid) begin
      lookup_set_reg   <= s_beat_set;
      lookup_first_reg <= s_beat_sense == {`PLS_SENSE_W{1'b0}};
      lookup_bank_reg  <= beat_bank;
      lookup_addr_reg  <= beat_addr;
      lookup_data_reg  <= s_beat_data;
    end
  end

  assign plane_rd_en   = s_beat_valid && s_beat_sense != {`PLS_SENSE_W{1'b0}};
  assign plane_rd_set  = s_beat_set;
  assign plane_rd_bank = beat_bank;
  assign plane_rd_addr = beat_addr;

  // ADD STAGE
  // The write lands one cycle after the read of the same beat, so a beat may read a column
  // only if the beat just before it wrote another one. Beats of a packet go to increasing
  // columns and the first-beat lookup separates packets, so no bypass is needed.
  localparam integer GROUP_LANES = (Z < 32) ? Z : 32;
  localparam integer GROUPS = Z / GROUP_LANES;

  reg add_valid_reg;
  reg add_set_reg;
  reg [GROUPS-1:0] add_first_reg;  // one copy per group of lanes, to limit fan-out
  reg add_bank_reg;
  reg [Z-1:0] add_data_reg;

  // The write address has one register per group of plane tiles. The block is kept so that
  // synthesis does not join the equal copies back into one register that drives every tile.
  reg [`PLS_BANK_ADDR_W*ADDR_COPIES-1:0] add_addr_reg;

  (* keep *)
  always @(posedge clk) begin
    if (lookup_valid_reg) begin
      add_addr_reg <= {ADDR_COPIES{lookup_addr_reg}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      add_valid_reg <= 1'b0;
    end else begin
      add_valid_reg <= lookup_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (lookup_valid_reg) begin
      add_set_reg   <= lookup_set_reg;
      add_first_reg <= {GROUPS{lookup_first_reg}};
      add_bank_reg  <= lookup_bank_reg;
      add_data_reg  <= lookup_data_reg;
    end
  end

  wire [`PLS_BIN_W*Z-1:0] sum_bins;

  genvar group_index;
  genvar lane_index;
  generate
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin : g_group
      for (lane_index = 0; lane_index < GROUP_LANES; lane_index = lane_index + 1) begin : g_lane
        localparam integer LANE = group_index * GROUP_LANES + lane_index;
        localparam integer BIN = LANE * `PLS_BIN_W;

        wire [`PLS_BIN_W-1:0] bit_value = {{(`PLS_BIN_W - 1) {1'b0}}, add_data_reg[LANE]};

        assign sum_bins[BIN+:`PLS_BIN_W] = add_first_reg[group_index] ? bit_value :
            plane_rd_bins[BIN+:`PLS_BIN_W] + bit_value;
      end
    end
  endgenerate

  assign plane_wr_en   = add_valid_reg && rst_n;
  assign plane_wr_set  = add_set_reg;
  assign plane_wr_bank = add_bank_reg;
  assign plane_wr_addr = add_addr_reg;
  assign plane_wr_bins = sum_bins;

endmodule
