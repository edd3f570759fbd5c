// Bounds and handshake rules of the synchronous FIFO.

module pls_fifo_checker #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire             s_ready,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data,
    input wire [ ADDR_W:0] count,
    input wire [ ADDR_W:0] ram_count,
    input wire             out_valid
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_count_split :
  assert property (@(posedge clk) disable iff (!rst_n) count == ram_count + out_valid);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && count == DEPTH |-> !s_ready);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_ready && !m_valid);

endmodule

bind pls_fifo pls_fifo_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count_reg),
    .ram_count(ram_count_reg),
    .out_valid(out_valid_reg)
);
