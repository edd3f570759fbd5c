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

  // Checks start at the third clock edge. The block's reset register holds its power-up value
  // until the first edge, so a unit can run one cycle from its power-up state before reset
  // reaches it at the second.
  logic [1:0] edges = 2'd0;
  always @(posedge clk) if (edges != 2'd2) edges <= edges + 2'd1;
  wire started = edges == 2'd2;

  a_in_range :
  assert property (@(posedge clk) started && en |-> addr < DEPTH);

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
