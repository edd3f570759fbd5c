// CRC-32C check over the information columns, one Z-bit column per cycle.

module pls_crc32c #(
    parameter integer Z = 256
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire         in_first,   // column 0
    input  wire         in_last,    // last information column, which ends with the stored CRC
    input  wire [Z-1:0] in_data,
    output reg          out_valid,
    output reg          out_ok
);

  localparam integer CRC_W = 32;
  localparam integer TERM_W = CRC_W + Z;  // state bits, then data bits
  localparam [CRC_W-1:0] POLY = 32'h82F6_3B78;  // Castagnoli, reflected
  localparam [CRC_W-1:0] INIT = 32'hFFFF_FFFF;

  // Next-state masks of the reflected serial CRC run over Z data bits in stream order.
  // Row i holds the state and data bits whose XOR gives state bit i after the column.
  function automatic [CRC_W*TERM_W-1:0] column_matrix;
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
          rows[i*TERM_W+:TERM_W] = rows[(i+1)*TERM_W+:TERM_W] ^ (POLY[i] ? feedback : {TERM_W{1'b0}});
        end
        rows[(CRC_W-1)*TERM_W+:TERM_W] = POLY[CRC_W-1] ? feedback : {TERM_W{1'b0}};
      end
      column_matrix = rows;
    end
  endfunction

  // A message followed by its own CRC leaves the register at this constant, whatever the
  // message. It is the register after 32 one bits from zero.
  function automatic [CRC_W-1:0] residue;
    input integer unused;
    reg [CRC_W-1:0] state;
    integer step;
    begin
      state = {CRC_W{1'b0}};
      for (step = 0; step < CRC_W; step = step + 1) begin
        if (state[0] ^ 1'b1) begin
          state = (state >> 1) ^ POLY;
        end else begin
          state = state >> 1;
        end
      end
      residue = state;
    end
  endfunction

  localparam [CRC_W*TERM_W-1:0] MATRIX = column_matrix(0);
  localparam [CRC_W-1:0] RESIDUE = residue(0);

  // STAGE 1: DATA TERM
  reg                 s1_valid_reg;
  reg                 s1_first_reg;
  reg                 s1_last_reg;
  reg     [CRC_W-1:0] data_term_reg;

  integer             bit_index;
  always @(posedge clk) begin
    for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin
      data_term_reg[bit_index] <= ^(in_data & MATRIX[bit_index*TERM_W+CRC_W+:Z]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_first_reg <= 1'b0;
      s1_last_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s1_first_reg <= in_first;
      s1_last_reg  <= in_last;
    end
  end

  // STAGE 2: STATE
  reg  [CRC_W-1:0] state_reg;
  wire [CRC_W-1:0] state_in = s1_first_reg ? INIT : state_reg;
  reg  [CRC_W-1:0] state_next;

  always @(*) begin
    for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin
      state_next[bit_index] = ^(state_in & MATRIX[bit_index*TERM_W+:CRC_W])
          ^ data_term_reg[bit_index];
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_ok <= 1'b0;
    end else begin
      out_valid <= s1_valid_reg && s1_last_reg;
      if (s1_valid_reg && s1_last_reg) begin
        out_ok <= state_next == RESIDUE;
      end
    end
  end

endmodule
