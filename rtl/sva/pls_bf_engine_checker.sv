// Request, result and result-buffer ownership rules of a bit-flipping engine.

`include "pls_defs.vh"

module pls_bf_engine_checker (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        s_req_valid,
    input wire                        s_req_ready,
    input wire [      `PLS_TAG_W-1:0] s_req_tag,
    input wire                        m_res_valid,
    input wire [      `PLS_TAG_W-1:0] m_res_tag,
    input wire                        m_res_converged,
    input wire [   `PLS_BF_BUF_W-1:0] m_res_buffer,
    input wire                        chk_rd_en,
    input wire [   `PLS_BF_BUF_W-1:0] chk_rd_buffer,
    input wire                        out_rd_en,
    input wire [   `PLS_BF_BUF_W-1:0] out_rd_buffer,
    input wire                        buf_free_valid,
    input wire [   `PLS_BF_BUF_W-1:0] buf_free_buffer,
    input wire                        busy,
    input wire                        idle_no_buffer,
    input wire [   `PLS_BF_BUF_W-1:0] active_buffer,
    input wire [ `PLS_BF_BUFFERS-1:0] held_buffers,
    input wire [                 3:0] decision_wr_en,
    input wire                        fmt,
    input wire                        ch_rd_en,
    input wire [`PLS_BANK_ADDR_W-1:0] ch_rd_addr,
    input wire [                15:0] row_zero
);

  localparam integer BUFFERS = `PLS_BF_BUFFERS;
  localparam [`PLS_BF_BUF_W-1:0] LAST_BUFFER = 2'd2;

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // RESET HISTORY
  // Bit k is rst_n as sampled k + 1 edges back. The disable condition reads rst_n as it is
  // after the edge, so at the edge that samples a one-cycle reset the reset has already ended,
  // and bit 0 keeps that edge disabled.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  wire handshake = s_req_valid && s_req_ready;

  // SHADOW OF THE PORTS
  // Requests in flight, oldest first, and the buffers that converged results hold.
  reg [1:0] pending_reg;
  reg [`PLS_TAG_W-1:0] pending_tag_reg[0:1];
  reg [BUFFERS-1:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 2'd0;
      held_reg <= {BUFFERS{1'b0}};
    end else begin
      case ({
        handshake, m_res_valid
      })
        2'b10: begin
          pending_tag_reg[pending_reg[0]] <= s_req_tag;
          pending_reg <= pending_reg + 2'd1;
        end
        2'b01: begin
          pending_tag_reg[0] <= pending_tag_reg[1];
          pending_reg <= pending_reg - 2'd1;
        end
        2'b11: begin
          if (pending_reg == 2'd1) begin
            pending_tag_reg[0] <= s_req_tag;
          end else begin
            pending_tag_reg[0] <= pending_tag_reg[1];
            pending_tag_reg[1] <= s_req_tag;
          end
        end
        default: begin
        end
      endcase
      if (m_res_valid && m_res_converged) begin
        held_reg[m_res_buffer] <= 1'b1;
      end
      if (buf_free_valid) begin
        held_reg[buf_free_buffer] <= 1'b0;
      end
    end
  end

  // REQUESTS AND RESULTS
  // A request is taken only while the previous decode, if any, is in its stop cycle, so at
  // most two are in flight, and it takes a buffer that no result holds.
  a_takes_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && handshake |=> busy && active_buffer <= LAST_BUFFER && !held_buffers[active_buffer]);

  a_two_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) pending_reg <= 2'd2);

  a_result_has_request :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_res_valid |-> pending_reg != 2'd0);

  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_res_valid |-> m_res_tag == pending_tag_reg[0]);

  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_res_valid |=> !m_res_valid);

  a_result_buffer_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_res_valid |-> m_res_buffer <= LAST_BUFFER);

  a_result_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_res_valid && m_res_converged |-> !held_reg[m_res_buffer]);

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) pending_reg == 2'd0 |-> !busy);

  // BUFFER OWNERSHIP
  a_chk_reads_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      chk_rd_en |-> chk_rd_buffer <= LAST_BUFFER && held_reg[chk_rd_buffer]);

  a_out_reads_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      out_rd_en |-> out_rd_buffer <= LAST_BUFFER && held_reg[out_rd_buffer]);

  a_free_names_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      buf_free_valid |-> buf_free_buffer <= LAST_BUFFER && held_reg[buf_free_buffer]);

  a_decoding_not_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      busy |-> !(chk_rd_en && chk_rd_buffer == active_buffer)
      && !(out_rd_en && out_rd_buffer == active_buffer));

  // The check and output ports share the read port of each bank.
  a_release_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      chk_rd_en && out_rd_en |-> chk_rd_buffer != out_rd_buffer);

  a_held_not_written :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      decision_wr_en != 4'b0000 |-> busy && !held_buffers[active_buffer]);

  // The engine holds a converged buffer from its stop cycle, one cycle before the result.
  a_held_shadow :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      held_buffers == (held_reg | ((m_res_valid && m_res_converged) ? 3'b001 << m_res_buffer : 3'b000)));

  a_idle_no_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      idle_no_buffer == (!busy && held_buffers == 3'b111));

  // CODEWORD FORMAT
  // The format register changes only at a request, a 2 KiB load stays within slot address 40,
  // and a 2 KiB decode leaves syndrome rows 8 to 15 at zero.
  a_format_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && !handshake |=> $stable(
      fmt
  ));

  a_load_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      ch_rd_en |-> ch_rd_addr <= (fmt ? 7'd40 : 7'd72));

  a_rows_2k :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n_past[0] && busy && fmt && $past(
      busy && fmt
  ) |-> row_zero[15:8] == 8'hFF);

  c_format_switch :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && handshake && busy ##1 $changed(
      fmt
  ));

  // COVER POINTS
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) handshake && busy);
  c_all_held :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) idle_no_buffer && s_req_valid);
  c_not_converged :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) m_res_valid && !m_res_converged);
  c_release_both :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) chk_rd_en && out_rd_en);

endmodule

bind pls_bf_engine pls_bf_engine_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_tag(s_req_tag),
    .m_res_valid(m_res_valid),
    .m_res_tag(m_res_tag),
    .m_res_converged(m_res_converged),
    .m_res_buffer(m_res_buffer),
    .chk_rd_en(chk_rd_en),
    .chk_rd_buffer(chk_rd_buffer),
    .out_rd_en(out_rd_en),
    .out_rd_buffer(out_rd_buffer),
    .buf_free_valid(buf_free_valid),
    .buf_free_buffer(buf_free_buffer),
    .busy(busy),
    .idle_no_buffer(idle_no_buffer),
    .active_buffer(active_buffer),
    .held_buffers(u_ctrl.held_reg),
    .decision_wr_en(s5_decision_wr_en),
    .fmt(u_ctrl.fmt_reg),
    .ch_rd_en(ch_rd_en),
    .ch_rd_addr(ch_rd_addr),
    .row_zero(row_zero)
);
