// Two soft-plane sets of 3-bit bins, banked A and B.

`include "pls_defs.vh"

module pls_soft_planes #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4,
    parameter integer ADDR_COPIES = 8  // write address copies, split evenly over the banks
) (
    input wire clk,
    input wire rst_n,

    // ASSEMBLER READ, requested one cycle ahead of the access
    input  wire                        asm_rd_en,
    input  wire                        asm_rd_set,
    input  wire                        asm_rd_bank,
    input  wire [`PLS_BANK_ADDR_W-1:0] asm_rd_addr,
    output wire [    `PLS_BIN_W*Z-1:0] asm_rd_bins,

    // ASSEMBLER WRITE
    input wire                                    asm_wr_en,
    input wire                                    asm_wr_set,
    input wire                                    asm_wr_bank,
    input wire [`PLS_BANK_ADDR_W*ADDR_COPIES-1:0] asm_wr_addr,
    input wire [                `PLS_BIN_W*Z-1:0] asm_wr_bins,

    // CORE READS
    input  wire [                    NUM_CORES-1:0] core_rd_en,
    input  wire [                    NUM_CORES-1:0] core_rd_set,
    input  wire [   `PLS_BANK_ADDR_W*NUM_CORES-1:0] core_rd_addr_a,
    input  wire [   `PLS_BANK_ADDR_W*NUM_CORES-1:0] core_rd_addr_b,
    output wire [`PLS_BIN_W*Z*2*`PLS_SOFT_SETS-1:0] core_rd_words
);

  localparam integer BANKS = 2;
  localparam integer RAMS = `PLS_SOFT_SETS * BANKS;
  localparam integer WORD_W = `PLS_BIN_W * Z;
  localparam integer RAM_COPIES = ADDR_COPIES / RAMS;
  localparam integer RAM_ADDR_W = `PLS_BANK_ADDR_W * RAM_COPIES;

  // ASSEMBLER READ REQUEST
  // The assembler's hit and address are decoded a cycle ahead and registered once per bank,
  // because the column lookup in front of every plane tile's read address missed the clock.
  reg asm_set_reg;
  reg asm_bank_reg;

  always @(posedge clk) begin
    asm_set_reg  <= asm_rd_set;
    asm_bank_reg <= asm_rd_bank;
  end

  // PLANE BANKS
  // The read address is an AND-OR of the assembler and the cores. A set is loaded by the
  // assembler or read by one core, never both, and the bound checker flags a cycle with two.
  wire [WORD_W-1:0] bank_rd_data[0:RAMS-1];

  genvar ram_index;
  genvar core_index;
  generate
    for (ram_index = 0; ram_index < RAMS; ram_index = ram_index + 1) begin : g_ram
      localparam [31:0] SET_INDEX = ram_index / BANKS;
      localparam [31:0] BANK_INDEX = ram_index % BANKS;
      localparam SET = SET_INDEX[0];
      localparam BANK = BANK_INDEX[0];

      wire [NUM_CORES-1:0] core_hit;
      wire [`PLS_BANK_ADDR_W*NUM_CORES-1:0] core_addr_term;
      reg [`PLS_BANK_ADDR_W-1:0] core_addr;
      reg asm_hit_reg;
      reg [`PLS_BANK_ADDR_W-1:0] asm_addr_reg;
      wire wr_hit;
      wire rd_en;
      wire [`PLS_BANK_ADDR_W-1:0] rd_addr;
      integer core;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) begin
          asm_hit_reg <= 1'b0;
        end else begin
          asm_hit_reg <= asm_rd_en && (asm_rd_set == SET) && (asm_rd_bank == BANK);
        end
      end

      (* keep *)
      always @(posedge clk) begin
        asm_addr_reg <= asm_rd_addr;
      end

      assign wr_hit = asm_wr_en && (asm_wr_set == SET) && (asm_wr_bank == BANK);

      for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin : g_core
        assign core_hit[core_index] = core_rd_en[core_index] && (core_rd_set[core_index] == SET);
        if (BANK == 0) begin : g_bank_a
          assign core_addr_term[core_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W] =
              {`PLS_BANK_ADDR_W{core_hit[core_index]}} &
              core_rd_addr_a[core_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W];
        end else begin : g_bank_b
          assign core_addr_term[core_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W] =
              {`PLS_BANK_ADDR_W{core_hit[core_index]}} &
              core_rd_addr_b[core_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W];
        end
      end

      always @(*) begin
        core_addr = {`PLS_BANK_ADDR_W{1'b0}};
        for (core = 0; core < NUM_CORES; core = core + 1) begin
          core_addr = core_addr | core_addr_term[core*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W];
        end
      end

      assign rd_en   = rst_n && (asm_hit_reg || (|core_hit));
      assign rd_addr = ({`PLS_BANK_ADDR_W{asm_hit_reg}} & asm_addr_reg) | core_addr;

      pls_ram_1r1w #(
          .WIDTH (WORD_W),
          .DEPTH (`PLS_BANK_COLS),
          .ADDR_W(`PLS_BANK_ADDR_W),
          .GROUPS(RAM_COPIES)
      ) u_ram (
          .clk(clk),
          .wr_en({RAM_COPIES{rst_n && wr_hit}}),
          .wr_addr(asm_wr_addr[ram_index*RAM_ADDR_W+:RAM_ADDR_W]),
          .wr_data(asm_wr_bins),
          .rd_en({RAM_COPIES{rd_en}}),
          .rd_addr({RAM_COPIES{rd_addr}}),
          .rd_data(bank_rd_data[ram_index])
      );
    end
  endgenerate

  // READ DATA
  // The assembler's select is kept once per group of lanes to limit its fan-out, and the buffer
  // selects each core's set itself, so the RAM outputs leave as they are.
  localparam integer GROUP_LANES = (Z < 32) ? Z : 32;
  localparam integer GROUPS = Z / GROUP_LANES;
  localparam integer GROUP_W = `PLS_BIN_W * GROUP_LANES;

  genvar group_index;
  generate
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin : g_group
      reg [1:0] asm_sel_reg;

      always @(posedge clk) begin
        asm_sel_reg <= {asm_set_reg, asm_bank_reg};
      end

      assign asm_rd_bins[group_index*GROUP_W+:GROUP_W] =
          bank_rd_data[asm_sel_reg][group_index*GROUP_W+:GROUP_W];
    end
  endgenerate

  generate
    for (ram_index = 0; ram_index < RAMS; ram_index = ram_index + 1) begin : g_out
      assign core_rd_words[ram_index*WORD_W+:WORD_W] = bank_rd_data[ram_index];
    end
  endgenerate

endmodule
