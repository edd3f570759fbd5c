// Order, count and progress proof of the first-word-fall-through FIFO.

module pls_fifo_formal #(
    parameter integer WIDTH  = 2,
    parameter integer DEPTH  = 3,
    parameter integer ADDR_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready,
    input wire             pick      // follow the entry pushed in this cycle
);

  wire             s_ready;
  wire             m_valid;
  wire [WIDTH-1:0] m_data;

  pls_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  // RESET AT START
  reg started_reg = 1'b0;
  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @* begin
    if (!started_reg) assume (!rst_n);
  end

  // SHADOW QUEUE
  // One entry, picked at random, is followed with the number of entries ahead of it.
  wire             push = s_valid && s_ready;
  wire             pop = m_valid && m_ready;
  reg  [ ADDR_W:0] count_reg;
  reg              tracked_reg;
  reg  [ ADDR_W:0] ahead_reg;
  reg  [WIDTH-1:0] tracked_data_reg;
  reg  [      1:0] age_reg;  // cycles since the push, saturating

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg   <= 0;
      tracked_reg <= 1'b0;
    end else begin
      count_reg <= count_reg + push - pop;
      if (tracked_reg) begin
        if (age_reg != 2'd3) age_reg <= age_reg + 1'b1;
        if (pop) begin
          if (ahead_reg == 0) tracked_reg <= 1'b0;
          else ahead_reg <= ahead_reg - 1'b1;
        end
      end else if (push && pick) begin
        tracked_reg      <= 1'b1;
        tracked_data_reg <= s_data;
        ahead_reg        <= count_reg - pop;
        age_reg          <= 2'd1;
      end
    end
  end

  // PROPERTIES
  a_ready_with_room :
  assert property (@(posedge clk) !rst_n || s_ready == (count_reg < DEPTH));

  a_no_phantom :
  assert property (@(posedge clk) !rst_n || count_reg != 0 || !m_valid);

  a_order :
  assert property (@(posedge clk)
      !(rst_n && tracked_reg && pop && ahead_reg == 0) || m_data == tracked_data_reg);

  a_head_by_two :
  assert property (@(posedge clk)
      !(rst_n && tracked_reg && ahead_reg == 0 && age_reg >= 2) || m_valid);

  a_head_stable :
  assert property (@(posedge clk)
      !(rst_n && tracked_reg && ahead_reg == 0 && m_valid) || m_data == tracked_data_reg);

endmodule
