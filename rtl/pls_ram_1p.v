// One-port RAM wrapper with a registered read.

module pls_ram_1p #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  localparam [ADDR_W:0] ENTRIES = DEPTH[ADDR_W:0];
  localparam integer FULL = (DEPTH == (1 << ADDR_W)) ? 1 : 0;

`ifdef PLS_RAM_MACROS
  localparam integer FLOP_LIMIT = 4096;  // larger arrays use SRAM macros
  localparam integer TILE_W = 256;
  localparam integer TILE_D = 256;
  localparam integer TILE_A = 8;
  localparam integer TILE_COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam integer TILE_ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam integer ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam integer USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (en && wr) begin
          mem[addr] <= wr_data;
        end
      end

      // An address past the last entry reads zero rather than X, as in the 1R1W wrapper
      wire rd_in_range = FULL != 0 || {1'b0, addr} < ENTRIES;

      always @(posedge clk) begin
        if (en && !wr) begin
          rd_data_reg <= rd_in_range ? mem[addr] : {WIDTH{1'b0}};
        end
      end

      assign rd_data = rd_data_reg;
    end

`ifdef PLS_RAM_MACROS
    if (USE_MACRO != 0) begin : g_macro
      wire [TILE_COLS*TILE_W-1:0] wr_data_wide;
      wire [(1<<ROW_W)*TILE_COLS*TILE_W-1:0] tile_rd_data;
      wire [ADDR_W+TILE_A-1:0] addr_wide;
      reg [ROW_W-1:0] rd_row_reg;
      genvar row;
      genvar col;

      assign wr_data_wide = {{(TILE_COLS * TILE_W - WIDTH) {1'b0}}, wr_data};
      assign addr_wide = {{TILE_A{1'b0}}, addr};

      always @(posedge clk) begin
        if (en && !wr) begin
          rd_row_reg <= addr_wide >> TILE_A;
        end
      end

      // Rows past the last tile read zero so that the output select stays in range.
      if ((1 << ROW_W) > TILE_ROWS) begin : g_pad
        assign tile_rd_data[(1<<ROW_W)*TILE_COLS*TILE_W-1:TILE_ROWS*TILE_COLS*TILE_W] = 0;
      end

      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
          fakeram7_256x256 u_tile (
              .clk(clk),
              .ce_in(en && (addr_wide >> TILE_A) == row),
              .we_in(wr),
              .addr_in(addr_wide[TILE_A-1:0]),
              .wd_in(wr_data_wide[col*TILE_W+:TILE_W]),
              .rd_out(tile_rd_data[(row*TILE_COLS+col)*TILE_W+:TILE_W])
          );
        end
      end

      // A single tile row selects nothing, so the read data bypasses the row register and its
      // fan-out to every read bit.
      if (TILE_ROWS == 1) begin : g_one_row
        assign rd_data = tile_rd_data[WIDTH-1:0];
      end else begin : g_rows
        assign rd_data = tile_rd_data[rd_row_reg*TILE_COLS*TILE_W+:WIDTH];
      end
    end
`endif
  endgenerate

endmodule
