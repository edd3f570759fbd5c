// Column input rules of the syndrome accumulator.

`include "pls_defs.vh"

module pls_synd_acc_checker (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         in_valid,
    input wire                         in_first,
    input wire                         in_fmt,
    input wire [`PLS_NIBBLE_HOT_W-1:0] in_col_low,
    input wire [`PLS_NIBBLE_HOT_W-1:0] in_col_high
);

  // RESET HISTORY
  // The edge that ends a reset cycle is disabled by the reset sampled before it, because
  // the simulator reads the disable condition after the edge.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  // COLUMN NIBBLES
  // Exactly one table entry is selected, so a column outside the code adds nothing.
  reg     [3:0] low_index;
  reg     [3:0] high_index;
  integer       bit_index;

  always @(*) begin
    low_index  = 4'd0;
    high_index = 4'd0;
    for (bit_index = 0; bit_index < `PLS_NIBBLE_HOT_W; bit_index = bit_index + 1) begin
      if (in_col_low[bit_index]) begin
        low_index = bit_index[3:0];
      end
      if (in_col_high[bit_index]) begin
        high_index = bit_index[3:0];
      end
    end
  end

  a_low_one_hot :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) in_valid |-> $onehot(
      in_col_low
  ));

  a_high_one_hot :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) in_valid |-> $onehot(
      in_col_high
  ));

  a_col_in_code :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) in_valid |-> {high_index, low_index} < `PLS_COLS);

  // FORMAT
  // The format is taken with the first column and holds for the codeword, so a 2 KiB codeword
  // must stay inside its 73 columns.
  reg fmt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fmt_reg <= `PLS_FMT_4K;
    end else if (in_valid && in_first) begin
      fmt_reg <= in_fmt;
    end
  end

  wire codeword_fmt = in_first ? in_fmt : fmt_reg;

  a_fmt_known :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) in_valid && in_first |-> !$isunknown(
      in_fmt
  ));

  a_col_in_2k_code :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   in_valid && codeword_fmt == `PLS_FMT_2K |-> {high_index, low_index} < `PLS_COLS_2K);

endmodule

bind pls_synd_acc pls_synd_acc_checker u_col_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_first(in_first),
    .in_fmt(in_fmt),
    .in_col_low(in_col_low),
    .in_col_high(in_col_high)
);
