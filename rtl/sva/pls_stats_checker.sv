// Interval, snapshot and saturation rules of the statistics unit.

`include "pls_defs.vh"

module pls_stats_checker #(
    parameter integer Z = 256
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    p2_valid_reg,
    input wire [            15:0] p2_hit_reg,
    input wire [            31:0] p2_last_count_reg,
    input wire [             4:0] p2_interval_shift_reg,
    input wire                    count_at_last_reg,
    input wire                    interval_last,
    input wire                    interval_empty,
    input wire [            31:0] count_next,
    input wire                    late_last,
    input wire                    late_empty,
    input wire [            31:0] count_reg,
    input wire [            15:0] count_low_reg,
    input wire                    count_low_full_reg,
    input wire [            31:0] sum_reg,
    input wire [            31:0] ber_sum_reg,
    input wire [            31:0] ber_sum_next,
    input wire [`PLS_FLIPS_W-1:0] min_reg,
    input wire [`PLS_FLIPS_W-1:0] max_reg,
    input wire [            31:0] sequence_reg,
    input wire [            15:0] sequence_low_reg,
    input wire                    sequence_low_full_reg,
    input wire [            31:0] snap_count_reg,
    input wire [            31:0] snap_sum_reg,
    input wire [`PLS_FLIPS_W-1:0] snap_min_reg,
    input wire [`PLS_FLIPS_W-1:0] snap_max_reg,
    input wire [            31:0] snap_mean_reg,
    input wire [            31:0] snap_ber_reg
);

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // RESET HISTORY
  // Bit k is rst_n as sampled k + 1 edges back.
  logic [3:0] rst_n_past;
  always @(posedge clk) rst_n_past <= {rst_n_past[2:0], rst_n};

  // Reference figures of a snapshot, by plain wide division
  function automatic [31:0] mean_of(input [31:0] sum, input [31:0] count);
    logic [63:0] quotient;
    quotient = ({32'd0, sum} << 8) / {32'd0, count};
    mean_of  = (quotient > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : quotient[31:0];
  endfunction

  function automatic [31:0] ber_of(input [31:0] sum, input [31:0] count);
    logic [95:0] quotient;
    quotient = ({64'd0, sum} << 32) / ({64'd0, count} * 96'd146 * 96'(Z));
    ber_of   = (quotient > 96'hFFFF_FFFF) ? 32'hFFFF_FFFF : quotient[31:0];
  endfunction

  // RUNNING INTERVAL
  a_count_in_interval :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) count_reg <= p2_last_count_reg);

  a_count_carry :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked)
      count_low_full_reg == (count_low_reg == 16'hFFFF));

  a_count_at_last :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked)
      count_at_last_reg == (count_reg == p2_last_count_reg));

  a_one_bin :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) p2_valid_reg |-> $onehot(
      p2_hit_reg
  ));

  a_min_max_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked)
      min_reg <= max_reg || (min_reg == {`PLS_FLIPS_W{1'b1}} && max_reg == '0));

  a_close_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked)
      interval_last |-> count_next == 32'd1 << p2_interval_shift_reg);

  // The sum saturates and never wraps. Each property with |=> names rst_n in its antecedent
  // as well, because the disable condition alone let an attempt that started on the last reset
  // edge run on into the first cycle after reset.
  a_sum_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked)
      rst_n && p2_valid_reg && !interval_empty |=> sum_reg >= $past(
      sum_reg
  ));

  a_sum_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) rst_n && !p2_valid_reg && !interval_empty |=> $stable(
      sum_reg
  ) && $stable(
      count_reg
  ));

  // The raw BER sum counts a 4 KiB codeword's weight once and a 2 KiB codeword's twice, so it
  // is never below the sum, and it saturates in the same way.
  a_ber_sum_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked)
      rst_n && p2_valid_reg && !interval_empty |=> ber_sum_reg >= $past(
      ber_sum_reg
  ));

  a_ber_sum_covers_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) ber_sum_reg >= sum_reg);

  a_ber_sum_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked)
      rst_n && !p2_valid_reg && !interval_empty |=> $stable(
      ber_sum_reg
  ));

  // SNAPSHOT
  a_sequence_carry :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked)
      sequence_low_full_reg == (sequence_low_reg == 16'hFFFF));

  a_sequence_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) rst_n && late_last |=> sequence_reg == $past(
      sequence_reg
  ) + 32'd1);

  a_snapshot_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) rst_n && !late_last |=> $stable(
      sequence_reg
  ) && $stable(
      snap_count_reg
  ) && $stable(
      snap_sum_reg
  ) && $stable(
      snap_min_reg
  ) && $stable(
      snap_max_reg
  ) && $stable(
      snap_mean_reg
  ) && $stable(
      snap_ber_reg
  ));

  // The late stage closes the interval that stage 3 closed four cycles earlier.
  a_late_last :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) rst_n && interval_last |-> ##4 late_last);

  a_late_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) rst_n && interval_empty |-> ##4 late_empty);

  a_snapshot_full :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) rst_n && &rst_n_past[3:0] && late_last |=> snap_count_reg == $past(
      p2_last_count_reg, 5
  ) + 32'd1 && snap_min_reg <= snap_max_reg);

  a_snapshot_figures :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) rst_n && &rst_n_past[3:0] && late_last |=>
      snap_mean_reg == mean_of(
      snap_sum_reg, snap_count_reg
  ) && snap_ber_reg == ber_of(
      $past(ber_sum_next, 5), snap_count_reg
  ));

  // COVER POINTS
  c_snapshot :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) late_last);

  // The snapshot taken holds a saturated sum.
  c_snapshot_saturated :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked)
      late_last && pls_stats.f4_sum_reg == 32'hFFFF_FFFF);

  // An interval that closes with 2 KiB and 4 KiB codewords in it
  reg interval_2k_seen;
  reg interval_4k_seen;

  always @(posedge clk) begin
    if (!rst_n || interval_empty) begin
      interval_2k_seen <= 1'b0;
      interval_4k_seen <= 1'b0;
    end else if (p2_valid_reg) begin
      if (pls_stats.p2_ber_weight_reg != {1'b0, pls_stats.p2_weight_reg}) interval_2k_seen <= 1'b1;
      else interval_4k_seen <= 1'b1;
    end
  end

  c_mixed_interval :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked)
      interval_last && interval_2k_seen && interval_4k_seen);

  c_ber_sum_saturated :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked)
      &rst_n_past[3:0] && late_last && pls_stats.f4_sum_reg != 32'hFFFF_FFFF && $past(
      ber_sum_next, 4
  ) == 32'hFFFF_FFFF);

  c_clear_meets_codeword :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) interval_empty && !interval_last &&
      p2_valid_reg);

  c_interval_meets_control_write :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !clocked) interval_last && pls_stats.ctl_wr_en);

