// XOR rebuild accumulator: one codeword of either format with a start value per column.

`include "pls_defs.vh"

module pls_rebuild_acc #(
    parameter integer Z = 256
) (
    input wire clk,
    input wire rst_n,

    // START
    input wire start,
    input wire start_even,  // start from the constant codeword, else from zero
    input wire start_fmt,   // format of the constant codeword

    // XOR WRITE
    input wire                  xor_en,
    input wire [`PLS_COL_W-1:0] xor_col,
    input wire [         Z-1:0] xor_data,

    // READ
    input  wire                  rd_en,
    input  wire [`PLS_COL_W-1:0] rd_col,
    output wire [         Z-1:0] rd_data
);

  /* verilator lint_off UNUSEDPARAM */  // the table serves every unit, not every entry is used here
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADDR_W = `PLS_COL_W;
  localparam TAB_Z64 = (Z == 64) ? 1'b1 : 1'b0;
  localparam integer INDEX_RANGE = 1 << `PLS_COL_W;

  // START VALUE
  // A column not yet written since the start reads its start value, so a start costs one cycle
  // instead of a fill of all 146 columns. A 2 KiB codeword uses the first 73 columns.
  reg  [  `PLS_COLS-1:0] unwritten_reg;
  reg                    even_4k_reg;  // start from the 4 KiB constant codeword
  reg                    even_2k_reg;  // start from the 2 KiB constant codeword
  // Padded to the index range, so that a lookup never reads past the mask
  wire [INDEX_RANGE-1:0] unwritten_index = {{(INDEX_RANGE - `PLS_COLS) {1'b0}}, unwritten_reg};

  wire [  `PLS_COLS-1:0] write_mask;
  reg                    add_pending_reg;
  reg  [ `PLS_COL_W-1:0] add_col_reg;
  reg  [          Z-1:0] add_data_reg;
  reg                    add_unwritten_reg;
  reg                    write_pending_reg;
  reg  [ `PLS_COL_W-1:0] write_col_reg;
  reg  [          Z-1:0] write_sum_reg;

  genvar col;
  generate
    for (col = 0; col < `PLS_COLS; col = col + 1) begin : g_mask
      assign write_mask[col] = write_pending_reg && write_col_reg == col;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      unwritten_reg <= {`PLS_COLS{1'b1}};
      even_4k_reg   <= 1'b0;
      even_2k_reg   <= 1'b0;
    end else if (start) begin
      unwritten_reg <= {`PLS_COLS{1'b1}};
      even_4k_reg   <= start_even && start_fmt == `PLS_FMT_4K;
      even_2k_reg   <= start_even && start_fmt == `PLS_FMT_2K;
    end else begin
      unwritten_reg <= unwritten_reg & ~write_mask;
    end
  end

  // The two tables are ANDed with one-hot start flags and ORed, so the format adds no mux
  // level to the read data path.
  function automatic [Z-1:0] start_col;
    input [`PLS_COL_W-1:0] column;
    input even_4k;
    input even_2k;
    reg [`PLS_MAX_Z-1:0] table_4k;
    reg [`PLS_MAX_Z-1:0] table_2k;
    begin
      table_4k  = pls_rebuild_init_col(column, TAB_Z64);
      table_2k  = pls_rebuild_init_col_2k(column, TAB_Z64);
      start_col = ({Z{even_4k}} & table_4k[Z-1:0]) | ({Z{even_2k}} & table_2k[Z-1:0]);
    end
  endfunction

  // RAM
  wire ram_rd_en = xor_en || rd_en;
  wire [`PLS_COL_W-1:0] ram_rd_col = xor_en ? xor_col : rd_col;
  wire [Z-1:0] ram_rd_data;
  wire [Z-1:0] add_old = add_unwritten_reg ? start_col(
      add_col_reg, even_4k_reg, even_2k_reg
  ) : ram_rd_data;

  pls_ram_1r1w #(
      .WIDTH (Z),
      .DEPTH (`PLS_COLS),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk(clk),
      .wr_en(write_pending_reg),
      .wr_addr(write_col_reg),
      .wr_data(write_sum_reg),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_col),
      .rd_data(ram_rd_data)
  );

  // READ-MODIFY-WRITE
  // The old column arrives one cycle after the XOR request, and the sum is written one cycle
  // later from a register to keep the RAM output off the write path. Requests less than three
  // cycles apart must name different columns, which holds because a codeword is added in
  // column order.
  always @(posedge clk) begin
    if (!rst_n) begin
      add_pending_reg   <= 1'b0;
      write_pending_reg <= 1'b0;
    end else begin
      add_pending_reg   <= xor_en;
      write_pending_reg <= add_pending_reg;
    end
  end

  always @(posedge clk) begin
    if (xor_en) begin
      add_col_reg <= xor_col;
      add_data_reg <= xor_data;
      add_unwritten_reg <= unwritten_index[xor_col];
    end
    if (add_pending_reg) begin
      write_col_reg <= add_col_reg;
      write_sum_reg <= add_data_reg ^ add_old;
    end
  end

  // READ PORT
  reg                  read_pending_reg;
  reg [`PLS_COL_W-1:0] read_col_reg;
  reg [         Z-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= rd_en && !xor_en;
    end
  end

  // The mask is looked up in the data cycle, because the column decode behind the release
  // checker's column register was the latest path into this unit. No start and no XOR write
  // lands in the cycle of a read request, so the mask is still the one of that cycle.
  always @(posedge clk) begin
    if (rd_en) begin
      read_col_reg <= rd_col;
    end
    if (read_pending_reg) begin
      rd_data_reg <= unwritten_index[read_col_reg] ?
          start_col(read_col_reg, even_4k_reg, even_2k_reg) : ram_rd_data;
    end
  end

  assign rd_data = rd_data_reg;

endmodule
