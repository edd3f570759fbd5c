// Stream, lookup and result rules of the ingest.

`include "pls_defs.vh"

module pls_ingest_checker #(
    parameter integer Z = 256
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         s_sense_tvalid,
    input wire                         s_sense_tready,
    input wire [                Z-1:0] s_sense_tdata,
    input wire                         s_sense_tlast,
    input wire [`PLS_SENSE_USER_W-1:0] s_sense_tuser,
    input wire                         hdr_valid,
    input wire                         hdr_resp_valid,
    input wire                         m_res_valid,
    input wire                         m_res_ready,
    input wire [       `PLS_RID_W-1:0] m_res_rid,
    input wire [     `PLS_SENSE_W-1:0] m_res_sense,
    input wire                         m_res_good,
    input wire [      `PLS_SLOT_W-1:0] m_res_slot,
    input wire [    `PLS_WEIGHT_W-1:0] m_res_weight,
    input wire [     `PLS_COUNT_W-1:0] m_res_zeros,
    input wire                         m_res_crc_ok,
    input wire                         buf_wr_en,
    input wire [       `PLS_COL_W-1:0] buf_wr_col,
    input wire                         plane_wr_en,
    input wire                         plane_wr_set,
    input wire [     `PLS_SENSE_W-1:0] plane_wr_sense,
    input wire [       `PLS_COL_W-1:0] plane_wr_col,
    input wire                         err_stray,
    input wire                         packet_end,
    input wire                         close_busy_reg,
    input wire [       `PLS_COL_W-1:0] beat_reg,
    input wire [`PLS_NIBBLE_HOT_W-1:0] beat_low_reg,
    input wire [`PLS_NIBBLE_HOT_W-1:0] beat_high_reg,
    input wire                         fmt_reg
);

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  localparam integer RESULT_LATENCY = 8;  // last beat to result, from the architecture budget

  // RESET HISTORY
  // Bit k is rst_n as sampled k + 1 edges back.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  default clocking cb @(posedge clk);
  endclocking

  // RESET
  a_quiet_in_reset :
  assert property (!rst_n |-> !s_sense_tready && !hdr_valid && !m_res_valid && !buf_wr_en
                   && !plane_wr_en && !err_stray);

  // SENSE STREAM
  // The channel sequencer is reset by the port's rst_n, a cycle before the block's reset
  // register reaches this unit, so a valid may drop without a handshake only just before reset.
  a_sense_valid_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && s_sense_tvalid && !s_sense_tready ##1 !s_sense_tvalid |=> !rst_n);

  a_sense_payload_stable :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_sense_tvalid && !s_sense_tready ##1 s_sense_tvalid |-> $stable(
      s_sense_tdata
  ) && $stable(
      s_sense_tlast
  ) && $stable(
      s_sense_tuser
  ));

  // BEAT COUNT
  // The syndrome lookup reads the beat count as one-hot nibbles kept beside it.
  a_beat_nibbles :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) beat_low_reg == 16'd1 << beat_reg[3:0] &&
                   beat_high_reg == 16'd1 << beat_reg[7:4]);

  // HEADER LOOKUP
  a_one_lookup :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && hdr_valid |=> !hdr_valid);

  a_lookup_answered :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && hdr_valid |=> hdr_resp_valid);

  a_answer_asked :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n_past[0] && hdr_resp_valid |-> $past(
      hdr_valid
  ));

  a_no_beat_in_lookup :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) hdr_valid |-> !s_sense_tready);

  // RESULTS
  a_res_valid_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_res_valid && !m_res_ready |=> m_res_valid);

  a_res_payload_stable :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_res_valid && !m_res_ready |=> $stable(
      m_res_rid
  ) && $stable(
      m_res_sense
  ) && $stable(
      m_res_good
  ) && $stable(
      m_res_slot
  ) && $stable(
      m_res_weight
  ) && $stable(
      m_res_zeros
  ) && $stable(
      m_res_crc_ok
  ));

  a_crc_only_when_good :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) m_res_valid && m_res_crc_ok |-> m_res_good);

  a_result_in_time :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   rst_n && packet_end && !close_busy_reg && !m_res_valid |->
                   ##[1:RESULT_LATENCY] m_res_valid);

  // CODEWORD BUFFER WRITE
  a_write_in_codeword :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) buf_wr_en |-> buf_wr_col < `PLS_COLS);

  // The format changes only at a lookup answer, which comes after the last write of the
  // previous packet.
  a_2k_write_in_codeword :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n_past[0] && (buf_wr_en || plane_wr_en) && $past(
      fmt_reg
  ) == `PLS_FMT_2K |-> (!buf_wr_en || buf_wr_col < `PLS_COLS_2K) &&
      (!plane_wr_en || plane_wr_col < `PLS_COLS_2K));

  a_fmt_only_between_packets :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n_past[0] && $changed(
      fmt_reg
  ) |-> $past(
      hdr_resp_valid
  ));

  a_write_after_beat :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n_past[0] && (buf_wr_en || plane_wr_en) |-> $past(
      s_sense_tvalid && s_sense_tready
  ));

  // SOFT PLANE WRITE
  a_plane_in_codeword :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) plane_wr_en |-> plane_wr_col < `PLS_COLS);

  a_slot_write_is_sense_zero :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) buf_wr_en && plane_wr_en |-> plane_wr_sense == 0);

  a_plane_only_for_soft :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) plane_wr_en && plane_wr_sense != 0 |-> !buf_wr_en);

  // The assembler writes a column one cycle after reading it, so back-to-back beats of one set
  // must name different columns.
  a_plane_column_distance :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && plane_wr_en ##1 plane_wr_en |-> plane_wr_set != $past(
      plane_wr_set
  ) || plane_wr_col != $past(
      plane_wr_col
  ));

  a_soft_sense_result_empty :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) m_res_valid && m_res_sense != 0 |->
                   m_res_weight == 0 && m_res_zeros == 0 && !m_res_crc_ok);

endmodule

bind pls_ingest pls_ingest_checker #(
    .Z(Z)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_sense_tvalid(s_sense_tvalid),
    .s_sense_tready(s_sense_tready),
    .s_sense_tdata(s_sense_tdata),
    .s_sense_tlast(s_sense_tlast),
    .s_sense_tuser(s_sense_tuser),
    .hdr_valid(hdr_valid),
    .hdr_resp_valid(hdr_resp_valid),
    .m_res_valid(m_res_valid),
    .m_res_ready(m_res_ready),
    .m_res_rid(m_res_rid),
    .m_res_sense(m_res_sense),
    .m_res_good(m_res_good),
    .m_res_slot(m_res_slot),
    .m_res_weight(m_res_weight),
    .m_res_zeros(m_res_zeros),
    .m_res_crc_ok(m_res_crc_ok),
    .buf_wr_en(buf_wr_en),
    .buf_wr_col(buf_wr_col),
    .plane_wr_en(plane_wr_en),
    .plane_wr_set(plane_wr_set),
    .plane_wr_sense(plane_wr_sense),
    .plane_wr_col(plane_wr_col),
    .err_stray(err_stray),
    .packet_end(packet_end),
    .close_busy_reg(close_busy_reg),
    .beat_reg(beat_reg),
    .beat_low_reg(beat_low_reg),
    .beat_high_reg(beat_high_reg),
    .fmt_reg(fmt_reg)
);
