// Write-path encoder that sends each codeword with its CRC and parity columns.

`include "pls_defs.vh"

module pls_encoder #(
    parameter integer Z = 256
) (
    input wire clk,
    input wire rst_n,

    input wire                       cfg_crc_insert,
    input wire [`PLS_NAMESPACES-1:0] cfg_ns_format,

    // INFORMATION COLUMNS IN
    input  wire                 s_wr_tvalid,
    output wire                 s_wr_tready,
    input  wire [        Z-1:0] s_wr_tdata,
    input  wire                 s_wr_tlast,
    input  wire [`PLS_NS_W-1:0] s_wr_tuser,   // namespace index, read at the first beat

    // CODEWORD COLUMNS OUT
    output wire                      m_wr_tvalid,
    input  wire                      m_wr_tready,
    output wire [             Z-1:0] m_wr_tdata,
    output wire                      m_wr_tlast,
    output wire [`PLS_WR_USER_W-1:0] m_wr_tuser,

    output wire err_write_framing
);

  localparam integer CRC_W = 32;
  localparam integer COL_W = `PLS_COL_W;
  localparam [COL_W-1:0] LAST_INFO_COL = `PLS_INFO_COLS - 1;
  localparam [COL_W-1:0] LAST_COL = `PLS_COLS - 1;
  localparam [COL_W-1:0] LAST_INFO_COL_2K = `PLS_INFO_COLS_2K - 1;
  localparam [COL_W-1:0] LAST_COL_2K = `PLS_COLS_2K - 1;
  localparam integer OUT_DEPTH = 8;  // covers the seven beats between issue and output
  localparam integer OUT_ADDR_W = 3;
  localparam integer CREDIT_W = OUT_ADDR_W + 1;
  localparam [31:0] OUT_DEPTH_WORD = OUT_DEPTH;
  localparam [CREDIT_W-1:0] OUT_FULL = OUT_DEPTH_WORD[CREDIT_W-1:0];

  localparam [1:0] ST_INFO = 2'd0;
  localparam [1:0] ST_PARITY = 2'd1;
  localparam [1:0] ST_DROP = 2'd2;

  // ISSUE
  // Every output beat is issued here, an input beat or a parity slot, and only when the output
  // FIFO is sure to have room for it. The stages behind never stall. The namespace format is
  // taken with column 0, and CRC_INSERT in the cycle after it.
  reg  [         1:0] state_reg;
  reg  [         1:0] state_next;
  reg  [   COL_W-1:0] col_reg;
  reg  [   COL_W-1:0] col_next;
  reg                 crc_insert_reg;
  reg                 crc_sample_reg;  // column 0 issued in the cycle before
  reg                 fmt_reg;
  wire                first_issue;
  wire                issue_fmt;
  wire [   COL_W-1:0] last_info_col;
  wire [   COL_W-1:0] last_col;
  reg  [CREDIT_W-1:0] outstanding_reg;  // issued and not yet taken at the output
  wire                credit;
  wire                take;
  wire                info_issue;
  wire                parity_issue;
  wire                issue;
  wire                pop;
  wire                at_last_info;
  wire                framing_error;

  assign credit = outstanding_reg != OUT_FULL;
  assign s_wr_tready = rst_n && ((state_reg == ST_INFO && credit) || state_reg == ST_DROP);
  assign take = s_wr_tvalid && s_wr_tready;
  assign info_issue = take && state_reg == ST_INFO;
  assign parity_issue = state_reg == ST_PARITY && credit;
  assign issue = info_issue || parity_issue;
  assign pop = m_wr_tvalid && m_wr_tready;
  // NS_FORMAT is written in the cycle after its later handshake, one cycle before CONTROL, so
  // the format is read with column 0 for the same rule. Each beat carries its format down the
  // pipeline, because the register already holds the next codeword's format when the last
  // beats of a codeword are still in it.
  assign first_issue = info_issue && col_reg == {COL_W{1'b0}};
  assign issue_fmt = first_issue ? cfg_ns_format[s_wr_tuser] : fmt_reg;
  assign last_info_col = fmt_reg ? LAST_INFO_COL_2K : LAST_INFO_COL;
  assign last_col = fmt_reg ? LAST_COL_2K : LAST_COL;
  assign at_last_info = col_reg == last_info_col;
  assign framing_error = info_issue && (s_wr_tlast != at_last_info);

  always @(*) begin
    state_next = state_reg;
    col_next   = col_reg;
    case (state_reg)
      ST_INFO: begin
        if (info_issue) begin
          if (s_wr_tlast && at_last_info) begin
            state_next = ST_PARITY;
            col_next   = col_reg + 1'b1;
          end else if (s_wr_tlast) begin
            col_next = {COL_W{1'b0}};
          end else if (at_last_info) begin
            state_next = ST_DROP;
            col_next   = {COL_W{1'b0}};
          end else begin
            col_next = col_reg + 1'b1;
          end
        end
      end
      ST_PARITY: begin
        if (parity_issue) begin
          if (col_reg == last_col) begin
            state_next = ST_INFO;
            col_next   = {COL_W{1'b0}};
          end else begin
            col_next = col_reg + 1'b1;
          end
        end
      end
      default: begin
        if (take && s_wr_tlast) begin
          state_next = ST_INFO;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_INFO;
      col_reg <= {COL_W{1'b0}};
      crc_insert_reg <= 1'b0;
      crc_sample_reg <= 1'b0;
      fmt_reg <= `PLS_FMT_4K;
      outstanding_reg <= {CREDIT_W{1'b0}};
    end else begin
      state_reg <= state_next;
      col_reg <= col_next;
      // CONTROL is written one cycle after its later handshake, so a write handshaken in the
      // cycle before column 0 is seen here and one handshaken with column 0 is not.
      crc_sample_reg <= first_issue;
      if (crc_sample_reg) begin
        crc_insert_reg <= cfg_crc_insert;
      end
      if (first_issue) begin
        fmt_reg <= issue_fmt;
      end
      outstanding_reg <= outstanding_reg + {{(CREDIT_W - 1) {1'b0}}, issue}
          - {{(CREDIT_W - 1) {1'b0}}, pop};
    end
  end

  // ISSUED BEAT
  // A framing error always ends its packet, so the framing flag is also the TLAST of that beat.
  reg             beat_valid_reg;
  reg [COL_W-1:0] beat_col_reg;
  reg             beat_info_reg;
  reg             beat_last_info_reg;
  reg             beat_last_reg;
  reg             beat_framing_reg;
  reg             beat_fmt_reg;
  reg             beat_insert_reg;  // the last information column takes the CRC
  reg [    Z-1:0] beat_data_reg;
  reg             framing_reg;
  reg             framing_late_reg;  // ERROR.WRITE_FRAMING reads as 1 two cycles after the beat

  always @(posedge clk) begin
    beat_col_reg       <= col_reg;
    beat_info_reg      <= !parity_issue;
    beat_last_info_reg <= at_last_info;
    beat_last_reg      <= parity_issue ? (col_reg == last_col) : (s_wr_tlast != at_last_info);
    beat_framing_reg   <= !parity_issue && (s_wr_tlast != at_last_info);
    beat_fmt_reg       <= issue_fmt;
    beat_insert_reg    <= at_last_info && crc_insert_reg;
    beat_data_reg      <= s_wr_tdata;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      framing_reg <= 1'b0;
      framing_late_reg <= 1'b0;
    end else begin
      beat_valid_reg <= issue;
      framing_reg <= framing_error;
      framing_late_reg <= framing_reg;
    end
  end

  assign err_write_framing = rst_n && framing_late_reg;

  // CRC INSERTION
  wire [CRC_W-1:0] crc;
  reg              crc_valid_reg;
  reg  [COL_W-1:0] crc_col_reg;
  reg              crc_last_reg;
  reg              crc_framing_reg;
  reg              crc_fmt_reg;
  reg              crc_insert_col_reg;
  reg  [    Z-1:0] crc_data_reg;
  reg              sent_insert_reg;
  reg  [    Z-1:0] sent_data_reg;
  wire [    Z-1:0] sent_data;

  pls_encoder_crc #(
      .Z(Z)
  ) u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_valid_reg && beat_info_reg),
      .in_first(beat_col_reg == {COL_W{1'b0}}),
      .in_last(beat_last_info_reg),
      .in_data(beat_data_reg),
      .out_crc(crc)
  );

  always @(posedge clk) begin
    crc_col_reg        <= beat_col_reg;
    crc_last_reg       <= beat_last_reg;
    crc_framing_reg    <= beat_framing_reg;
    crc_fmt_reg        <= beat_fmt_reg;
    crc_insert_col_reg <= beat_insert_reg;
    crc_data_reg       <= beat_data_reg;
    sent_insert_reg    <= crc_insert_col_reg;
    sent_data_reg      <= crc_data_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      crc_valid_reg <= 1'b0;
    end else begin
      crc_valid_reg <= beat_valid_reg;
    end
  end

  assign sent_data = sent_insert_reg ? {crc, sent_data_reg[Z-CRC_W-1:0]} : sent_data_reg;

  // ROWS AND PARITY
  wire         fold_valid;
  wire [Z-1:0] fold_data;
  wire         fold_last;
  wire         fold_fmt;
  wire         fold_framing;

  pls_encoder_fold #(
      .Z(Z)
  ) u_fold (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crc_valid_reg),
      .in_col(crc_col_reg),
      .in_last(crc_last_reg),
      .in_fmt(crc_fmt_reg),
      .in_framing(crc_framing_reg),
      .in_data(sent_data),
      .out_valid(fold_valid),
      .out_data(fold_data),
      .out_last(fold_last),
      .out_fmt(fold_fmt),
      .out_framing(fold_framing)
  );

  // OUTPUT FIFO
  // Issue credits keep the FIFO from filling, so its ready is read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire out_fmt;
  wire out_framing;

  pls_fifo #(
      .WIDTH (Z + 3),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fold_valid),
      .s_ready(out_fifo_ready),
      .s_data({fold_framing, fold_fmt, fold_last, fold_data}),
      .m_valid(m_wr_tvalid),
      .m_ready(m_wr_tready),
      .m_data({out_framing, out_fmt, m_wr_tlast, m_wr_tdata})
  );

  assign m_wr_tuser[`PLS_WR_USER_FMT] = out_fmt;
  assign m_wr_tuser[`PLS_WR_USER_FRAMING] = out_framing;

endmodule
