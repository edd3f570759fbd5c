// Codeword slot allocator of the recovery sequencer.

`include "pls_defs.vh"

module pls_seq_slots (
    input  wire                   clk,
    input  wire                   rst_n,
    output wire [ `PLS_SLOTS-1:0] free,
    input  wire                   alloc_valid,
    input  wire [`PLS_SLOT_W-1:0] alloc_slot,
    input  wire                   release_valid,
    input  wire [`PLS_SLOT_W-1:0] release_slot
);

  reg  [`PLS_SLOTS-1:0] free_reg;
  wire [`PLS_SLOTS-1:0] alloc_mask;
  wire [`PLS_SLOTS-1:0] release_mask;

  assign free         = free_reg;
  assign alloc_mask   = alloc_valid ? (`PLS_SLOTS'd1 << alloc_slot) : {`PLS_SLOTS{1'b0}};
  assign release_mask = release_valid ? (`PLS_SLOTS'd1 << release_slot) : {`PLS_SLOTS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= {`PLS_SLOTS{1'b1}};
    end else begin
      free_reg <= (free_reg & ~alloc_mask) | release_mask;
    end
  end

endmodule
