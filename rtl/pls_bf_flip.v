// Bit-flipping datapath: syndrome alignment, energy and compare, and the flip rotation back.

`include "pls_defs.vh"

module pls_bf_flip #(
    parameter integer Z = 256
) (
    input  wire                clk,
    // S1 COARSE ALIGNMENT of the edge rows
    input  wire [    16*Z-1:0] edge_rows,
    input  wire [ Z/64*64-1:0] s1_coarse,     // selects have a copy per 64 lanes
    // S2 FINE ALIGNMENT
    input  wire [ Z/64*64-1:0] s2_fine,
    // S3 ENERGY AND COMPARE, or load data
    input  wire                s3_load,
    input  wire [         3:0] s3_mask,
    input  wire [        11:0] s3_threshold,
    input  wire [     4*Z-1:0] s3_decision,
    input  wire [     4*Z-1:0] s3_channel,
    input  wire [       Z-1:0] load_bits_a,
    input  wire [       Z-1:0] load_bits_b,
    // S4 COARSE RESTORE
    input  wire [ Z/64*64-1:0] s4_coarse,
    // S5 FINE RESTORE, ROW SUMS AND DECISION WRITE DATA
    input  wire [ Z/64*64-1:0] s5_fine,
    input  wire [Z/64*256-1:0] s5_row_hit,
    output reg  [    16*Z-1:0] commit_rows,
    output wire [     4*Z-1:0] write_data
);

  localparam integer SLOTS = 4;
  localparam integer EDGES = 16;
  localparam integer ROWS = `PLS_LAYERS;
  localparam integer COPIES = Z / 64;
  localparam integer PART = 64;
  localparam integer LANES_INT = Z;
  localparam [8:0] LANES = LANES_INT[8:0];

  // Aligning takes lane t from lane (t - s) mod Z, restoring from (t + s) mod Z.
  function automatic [Z-1:0] rotate_align;
    input [Z-1:0] data;
    input [7:0] amount;
    begin
      rotate_align = (data << amount) | (data >> (LANES - {1'b0, amount}));
    end
  endfunction

  function automatic [Z-1:0] rotate_restore;
    input [Z-1:0] data;
    input [7:0] amount;
    begin
      rotate_restore = (data >> amount) | (data << (LANES - {1'b0, amount}));
    end
  endfunction

  function automatic [PART-1:0] part;
    input [Z-1:0] data;
    input integer index;
    begin
      part = data[index*PART+:PART];
    end
  endfunction

  reg     [EDGES*Z-1:0] coarse_reg;
  reg     [EDGES*Z-1:0] aligned_reg;
  reg     [SLOTS*Z-1:0] flip_next;
  reg     [SLOTS*Z-1:0] word_next;
  reg     [SLOTS*Z-1:0] flip_reg;
  reg     [SLOTS*Z-1:0] word_reg;
  reg     [EDGES*Z-1:0] restore_reg;
  reg     [SLOTS*Z-1:0] write_reg;

  reg     [      Z-1:0] count0;
  reg     [      Z-1:0] count1;
  reg     [      Z-1:0] count2;
  reg     [      Z-1:0] carry;
  reg     [      Z-1:0] greater;
  reg     [      Z-1:0] equal;
  reg     [      Z-1:0] unsatisfied;
  reg     [      Z-1:0] plane;
  reg     [EDGES*Z-1:0] restored;
  reg     [      Z-1:0] slot_sum;
  reg     [        2:0] threshold;

  integer               e;
  integer               j;
  integer               k;
  integer               b;
  integer               r;
  integer               q;

  // S1 AND S2 ALIGNMENT
  // Lanes q * 64 to q * 64 + 63 take their selects from copy q.
  always @(posedge clk) begin
    for (e = 0; e < EDGES; e = e + 1) begin
      for (q = 0; q < COPIES; q = q + 1) begin
        coarse_reg[e*Z+q*PART+:PART] <= part(
            rotate_align(edge_rows[e*Z+:Z], {s1_coarse[(q*EDGES+e)*4+:4], 4'd0}), q
        );
        aligned_reg[e*Z+q*PART+:PART] <= part(
            rotate_align(coarse_reg[e*Z+:Z], {4'd0, s2_fine[(q*EDGES+e)*4+:4]}), q
        );
      end
    end
  end

  // S3 ENERGY AND COMPARE
  // The energy of a lane is its unsatisfied checks plus its channel disagreement, kept in three
  // bit planes, and the lane flips when the energy reaches the threshold.
  always @* begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      count0 = s3_decision[j*Z+:Z] ^ s3_channel[j*Z+:Z];
      count1 = {Z{1'b0}};
      count2 = {Z{1'b0}};
      for (k = 0; k < 4; k = k + 1) begin
        unsatisfied = aligned_reg[(j*4+k)*Z+:Z];
        carry = count0 & unsatisfied;
        count2 = count2 | (count1 & carry);
        count1 = count1 ^ carry;
        count0 = count0 ^ unsatisfied;
      end

      threshold = s3_threshold[j*3+:3];
      greater = {Z{1'b0}};
      equal = {Z{1'b1}};
      for (b = 2; b >= 0; b = b - 1) begin
        plane = (b == 2) ? count2 : (b == 1) ? count1 : count0;
        if (threshold[b]) begin
          equal = equal & plane;
        end else begin
          greater = greater | (equal & plane);
          equal   = equal & ~plane;
        end
      end

      if (!s3_mask[j]) begin
        flip_next[j*Z+:Z] = {Z{1'b0}};
        word_next[j*Z+:Z] = {Z{1'b0}};
      end else if (s3_load) begin
        flip_next[j*Z+:Z] = (j < 2) ? load_bits_a : load_bits_b;
        word_next[j*Z+:Z] = (j < 2) ? load_bits_a : load_bits_b;
      end else begin
        flip_next[j*Z+:Z] = greater | equal;
        word_next[j*Z+:Z] = s3_decision[j*Z+:Z] ^ (greater | equal);
      end
    end
  end

  always @(posedge clk) begin
    flip_reg <= flip_next;
    word_reg <= word_next;
  end

  // S4 COARSE RESTORE
  always @(posedge clk) begin
    for (e = 0; e < EDGES; e = e + 1) begin
      for (q = 0; q < COPIES; q = q + 1) begin
        restore_reg[e*Z+q*PART+:PART] <=
            part(rotate_restore(flip_reg[(e/4)*Z+:Z], {s4_coarse[(q*EDGES+e)*4+:4], 4'd0}), q);
      end
    end
    write_reg <= word_reg;
  end

  // S5 FINE RESTORE AND ROW SUMS
  // The edges of one column lie in different rows, so a row takes at most one edge of each
  // slot and the four slots are summed.
  always @* begin
    for (e = 0; e < EDGES; e = e + 1) begin
      for (q = 0; q < COPIES; q = q + 1) begin
        restored[e*Z+q*PART+:PART] =
            part(rotate_restore(restore_reg[e*Z+:Z], {4'd0, s5_fine[(q*EDGES+e)*4+:4]}), q);
      end
    end
  end

  always @* begin
    commit_rows = {ROWS * Z{1'b0}};
    for (r = 0; r < ROWS; r = r + 1) begin
      for (j = 0; j < SLOTS; j = j + 1) begin
        slot_sum = {Z{1'b0}};
        for (k = 0; k < 4; k = k + 1) begin
          for (q = 0; q < COPIES; q = q + 1) begin
            slot_sum[q*PART+:PART] = slot_sum[q*PART+:PART] | (restored[(j*4+k)*Z+q*PART+:PART]
                & {PART{s5_row_hit[(q*EDGES+j*4+k)*ROWS+r]}});
          end
        end
        commit_rows[r*Z+:Z] = commit_rows[r*Z+:Z] ^ slot_sum;
      end
    end
  end

  assign write_data = write_reg;

endmodule
