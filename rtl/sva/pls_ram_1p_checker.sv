// Access rules of the one-port RAM wrapper.

module pls_ram_1p_checker #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input wire              clk,
    input wire              en,
    input wire [ADDR_W-1:0] addr
);

  a_in_range :
  assert property (@(posedge clk) en |-> addr < DEPTH);

endmodule

bind pls_ram_1p pls_ram_1p_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_checker (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
