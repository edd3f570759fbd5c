// One-read one-write RAM wrapper with a registered read.

module pls_ram_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6,
    parameter integer GROUPS = 1    // copies of the enables and addresses, one per column group
) (
    input  wire                     clk,
    input  wire [       GROUPS-1:0] wr_en,
    input  wire [GROUPS*ADDR_W-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire [       GROUPS-1:0] rd_en,
    input  wire [GROUPS*ADDR_W-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  // Every copy serves an equal share of the width. The copies must carry equal values, which
  // the bound checker asserts, and the caller registers each one so that no control register
  // drives every tile of a wide array.
  localparam integer GROUP_W = WIDTH / GROUPS;
  localparam [ADDR_W:0] ENTRIES = DEPTH[ADDR_W:0];
  localparam integer FULL = (DEPTH == (1 << ADDR_W)) ? 1 : 0;

`ifdef PLS_RAM_MACROS
  localparam integer FLOP_LIMIT = 4096;  // larger arrays use register-file macros
  localparam integer TILE_W = 64;
  localparam integer TILE_D = 128;
  localparam integer TILE_A = 7;
  localparam integer TILE_COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam integer TILE_ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam integer ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam integer GROUP_COLS = (TILE_COLS + GROUPS - 1) / GROUPS;
  localparam integer USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  genvar group;

  generate
    if (USE_MACRO == 0) begin : g_flops
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        reg [GROUP_W-1:0] mem[0:DEPTH-1];
        reg [GROUP_W-1:0] rd_data_reg;

        wire [ADDR_W-1:0] group_wr_addr = wr_addr[group*ADDR_W+:ADDR_W];
        wire [ADDR_W-1:0] group_rd_addr = rd_addr[group*ADDR_W+:ADDR_W];

        always @(posedge clk) begin
          if (wr_en[group]) begin
            mem[group_wr_addr] <= wr_data[group*GROUP_W+:GROUP_W];
          end
        end

        // An address past the last entry reads zero rather than X, so the netlist and the RTL
        // agree on every read.
        wire group_rd_in_range = FULL != 0 || {1'b0, group_rd_addr} < ENTRIES;

        always @(posedge clk) begin
          if (rd_en[group]) begin
            rd_data_reg <= group_rd_in_range ? mem[group_rd_addr] : {GROUP_W{1'b0}};
          end
        end

        assign rd_data[group*GROUP_W+:GROUP_W] = rd_data_reg;
      end
    end

`ifdef PLS_RAM_MACROS
    if (USE_MACRO != 0) begin : g_macro
      wire [TILE_COLS*TILE_W-1:0] wr_data_wide;
      wire [(1<<ROW_W)*TILE_COLS*TILE_W-1:0] tile_rd_data;
      wire [TILE_COLS*TILE_W-1:0] col_rd_data;
      genvar row;
      genvar col;

      assign wr_data_wide = {{(TILE_COLS * TILE_W - WIDTH) {1'b0}}, wr_data};

      // Rows past the last tile read zero so that the output select stays in range.
      if ((1 << ROW_W) > TILE_ROWS) begin : g_pad
        assign tile_rd_data[(1<<ROW_W)*TILE_COLS*TILE_W-1:TILE_ROWS*TILE_COLS*TILE_W] = 0;
      end

      for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
        localparam integer GROUP = col / GROUP_COLS;

        wire [ADDR_W+TILE_A-1:0] rd_addr_wide = {{TILE_A{1'b0}}, rd_addr[GROUP*ADDR_W+:ADDR_W]};
        wire [ADDR_W+TILE_A-1:0] wr_addr_wide = {{TILE_A{1'b0}}, wr_addr[GROUP*ADDR_W+:ADDR_W]};

        for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
          fakeregfile_128x64 u_tile (
              .wclk(clk),
              .rclk(clk),
              .wen_in(wr_en[GROUP] && (wr_addr_wide >> TILE_A) == row),
              .waddr_in(wr_addr_wide[TILE_A-1:0]),
              .wdata_in(wr_data_wide[col*TILE_W+:TILE_W]),
              .wmask_in({TILE_W{1'b1}}),
              .ren_in(rd_en[GROUP] && (rd_addr_wide >> TILE_A) == row),
              .raddr_in(rd_addr_wide[TILE_A-1:0]),
              .rdata_out(tile_rd_data[(row*TILE_COLS+col)*TILE_W+:TILE_W])
          );
        end

        // A single tile row selects nothing, so the read data bypasses the row register and its
        // fan-out to every read bit.
        if (TILE_ROWS == 1) begin : g_one_row
          assign col_rd_data[col*TILE_W+:TILE_W] = tile_rd_data[col*TILE_W+:TILE_W];
        end else begin : g_rows
          reg [ROW_W-1:0] rd_row_reg;

          always @(posedge clk) begin
            if (rd_en[GROUP]) begin
              rd_row_reg <= rd_addr_wide >> TILE_A;
            end
          end

          assign col_rd_data[col*TILE_W+:TILE_W] =
              tile_rd_data[(rd_row_reg*TILE_COLS+col)*TILE_W+:TILE_W];
        end
      end

      assign rd_data = col_rd_data[WIDTH-1:0];
    end
`endif
  endgenerate

endmodule
