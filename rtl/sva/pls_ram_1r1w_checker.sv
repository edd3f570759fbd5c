// Access rules of the one-read one-write RAM wrapper.

module pls_ram_1r1w_checker #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input wire              clk,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire              rd_en,
    input wire [ADDR_W-1:0] rd_addr
);

  // Macros give no defined data for a read of the address being written.
  a_no_collision :
  assert property (@(posedge clk) !(wr_en && rd_en && wr_addr == rd_addr));

  a_wr_in_range :
  assert property (@(posedge clk) wr_en |-> wr_addr < DEPTH);

  a_rd_in_range :
  assert property (@(posedge clk) rd_en |-> rd_addr < DEPTH);

endmodule

bind pls_ram_1r1w pls_ram_1r1w_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_checker (
    .clk(clk),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .rd_en(rd_en),
    .rd_addr(rd_addr)
);

