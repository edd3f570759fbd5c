// Order, level and handshake rules of the sequencer's show-ahead queue.

module pls_seq_fifo_checker #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire             s_ready,
    input wire [WIDTH-1:0] s_data,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data,
    input wire [ ADDR_W:0] level
);

  // RESET HISTORY
  // The edge that ends a reset cycle is disabled by the reset sampled before it, because
  // the simulator reads the disable condition after the edge.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // SHADOW QUEUE
  // The checker keeps its own copy of the queue with the cycle of each push.
  reg  [WIDTH-1:0] shadow_data_reg           [0:DEPTH-1];
  reg  [     31:0] shadow_cycle_reg          [0:DEPTH-1];
  bit  [     31:0] cycle_reg;
  int              shadow_head_reg;
  int              shadow_tail_reg;
  int              shadow_count_reg;
  wire             push = s_valid && s_ready;
  wire             pop = m_valid && m_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg        <= 32'd0;
      shadow_head_reg  <= 0;
      shadow_tail_reg  <= 0;
      shadow_count_reg <= 0;
    end else begin
      cycle_reg        <= cycle_reg + 32'd1;
      shadow_count_reg <= shadow_count_reg + push - pop;
      if (push) begin
        shadow_data_reg[shadow_tail_reg] <= s_data;
        shadow_cycle_reg[shadow_tail_reg] <= cycle_reg;
        shadow_tail_reg <= (shadow_tail_reg == DEPTH - 1) ? 0 : shadow_tail_reg + 1;
      end
      if (pop) begin
        shadow_head_reg <= (shadow_head_reg == DEPTH - 1) ? 0 : shadow_head_reg + 1;
      end
    end
  end

  // ORDER, NO LOSS, NO DUPLICATE
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n |-> level == shadow_count_reg);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && pop |-> shadow_count_reg != 0 && m_data == shadow_data_reg[shadow_head_reg]);

  a_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_valid |-> shadow_count_reg != 0);

  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n |-> s_ready == (shadow_count_reg < DEPTH));

  a_head_by_two :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && shadow_count_reg != 0 && cycle_reg - shadow_cycle_reg[shadow_head_reg] >= 32'd2 |-> m_valid);

  // HANDSHAKES
  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_ready && !m_valid);

endmodule

bind pls_seq_fifo pls_seq_fifo_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);
