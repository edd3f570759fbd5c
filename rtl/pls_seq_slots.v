// Codeword slot and soft-plane set allocator of the recovery sequencer.

`include "pls_defs.vh"

module pls_seq_slots (
    input  wire                      clk,
    input  wire                      rst_n,
    output wire [    `PLS_SLOTS-1:0] free,
    output wire [`PLS_SOFT_SETS-1:0] set_free,

    // HEADER LOOKUP
    input wire                   alloc_valid,   // hard sense 0 takes a slot
    input wire [`PLS_SLOT_W-1:0] alloc_slot,
    input wire                   accept_valid,  // any accepted packet
    input wire [`PLS_SLOT_W-1:0] accept_slot,

    // SEQUENCER
    input wire                   grant_valid,    // soft read reserves a slot and a set
    input wire [`PLS_SLOT_W-1:0] grant_slot,
    input wire                   grant_set,
    input wire                   result_valid,   // a packet result was taken
    input wire [`PLS_SLOT_W-1:0] result_slot,
    input wire                   release_valid,
    input wire [`PLS_SLOT_W-1:0] release_slot
);

  localparam integer FLIGHT_W = 3;  // accepted packets whose result is not taken yet

  reg [`PLS_SLOTS-1:0] free_reg;
  reg [`PLS_SLOTS-1:0] pending_reg;  // owner is done, waiting for packets in flight
  reg [`PLS_SOFT_SETS-1:0] set_free_reg;
  reg [`PLS_SLOT_W-1:0] set_slot_reg[0:`PLS_SOFT_SETS-1];
  reg [FLIGHT_W-1:0] flight_reg[0:`PLS_SLOTS-1];

  wire [`PLS_SLOTS-1:0] frees;

  assign free     = free_reg;
  assign set_free = set_free_reg;

  // SLOTS
  // A released slot stays held while a packet written into it has not reported its result.
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < `PLS_SLOTS; slot_index = slot_index + 1) begin : g_slot
      wire take = (alloc_valid && alloc_slot == slot_index)
          || (grant_valid && grant_slot == slot_index);
      wire up = accept_valid && accept_slot == slot_index;
      wire down = result_valid && result_slot == slot_index;
      wire [FLIGHT_W-1:0] flight_next = flight_reg[slot_index] + {{(FLIGHT_W - 1) {1'b0}}, up}
          - {{(FLIGHT_W - 1) {1'b0}}, down};
      wire pending_next = pending_reg[slot_index] || (release_valid && release_slot == slot_index);

      assign frees[slot_index] = !free_reg[slot_index] && pending_next
          && flight_next == {FLIGHT_W{1'b0}};

      always @(posedge clk) begin
        if (!rst_n) begin
          free_reg[slot_index]    <= 1'b1;
          pending_reg[slot_index] <= 1'b0;
          flight_reg[slot_index]  <= {FLIGHT_W{1'b0}};
        end else begin
          flight_reg[slot_index] <= flight_next;
          if (take) begin
            free_reg[slot_index]    <= 1'b0;
            pending_reg[slot_index] <= 1'b0;
          end else if (frees[slot_index]) begin
            free_reg[slot_index]    <= 1'b1;
            pending_reg[slot_index] <= 1'b0;
          end else begin
            pending_reg[slot_index] <= pending_next;
          end
        end
      end
    end
  endgenerate

  // SOFT-PLANE SETS
  // A set is paired with the slot of its read and frees with it.
  genvar set_index;
  generate
    for (set_index = 0; set_index < `PLS_SOFT_SETS; set_index = set_index + 1) begin : g_set
      always @(posedge clk) begin
        if (!rst_n) begin
          set_free_reg[set_index] <= 1'b1;
          set_slot_reg[set_index] <= {`PLS_SLOT_W{1'b0}};
        end else if (grant_valid && grant_set == set_index) begin
          set_free_reg[set_index] <= 1'b0;
          set_slot_reg[set_index] <= grant_slot;
        end else if (!set_free_reg[set_index] && frees[set_slot_reg[set_index]]) begin
          set_free_reg[set_index] <= 1'b1;
        end
      end
    end
  endgenerate

endmodule
