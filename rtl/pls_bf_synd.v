// Bit-flipping syndrome: 16 rows of Z flops, edge row reads and the commit.

`include "pls_defs.vh"

module pls_bf_synd #(
    parameter integer Z = 256
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                clear,
    // S1 READS, one row per edge
    input  wire [Z/64*256-1:0] row_select,   // a copy per 64 lanes
    output reg  [    16*Z-1:0] edge_rows,
    // S5 COMMIT
    input  wire                commit,
    input  wire [    16*Z-1:0] commit_rows,
    // ZERO FLAGS of the rows after the commit
    output wire [        15:0] row_zero
);

  localparam integer ROWS = `PLS_LAYERS;
  localparam integer EDGES = 16;
  localparam integer COPIES = Z / 64;
  localparam integer PART = 64;

  reg     [ROWS*Z-1:0] syndrome_reg;
  reg     [ROWS*Z-1:0] syndrome_next;
  reg     [  ROWS-1:0] row_zero_reg;

  integer              e;
  integer              r;
  integer              q;

  // ROW READS
  always @* begin
    edge_rows = {EDGES * Z{1'b0}};
    for (e = 0; e < EDGES; e = e + 1) begin
      for (r = 0; r < ROWS; r = r + 1) begin
        for (q = 0; q < COPIES; q = q + 1) begin
          edge_rows[e*Z+q*PART+:PART] = edge_rows[e*Z+q*PART+:PART]
              | (syndrome_reg[r*Z+q*PART+:PART] & {PART{row_select[(q*EDGES+e)*ROWS+r]}});
        end
      end
    end
  end

  // COMMIT
  always @* begin
    if (clear) begin
      syndrome_next = {ROWS * Z{1'b0}};
    end else if (commit) begin
      syndrome_next = syndrome_reg ^ commit_rows;
    end else begin
      syndrome_next = syndrome_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      syndrome_reg <= {ROWS * Z{1'b0}};
      row_zero_reg <= {ROWS{1'b1}};
    end else begin
      syndrome_reg <= syndrome_next;
      for (r = 0; r < ROWS; r = r + 1) begin
        row_zero_reg[r] <= ~|syndrome_next[r*Z+:Z];
      end
    end
  end

  assign row_zero = row_zero_reg;

endmodule