endmodule

bind pls_stats pls_stats_checker #(
    .Z(Z)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .p2_valid_reg(p2_valid_reg),
    .p2_hit_reg(p2_hit_reg),
    .p2_last_count_reg(p2_last_count_reg),
    .p2_interval_shift_reg(p2_interval_shift_reg),
    .count_at_last_reg(count_at_last_reg),
    .interval_last(interval_last),
    .interval_empty(interval_empty),
    .count_next(count_next),
    .late_last(late_last),
    .late_empty(late_empty),
    .count_reg({count_high_reg, count_low_reg}),
    .count_low_reg(count_low_reg),
    .count_low_full_reg(count_low_full_reg),
    .sum_reg(sum_reg),
    .ber_sum_reg(ber_sum_reg),
    .ber_sum_next(ber_sum_next),
    .min_reg(min_reg),
    .max_reg(max_reg),
    .sequence_reg(sequence_value),
    .sequence_low_reg(sequence_low_reg),
    .sequence_low_full_reg(sequence_low_full_reg),
    .snap_count_reg(snap_count_reg),
    .snap_sum_reg(snap_sum_reg),
    .snap_min_reg(snap_min_reg),
    .snap_max_reg(snap_max_reg),
    .snap_mean_reg(snap_mean_reg),
    .snap_ber_reg(snap_ber_reg)
);
