// Two-stage population count of a wide vector.

module pls_popcount #(
    parameter integer WIDTH = 256,
    parameter integer COUNT_W = $clog2(WIDTH + 1),
    parameter integer LATENCY = 2  // 2, or 3 with a second output register
) (
    input  wire               clk,
    input  wire [  WIDTH-1:0] in_bits,
    output wire [COUNT_W-1:0] out_count
);

  localparam integer GROUP_W = 32;
  localparam integer GROUPS = WIDTH / GROUP_W;
  localparam integer GROUP_COUNT_W = 6;
  localparam integer NODES = 2 * GROUPS - 1;

  // 32-bit count as a five-level adder tree
  function automatic [GROUP_COUNT_W-1:0] count32;
    input [GROUP_W-1:0] bits;
    reg [31:0] level1;
    reg [23:0] level2;
    reg [15:0] level3;
    reg [9:0] level4;
    integer i;
    begin
      for (i = 0; i < 16; i = i + 1) begin
        level1[2*i+:2] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      end
      for (i = 0; i < 8; i = i + 1) begin
        level2[3*i+:3] = {1'b0, level1[4*i+:2]} + {1'b0, level1[4*i+2+:2]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        level3[4*i+:4] = {1'b0, level2[6*i+:3]} + {1'b0, level2[6*i+3+:3]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        level4[5*i+:5] = {1'b0, level3[8*i+:4]} + {1'b0, level3[8*i+4+:4]};
      end
      count32 = {1'b0, level4[4:0]} + {1'b0, level4[9:5]};
    end
  endfunction

  // GROUP COUNTS
  reg [GROUP_COUNT_W*GROUPS-1:0] group_count_reg;

  integer group_index;
  always @(posedge clk) begin
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      group_count_reg[group_index*GROUP_COUNT_W+:GROUP_COUNT_W] <=
          count32(in_bits[group_index*GROUP_W+:GROUP_W]);
    end
  end

  // GROUP SUM
  // Heap-ordered adder tree: node n adds nodes 2n+1 and 2n+2, leaves are the group counts.
  wire [COUNT_W*NODES-1:0] node_sum;

  genvar node;
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_node
      if (node >= GROUPS - 1) begin : g_leaf
        assign node_sum[node*COUNT_W+:COUNT_W] = {
          {(COUNT_W - GROUP_COUNT_W) {1'b0}},
          group_count_reg[(node-GROUPS+1)*GROUP_COUNT_W+:GROUP_COUNT_W]
        };
      end else begin : g_add
        assign node_sum[node*COUNT_W+:COUNT_W] = node_sum[(2*node+1)*COUNT_W+:COUNT_W]
            + node_sum[(2*node+2)*COUNT_W+:COUNT_W];
      end
    end
  endgenerate

  reg [COUNT_W-1:0] sum_reg;

  always @(posedge clk) begin
    sum_reg <= node_sum[COUNT_W-1:0];
  end

  // OUTPUT
  generate
    if (LATENCY > 2) begin : g_late
      reg [COUNT_W-1:0] late_reg;

      always @(posedge clk) begin
        late_reg <= sum_reg;
      end

      assign out_count = late_reg;
    end else begin : g_early
      assign out_count = sum_reg;
    end
  endgenerate

endmodule
