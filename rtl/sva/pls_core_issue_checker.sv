// Hazard and cadence rules of the phase-1 schedule sequencer.

`include "pls_defs.vh"

module pls_core_issue_checker #(
    parameter integer SCHED_LEN    = 280,
    parameter integer SCHED_LEN_2K = 140
) (
    input wire        clk,
    input wire        rst_n,
    input wire        start,
    input wire        kill,
    input wire        issue,
    input wire        stall,
    input wire        hazard_stall,
    input wire        hazard_a_reg,
    input wire        hazard_b_reg,
    input wire        active_reg,
    input wire        fmt_reg,
    input wire        fetch_last_reg,
    input wire [ 8:0] fetch_index_reg,
    input wire        entry_end,
    input wire        entry_valid_reg,
    input wire        ch_rd_en,
    input wire [ 5:0] iter_reg,
    input wire [ 8:0] entry_index_reg,
    input wire        entry_valid_a,
    input wire        entry_valid_b,
    input wire [ 6:0] entry_addr_a,
    input wire [ 6:0] entry_addr_b,
    input wire [72:0] pending_a_reg,
    input wire [72:0] pending_b_reg,
    input wire [72:0] clear_a_reg,
    input wire [72:0] clear_b_reg
);

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // RESET HISTORY
  // Bit k is rst_n as sampled k + 1 edges back.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  // HAZARD
  a_no_pending_read_a :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      issue && entry_valid_a |-> !pending_a_reg[entry_addr_a] || clear_a_reg[entry_addr_a]);

  a_no_pending_read_b :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      issue && entry_valid_b |-> !pending_b_reg[entry_addr_b] || clear_b_reg[entry_addr_b]);

  // The registered decision must equal the rule applied to this cycle's mask and write-back.
  a_hazard_rule_a :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      active_reg && entry_valid_reg |-> hazard_a_reg == (entry_valid_a && pending_a_reg[entry_addr_a]
      && !clear_a_reg[entry_addr_a]));

  a_hazard_rule_b :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      active_reg && entry_valid_reg |-> hazard_b_reg == (entry_valid_b && pending_b_reg[entry_addr_b]
      && !clear_b_reg[entry_addr_b]));

  a_hazard_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) !$isunknown(
      {hazard_a_reg, hazard_b_reg}
  ));

  a_stall_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      hazard_stall |-> (entry_valid_a && pending_a_reg[entry_addr_a])
      || (entry_valid_b && pending_b_reg[entry_addr_b]));

  a_stall_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) hazard_stall == stall);

  a_clear_one_column :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) $onehot0(
      clear_a_reg
  ) && $onehot0(
      clear_b_reg
  ));

  a_write_back_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n_past[0] && clear_a_reg != 73'd0 && !$past(
      kill
  ) |-> (clear_a_reg & ~pending_a_reg) == 73'd0);

  a_write_back_pending_b :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n_past[0] && clear_b_reg != 73'd0 && !$past(
      kill
  ) |-> (clear_b_reg & ~pending_b_reg) == 73'd0);

  // With the table's order the write-back always lands before the next layer reads a shared
  // column, so this cover is expected to stay unhit.
  c_hazard_stall :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) hazard_stall);

  a_channel_first_iteration :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) ch_rd_en |-> iter_reg == 6'd1);

  // 2 KIB COLUMNS
  // A 2 KiB decode issues columns 0 to 72 only. They keep their 4 KiB bank addresses, which are
  // the lowest of each bank because addresses follow the column order.
  `include "pls_code_table.vh"

  function automatic int bank_limit(input bit bank);
    int limit;
    limit = 0;
    for (int col = 0; col < `PLS_COLS_2K; col++) begin
      if (pls_col_bank(8'(col)) == bank && int'(pls_col_addr(8'(col))) + 1 > limit) begin
        limit = int'(pls_col_addr(8'(col))) + 1;
      end
    end
    return limit;
  endfunction

  localparam int LimitA = bank_limit(1'b0);
  localparam int LimitB = bank_limit(1'b1);

  a_2k_columns_a :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      issue && fmt_reg && entry_valid_a |-> int'(entry_addr_a) < LimitA);

  a_2k_columns_b :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      issue && fmt_reg && entry_valid_b |-> int'(entry_addr_b) < LimitB);

  // SCHEDULE END
  // The end flags stand in for index compares, so they must agree with the format's length.
  wire [8:0] last_index = fmt_reg ? 9'(SCHED_LEN_2K - 1) : 9'(SCHED_LEN - 1);

  a_fetch_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      active_reg |-> fetch_last_reg == (fetch_index_reg == last_index));

  a_entry_end_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      active_reg && entry_valid_reg |-> entry_end == (entry_index_reg == last_index));

  a_index_in_schedule :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      active_reg |-> fetch_index_reg <= last_index && (!entry_valid_reg || entry_index_reg <= last_index));

  c_stall_2k :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) hazard_stall && fmt_reg);

  // An iteration without stalls takes exactly the schedule length of the format.
  integer iter_cycles;
  integer iter_stalls;
  reg     iter_seen;

  always @(posedge clk) begin
    if (!rst_n || start || kill) begin
      iter_seen   <= 1'b0;
      iter_cycles <= 0;
      iter_stalls <= 0;
    end else if (issue && entry_index_reg == 9'd0) begin
      iter_seen   <= 1'b1;
      iter_cycles <= 1;
      iter_stalls <= 0;
    end else begin
      iter_cycles <= iter_cycles + 1;
      iter_stalls <= iter_stalls + (stall ? 1 : 0);
    end
  end

  a_iteration_cadence :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      issue && entry_index_reg == 9'd0 && iter_seen
      |-> iter_cycles == (fmt_reg ? SCHED_LEN_2K : SCHED_LEN) + iter_stalls);

endmodule

bind pls_core_issue pls_core_issue_checker #(
    .SCHED_LEN(PLS_SCHED_LEN),
    .SCHED_LEN_2K(PLS_SCHED_LEN_2K)
) u_issue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .kill(kill),
    .issue(issue),
    .stall(stall),
    .hazard_stall(hazard_stall),
    .hazard_a_reg(hazard_a_reg),
    .hazard_b_reg(hazard_b_reg),
    .active_reg(active_reg),
    .fmt_reg(fmt_reg),
    .fetch_last_reg(fetch_last_reg),
    .fetch_index_reg(fetch_index_reg),
    .entry_end(entry_end),
    .entry_valid_reg(entry_valid_reg),
    .ch_rd_en(ch_rd_en),
    .iter_reg(iter_reg),
    .entry_index_reg(entry_index_reg),
    .entry_valid_a(entry_valid_a),
    .entry_valid_b(entry_valid_b),
    .entry_addr_a(entry_addr_a),
    .entry_addr_b(entry_addr_b),
    .pending_a_reg(pending_a_reg),
    .pending_b_reg(pending_b_reg),
    .clear_a_reg(clear_a_reg),
    .clear_b_reg(clear_b_reg)
);
