// Stream rules, issue credits and packet lengths of the write-path encoder.

`include "pls_defs.vh"

module pls_encoder_checker #(
    parameter integer Z = 256,
    parameter integer OUT_DEPTH = 8
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           s_wr_tvalid,
    input wire                           s_wr_tready,
    input wire [                  Z-1:0] s_wr_tdata,
    input wire                           s_wr_tlast,
    input wire                           m_wr_tvalid,
    input wire                           m_wr_tready,
    input wire [                  Z-1:0] m_wr_tdata,
    input wire                           m_wr_tlast,
    input wire                           err_write_framing,
    input wire [                    1:0] state,
    input wire [$clog2(OUT_DEPTH+1)-1:0] outstanding,
    input wire                           fold_valid,
    input wire                           out_fifo_ready
);

  localparam [1:0] ST_INFO = 2'd0;
  localparam [1:0] ST_DROP = 2'd2;

  default clocking cb @(posedge clk);
  endclocking

  // The reset comes from the block's reset register, which holds no value before the first
  // clock edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // RESET
  a_quiet_in_reset :
  assert property (!rst_n |-> !s_wr_tready && !m_wr_tvalid && !err_write_framing);

  // INPUT STREAM
  // The buffer manager is reset by the port's rst_n, a cycle before the block's reset register
  // reaches this unit, so a valid may drop without a handshake only just before reset.
  a_in_valid_hold :
  assert property (disable iff (!rst_n || !started) s_wr_tvalid && !s_wr_tready ##1 !s_wr_tvalid |=> !rst_n);

  a_in_payload_stable :
  assert property (disable iff (!rst_n || !started) s_wr_tvalid && !s_wr_tready ##1 s_wr_tvalid |-> $stable(
      s_wr_tdata
  ) && $stable(
      s_wr_tlast
  ));

  // Ready is decoded from the issue state and the credit count, both registers, so it cannot
  // follow the valid of the same cycle.
  a_ready_from_registers :
  assert property (started |-> s_wr_tready == (rst_n && ((state == ST_INFO
                                   && outstanding != OUT_DEPTH) || state == ST_DROP)));

  // OUTPUT STREAM
  a_out_valid_hold :
  assert property (disable iff (!rst_n || !started) m_wr_tvalid && !m_wr_tready |=> m_wr_tvalid);

  a_out_payload_stable :
  assert property (disable iff (!rst_n || !started) m_wr_tvalid && !m_wr_tready |=> $stable(
      m_wr_tdata
  ) && $stable(
      m_wr_tlast
  ));

  // CREDITS
  a_credit_bound :
  assert property (disable iff (!rst_n || !started) outstanding <= OUT_DEPTH);

  a_fifo_takes_every_beat :
  assert property (disable iff (!rst_n || !started) fold_valid |-> out_fifo_ready);

  // PACKET LENGTHS
  // Each input packet gives one output packet in order: 146 beats when its TLAST is on beat
  // 129, else as many beats as it had up to TLAST, at most 130.
  int in_beats;
  int out_beats;
  int expected  [$];
  bit dropping;

  always @(posedge clk) begin
    if (!rst_n || !started) begin
      in_beats  <= 0;
      out_beats <= 0;
      dropping  <= 1'b0;
      expected.delete();
    end else begin
      if (s_wr_tvalid && s_wr_tready) begin
        if (dropping) begin
          if (s_wr_tlast) dropping <= 1'b0;
        end else if (s_wr_tlast && in_beats == `PLS_INFO_COLS - 1) begin
          expected.push_back(`PLS_COLS);
          in_beats <= 0;
        end else if (s_wr_tlast || in_beats == `PLS_INFO_COLS - 1) begin
          expected.push_back(in_beats + 1);
          in_beats <= 0;
          dropping <= !s_wr_tlast;
        end else begin
          in_beats <= in_beats + 1;
        end
      end
      if (m_wr_tvalid && m_wr_tready) begin
        if (m_wr_tlast) begin
          a_packet_expected :
          assert (expected.size() > 0)
          else $error("encoder output packet with no input packet");
          if (expected.size() > 0) begin
            a_packet_length :
            assert (out_beats + 1 == expected[0])
            else
              $error(
                  "encoder output packet of %0d beats, %0d expected", out_beats + 1, expected[0]
              );
            void'(expected.pop_front());
          end
          out_beats <= 0;
        end else begin
          out_beats <= out_beats + 1;
        end
      end
    end
  end

  // FRAMING ERROR
  wire framing_seen;

  assign framing_seen = s_wr_tvalid && s_wr_tready && !dropping
      && (s_wr_tlast != (in_beats == `PLS_INFO_COLS - 1));

  a_framing_pulse :
  assert property (disable iff (!rst_n || !started) err_write_framing == $past(framing_seen, 2));

  // COVER POINTS
  c_framing_early_last :
  cover property (@(posedge clk) disable iff (!rst_n || !started) pls_encoder.framing_error && s_wr_tlast);
  c_framing_missing_last :
  cover property (@(posedge clk) disable iff (!rst_n || !started) pls_encoder.framing_error && !s_wr_tlast);
  c_framing_drop_ends :
  cover property (@(posedge clk) disable iff (!rst_n || !started)
      state == 2'd2 && s_wr_tvalid && s_wr_tready && s_wr_tlast);

endmodule

bind pls_encoder pls_encoder_checker #(
    .Z(Z),
    .OUT_DEPTH(OUT_DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_wr_tvalid(s_wr_tvalid),
    .s_wr_tready(s_wr_tready),
    .s_wr_tdata(s_wr_tdata),
    .s_wr_tlast(s_wr_tlast),
    .m_wr_tvalid(m_wr_tvalid),
    .m_wr_tready(m_wr_tready),
    .m_wr_tdata(m_wr_tdata),
    .m_wr_tlast(m_wr_tlast),
    .err_write_framing(err_write_framing),
    .state(state_reg),
    .outstanding(outstanding_reg),
    .fold_valid(fold_valid),
    .out_fifo_ready(out_fifo_ready)
);
