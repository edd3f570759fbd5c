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
  reg               fetched_reg;  // the RAM read data is fresh this cycle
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
      fetched_reg <= 1'b0;
    end else begin
      fetched_reg <= fetch;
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
  // not hold its read data while it is not enabled.
  always @(posedge clk) begin
    if (fetched_reg) begin
      hold_data_reg <= ram_rd_data;
    end
  end

  assign m_data = fetched_reg ? ram_rd_data : hold_data_reg;

endmodule
