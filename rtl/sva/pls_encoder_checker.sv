// Stream rules, issue credits and packet lengths of the write-path encoder.

`include "pls_defs.vh"

module pls_encoder_checker #(
    parameter integer Z = 256,
    parameter integer OUT_DEPTH = 8
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [    `PLS_NAMESPACES-1:0] cfg_ns_format,
    input wire                           s_wr_tvalid,
    input wire                           s_wr_tready,
    input wire [                  Z-1:0] s_wr_tdata,
    input wire                           s_wr_tlast,
    input wire [          `PLS_NS_W-1:0] s_wr_tuser,
    input wire                           m_wr_tvalid,
    input wire                           m_wr_tready,
    input wire [                  Z-1:0] m_wr_tdata,
    input wire                           m_wr_tlast,
    input wire [     `PLS_WR_USER_W-1:0] m_wr_tuser,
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

  // RESET HISTORY
  // Bit k is rst_n as sampled k + 1 edges back.
  logic [1:0] rst_n_past;
  always @(posedge clk) rst_n_past <= {rst_n_past[0], rst_n};

  // RESET
  a_quiet_in_reset :
  assert property (!rst_n |-> !s_wr_tready && !m_wr_tvalid && !err_write_framing);

  // INPUT STREAM
  // The buffer manager is reset by the port's rst_n, a cycle before the block's reset register
  // reaches this unit, so a valid may drop without a handshake only just before reset.
  a_in_valid_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_wr_tvalid && !s_wr_tready ##1 !s_wr_tvalid |=> !rst_n);

  a_in_payload_stable :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_wr_tvalid && !s_wr_tready ##1 s_wr_tvalid |-> $stable(
      s_wr_tdata
  ) && $stable(
      s_wr_tlast
  ) && $stable(
      s_wr_tuser
  ));

  // Ready is decoded from the issue state and the credit count, both registers, so it cannot
  // follow the valid of the same cycle.
  a_ready_from_registers :
  assert property (started |-> s_wr_tready == (rst_n && ((state == ST_INFO
                                   && outstanding != OUT_DEPTH) || state == ST_DROP)));

  // OUTPUT STREAM
  a_out_valid_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_wr_tvalid && !m_wr_tready |=> m_wr_tvalid);

  a_out_payload_stable :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_wr_tvalid && !m_wr_tready |=> $stable(
      m_wr_tdata
  ) && $stable(
      m_wr_tlast
  ) && $stable(
      m_wr_tuser
  ));

  // CREDITS
  a_credit_bound :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) outstanding <= OUT_DEPTH);

  a_fifo_takes_every_beat :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) fold_valid |-> out_fifo_ready);

  // PACKET LENGTHS, FORMAT AND FLAG
  // Each input packet gives one output packet in order. The format is the NS_FORMAT bit of
  // the packet's namespace as the register holds it in the cycle of the first beat. A
  // packet whose TLAST is on the format's last information beat gets its parity, any other
  // gives as many beats as it had up to TLAST, at most that beat, with the framing flag on its
  // last beat.
  // Formats are queued with each first beat, lengths and flags when the input packet ends,
  // which can be after its first output beats.
  typedef struct {
    int length;
    bit framing;
  } packet_t;

  int in_beats;
  int out_beats;
  packet_t expected[$];
  bit formats[$];
  bit dropping;
  bit packet_fmt;
  packet_t entry;

  function automatic int info_cols(bit fmt);
    return fmt ? `PLS_INFO_COLS_2K : `PLS_INFO_COLS;
  endfunction

  function automatic int all_cols(bit fmt);
    return fmt ? `PLS_COLS_2K : `PLS_COLS;
  endfunction

  wire in_take = s_wr_tvalid && s_wr_tready;
  wire current_fmt = in_beats == 0 ? cfg_ns_format[s_wr_tuser] : packet_fmt;
  wire at_last_info = in_beats == info_cols(current_fmt) - 1;

  always @(posedge clk) begin
    if (!rst_n || !started) begin
      in_beats  <= 0;
      out_beats <= 0;
      dropping  <= 1'b0;
      expected.delete();
      formats.delete();
    end else begin
      if (in_take) begin
        if (!dropping && in_beats == 0) begin
          packet_fmt <= current_fmt;
          formats.push_back(current_fmt);
        end
        if (dropping) begin
          if (s_wr_tlast) dropping <= 1'b0;
        end else if (s_wr_tlast && at_last_info) begin
          entry.length  = all_cols(current_fmt);
          entry.framing = 1'b0;
          expected.push_back(entry);
          in_beats <= 0;
        end else if (s_wr_tlast || at_last_info) begin
          entry.length  = in_beats + 1;
          entry.framing = 1'b1;
          expected.push_back(entry);
          in_beats <= 0;
          dropping <= !s_wr_tlast;
        end else begin
          in_beats <= in_beats + 1;
        end
      end
      if (m_wr_tvalid && m_wr_tready) begin
        a_format_expected :
        assert (formats.size() > 0)
        else $error("encoder output beat with no input packet");
        if (formats.size() > 0) begin
          a_beat_format :
          assert (m_wr_tuser[`PLS_WR_USER_FMT] == formats[0])
          else
            $error(
                "encoder output format %0b, %0b expected", m_wr_tuser[`PLS_WR_USER_FMT], formats[0]
            );
        end
        a_flag_on_last_only :
        assert (m_wr_tlast || !m_wr_tuser[`PLS_WR_USER_FRAMING])
        else $error("encoder framing flag on beat %0d, not a TLAST beat", out_beats);
        if (m_wr_tlast) begin
          a_packet_expected :
          assert (expected.size() > 0)
          else $error("encoder output packet with no input packet");
          if (formats.size() > 0) void'(formats.pop_front());
          if (expected.size() > 0) begin
            a_framing_flag :
            assert (m_wr_tuser[`PLS_WR_USER_FRAMING] == expected[0].framing)
            else
              $error(
                  "encoder framing flag %0b, %0b expected",
                  m_wr_tuser[`PLS_WR_USER_FRAMING],
                  expected[0].framing
              );
            a_packet_length :
            assert (out_beats + 1 == expected[0].length)
            else
              $error(
                  "encoder output packet of %0d beats, %0d expected",
                  out_beats + 1,
                  expected[0].length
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

  assign framing_seen = in_take && !dropping && (s_wr_tlast != at_last_info);

  a_framing_pulse :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) &rst_n_past[1:0] |-> err_write_framing == $past(
      framing_seen, 2
  ));

  // COVER POINTS
  c_framing_early_last :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) pls_encoder.framing_error && s_wr_tlast);
  c_framing_missing_last :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) pls_encoder.framing_error && !s_wr_tlast);
  c_framing_drop_ends :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      state == 2'd2 && s_wr_tvalid && s_wr_tready && s_wr_tlast);
  c_framing_early_last_2k :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_encoder.framing_error && s_wr_tlast && pls_encoder.fmt_reg);
  c_framing_missing_last_2k :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_encoder.framing_error && !s_wr_tlast && pls_encoder.fmt_reg);
  c_codeword_2k :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_wr_tvalid && m_wr_tready && m_wr_tlast && m_wr_tuser == 2'b01);
  c_format_change :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_encoder.first_issue && cfg_ns_format[s_wr_tuser] != pls_encoder.fmt_reg);

endmodule

bind pls_encoder pls_encoder_checker #(
    .Z(Z),
    .OUT_DEPTH(OUT_DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_ns_format(cfg_ns_format),
    .s_wr_tvalid(s_wr_tvalid),
    .s_wr_tready(s_wr_tready),
    .s_wr_tdata(s_wr_tdata),
    .s_wr_tlast(s_wr_tlast),
    .s_wr_tuser(s_wr_tuser),
    .m_wr_tvalid(m_wr_tvalid),
    .m_wr_tready(m_wr_tready),
    .m_wr_tdata(m_wr_tdata),
    .m_wr_tlast(m_wr_tlast),
    .m_wr_tuser(m_wr_tuser),
    .err_write_framing(err_write_framing),
    .state(state_reg),
    .outstanding(outstanding_reg),
    .fold_valid(fold_valid),
    .out_fifo_ready(out_fifo_ready)
);
