`include "pls_defs.vh"

module pls_encoder_fold_miter (
    input wire                  clk,
    input wire                  in_valid,
    input wire [`PLS_COL_W-1:0] in_col,
    input wire                  in_last,
    input wire                  in_fmt,
    input wire                  in_framing,
    input wire [          63:0] in_data
);

  // Reset in the first cycle only; the unreset registers of both copies start from zero.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  wire        original_valid;
  wire        original_last;
  wire        original_fmt;
  wire        original_framing;
  wire [63:0] original_data;
  wire        mutant_valid;
  wire        mutant_last;
  wire        mutant_fmt;
  wire        mutant_framing;
  wire [63:0] mutant_data;

  pls_encoder_fold #(
      .Z(64)
  ) original (
      .clk(clk),
      .rst_n(started),
      .in_valid(in_valid),
      .in_col(in_col),
      .in_last(in_last),
      .in_fmt(in_fmt),
      .in_framing(in_framing),
      .in_data(in_data),
      .out_valid(original_valid),
      .out_data(original_data),
      .out_last(original_last),
      .out_fmt(original_fmt),
      .out_framing(original_framing)
  );

  pls_encoder_fold_mutant #(
      .Z(64)
  ) mutant (
      .clk(clk),
      .rst_n(started),
      .in_valid(in_valid),
      .in_col(in_col),
      .in_last(in_last),
      .in_fmt(in_fmt),
      .in_framing(in_framing),
      .in_data(in_data),
      .out_valid(mutant_valid),
      .out_data(mutant_data),
      .out_last(mutant_last),
      .out_fmt(mutant_fmt),
      .out_framing(mutant_framing)
  );

  always @(posedge clk) begin
    if (started) begin
      assert ({original_valid, original_last, original_fmt, original_framing} ==
              {mutant_valid, mutant_last, mutant_fmt, mutant_framing});
      assert (original_data == mutant_data);
    end
  end

endmodule
