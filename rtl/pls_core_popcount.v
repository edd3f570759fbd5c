// Pipelined population count of one layer's parity vector.

`include "pls_defs.vh"

module pls_core_popcount #(
    parameter integer Z = 256
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire [Z-1:0] in_bits,
    output wire         out_valid,
    output wire [  8:0] out_count
);

  localparam integer GROUPS = Z / 16;  // 16-bit groups in stage one
  localparam integer QUADS = (GROUPS + 3) / 4;  // sums of four groups in stage two

  reg     [         2:0] valid_reg;

  reg     [GROUPS*5-1:0] group_next;
  reg     [GROUPS*5-1:0] group_reg;
  reg     [ QUADS*7-1:0] quad_next;
  reg     [ QUADS*7-1:0] quad_reg;
  reg     [         8:0] total_next;
  reg     [         8:0] total_reg;

  integer                group;
  integer                bit_index;

  // STAGE ONE GROUPS OF 16
  always @* begin
    group_next = {GROUPS * 5{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
        group_next[group*5+:5] = group_next[group*5+:5] + {4'd0, in_bits[group*16+bit_index]};
      end
    end
  end

  // STAGE TWO GROUPS OF 64
  always @* begin
    quad_next = {QUADS * 7{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      quad_next[(group>>2)*7+:7] = quad_next[(group>>2)*7+:7] + {2'd0, group_reg[group*5+:5]};
    end
  end

  // STAGE THREE TOTAL
  always @* begin
    total_next = 9'd0;
    for (group = 0; group < QUADS; group = group + 1) begin
      total_next = total_next + {2'd0, quad_reg[group*7+:7]};
    end
  end

  always @(posedge clk) begin
    group_reg <= group_next;
    quad_reg  <= quad_next;
    total_reg <= total_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 3'd0;
    end else begin
      valid_reg <= {valid_reg[1:0], in_valid};
    end
  end

  assign out_valid = valid_reg[2];
  assign out_count = total_reg;

endmodule
