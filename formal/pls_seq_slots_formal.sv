// Ownership and freeing proof of the codeword slots and soft-plane sets.

`include "pls_defs.vh"

module pls_seq_slots_formal (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   alloc_valid,
    input wire [`PLS_SLOT_W-1:0] alloc_slot,
    input wire                   accept_valid,
    input wire [`PLS_SLOT_W-1:0] accept_slot,
    input wire                   grant_valid,
    input wire [`PLS_SLOT_W-1:0] grant_slot,
    input wire                   grant_set,
    input wire                   result_valid,
    input wire [`PLS_SLOT_W-1:0] result_slot,
    input wire                   release_valid,
    input wire [`PLS_SLOT_W-1:0] release_slot
);

  localparam integer FLIGHT_W = 3;
  localparam [FLIGHT_W-1:0] FLIGHT_MAX = 3'd7;

  wire [    `PLS_SLOTS-1:0] free;
  wire [`PLS_SOFT_SETS-1:0] set_free;

  pls_seq_slots dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .free         (free),
      .set_free     (set_free),
      .alloc_valid  (alloc_valid),
      .alloc_slot   (alloc_slot),
      .accept_valid (accept_valid),
      .accept_slot  (accept_slot),
      .grant_valid  (grant_valid),
      .grant_slot   (grant_slot),
      .grant_set    (grant_set),
      .result_valid (result_valid),
      .result_slot  (result_slot),
      .release_valid(release_valid),
      .release_slot (release_slot)
  );

  // RESET AT START
  reg started_reg = 1'b0;
  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @* begin
    if (!started_reg) assume (!rst_n);
  end

  // SHADOW OWNERS
  reg [`PLS_SLOTS-1:0] owned_reg;  // taken and not yet released by its owner
  reg [`PLS_SLOTS-1:0][FLIGHT_W-1:0] flight_reg;  // accepted packets without a result
  reg [`PLS_SLOTS-1:0] drained_reg;  // released and drained in the cycle before
  reg [`PLS_SOFT_SETS-1:0] set_held_reg;
  reg [`PLS_SOFT_SETS-1:0][`PLS_SLOT_W-1:0] set_slot_reg;
  integer slot;
  integer set;

  always @(posedge clk) begin
    for (slot = 0; slot < `PLS_SLOTS; slot = slot + 1) begin
      drained_reg[slot] <= rst_n && !free[slot] && !owned_reg[slot]
          && flight_reg[slot] == 0 && !(accept_valid && accept_slot == slot);
    end

    if (!rst_n) begin
      owned_reg    <= {`PLS_SLOTS{1'b0}};
      set_held_reg <= {`PLS_SOFT_SETS{1'b0}};
      for (slot = 0; slot < `PLS_SLOTS; slot = slot + 1) begin
        flight_reg[slot] <= 0;
      end
    end else begin
      for (slot = 0; slot < `PLS_SLOTS; slot = slot + 1) begin
        if ((alloc_valid && alloc_slot == slot) || (grant_valid && grant_slot == slot)) begin
          owned_reg[slot] <= 1'b1;
        end else if (release_valid && release_slot == slot) begin
          owned_reg[slot] <= 1'b0;
        end
        flight_reg[slot] <= flight_reg[slot] + (accept_valid && accept_slot == slot)
            - (result_valid && result_slot == slot);
      end

      for (set = 0; set < `PLS_SOFT_SETS; set = set + 1) begin
        if (grant_valid && grant_set == set) begin
          set_held_reg[set] <= 1'b1;
          set_slot_reg[set] <= grant_slot;
        end else if (free[set_slot_reg[set]]) begin
          set_held_reg[set] <= 1'b0;
        end
      end
    end
  end

  // SEQUENCER RULES
  always @* begin
    if (rst_n) begin
      if (alloc_valid) assume (free[alloc_slot]);
      if (grant_valid) begin
        assume (free[grant_slot] && set_free[grant_set]);
        assume (!(alloc_valid && alloc_slot == grant_slot));
      end
      if (accept_valid) begin
        assume (!free[accept_slot] || (alloc_valid && alloc_slot == accept_slot));
        assume (flight_reg[accept_slot] != FLIGHT_MAX
            || (result_valid && result_slot == accept_slot));
      end
      if (result_valid) begin
        assume (flight_reg[result_slot] != 0 || (accept_valid && accept_slot == result_slot));
      end
      if (release_valid) begin
        assume (owned_reg[release_slot] || (!free[release_slot] && result_valid
            && result_slot == release_slot));
      end
    end
  end

  // PROPERTIES
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < `PLS_SLOTS; slot_index = slot_index + 1) begin : g_slot
      a_free_unowned :
      assert property (@(posedge clk) !(rst_n && free[slot_index]) || !owned_reg[slot_index]);

      a_free_drained :
      assert property (@(posedge clk) !(rst_n && free[slot_index]) || flight_reg[slot_index] == 0);

      a_drained_frees :
      assert property (@(posedge clk) !(rst_n && drained_reg[slot_index]) || free[slot_index]);
    end
  endgenerate

  a_set0_follows_slot :
  assert property (@(posedge clk)
      !rst_n || set_free[0] == (!set_held_reg[0] || free[set_slot_reg[0]]));

  a_set1_follows_slot :
  assert property (@(posedge clk)
      !rst_n || set_free[1] == (!set_held_reg[1] || free[set_slot_reg[1]]));

  a_set0_on_held_slot :
  assert property (@(posedge clk) !(rst_n && !set_free[0]) || !free[set_slot_reg[0]]);

  a_set1_on_held_slot :
  assert property (@(posedge clk) !(rst_n && !set_free[1]) || !free[set_slot_reg[1]]);

  a_sets_apart :
  assert property (@(posedge clk)
      !(rst_n && set_free == 2'b00) || set_slot_reg[0] != set_slot_reg[1]);

endmodule
