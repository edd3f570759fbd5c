// Double-buffered hard-decision store with two release read ports.

`include "pls_defs.vh"

module pls_core_hd_mem #(
    parameter integer Z = 256
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        wr_half,
    input  wire                        wr_en_a,
    input  wire [`PLS_BANK_ADDR_W-1:0] wr_addr_a,
    input  wire [               Z-1:0] wr_data_a,
    input  wire                        wr_en_b,
    input  wire [`PLS_BANK_ADDR_W-1:0] wr_addr_b,
    input  wire [               Z-1:0] wr_data_b,
    input  wire                        chk_rd_en,
    input  wire                        chk_rd_half,
    input  wire [      `PLS_COL_W-1:0] chk_rd_col,
    output wire [               Z-1:0] chk_rd_data,
    input  wire                        out_rd_en,
    input  wire                        out_rd_half,
    input  wire [      `PLS_COL_W-1:0] out_rd_col,
    output wire [               Z-1:0] out_rd_data
);

  /* verilator lint_off UNUSEDPARAM */  // the table serves every unit, not every entry is used here
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REQUEST STAGE
  reg                        chk_en_reg;
  reg                        chk_half_reg;
  reg                        chk_bank_reg;
  reg [`PLS_BANK_ADDR_W-1:0] chk_addr_reg;
  reg                        out_en_reg;
  reg                        out_half_reg;
  reg                        out_bank_reg;
  reg [`PLS_BANK_ADDR_W-1:0] out_addr_reg;

  // DATA STAGE SELECTS
  reg [                 1:0] chk_select_reg;
  reg [                 1:0] out_select_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_en_reg <= 1'b0;
      out_en_reg <= 1'b0;
    end else begin
      chk_en_reg <= chk_rd_en;
      out_en_reg <= out_rd_en;
    end
  end

  always @(posedge clk) begin
    chk_half_reg   <= chk_rd_half;
    chk_bank_reg   <= pls_col_bank(chk_rd_col);
    chk_addr_reg   <= pls_col_addr(chk_rd_col);
    out_half_reg   <= out_rd_half;
    out_bank_reg   <= pls_col_bank(out_rd_col);
    out_addr_reg   <= pls_col_addr(out_rd_col);
    chk_select_reg <= {chk_half_reg, chk_bank_reg};
    out_select_reg <= {out_half_reg, out_bank_reg};
  end

  // ARRAYS BY HALF AND BANK
  wire [Z-1:0] rd_data[0:3];

  genvar array;
  generate
    for (array = 0; array < 4; array = array + 1) begin : g_array
      localparam [0:0] HALF = (array >= 2) ? 1'b1 : 1'b0;
      localparam [0:0] BANK = (array == 1 || array == 3) ? 1'b1 : 1'b0;

      wire chk_hit;
      wire out_hit;
      wire wr_hit;

      assign chk_hit = rst_n && chk_en_reg && chk_half_reg == HALF && chk_bank_reg == BANK;
      assign out_hit = rst_n && out_en_reg && out_half_reg == HALF && out_bank_reg == BANK;
      assign wr_hit  = rst_n && (wr_half == HALF) && (BANK ? wr_en_b : wr_en_a);

      pls_ram_1r1w #(
          .WIDTH (Z),
          .DEPTH (`PLS_BANK_COLS),
          .ADDR_W(`PLS_BANK_ADDR_W)
      ) u_ram (
          .clk(clk),
          .wr_en(wr_hit),
          .wr_addr(BANK ? wr_addr_b : wr_addr_a),
          .wr_data(BANK ? wr_data_b : wr_data_a),
          .rd_en(chk_hit || out_hit),
          .rd_addr(chk_hit ? chk_addr_reg : out_addr_reg),
          .rd_data(rd_data[array])
      );
    end
  endgenerate

  assign chk_rd_data = rd_data[chk_select_reg];
  assign out_rd_data = rd_data[out_select_reg];

endmodule
