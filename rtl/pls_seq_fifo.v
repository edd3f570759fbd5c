// Show-ahead queue of the recovery sequencer on a one-read one-write RAM.

`include "pls_defs.vh"

module pls_seq_fifo #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 4,  // power of two
    parameter integer ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [ ADDR_W:0] level
);

  reg  [ADDR_W-1:0] wr_ptr_reg;
  reg  [ADDR_W-1:0] rd_ptr_reg;
  reg  [  ADDR_W:0] stored_reg;  // written, not yet fetched
  reg               head_valid_reg;

  wire              push;
  wire              pop;
  wire              fetch;

  // HANDSHAKES
  assign level   = stored_reg + {{ADDR_W{1'b0}}, head_valid_reg};
  assign s_ready = rst_n && (level < DEPTH[ADDR_W:0]);
  assign m_valid = rst_n && head_valid_reg;
  assign push    = s_valid && s_ready;
  assign pop     = m_valid && m_ready;
  assign fetch   = (stored_reg != 0) && (!head_valid_reg || pop);

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg     <= {ADDR_W{1'b0}};
      rd_ptr_reg     <= {ADDR_W{1'b0}};
      stored_reg     <= {(ADDR_W + 1) {1'b0}};
      head_valid_reg <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (fetch) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      stored_reg     <= stored_reg + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, fetch};
      head_valid_reg <= fetch || (head_valid_reg && !pop);
    end
  end

  // STORAGE
  // The head is the RAM's read register, refilled only by a fetch.
  pls_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_reg),
      .rd_data(m_data)
  );

endmodule
