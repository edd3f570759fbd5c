// Two-stage barrel rotator across the Z lanes of one circulant column.

`include "pls_defs.vh"

module pls_core_rotator #(
    parameter integer Z = 256,
    parameter integer WIDTH = 7,
    parameter integer RESTORE = 0  // 0 aligns a column to its layer, 1 undoes it
) (
    input  wire               clk,
    input  wire [Z*WIDTH-1:0] in_data,
    input  wire [        7:0] in_shift,
    output wire [Z*WIDTH-1:0] out_data
);

  localparam integer GROUPS = Z / 16;

  wire    [       15:0] coarse_select;
  wire    [       15:0] fine_select;

  reg     [Z*WIDTH-1:0] coarse_next;
  reg     [Z*WIDTH-1:0] coarse_reg;
  reg     [        3:0] fine_shift_reg;
  reg     [Z*WIDTH-1:0] fine_next;
  reg     [Z*WIDTH-1:0] fine_reg;

  integer               lane;
  integer               step;
  integer               coarse_source;
  integer               fine_source;

  assign coarse_select = 16'd1 << in_shift[7:4];
  assign fine_select   = 16'd1 << fine_shift_reg;

  // COARSE STAGE
  // Aligning takes lane j from lane (j + s) mod Z, restoring from (j - s) mod Z.
  always @* begin
    coarse_next = {Z * WIDTH{1'b0}};
    for (lane = 0; lane < Z; lane = lane + 1) begin
      for (step = 0; step < GROUPS; step = step + 1) begin
        if (RESTORE != 0) begin
          coarse_source = (lane - 16 * step) & (Z - 1);
        end else begin
          coarse_source = (lane + 16 * step) & (Z - 1);
        end
        coarse_next[lane*WIDTH+:WIDTH] = coarse_next[lane*WIDTH+:WIDTH]
            | (in_data[coarse_source*WIDTH+:WIDTH] & {WIDTH{coarse_select[step]}});
      end
    end
  end

  always @(posedge clk) begin
    coarse_reg     <= coarse_next;
    fine_shift_reg <= in_shift[3:0];
  end

  // FINE STAGE
  always @* begin
    fine_next = {Z * WIDTH{1'b0}};
    for (lane = 0; lane < Z; lane = lane + 1) begin
      for (step = 0; step < 16; step = step + 1) begin
        if (RESTORE != 0) begin
          fine_source = (lane - step) & (Z - 1);
        end else begin
          fine_source = (lane + step) & (Z - 1);
        end
        fine_next[lane*WIDTH+:WIDTH] = fine_next[lane*WIDTH+:WIDTH]
            | (coarse_reg[fine_source*WIDTH+:WIDTH] & {WIDTH{fine_select[step]}});
      end
    end
  end

  always @(posedge clk) begin
    fine_reg <= fine_next;
  end

  assign out_data = fine_reg;

endmodule
