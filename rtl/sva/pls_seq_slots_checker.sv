// Ownership rules of the codeword slots and soft-plane sets.

`include "pls_defs.vh"

module pls_seq_slots_checker (
    input wire clk,
    input wire rst_n,
    input wire [`PLS_SLOTS-1:0] free,
    input wire [`PLS_SLOTS-1:0] pending,
    input wire [`PLS_SOFT_SETS-1:0] set_free,
    input wire [`PLS_SLOT_W-1:0] set_slot0,
    input wire [`PLS_SLOT_W-1:0] set_slot1,
    input wire [3*`PLS_SLOTS-1:0] flight,
    input wire alloc_valid,
    input wire [`PLS_SLOT_W-1:0] alloc_slot,
    input wire accept_valid,
    input wire [`PLS_SLOT_W-1:0] accept_slot,
    input wire grant_valid,
    input wire [`PLS_SLOT_W-1:0] grant_slot,
    input wire grant_set,
    input wire result_valid,
    input wire [`PLS_SLOT_W-1:0] result_slot,
    input wire release_valid,
    input wire [`PLS_SLOT_W-1:0] release_slot
);

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // RESET HISTORY
  // Bit k is rst_n as sampled k + 1 edges back. The disable condition reads rst_n as it is
  // after the edge, so at the edge that samples a one-cycle reset the reset has already ended,
  // and bit 0 keeps that edge disabled.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  // SHADOW OWNERS
  reg [`PLS_SLOTS-1:0] owned_reg;  // taken and not yet released
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= {`PLS_SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < `PLS_SLOTS; slot = slot + 1) begin
        if ((alloc_valid && alloc_slot == slot) || (grant_valid && grant_slot == slot)) begin
          owned_reg[slot] <= 1'b1;
        end else if (release_valid && release_slot == slot) begin
          owned_reg[slot] <= 1'b0;
        end
      end
    end
  end

  // TAKING
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) alloc_valid |-> free[alloc_slot]);

  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      grant_valid |-> free[grant_slot] && set_free[grant_set]
      && !(alloc_valid && alloc_slot == grant_slot));

  a_accept_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      accept_valid |-> !free[accept_slot] || (alloc_valid && alloc_slot == accept_slot));

  a_flight_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      accept_valid |-> flight[accept_slot*3+:3] != 3'd7);

  a_flight_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      result_valid |-> flight[result_slot*3+:3] != 3'd0 || (accept_valid && accept_slot == result_slot));

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) release_valid |-> !free[release_slot]);

  // At most two soft reads hold sets, and a set is paired with a held slot.
  a_set_pairs_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      (!set_free[0] |-> !free[set_slot0]) and (!set_free[1] |-> !free[set_slot1]));

  a_sets_on_distinct_slots :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) set_free == '0 |-> set_slot0 != set_slot1);

  // FREEING
  // Neither a slot nor its set frees while a packet written into the slot is unresolved.
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < `PLS_SLOTS; slot_index = slot_index + 1) begin : g_slot
      a_free_drained :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          rst_n && !free[slot_index] ##1 free[slot_index] |-> $past(
          flight[slot_index*3+:3] == 3'd0 || (result_valid && result_slot == slot_index
          && flight[slot_index*3+:3] == 3'd1)
      ));

      a_free_unowned :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          rst_n && free[slot_index] |-> !owned_reg[slot_index]);

      // A released slot with nothing in flight frees in the next cycle.
      a_drained_frees :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          rst_n && !free[slot_index] && !owned_reg[slot_index] && flight[slot_index*3+:3] == 3'd0
          && !(accept_valid && accept_slot == slot_index) |=> free[slot_index]);

      a_free_only_pending :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          rst_n && !free[slot_index] ##1 free[slot_index] |-> $past(
          pending[slot_index] || (release_valid && release_slot == slot_index)
      ));
    end
  endgenerate

  // Keep the held slot's bit in a wire, because Verilator folds a variable select inside $past to X.
  wire set0_slot_free = free[set_slot0];
  wire set1_slot_free = free[set_slot1];

  a_set0_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && !set_free[0] ##1 set_free[0] |-> $past(
      !set0_slot_free
  ) && free[$past(
      set_slot0
  )]);

  a_set0_frees_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !set_free[0] && !free[set_slot0] |=> !free[$past(
      set_slot0
  )] || set_free[0]);

  a_set1_frees_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !set_free[1] && !free[set_slot1] |=> !free[$past(
      set_slot1
  )] || set_free[1]);

  a_set1_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && !set_free[1] ##1 set_free[1] |-> $past(
      !set1_slot_free
  ) && free[$past(
      set_slot1
  )]);

  // COVER POINTS
  c_all_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) free == {`PLS_SLOTS{1'b0}});

endmodule

bind pls_seq_slots pls_seq_slots_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .free(free_reg),
    .pending(pending_reg),
    .set_free(set_free_reg),
    .set_slot0(set_slot_reg[0]),
    .set_slot1(set_slot_reg[1]),
    .flight({
      flight_reg[7],
      flight_reg[6],
      flight_reg[5],
      flight_reg[4],
      flight_reg[3],
      flight_reg[2],
      flight_reg[1],
      flight_reg[0]
    }),
    .alloc_valid(alloc_valid),
    .alloc_slot(alloc_slot),
    .accept_valid(accept_valid),
    .accept_slot(accept_slot),
    .grant_valid(grant_valid),
    .grant_slot(grant_slot),
    .grant_set(grant_set),
    .result_valid(result_valid),
    .result_slot(result_slot),
    .release_valid(release_valid),
    .release_slot(release_slot)
);
