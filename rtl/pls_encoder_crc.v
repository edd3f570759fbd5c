// CRC-32C generator for the write path, one Z-bit column per cycle.

module pls_encoder_crc #(
    parameter integer Z = 256
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire         in_first,  // column 0
    input  wire         in_last,   // column 129, whose top CRC_W bits are not covered
    input  wire [Z-1:0] in_data,
    output reg  [ 31:0] out_crc    // two cycles after the last column
);

  localparam integer CRC_W = 32;
  localparam integer TERM_W = CRC_W + Z;  // state bits, then data bits
  localparam [CRC_W-1:0] POLY = 32'h82F6_3B78;  // Castagnoli, reflected
  localparam [CRC_W-1:0] INIT = 32'hFFFF_FFFF;
  localparam [CRC_W-1:0] FINAL_XOR = 32'hFFFF_FFFF;

  // Forward masks: row i lists the state and data bits whose XOR is state bit i after the
  // reflected serial register has shifted in the Z bits of one column, bit 0 first.
  function automatic [CRC_W*TERM_W-1:0] forward_matrix;
    input integer unused;
    reg [CRC_W*TERM_W-1:0] rows;
    reg [TERM_W-1:0] feedback;
    integer step;
    integer i;
    begin
      for (i = 0; i < CRC_W; i = i + 1) begin
        rows[i*TERM_W+:TERM_W] = {TERM_W{1'b0}};
        rows[i*TERM_W+i] = 1'b1;
      end
      for (step = 0; step < Z; step = step + 1) begin
        feedback = rows[0+:TERM_W];
        feedback[CRC_W+step] = ~feedback[CRC_W+step];
        for (i = 0; i < CRC_W - 1; i = i + 1) begin
          rows[i*TERM_W+:TERM_W] = rows[(i+1)*TERM_W+:TERM_W]
              ^ (POLY[i] ? feedback : {TERM_W{1'b0}});
        end
        rows[(CRC_W-1)*TERM_W+:TERM_W] = feedback;
      end
      forward_matrix = rows;
    end
  endfunction

  // Backward masks: undo CRC_W zero bits. The last column is run with its top bits forced to
  // zero, and stepping the register back over them gives the CRC of the bits before them.
  function automatic [CRC_W*CRC_W-1:0] backward_matrix;
    input integer unused;
    reg [CRC_W*CRC_W-1:0] rows;
    reg [CRC_W*CRC_W-1:0] shifted;
    reg [CRC_W-1:0] feedback;
    integer step;
    integer i;
    begin
      rows = {(CRC_W * CRC_W) {1'b0}};
      for (i = 0; i < CRC_W; i = i + 1) begin
        rows[i*CRC_W+i] = 1'b1;
      end
      for (step = 0; step < CRC_W; step = step + 1) begin
        feedback = rows[(CRC_W-1)*CRC_W+:CRC_W];
        shifted[0+:CRC_W] = feedback;
        for (i = 1; i < CRC_W; i = i + 1) begin
          shifted[i*CRC_W+:CRC_W] = rows[(i-1)*CRC_W+:CRC_W]
              ^ (POLY[i-1] ? feedback : {CRC_W{1'b0}});
        end
        rows = shifted;
      end
      backward_matrix = rows;
    end
  endfunction

  // Backward masks applied to the forward rows, so the last column needs one XOR level more
  // than the others instead of two matrix steps in series.
  function automatic [CRC_W*TERM_W-1:0] closing_matrix;
    input [CRC_W*TERM_W-1:0] forward;
    input [CRC_W*CRC_W-1:0] backward;
    reg [CRC_W*TERM_W-1:0] rows;
    integer i;
    integer j;
    begin
      for (i = 0; i < CRC_W; i = i + 1) begin
        rows[i*TERM_W+:TERM_W] = {TERM_W{1'b0}};
        for (j = 0; j < CRC_W; j = j + 1) begin
          if (backward[i*CRC_W+j]) begin
            rows[i*TERM_W+:TERM_W] = rows[i*TERM_W+:TERM_W] ^ forward[j*TERM_W+:TERM_W];
          end
        end
      end
      closing_matrix = rows;
    end
  endfunction

  localparam [CRC_W*TERM_W-1:0] FORWARD = forward_matrix(0);
  localparam [CRC_W*CRC_W-1:0] BACKWARD = backward_matrix(0);
  localparam [CRC_W*TERM_W-1:0] CLOSING = closing_matrix(FORWARD, BACKWARD);

  // STAGE 1: DATA TERMS
  reg              term_valid_reg;
  reg              term_first_reg;
  reg  [CRC_W-1:0] term_reg;  // forward data term
  reg  [CRC_W-1:0] close_term_reg;  // closing data term
  wire [    Z-1:0] covered;

  assign covered = in_last ? {{CRC_W{1'b0}}, in_data[Z-CRC_W-1:0]} : in_data;

  integer bit_index;
  always @(posedge clk) begin
    for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin
      term_reg[bit_index] <= ^(covered & FORWARD[bit_index*TERM_W+CRC_W+:Z]);
      close_term_reg[bit_index] <= ^(covered & CLOSING[bit_index*TERM_W+CRC_W+:Z]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      term_valid_reg <= 1'b0;
      term_first_reg <= 1'b0;
    end else begin
      term_valid_reg <= in_valid;
      term_first_reg <= in_first;
    end
  end

  // STAGE 2: STATE AND CRC
  reg  [CRC_W-1:0] state_reg;
  wire [CRC_W-1:0] state_in;
  reg  [CRC_W-1:0] state_next;
  reg  [CRC_W-1:0] crc_next;

  assign state_in = term_first_reg ? INIT : state_reg;

  always @(*) begin
    for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin
      state_next[bit_index] = ^(state_in & FORWARD[bit_index*TERM_W+:CRC_W]) ^ term_reg[bit_index];
      crc_next[bit_index] = ^(state_in & CLOSING[bit_index*TERM_W+:CRC_W])
          ^ close_term_reg[bit_index] ^ FINAL_XOR[bit_index];
    end
  end

  always @(posedge clk) begin
    if (term_valid_reg) begin
      state_reg <= state_next;
      out_crc   <= crc_next;
    end
  end

endmodule
