// Sense stream ingest with line-rate syndrome weight, zero count and CRC check.

`include "pls_defs.vh"

module pls_ingest #(
    parameter integer Z = 256
) (
    input wire clk,
    input wire rst_n,

    // SENSE DATA IN
    input  wire                         s_sense_tvalid,
    output wire                         s_sense_tready,
    input  wire [                Z-1:0] s_sense_tdata,
    input  wire                         s_sense_tlast,
    input  wire [`PLS_SENSE_USER_W-1:0] s_sense_tuser,

    // HEADER LOOKUP
    output wire                    hdr_valid,
    output wire [  `PLS_RID_W-1:0] hdr_rid,
    output wire [`PLS_SENSE_W-1:0] hdr_sense,
    input  wire                    hdr_resp_valid,
    input  wire [             1:0] hdr_resp_action,
    input  wire [ `PLS_SLOT_W-1:0] hdr_resp_slot,
    input  wire                    hdr_resp_soft,
    input  wire                    hdr_resp_set,
    input  wire                    hdr_resp_fmt,

    // RESULTS
    output wire                     m_res_valid,
    input  wire                     m_res_ready,
    output wire [   `PLS_RID_W-1:0] m_res_rid,
    output wire [ `PLS_SENSE_W-1:0] m_res_sense,
    output wire                     m_res_good,
    output wire [  `PLS_SLOT_W-1:0] m_res_slot,
    output wire [`PLS_WEIGHT_W-1:0] m_res_weight,
    output wire [ `PLS_COUNT_W-1:0] m_res_zeros,
    output wire                     m_res_crc_ok,

    // CODEWORD BUFFER WRITE
    output wire                   buf_wr_en,
    output wire [`PLS_SLOT_W-1:0] buf_wr_slot,
    output wire [ `PLS_COL_W-1:0] buf_wr_col,
    output wire [          Z-1:0] buf_wr_data,

    // SOFT PLANE WRITE
    output wire                    plane_wr_en,
    output wire                    plane_wr_set,
    output wire [`PLS_SENSE_W-1:0] plane_wr_sense,
    output wire [  `PLS_COL_W-1:0] plane_wr_col,
    output wire [           Z-1:0] plane_wr_data,

    output wire err_stray
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOOKUP = 3'd1;
  localparam [2:0] ST_BACKOFF = 3'd2;
  localparam [2:0] ST_TAKE = 3'd3;
  localparam [2:0] ST_DISCARD = 3'd4;

  localparam [1:0] RETRY_WAIT = 2'd3;  // cycles between a RETRY answer and the next lookup
  localparam [`PLS_COL_W-1:0] LAST_COL_4K = `PLS_COLS - 1;
  localparam [`PLS_COL_W-1:0] LAST_COL_2K = `PLS_COLS_2K - 1;
  localparam [`PLS_COL_W-1:0] LONG_BEAT = `PLS_COLS;  // saturated beat count of a long packet
  localparam [`PLS_COL_W-1:0] CRC_LAST_COL_4K = `PLS_INFO_COLS - 1;
  localparam [`PLS_COL_W-1:0] CRC_LAST_COL_2K = `PLS_INFO_COLS_2K - 1;
  localparam [`PLS_NIBBLE_HOT_W-1:0] NIBBLE_ONE = 1;
  localparam integer BEAT_ZEROS_W = $clog2(Z + 1);

  wire [`PLS_RID_W-1:0] user_rid = s_sense_tuser[`PLS_RID_W-1:0];
  wire [`PLS_SENSE_W-1:0] user_sense = s_sense_tuser[`PLS_RID_W+:`PLS_SENSE_W];

  // PACKET STATE
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [1:0] backoff_reg;
  reg [`PLS_COL_W-1:0] beat_reg;
  reg [`PLS_NIBBLE_HOT_W-1:0] beat_low_reg;  // one-hot nibbles of beat_reg
  reg [`PLS_NIBBLE_HOT_W-1:0] beat_high_reg;
  reg [`PLS_RID_W-1:0] rid_reg;
  reg [`PLS_SENSE_W-1:0] sense_reg;
  reg [`PLS_SLOT_W-1:0] slot_reg;
  reg fmt_reg;  // format of the read, from the lookup answer
  reg hdr_valid_reg;
  reg err_stray_reg;

  // CLOSING PACKET
  reg close_busy_reg;
  reg [`PLS_RID_W-1:0] close_rid_reg;
  reg [`PLS_SENSE_W-1:0] close_sense_reg;
  reg [`PLS_SLOT_W-1:0] close_slot_reg;
  reg close_good_reg;
  reg close_stats_reg;  // waits for the sense-0 results

  // RESULT REGISTER
  reg m_res_valid_reg;
  reg [`PLS_RID_W-1:0] m_res_rid_reg;
  reg [`PLS_SENSE_W-1:0] m_res_sense_reg;
  reg m_res_good_reg;
  reg [`PLS_SLOT_W-1:0] m_res_slot_reg;
  reg [`PLS_WEIGHT_W-1:0] m_res_weight_reg;
  reg [`PLS_COUNT_W-1:0] m_res_zeros_reg;
  reg m_res_crc_ok_reg;

  // The first beat of a packet waits until the previous packet's result has left the
  // closing stage, so the shared accumulators never hold two packets.
  wire take_beat = state_reg == ST_TAKE && (beat_reg != 0 || !close_busy_reg);
  wire tready = rst_n && (take_beat || state_reg == ST_DISCARD);
  wire handshake = s_sense_tvalid && tready;
  wire take_handshake = handshake && state_reg == ST_TAKE;
  wire hard_sense = sense_reg == {`PLS_SENSE_W{1'b0}};

  // CODEWORD LENGTH
  // Each bound is a constant compare, and the read's format register picks one.
  wire at_last_col = fmt_reg ? beat_reg == LAST_COL_2K : beat_reg == LAST_COL_4K;
  wire at_crc_col = fmt_reg ? beat_reg == CRC_LAST_COL_2K : beat_reg == CRC_LAST_COL_4K;
  wire in_crc_cols = fmt_reg ? beat_reg <= CRC_LAST_COL_2K : beat_reg <= CRC_LAST_COL_4K;
  wire in_codeword = fmt_reg ? beat_reg <= LAST_COL_2K : beat_reg < LONG_BEAT;

  wire stats_beat = take_handshake && hard_sense && in_codeword;
  wire crc_beat = stats_beat && in_crc_cols;
  wire first_beat = beat_reg == {`PLS_COL_W{1'b0}};
  wire stats_last = s_sense_tlast || at_last_col;
  wire crc_last = s_sense_tlast || at_crc_col;
  wire packet_end = take_handshake && s_sense_tlast;
  wire resp_here = state_reg == ST_LOOKUP && hdr_resp_valid;
  wire lookup_start = state_reg == ST_IDLE && s_sense_tvalid;

  assign s_sense_tready = tready;

  // LOOKUP AND PACKET SEQUENCE
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_LOOKUP: begin
        if (hdr_resp_valid) begin
          case (hdr_resp_action)
            `PLS_HDR_ACCEPT: state_next = ST_TAKE;
            `PLS_HDR_RETRY: state_next = ST_BACKOFF;
            default: state_next = ST_DISCARD;
          endcase
        end
      end
      ST_BACKOFF: begin
        if (backoff_reg == 2'd0) begin
          state_next = ST_IDLE;
        end
      end
      ST_TAKE, ST_DISCARD: begin
        if (handshake && s_sense_tlast) begin
          state_next = ST_IDLE;
        end
      end
      // Idle and the spare encodings. A spare encoding returns to idle, because lookup_start
      // is set only in ST_IDLE.
      default: begin
        state_next = lookup_start ? ST_LOOKUP : ST_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      backoff_reg <= 2'd0;
      fmt_reg <= `PLS_FMT_4K;
      beat_reg <= {`PLS_COL_W{1'b0}};
      beat_low_reg <= NIBBLE_ONE;
      beat_high_reg <= NIBBLE_ONE;
      hdr_valid_reg <= 1'b0;
      err_stray_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      hdr_valid_reg <= lookup_start;
      err_stray_reg <= resp_here && hdr_resp_action == `PLS_HDR_DROP;

      if (resp_here) begin
        fmt_reg <= hdr_resp_fmt;
        backoff_reg <= RETRY_WAIT;
      end else if (backoff_reg != 2'd0) begin
        backoff_reg <= backoff_reg - 2'd1;
      end

      if (state_reg == ST_IDLE) begin
        beat_reg <= {`PLS_COL_W{1'b0}};
        beat_low_reg <= NIBBLE_ONE;
        beat_high_reg <= NIBBLE_ONE;
      end else if (take_handshake && beat_reg != LONG_BEAT) begin
        beat_reg <= beat_reg + 1'b1;
        beat_low_reg <= {beat_low_reg[`PLS_NIBBLE_HOT_W-2:0], beat_low_reg[`PLS_NIBBLE_HOT_W-1]};
        if (beat_low_reg[`PLS_NIBBLE_HOT_W-1]) begin
          beat_high_reg <= {beat_high_reg[`PLS_NIBBLE_HOT_W-2:0], 1'b0};
        end
      end
    end
  end

  // SOFT READ ROUTING
  // Every sense of a soft read goes to its plane set, and sense 0 also goes to the slot.
  wire soft_read;

`ifdef PLS_NO_SOFT
  assign soft_read = 1'b0;
  wire unused_soft = hdr_resp_soft ^ hdr_resp_set;
`else
  reg soft_read_reg;
  reg soft_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      soft_read_reg <= 1'b0;
    end else if (resp_here) begin
      soft_read_reg <= hdr_resp_soft;
    end
  end

  always @(posedge clk) begin
    if (resp_here) begin
      soft_set_reg <= hdr_resp_set;
    end
  end

  assign soft_read = soft_read_reg;
`endif

  wire plane_beat = take_handshake && soft_read && in_codeword;

  always @(posedge clk) begin
    if (lookup_start) begin
      rid_reg   <= user_rid;
      sense_reg <= user_sense;
    end
    if (resp_here) begin
      slot_reg <= hdr_resp_slot;
    end
  end

  assign hdr_valid = hdr_valid_reg && rst_n;
  assign hdr_rid   = rid_reg;
  assign hdr_sense = sense_reg;
  assign err_stray = err_stray_reg && rst_n;

  // BUFFER WRITE
  reg                   buf_wr_en_reg;
  reg [`PLS_SLOT_W-1:0] buf_wr_slot_reg;
  reg [ `PLS_COL_W-1:0] beat_col_reg;
  reg [          Z-1:0] beat_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_wr_en_reg <= 1'b0;
    end else begin
      buf_wr_en_reg <= stats_beat;
    end
  end

  always @(posedge clk) begin
    if (stats_beat || plane_beat) begin
      buf_wr_slot_reg <= slot_reg;
      beat_col_reg    <= beat_reg;
      beat_data_reg   <= s_sense_tdata;
    end
  end

  assign buf_wr_en   = buf_wr_en_reg && rst_n;
  assign buf_wr_slot = buf_wr_slot_reg;
  assign buf_wr_col  = beat_col_reg;
  assign buf_wr_data = beat_data_reg;

  // PLANE WRITE
  // The plane write shares the column and data registers of the buffer write.
`ifdef PLS_NO_SOFT
  assign plane_wr_en    = 1'b0;
  assign plane_wr_set   = 1'b0;
  assign plane_wr_sense = {`PLS_SENSE_W{1'b0}};
  assign plane_wr_col   = {`PLS_COL_W{1'b0}};
  assign plane_wr_data  = {Z{1'b0}};
`else
  reg                    plane_wr_en_reg;
  reg                    plane_wr_set_reg;
  reg [`PLS_SENSE_W-1:0] plane_wr_sense_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      plane_wr_en_reg <= 1'b0;
    end else begin
      plane_wr_en_reg <= plane_beat;
    end
  end

  always @(posedge clk) begin
    if (plane_beat) begin
      plane_wr_set_reg   <= soft_set_reg;
      plane_wr_sense_reg <= sense_reg;
    end
  end

  assign plane_wr_en    = plane_wr_en_reg && rst_n;
  assign plane_wr_set   = plane_wr_set_reg;
  assign plane_wr_sense = plane_wr_sense_reg;
  assign plane_wr_col   = beat_col_reg;
  assign plane_wr_data  = beat_data_reg;
`endif

  // SYNDROME WEIGHT
  wire                     synd_valid;
  wire [`PLS_WEIGHT_W-1:0] synd_weight;

  pls_synd_acc #(
      .Z(Z)
  ) u_synd_acc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stats_beat),
      .in_first(first_beat),
      .in_fmt(fmt_reg),
      .in_last(stats_last),
      .in_col_low(beat_low_reg),
      .in_col_high(beat_high_reg),
      .in_data(s_sense_tdata),
      .out_valid(synd_valid),
      .out_weight(synd_weight)
  );

  // CRC
  wire crc_valid;
  wire crc_ok;

  pls_crc32c #(
      .Z(Z)
  ) u_crc32c (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crc_beat),
      .in_first(first_beat),
      .in_last(crc_last),
      .in_data(s_sense_tdata),
      .out_valid(crc_valid),
      .out_ok(crc_ok)
  );

  // ZERO COUNT
  wire [BEAT_ZEROS_W-1:0] beat_zeros;
  reg  [             1:0] zero_valid_reg;
  reg  [             1:0] zero_first_reg;
  reg  [`PLS_COUNT_W-1:0] zeros_reg;

  pls_popcount #(
      .WIDTH(Z)
  ) u_zero_count (
      .clk(clk),
      .in_bits(~s_sense_tdata),
      .out_count(beat_zeros)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      zero_valid_reg <= 2'b00;
      zero_first_reg <= 2'b00;
    end else begin
      zero_valid_reg <= {zero_valid_reg[0], stats_beat};
      zero_first_reg <= {zero_first_reg[0], first_beat};
    end
  end

  always @(posedge clk) begin
    if (zero_valid_reg[1]) begin
      if (zero_first_reg[1]) begin
        zeros_reg <= {{(`PLS_COUNT_W - BEAT_ZEROS_W) {1'b0}}, beat_zeros};
      end else begin
        zeros_reg <= zeros_reg + {{(`PLS_COUNT_W - BEAT_ZEROS_W) {1'b0}}, beat_zeros};
      end
    end
  end

  // SENSE-0 RESULTS
  // The syndrome weight is the last of the three to settle, so its valid marks all of them.
  reg stats_ready_reg;
  reg [`PLS_WEIGHT_W-1:0] stats_weight_reg;
  reg [`PLS_COUNT_W-1:0] stats_zeros_reg;
  reg stats_crc_ok_reg;
  reg crc_ok_reg;

  wire stats_ready = stats_ready_reg || synd_valid;
  wire [`PLS_WEIGHT_W-1:0] stats_weight = stats_ready_reg ? stats_weight_reg : synd_weight;
  wire [`PLS_COUNT_W-1:0] stats_zeros = stats_ready_reg ? stats_zeros_reg : zeros_reg;
  wire stats_crc_ok = stats_ready_reg ? stats_crc_ok_reg : crc_ok_reg;
  wire close_done = close_busy_reg && (!close_stats_reg || stats_ready)
      && (!m_res_valid_reg || m_res_ready);

  always @(posedge clk) begin
    if (crc_valid) begin
      crc_ok_reg <= crc_ok;
    end
    if (synd_valid) begin
      stats_weight_reg <= synd_weight;
      stats_zeros_reg  <= zeros_reg;
      stats_crc_ok_reg <= crc_ok_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stats_ready_reg <= 1'b0;
    end else if (close_done && close_stats_reg) begin
      stats_ready_reg <= 1'b0;
    end else if (synd_valid) begin
      stats_ready_reg <= 1'b1;
    end
  end

  // CLOSING STAGE
  always @(posedge clk) begin
    if (!rst_n) begin
      close_busy_reg <= 1'b0;
    end else if (packet_end) begin
      close_busy_reg <= 1'b1;
    end else if (close_done) begin
      close_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (packet_end) begin
      close_rid_reg   <= rid_reg;
      close_sense_reg <= sense_reg;
      close_slot_reg  <= slot_reg;
      close_good_reg  <= at_last_col;
      close_stats_reg <= hard_sense;
    end
  end

  // RESULT OUTPUT
  always @(posedge clk) begin
    if (!rst_n) begin
      m_res_valid_reg <= 1'b0;
    end else if (close_done) begin
      m_res_valid_reg <= 1'b1;
    end else if (m_res_ready) begin
      m_res_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (close_done) begin
      m_res_rid_reg    <= close_rid_reg;
      m_res_sense_reg  <= close_sense_reg;
      m_res_good_reg   <= close_good_reg;
      m_res_slot_reg   <= close_slot_reg;
      m_res_weight_reg <= close_stats_reg ? stats_weight : {`PLS_WEIGHT_W{1'b0}};
      m_res_zeros_reg  <= close_stats_reg ? stats_zeros : {`PLS_COUNT_W{1'b0}};
      m_res_crc_ok_reg <= close_stats_reg && close_good_reg && stats_crc_ok;
    end
  end

  assign m_res_valid = m_res_valid_reg && rst_n;
  assign m_res_rid = m_res_rid_reg;
  assign m_res_sense = m_res_sense_reg;
  assign m_res_good = m_res_good_reg;
  assign m_res_slot = m_res_slot_reg;
  assign m_res_weight = m_res_weight_reg;
  assign m_res_zeros = m_res_zeros_reg;
  assign m_res_crc_ok = m_res_crc_ok_reg;

endmodule
