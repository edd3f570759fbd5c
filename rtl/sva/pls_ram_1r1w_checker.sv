// Access rules of the one-read one-write RAM wrapper.

module pls_ram_1r1w_checker #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6,
    parameter integer GROUPS = 1
) (
    input wire                     clk,
    input wire [       GROUPS-1:0] wr_en,
    input wire [GROUPS*ADDR_W-1:0] wr_addr,
    input wire [       GROUPS-1:0] rd_en,
    input wire [GROUPS*ADDR_W-1:0] rd_addr
);

  if (WIDTH % GROUPS != 0) begin : g_width_error
    $error("WIDTH %0d does not split into %0d groups", WIDTH, GROUPS);
  end

  // Checks start at the third clock edge. The block's reset register holds its power-up value
  // until the first edge, so a unit can run one cycle from its power-up state before reset
  // reaches it at the second.
  logic [1:0] edges = 2'd0;
  always @(posedge clk) if (edges != 2'd2) edges <= edges + 2'd1;
  wire started = edges == 2'd2;

  // Macros give no defined data for a read of the address being written.
  a_no_collision :
  assert property (@(posedge clk) started |->
      !(wr_en[0] && rd_en[0] && wr_addr[ADDR_W-1:0] == rd_addr[ADDR_W-1:0]));

  a_wr_in_range :
  assert property (@(posedge clk) started && wr_en[0] |-> wr_addr[ADDR_W-1:0] < DEPTH);

  a_rd_in_range :
  assert property (@(posedge clk) started && rd_en[0] |-> rd_addr[ADDR_W-1:0] < DEPTH);

  // Every group copy of an enable or address equals the first one.
  if (GROUPS > 1) begin : g_copies
    a_copies_equal :
    assert property (@(posedge clk) started |->
        wr_en === {GROUPS{wr_en[0]}} && rd_en === {GROUPS{rd_en[0]}}
        && (wr_en[0] !== 1'b1 || wr_addr === {GROUPS{wr_addr[ADDR_W-1:0]}})
        && (rd_en[0] !== 1'b1 || rd_addr === {GROUPS{rd_addr[ADDR_W-1:0]}}));
  end

endmodule

bind pls_ram_1r1w pls_ram_1r1w_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .GROUPS(GROUPS)
) u_checker (
    .clk(clk),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .rd_en(rd_en),
    .rd_addr(rd_addr)
);
