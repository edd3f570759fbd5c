// Syndrome accumulator over one codeword, one circulant column per cycle, with its weight.

`include "pls_defs.vh"

module pls_synd_acc #(
    parameter integer Z = 256
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         in_valid,
    input  wire                         in_first,     // first column of a codeword
    input  wire                         in_fmt,       // codeword format, valid with in_first
    input  wire                         in_last,      // closes the codeword
    input  wire [`PLS_NIBBLE_HOT_W-1:0] in_col_low,   // one-hot low nibble of the column
    input  wire [`PLS_NIBBLE_HOT_W-1:0] in_col_high,  // one-hot high nibble
    input  wire [                Z-1:0] in_data,
    output reg                          out_valid,
    output reg  [    `PLS_WEIGHT_W-1:0] out_weight
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared table also carries the decoder schedule, which is not read here.
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EDGES = 4;  // largest column weight
  localparam integer ROW_W = 4;
  localparam integer SHIFT_W = 8;
  localparam integer FINE_W = 4;  // low shift bits, rotated in the second stage
  localparam integer ROW_COUNT_W = $clog2(Z + 1);
  localparam integer TOTAL_W = $clog2(`PLS_LAYERS * Z + 1);
  localparam integer NODES = 2 * `PLS_LAYERS - 1;
  localparam Z64 = (Z == 64) ? 1'b1 : 1'b0;

  // Barrel rotation, aligned[j] = bits[(j + amount) mod Z]
  function automatic [Z-1:0] rotate_right;
    input [Z-1:0] bits;
    input [SHIFT_W-1:0] amount;
    reg [Z-1:0] current;
    reg [Z-1:0] rotated;
    integer level;
    integer j;
    begin
      current = bits;
      for (level = 0; level < SHIFT_W; level = level + 1) begin
        for (j = 0; j < Z; j = j + 1) begin
          rotated[j] = current[(j+(1<<level))%Z];
        end
        if (amount[level]) begin
          current = rotated;
        end
      end
      rotate_right = current;
    end
  endfunction

  // STAGE 1: TABLE LOOKUP
  // The callers keep the column as two one-hot nibbles, so every table entry is selected by a
  // single AND gate. A decode of the binary index here was the latest path of both callers.
  // Both formats are looked up side by side, because the format of the first column arrives
  // with it, and stage 2 selects one from the codeword's format register.
  reg                         s1_valid_reg;
  reg                         s1_first_reg;
  reg                         s1_last_reg;
  reg                         s1_fmt_reg;
  reg     [            Z-1:0] s1_data_reg;
  reg     [  EDGES*ROW_W-1:0] s1_row_4k_reg;
  reg     [EDGES*SHIFT_W-1:0] s1_shift_4k_reg;
  reg     [        EDGES-1:0] s1_used_4k_reg;
  reg     [  EDGES*ROW_W-1:0] s1_row_2k_reg;
  reg     [EDGES*SHIFT_W-1:0] s1_shift_2k_reg;
  reg     [        EDGES-1:0] s1_used_2k_reg;
  reg     [  EDGES*ROW_W-1:0] row_lookup_4k;
  reg     [EDGES*SHIFT_W-1:0] shift_lookup_4k;
  reg     [        EDGES-1:0] used_lookup_4k;
  reg     [  EDGES*ROW_W-1:0] row_lookup_2k;
  reg     [EDGES*SHIFT_W-1:0] shift_lookup_2k;
  reg     [        EDGES-1:0] used_lookup_2k;
  reg                         col_hit;
  reg                         col_hit_2k;

  integer                     edge_index;
  integer                     col_index;
  always @(*) begin
    row_lookup_4k   = {(EDGES * ROW_W) {1'b0}};
    shift_lookup_4k = {(EDGES * SHIFT_W) {1'b0}};
    used_lookup_4k  = {EDGES{1'b0}};
    for (col_index = 0; col_index < `PLS_COLS; col_index = col_index + 1) begin
      col_hit = in_col_high[col_index[7:4]] && in_col_low[col_index[3:0]];
      for (edge_index = 0; edge_index < EDGES; edge_index = edge_index + 1) begin
        if (col_hit) begin
          row_lookup_4k[edge_index*ROW_W+:ROW_W] = row_lookup_4k[edge_index*ROW_W+:ROW_W] |
              pls_col_row(col_index[7:0], edge_index[1:0]);
          shift_lookup_4k[edge_index*SHIFT_W+:SHIFT_W] =
              shift_lookup_4k[edge_index*SHIFT_W+:SHIFT_W] |
              pls_col_shift(col_index[7:0], edge_index[1:0], Z64);
          used_lookup_4k[edge_index] = used_lookup_4k[edge_index] |
              (edge_index[2:0] < pls_col_weight(col_index[7:0]));
        end
      end
    end
  end

  always @(*) begin
    row_lookup_2k   = {(EDGES * ROW_W) {1'b0}};
    shift_lookup_2k = {(EDGES * SHIFT_W) {1'b0}};
    used_lookup_2k  = {EDGES{1'b0}};
    for (col_index = 0; col_index < `PLS_COLS_2K; col_index = col_index + 1) begin
      col_hit_2k = in_col_high[col_index[7:4]] && in_col_low[col_index[3:0]];
      for (edge_index = 0; edge_index < EDGES; edge_index = edge_index + 1) begin
        if (col_hit_2k) begin
          row_lookup_2k[edge_index*ROW_W+:ROW_W] = row_lookup_2k[edge_index*ROW_W+:ROW_W] |
              pls_col_row_2k(col_index[7:0], edge_index[1:0]);
          shift_lookup_2k[edge_index*SHIFT_W+:SHIFT_W] =
              shift_lookup_2k[edge_index*SHIFT_W+:SHIFT_W] |
              pls_col_shift_2k(col_index[7:0], edge_index[1:0], Z64);
          used_lookup_2k[edge_index] = used_lookup_2k[edge_index] |
              (edge_index[2:0] < pls_col_weight_2k(col_index[7:0]));
        end
      end
    end
  end

  always @(posedge clk) begin
    s1_data_reg     <= in_data;
    s1_row_4k_reg   <= row_lookup_4k;
    s1_shift_4k_reg <= shift_lookup_4k;
    s1_used_4k_reg  <= used_lookup_4k;
    s1_row_2k_reg   <= row_lookup_2k;
    s1_shift_2k_reg <= shift_lookup_2k;
    s1_used_2k_reg  <= used_lookup_2k;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_first_reg <= 1'b0;
      s1_last_reg  <= 1'b0;
      s1_fmt_reg   <= `PLS_FMT_4K;
    end else begin
      s1_valid_reg <= in_valid;
      s1_first_reg <= in_first;
      s1_last_reg  <= in_last;
      if (in_valid && in_first) begin
        s1_fmt_reg <= in_fmt;
      end
    end
  end

  // FORMAT SELECT
  // The select adds one mux level in front of the coarse rotation, which is still shorter than
  // the fine rotation and accumulation of stage 3.
  wire    [      EDGES*ROW_W-1:0] s1_row = s1_fmt_reg ? s1_row_2k_reg : s1_row_4k_reg;
  wire    [    EDGES*SHIFT_W-1:0] s1_shift = s1_fmt_reg ? s1_shift_2k_reg : s1_shift_4k_reg;
  wire    [            EDGES-1:0] s1_used = s1_fmt_reg ? s1_used_2k_reg : s1_used_4k_reg;

  // STAGE 2: COARSE ROTATION AND ROW DECODE
  reg                             s2_valid_reg;
  reg                             s2_first_reg;
  reg                             s2_last_reg;
  reg     [          EDGES*Z-1:0] s2_coarse_reg;
  reg     [     EDGES*FINE_W-1:0] s2_fine_reg;
  reg     [EDGES*`PLS_LAYERS-1:0] s2_row_hit_reg;

  integer                         row_index;
  always @(posedge clk) begin
    for (edge_index = 0; edge_index < EDGES; edge_index = edge_index + 1) begin
      s2_coarse_reg[edge_index*Z+:Z] <= rotate_right(
          s1_data_reg, {s1_shift[edge_index*SHIFT_W+FINE_W+:SHIFT_W-FINE_W], {FINE_W{1'b0}}}
      );
      s2_fine_reg[edge_index*FINE_W+:FINE_W] <= s1_shift[edge_index*SHIFT_W+:FINE_W];
      for (row_index = 0; row_index < `PLS_LAYERS; row_index = row_index + 1) begin
        s2_row_hit_reg[edge_index*`PLS_LAYERS+row_index] <= s1_used[edge_index]
            && s1_row[edge_index*ROW_W+:ROW_W] == row_index[ROW_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_first_reg <= 1'b0;
      s2_last_reg  <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_first_reg <= s1_first_reg;
      s2_last_reg  <= s1_last_reg;
    end
  end

  // STAGE 3: FINE ROTATION AND ACCUMULATION
  // The first column loads the rows instead of adding to them, so codewords can follow
  // back to back while the count stages still read the previous syndrome.
  reg [      EDGES*Z-1:0] aligned;
  reg [`PLS_LAYERS*Z-1:0] contribution;
  reg [`PLS_LAYERS*Z-1:0] syndrome_reg;
  reg                     acc_done_reg;

  always @(*) begin
    for (edge_index = 0; edge_index < EDGES; edge_index = edge_index + 1) begin
      aligned[edge_index*Z+:Z] = rotate_right(
        s2_coarse_reg[edge_index*Z+:Z],
        {
          {(SHIFT_W - FINE_W) {1'b0}}, s2_fine_reg[edge_index*FINE_W+:FINE_W]
        }
      );
    end
    contribution = {(`PLS_LAYERS * Z) {1'b0}};
    for (row_index = 0; row_index < `PLS_LAYERS; row_index = row_index + 1) begin
      for (edge_index = 0; edge_index < EDGES; edge_index = edge_index + 1) begin
        if (s2_row_hit_reg[edge_index*`PLS_LAYERS+row_index]) begin
          contribution[row_index*Z+:Z] = contribution[row_index*Z+:Z] ^ aligned[edge_index*Z+:Z];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      if (s2_first_reg) begin
        syndrome_reg <= contribution;
      end else begin
        syndrome_reg <= syndrome_reg ^ contribution;
      end
    end
  end

  // STAGES 4 TO 6: WEIGHT
  wire [ROW_COUNT_W*`PLS_LAYERS-1:0] row_count;
  wire [          TOTAL_W*NODES-1:0] node_sum;
  reg                                count1_done_reg;
  reg                                count2_done_reg;

  genvar row;
  generate
    for (row = 0; row < `PLS_LAYERS; row = row + 1) begin : g_row
      pls_popcount #(
          .WIDTH(Z)
      ) u_row_count (
          .clk(clk),
          .in_bits(syndrome_reg[row*Z+:Z]),
          .out_count(row_count[row*ROW_COUNT_W+:ROW_COUNT_W])
      );
    end
  endgenerate

  genvar node;
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_node
      if (node >= `PLS_LAYERS - 1) begin : g_leaf
        assign node_sum[node*TOTAL_W+:TOTAL_W] = {
          {(TOTAL_W - ROW_COUNT_W) {1'b0}}, row_count[(node-`PLS_LAYERS+1)*ROW_COUNT_W+:ROW_COUNT_W]
        };
      end else begin : g_add
        assign node_sum[node*TOTAL_W+:TOTAL_W] = node_sum[(2*node+1)*TOTAL_W+:TOTAL_W]
            + node_sum[(2*node+2)*TOTAL_W+:TOTAL_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    out_weight <= {{(`PLS_WEIGHT_W - TOTAL_W) {1'b0}}, node_sum[TOTAL_W-1:0]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_done_reg <= 1'b0;
      count1_done_reg <= 1'b0;
      count2_done_reg <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      acc_done_reg <= s2_valid_reg && s2_last_reg;
      count1_done_reg <= acc_done_reg;
      count2_done_reg <= count1_done_reg;
      out_valid <= count2_done_reg;
    end
  end

endmodule
