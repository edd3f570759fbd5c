// Interval, snapshot and saturation rules of the statistics unit.

`include "pls_defs.vh"

module pls_stats_checker (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    p2_valid_reg,
    input wire [            15:0] p2_hit_reg,
    input wire [            31:0] p2_last_count_reg,
    input wire                    count_at_last_reg,
    input wire                    interval_last,
    input wire                    interval_empty,
    input wire [            31:0] count_reg,
    input wire [            15:0] count_low_reg,
    input wire                    count_low_full_reg,
    input wire [            31:0] sum_reg,
    input wire [`PLS_FLIPS_W-1:0] min_reg,
    input wire [`PLS_FLIPS_W-1:0] max_reg,
    input wire [            31:0] sequence_reg,
    input wire [            15:0] sequence_low_reg,
    input wire                    sequence_low_full_reg,
    input wire [            31:0] snap_count_reg,
    input wire [            31:0] snap_sum_reg,
    input wire [`PLS_FLIPS_W-1:0] snap_min_reg,
    input wire [`PLS_FLIPS_W-1:0] snap_max_reg
);

  // RUNNING INTERVAL
  a_count_in_interval :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= p2_last_count_reg);

  a_count_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_low_full_reg == (count_low_reg == 16'hFFFF));

  a_count_at_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_at_last_reg == (count_reg == p2_last_count_reg));

  a_one_bin :
  assert property (@(posedge clk) disable iff (!rst_n) p2_valid_reg |-> $onehot(p2_hit_reg));

  a_min_max_order :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg != 32'd0 |-> min_reg <= max_reg);

  // The sum saturates and never wraps. Each property with |=> names rst_n in its antecedent
  // as well, because the disable condition alone let an attempt that started on the last reset
  // edge run on into the first cycle after reset.
  a_sum_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && p2_valid_reg && !interval_empty |=> sum_reg >= $past(
      sum_reg
  ));

  a_sum_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !p2_valid_reg && !interval_empty |=> $stable(
      sum_reg
  ) && $stable(
      count_reg
  ));

  // SNAPSHOT
  a_sequence_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
      sequence_low_full_reg == (sequence_low_reg == 16'hFFFF));

  a_sequence_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && interval_last |=> sequence_reg == $past(
      sequence_reg
  ) + 32'd1);

  a_snapshot_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !interval_last |=> $stable(
      sequence_reg
  ) && $stable(
      snap_count_reg
  ) && $stable(
      snap_sum_reg
  ) && $stable(
      snap_min_reg
  ) && $stable(
      snap_max_reg
  ));

  a_snapshot_full :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && interval_last |=> snap_count_reg == $past(
      p2_last_count_reg
  ) + 32'd1 && snap_min_reg <= snap_max_reg);

  c_snapshot :
  cover property (@(posedge clk) disable iff (!rst_n) interval_last);

  c_clear_meets_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) interval_empty && !interval_last &&
      p2_valid_reg);

endmodule

bind pls_stats pls_stats_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .p2_valid_reg(p2_valid_reg),
    .p2_hit_reg(p2_hit_reg),
    .p2_last_count_reg(p2_last_count_reg),
    .count_at_last_reg(count_at_last_reg),
    .interval_last(interval_last),
    .interval_empty(interval_empty),
    .count_reg({count_high_reg, count_low_reg}),
    .count_low_reg(count_low_reg),
    .count_low_full_reg(count_low_full_reg),
    .sum_reg(sum_reg),
    .min_reg(min_reg),
    .max_reg(max_reg),
    .sequence_reg(sequence_value),
    .sequence_low_reg(sequence_low_reg),
    .sequence_low_full_reg(sequence_low_full_reg),
    .snap_count_reg(snap_count_reg),
    .snap_sum_reg(snap_sum_reg),
    .snap_min_reg(snap_min_reg),
    .snap_max_reg(snap_max_reg)
);
