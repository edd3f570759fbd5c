// Row accumulation of the information columns and the dual-diagonal parity chain.

`include "pls_defs.vh"

module pls_encoder_fold #(
    parameter integer Z = 256
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_valid,
    input  wire [`PLS_COL_W-1:0] in_col,
    input  wire                  in_last,
    input  wire                  in_fmt,
    input  wire                  in_framing,
    input  wire [         Z-1:0] in_data,     // one cycle after its column
    output wire                  out_valid,   // three cycles after the column
    output wire [         Z-1:0] out_data,
    output wire                  out_last,
    output wire                  out_fmt,
    output wire                  out_framing
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared table also carries the decoder schedule, which is not read here.
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EDGES = 4;  // largest column weight
  localparam integer ROW_W = 4;
  localparam integer SHIFT_W = 8;
  localparam integer FINE_W = 4;  // low shift bits, rotated in stage 3
  localparam integer ROWS = `PLS_LAYERS;
  localparam Z64 = (Z == 64) ? 1'b1 : 1'b0;
  localparam [`PLS_COL_W-1:0] FIRST_PARITY_COL = `PLS_INFO_COLS;
  localparam [`PLS_COL_W-1:0] CHAIN_START_COL = `PLS_INFO_COLS + 1;
  localparam [`PLS_COL_W-1:0] MIDDLE_COL = `PLS_INFO_COLS + 9;  // row 8 sees column 130 again
  localparam [`PLS_COL_W-1:0] FIRST_PARITY_COL_2K = `PLS_INFO_COLS_2K;
  localparam [`PLS_COL_W-1:0] CHAIN_START_COL_2K = `PLS_INFO_COLS_2K + 1;

  // The weight-3 column of the 2 KiB code meets its middle row with shift 0 and its first and
  // last rows with one shift, as in the 4 KiB code. The table gives that row and shift.
  localparam [ROW_W-1:0] MIDDLE_ROW_2K = pls_col_row_2k(FIRST_PARITY_COL_2K, 2'd1);
  localparam [`PLS_COL_W-1:0] MIDDLE_COL_2K = CHAIN_START_COL_2K + {{(`PLS_COL_W - ROW_W) {1'b0}}, MIDDLE_ROW_2K};
  localparam [SHIFT_W-1:0] CHAIN_SHIFT_2K = pls_col_shift_2k(FIRST_PARITY_COL_2K, 2'd0, Z64);

  // STAGE 1: TABLE LOOKUP
  reg                      lookup_valid_reg;
  reg  [   `PLS_COL_W-1:0] lookup_col_reg;
  reg                      lookup_last_reg;
  reg                      lookup_fmt_reg;
  reg                      lookup_framing_reg;
  reg  [EDGES*SHIFT_W-1:0] lookup_shift_reg;
  reg  [  EDGES*ROW_W-1:0] lookup_row_reg;
  reg  [        EDGES-1:0] lookup_used_reg;
  wire                     in_info;

  assign in_info = in_col < (in_fmt ? FIRST_PARITY_COL_2K : FIRST_PARITY_COL);

  integer edge_index;
  integer row_index;
  always @(posedge clk) begin
    lookup_col_reg     <= in_col;
    lookup_last_reg    <= in_last;
    lookup_fmt_reg     <= in_fmt;
    lookup_framing_reg <= in_framing;
    for (edge_index = 0; edge_index < EDGES; edge_index = edge_index + 1) begin
      if (in_fmt) begin
        lookup_shift_reg[edge_index*SHIFT_W+:SHIFT_W] <= pls_col_shift_2k(
            in_col, edge_index[1:0], Z64
        );
        lookup_row_reg[edge_index*ROW_W+:ROW_W] <= pls_col_row_2k(in_col, edge_index[1:0]);
        lookup_used_reg[edge_index] <= in_info && edge_index[2:0] < pls_col_weight_2k(in_col);
      end else begin
        lookup_shift_reg[edge_index*SHIFT_W+:SHIFT_W] <= pls_col_shift(
            in_col, edge_index[1:0], Z64
        );
        lookup_row_reg[edge_index*ROW_W+:ROW_W] <= pls_col_row(in_col, edge_index[1:0]);
        lookup_used_reg[edge_index] <= in_info && edge_index[2:0] < pls_col_weight(in_col);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg <= 1'b0;
    end else begin
      lookup_valid_reg <= in_valid;
    end
  end

  // STAGES 2 AND 3: ROTATION
  // Aligned lane j takes lane (j + shift) mod Z. The high shift bits rotate in stage 2 and the
  // low four in stage 3.
  function automatic [Z-1:0] rotate_right;
    input [Z-1:0] bits;
    input [SHIFT_W-1:0] amount;
    reg [Z-1:0] current;
    reg [Z-1:0] rotated;
    integer level;
    integer lane;
    begin
      current = bits;
      for (level = 0; level < SHIFT_W; level = level + 1) begin
        for (lane = 0; lane < Z; lane = lane + 1) begin
          rotated[lane] = current[(lane+(1<<level))&(Z-1)];
        end
        if (amount[level]) begin
          current = rotated;
        end
      end
      rotate_right = current;
    end
  endfunction

  reg                    coarse_valid_reg;
  reg [  `PLS_COL_W-1:0] coarse_col_reg;
  reg                    coarse_last_reg;
  reg                    coarse_fmt_reg;
  reg                    coarse_framing_reg;
  reg [           Z-1:0] coarse_data_reg;
  reg [  EDGES*ROWS-1:0] coarse_hit_reg;
  reg [     EDGES*Z-1:0] coarse_aligned_reg;
  reg [EDGES*FINE_W-1:0] coarse_fine_reg;  // shift bits left for stage 3
  reg                    fine_valid_reg;
  reg [  `PLS_COL_W-1:0] fine_col_reg;
  reg                    fine_last_reg;
  reg                    fine_fmt_reg;
  reg                    fine_framing_reg;
  reg [           Z-1:0] fine_data_reg;
  reg [  EDGES*ROWS-1:0] fine_hit_reg;
  reg [     EDGES*Z-1:0] aligned_reg;

  always @(posedge clk) begin
    coarse_col_reg  <= lookup_col_reg;
    coarse_last_reg <= lookup_last_reg;
    coarse_fmt_reg <= lookup_fmt_reg;
    coarse_framing_reg <= lookup_framing_reg;
    coarse_data_reg <= in_data;
    fine_col_reg    <= coarse_col_reg;
    fine_last_reg   <= coarse_last_reg;
    fine_fmt_reg <= coarse_fmt_reg;
    fine_framing_reg <= coarse_framing_reg;
    fine_data_reg   <= coarse_data_reg;
    fine_hit_reg    <= coarse_hit_reg;
    for (edge_index = 0; edge_index < EDGES; edge_index = edge_index + 1) begin
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
        coarse_hit_reg[edge_index*ROWS+row_index] <= lookup_used_reg[edge_index]
            && lookup_row_reg[edge_index*ROW_W+:ROW_W] == row_index[ROW_W-1:0];
      end
      coarse_aligned_reg[edge_index*Z+:Z] <= rotate_right(
          in_data, {lookup_shift_reg[edge_index*SHIFT_W+FINE_W+:SHIFT_W-FINE_W], {FINE_W{1'b0}}}
      );
      coarse_fine_reg[edge_index*FINE_W+:FINE_W] <= lookup_shift_reg[edge_index*SHIFT_W+:FINE_W];
      aligned_reg[edge_index*Z+:Z] <= rotate_right(
          coarse_aligned_reg[edge_index*Z+:Z],
          {
            {(SHIFT_W - FINE_W) {1'b0}}, coarse_fine_reg[edge_index*FINE_W+:FINE_W]
          }
      );
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      coarse_valid_reg <= 1'b0;
      fine_valid_reg   <= 1'b0;
    end else begin
      coarse_valid_reg <= lookup_valid_reg;
      fine_valid_reg   <= coarse_valid_reg;
    end
  end

  // STAGE 4: ACCUMULATION AND PARITY
  // Parity columns leave the rows in place until their own turn, so the next codeword's first
  // column, which always follows the last parity column, can load the rows without a second
  // bank. A 2 KiB codeword uses rows 0 to 7, and its first column clears the others.
  reg  [ROWS*Z-1:0] rows_reg;
  reg  [ROWS*Z-1:0] contribution;
  reg  [     Z-1:0] all_rows;
  reg  [     Z-1:0] column_130_reg;  // first parity column, 65 in a 2 KiB codeword
  reg  [     Z-1:0] chain_reg;  // previous parity column
  reg  [     Z-1:0] parity;
  reg  [     Z-1:0] chain_start;
  wire              fine_info;
  wire              fine_first;
  wire              fine_start;
  wire              fine_chain;
  wire              fine_middle;

  assign fine_info   = fine_col_reg < (fine_fmt_reg ? FIRST_PARITY_COL_2K : FIRST_PARITY_COL);
  assign fine_first  = fine_col_reg == {`PLS_COL_W{1'b0}};
  assign fine_start  = fine_col_reg == (fine_fmt_reg ? FIRST_PARITY_COL_2K : FIRST_PARITY_COL);
  assign fine_chain  = fine_col_reg == (fine_fmt_reg ? CHAIN_START_COL_2K : CHAIN_START_COL);
  assign fine_middle = fine_col_reg == (fine_fmt_reg ? MIDDLE_COL_2K : MIDDLE_COL);

  always @(*) begin
    contribution = {(ROWS * Z) {1'b0}};
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
      for (edge_index = 0; edge_index < EDGES; edge_index = edge_index + 1) begin
        if (fine_hit_reg[edge_index*ROWS+row_index]) begin
          contribution[row_index*Z+:Z] = contribution[row_index*Z+:Z] ^ aligned_reg[edge_index*Z+:Z];
        end
      end
    end
  end

  always @(*) begin
    all_rows = {Z{1'b0}};
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
      all_rows = all_rows ^ rows_reg[row_index*Z+:Z];
    end
  end

  // Column 131 takes column 130 aligned with shift 1, the rest take the previous column.
  always @(*) begin
    chain_start = fine_fmt_reg ?
        rotate_right(column_130_reg, CHAIN_SHIFT_2K) : {column_130_reg[0], column_130_reg[Z-1:1]};
    if (fine_start) begin
      parity = all_rows;
    end else if (fine_chain) begin
      parity = rows_reg[0+:Z] ^ chain_start;
    end else begin
      parity = rows_reg[0+:Z] ^ chain_reg ^ (fine_middle ? column_130_reg : {Z{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (fine_valid_reg) begin
      if (fine_info) begin
        rows_reg <= fine_first ? contribution : rows_reg ^ contribution;
      end else if (!fine_start) begin
        rows_reg <= {{Z{1'b0}}, rows_reg[ROWS*Z-1:Z]};
      end
      if (fine_start) begin
        column_130_reg <= parity;
      end
      if (!fine_info) begin
        chain_reg <= parity;
      end
    end
  end

  assign out_valid = fine_valid_reg;
  assign out_data = fine_info ? fine_data_reg : parity;
  assign out_last = fine_last_reg;
  assign out_fmt = fine_fmt_reg;
  assign out_framing = fine_framing_reg;

endmodule
