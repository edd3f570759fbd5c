// Synchronous first-word-fall-through FIFO on a one-read one-write RAM wrapper.

module pls_fifo #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam [31:0] FULL_COUNT = DEPTH;
  localparam [31:0] LAST_ADDR = DEPTH - 1;

  // STATE
  reg  [ADDR_W-1:0] wr_ptr_reg;
  reg  [ADDR_W-1:0] rd_ptr_reg;
  reg  [  ADDR_W:0] ram_count_reg;  // entries still in the RAM
  reg  [  ADDR_W:0] count_reg;  // entries in the RAM and the output stage
  reg               out_valid_reg;
  reg  [ WIDTH-1:0] hold_data_reg;
  wire [ WIDTH-1:0] ram_rd_data;

  wire              push;
  wire              pop;
  wire              fetch;
  wire [ADDR_W-1:0] wr_ptr_next;
  wire [ADDR_W-1:0] rd_ptr_next;

  assign s_ready = rst_n && (count_reg != FULL_COUNT[ADDR_W:0]);
  assign m_valid = rst_n && out_valid_reg;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;

  // The output stage is refilled from the RAM as soon as it empties or is taken.
  assign fetch = (ram_count_reg != {(ADDR_W + 1) {1'b0}}) && (!out_valid_reg || pop);

  assign wr_ptr_next = (wr_ptr_reg == LAST_ADDR[ADDR_W-1:0]) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
  assign rd_ptr_next = (rd_ptr_reg == LAST_ADDR[ADDR_W-1:0]) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;

  // POINTERS AND COUNTS
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      ram_count_reg <= {(ADDR_W + 1) {1'b0}};
      count_reg <= {(ADDR_W + 1) {1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_next;
      end
      if (fetch) begin
        rd_ptr_reg <= rd_ptr_next;
      end
      ram_count_reg <= ram_count_reg + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, fetch};
      count_reg <= count_reg + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};
      if (fetch) begin
        out_valid_reg <= 1'b1;
      end else if (pop) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // STORAGE
  pls_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk(clk),
      .wr_en(push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en(fetch),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // OUTPUT HOLD
  // Keep the output word in a register from the cycle after its read, because a RAM macro need
  // not hold its read data while it is not enabled. The flag that the read data is fresh has one
  // register per 32 bits, kept apart in synthesis, so that wide FIFOs have no single select net.
  localparam integer SELECT_W = 32;
  localparam integer SELECTS = (WIDTH + SELECT_W - 1) / SELECT_W;

  reg [SELECTS-1:0] fetched_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      fetched_reg <= {SELECTS{1'b0}};
    end else begin
      fetched_reg <= {SELECTS{fetch}};
    end
  end

  reg     [WIDTH-1:0] out_data;
  integer             bit_index;

  always @(posedge clk) begin
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      if (fetched_reg[bit_index/SELECT_W]) begin
        hold_data_reg[bit_index] <= ram_rd_data[bit_index];
      end
    end
  end

  always @* begin
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      out_data[bit_index] = fetched_reg[bit_index/SELECT_W] ? ram_rd_data[bit_index] : hold_data_reg[bit_index];
    end
  end

  assign m_data = out_data;

endmodule
