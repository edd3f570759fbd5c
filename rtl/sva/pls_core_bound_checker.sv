// Saturation bound of the 7-bit APP and variable-to-check values.

module pls_core_bound_checker #(
    parameter integer Z = 256
) (
    input wire           clk,
    input wire           rst_n,
    input wire [7*Z-1:0] values_a,
    input wire [7*Z-1:0] values_b
);

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // RESET HISTORY
  // Bit k is rst_n as sampled k + 1 edges back.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  function automatic bit any_wrapped(input logic [7*Z-1:0] values);
    any_wrapped = 1'b0;
    for (int lane = 0; lane < Z; lane++) begin
      if (values[lane*7+:7] == 7'b1000000) begin
        any_wrapped = 1'b1;
      end
    end
  endfunction

  // -64 is outside the symmetric range and is never produced. The first sample is skipped
  // because these registers start from random state.
  a_values_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) 1'b1 |=> !any_wrapped(
      values_a
  ) && !any_wrapped(
      values_b
  ));

  // COVER POINTS
  function automatic bit any_arrived(input logic [7*Z-1:0] values, input logic [7*Z-1:0] previous,
                                     input logic [6:0] rail);
    any_arrived = 1'b0;
    for (int lane = 0; lane < Z; lane++) begin
      if (values[lane*7+:7] == rail && previous[lane*7+:7] != rail) begin
        any_arrived = 1'b1;
      end
    end
  endfunction

  // A value counts when it reaches the rail, so a random start state does not hit these.
  c_rail_high :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n_past[0] && (any_arrived(
      values_a, $past(values_a), 7'd63
  ) || any_arrived(
      values_b, $past(values_b), 7'd63
  )));
  c_rail_low :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n_past[0] && (any_arrived(
      values_a, $past(values_a), -7'sd63
  ) || any_arrived(
      values_b, $past(values_b), -7'sd63
  )));

endmodule

bind pls_core_phase1 pls_core_bound_checker #(
    .Z(Z)
) u_q_checker (
    .clk(clk),
    .rst_n(1'b1),
    .values_a(q_a_reg),
    .values_b(q_b_reg)
);

bind pls_core_phase2 pls_core_bound_checker #(
    .Z(Z)
) u_app_checker (
    .clk(clk),
    .rst_n(rst_n),
    .values_a(app_a_reg),
    .values_b(app_b_reg)
);
