// Access rules of the rebuild accumulator.

`include "pls_defs.vh"

module pls_rebuild_acc_checker (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  start,
    input wire                  start_fmt,
    input wire                  xor_en,
    input wire [`PLS_COL_W-1:0] xor_col,
    input wire                  rd_en,
    input wire [`PLS_COL_W-1:0] rd_col
);

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // RESET HISTORY
  // Bit k is rst_n as sampled k + 1 edges back.
  logic [1:0] rst_n_past;
  always @(posedge clk) rst_n_past <= {rst_n_past[0], rst_n};

  default clocking cb @(posedge clk);
  endclocking

  a_one_access :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) !(xor_en && rd_en));

  a_xor_col_in_range :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) xor_en |-> xor_col < `PLS_COLS);

  a_rd_col_in_range :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rd_en |-> rd_col < `PLS_COLS);

  // A 2 KiB codeword lies in the first 73 columns.
  reg fmt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fmt_reg <= `PLS_FMT_4K;
    end else if (start) begin
      fmt_reg <= start_fmt;
    end
  end

  a_xor_col_in_2k :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) xor_en && fmt_reg == `PLS_FMT_2K |-> xor_col < `PLS_COLS_2K);

  a_rd_col_in_2k :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rd_en && fmt_reg == `PLS_FMT_2K |-> rd_col < `PLS_COLS_2K);

  // The old column is read in the cycle after a request and the sum written one cycle later,
  // so requests less than three cycles apart must name different columns.
  a_xor_new_col :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n_past[0] && xor_en && $past(
      xor_en
  ) |-> xor_col != $past(
      xor_col
  ));

  a_xor_new_col_2 :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) &rst_n_past[1:0] && xor_en && $past(
      xor_en, 2
  ) |-> xor_col != $past(
      xor_col, 2
  ));

  // A read samples the unwritten mask one cycle late, which is exact only while no sum is
  // written in the cycle of its request.
  a_read_apart_from_write :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) &rst_n_past[1:0] && rd_en |-> !$past(
      xor_en, 2
  ));

  a_start_alone :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) &rst_n_past[1:0] && start |-> !xor_en && !$past(
      xor_en
  ) && !$past(
      xor_en, 2
  ) && !rd_en);

  // COVER POINTS
  reg [`PLS_COLS-1:0] cover_written_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      cover_written_reg <= {`PLS_COLS{1'b0}};
    end else if (xor_en) begin
      cover_written_reg[xor_col] <= 1'b1;
    end
  end

  c_read_unwritten_column :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rd_en && !start && !cover_written_reg[rd_col]);

endmodule

bind pls_rebuild_acc pls_rebuild_acc_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .start_fmt(start_fmt),
    .xor_en(xor_en),
    .xor_col(xor_col),
    .rd_en(rd_en),
    .rd_col(rd_col)
);
