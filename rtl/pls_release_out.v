// Release output engine: bypass and decoded packets on the data-out stream.

`include "pls_defs.vh"

module pls_release_out #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4,
    parameter integer BF_ENGINES = 2
) (
    input wire clk,
    input wire rst_n,

    // BYPASS REQUESTS
    input  wire                   bypass_push,
    output wire                   bypass_can_take,
    input  wire [ `PLS_TAG_W-1:0] bypass_tag,
    input  wire [`PLS_SLOT_W-1:0] bypass_slot,
    input  wire                   bypass_member,
    input  wire                   bypass_fmt,

    // CHECKED CODEWORDS
    input wire decoded_push,
    output wire decoded_can_take,
    input wire [`PLS_TAG_W-1:0] decoded_tag,
    input wire [`PLS_CORE_W+`PLS_BF_BUF_W:0] decoded_decoder,  // bf, core or engine, half or buffer
    input wire decoded_member,
    input wire decoded_final,
    input wire decoded_fmt,
    input wire [`PLS_FLIPS_W-1:0] decoded_flips,

    // RAW SLOT READ
    output wire                   raw_rd_en,
    output wire [`PLS_SLOT_W-1:0] raw_rd_slot,
    output wire [ `PLS_COL_W-1:0] raw_rd_col,
    input  wire [          Z-1:0] raw_rd_data,

    // HARD-DECISION READ
    output wire [  NUM_CORES-1:0] hd_rd_en,
    output wire                   hd_rd_half,
    output wire [ `PLS_COL_W-1:0] hd_rd_col,
    input  wire [Z*NUM_CORES-1:0] hd_rd_data,

    // BF RESULT READ
    output wire [BF_ENGINES-1:0] bf_rd_en,
    output wire [`PLS_BF_BUF_W-1:0] bf_rd_buffer,
    output wire [`PLS_COL_W-1:0] bf_rd_col,
    input wire [Z*BF_ENGINES-1:0] bf_rd_data,

    // ACCUMULATOR
    output wire                  acc_rd_en,
    output wire [`PLS_COL_W-1:0] acc_rd_col,
    input  wire [         Z-1:0] acc_rd_data,
    output wire                  acc_xor_en,
    output wire [`PLS_COL_W-1:0] acc_xor_col,
    output wire [         Z-1:0] acc_xor_data,

    // DECODED DATA OUT
    output wire                  m_data_tvalid,
    input  wire                  m_data_tready,
    output wire [         Z-1:0] m_data_tdata,
    output wire                  m_data_tlast,
    output wire [`PLS_TAG_W-1:0] m_data_tid,
    output wire [`PLS_TAG_W-1:0] m_data_tuser,

    // PACKET RETIREMENT
    input  wire                               allow_last,        // a last beat may be presented
    input  wire                               allow_final_last,  // the same for a rebuilt codeword
    output wire                               last_presented,
    output wire                               retire_valid,
    output wire                               retire_final,
    output wire [             `PLS_TAG_W-1:0] retire_tag,
    output wire                               retire_bypass,
    output wire [`PLS_CORE_W+`PLS_BF_BUF_W:0] retire_decoder,
    output wire                               retire_fmt,
    output wire [           `PLS_FLIPS_W-1:0] retire_flips,

    // MEMBER RETIREMENT
    output wire                    member_done_valid,
    input  wire                    member_done_ready,
    output wire [  `PLS_TAG_W-1:0] member_done_tag,
    output wire                    member_done_bypass,
    output wire [ `PLS_CORE_W-1:0] member_done_core,    // members are decoded by cores only
    output wire                    member_done_half,
    output wire                    member_done_fmt,
    output wire [`PLS_FLIPS_W-1:0] member_done_flips
);

  localparam integer STORE_W = `PLS_BF_BUF_W;  // core half or BF result buffer
  localparam integer DECODER_W = 1 + `PLS_CORE_W + STORE_W;
  localparam integer BYPASS_W = `PLS_TAG_W + `PLS_SLOT_W + 2;  // tag, slot, member, format

  // Decoded entry: tag, decoder, member, final, format, flips
  localparam integer FMT_BIT = `PLS_FLIPS_W;
  localparam integer FINAL_BIT = `PLS_FLIPS_W + 1;
  localparam integer MEMBER_BIT = `PLS_FLIPS_W + 2;
  localparam integer DECODER_LSB = `PLS_FLIPS_W + 3;
  localparam integer DECODED_TAG_LSB = DECODER_LSB + DECODER_W;
  localparam integer DECODED_W = DECODED_TAG_LSB + `PLS_TAG_W;

  // Read context: tag, bypass, then the decoded entry's fields below the tag
  localparam integer CTX_BYPASS_BIT = DECODER_LSB + DECODER_W;
  localparam integer CTX_TAG_LSB = CTX_BYPASS_BIT + 1;
  localparam integer CTX_W = CTX_TAG_LSB + `PLS_TAG_W;

  // Beat context: the read context without the member flag
  localparam integer BEAT_DECODER_LSB = `PLS_FLIPS_W + 2;
  localparam integer BEAT_BYPASS_BIT = BEAT_DECODER_LSB + DECODER_W;
  localparam integer BEAT_TAG_LSB = BEAT_BYPASS_BIT + 1;
  localparam integer BEAT_CTX_W = CTX_W - 1;
  localparam integer BEAT_W = Z + 1 + BEAT_CTX_W;  // data, last, context
  localparam integer FIFO_DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam [`PLS_COL_W-1:0] LAST_COL = `PLS_INFO_COLS - 1;
  localparam [`PLS_COL_W-1:0] MEMBER_LAST_COL = `PLS_COLS - 1;
  localparam [`PLS_COL_W-1:0] LAST_COL_2K = `PLS_INFO_COLS_2K - 1;
  localparam [`PLS_COL_W-1:0] MEMBER_LAST_COL_2K = `PLS_COLS_2K - 1;

  // Last column issued for a packet: the information columns go to data out, and a stripe
  // member sends all its columns to the accumulator.
  function automatic [`PLS_COL_W-1:0] end_col;
    input member;
    input fmt;
    begin
      if (member) begin
        end_col = fmt ? MEMBER_LAST_COL_2K : MEMBER_LAST_COL;
      end else begin
        end_col = fmt ? LAST_COL_2K : LAST_COL;
      end
    end
  endfunction

  // BYPASS PACKETS
  // Two entries, each with its own column. Entry 0 is the older packet, and entry 1 holds a
  // second one while the first is still open. A newer 2 KiB packet is issued first, except under
  // back-pressure as described at the beat issue below.
  reg [2*BYPASS_W-1:0] bypass_queue_reg;
  reg [2*`PLS_COL_W-1:0] bypass_col_reg;
  reg [1:0] bypass_count_reg;
  wire bypass_pick_new;  // entry 1 is issued, else entry 0
  wire bypass_end;
  wire [1:0] bypass_count_next = bypass_count_reg + {1'b0, bypass_push} - {1'b0, bypass_end};

  wire [BYPASS_W-1:0] bypass_old = bypass_queue_reg[0+:BYPASS_W];
  wire [BYPASS_W-1:0] bypass_new = bypass_queue_reg[BYPASS_W+:BYPASS_W];
  wire [BYPASS_W-1:0] bypass_head = bypass_pick_new ? bypass_new : bypass_old;
  wire [`PLS_TAG_W-1:0] bypass_head_tag = bypass_head[`PLS_SLOT_W+2+:`PLS_TAG_W];
  wire [`PLS_SLOT_W-1:0] bypass_head_slot = bypass_head[2+:`PLS_SLOT_W];
  wire bypass_head_member = bypass_head[1];
  wire bypass_head_fmt = bypass_head[0];
  wire [ `PLS_COL_W-1:0] bypass_head_col = bypass_pick_new ? bypass_col_reg[`PLS_COL_W+:`PLS_COL_W]
      : bypass_col_reg[0+:`PLS_COL_W];
  wire bypass_end_new = bypass_end && bypass_pick_new;
  wire bypass_end_old = bypass_end && !bypass_pick_new;
  wire bypass_issue;
  wire [BYPASS_W-1:0] bypass_entry = {bypass_tag, bypass_slot, bypass_member, bypass_fmt};

  assign bypass_can_take = rst_n && bypass_count_reg != 2'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_count_reg <= 2'd0;
    end else begin
      bypass_count_reg <= bypass_count_next;
    end
  end

  // A push lands in entry 0 when the queue is empty or its only packet ends in that cycle,
  // and in entry 1 otherwise. When entry 0 ends ahead of entry 1, as it does under
  // back-pressure, entry 1 moves down with its column.
  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_col_reg <= {(2 * `PLS_COL_W) {1'b0}};
    end else begin
      if (bypass_end_old) begin
        bypass_col_reg[0+:`PLS_COL_W] <= bypass_col_reg[`PLS_COL_W+:`PLS_COL_W];
        bypass_col_reg[`PLS_COL_W+:`PLS_COL_W] <= {`PLS_COL_W{1'b0}};
      end else if (bypass_end_new) begin
        bypass_col_reg[`PLS_COL_W+:`PLS_COL_W] <= {`PLS_COL_W{1'b0}};
      end else if (bypass_issue && bypass_pick_new) begin
        bypass_col_reg[`PLS_COL_W+:`PLS_COL_W] <= bypass_head_col + 1'b1;
      end else if (bypass_issue) begin
        bypass_col_reg[0+:`PLS_COL_W] <= bypass_head_col + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (bypass_end_old) begin
      bypass_queue_reg[0+:BYPASS_W] <= bypass_new;
    end
    if (bypass_push) begin
      if (bypass_count_reg == 2'd0 || (bypass_count_reg == 2'd1 && bypass_end)) begin
        bypass_queue_reg[0+:BYPASS_W] <= bypass_entry;
      end else begin
        bypass_queue_reg[BYPASS_W+:BYPASS_W] <= bypass_entry;
      end
    end
  end

  // DECODED QUEUE
  reg [2*DECODED_W-1:0] decoded_queue_reg;
  reg [1:0] decoded_count_reg;
  wire decoded_pop;

  wire [`PLS_TAG_W-1:0] decoded_head_tag = decoded_queue_reg[DECODED_TAG_LSB+:`PLS_TAG_W];
  wire [DECODER_W-1:0] decoded_head_decoder = decoded_queue_reg[DECODER_LSB+:DECODER_W];
  wire decoded_head_member = decoded_queue_reg[MEMBER_BIT];
  wire decoded_head_final = decoded_queue_reg[FINAL_BIT];
  wire decoded_head_fmt = decoded_queue_reg[FMT_BIT];
  wire [`PLS_FLIPS_W-1:0] decoded_head_flips = decoded_queue_reg[0+:`PLS_FLIPS_W];
  wire [DECODED_W-1:0] decoded_entry = {
    decoded_tag, decoded_decoder, decoded_member, decoded_final, decoded_fmt, decoded_flips
  };

  assign decoded_can_take = rst_n && decoded_count_reg != 2'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      decoded_count_reg <= 2'd0;
    end else begin
      decoded_count_reg <= decoded_count_reg + {1'b0, decoded_push} - {1'b0, decoded_pop};
    end
  end

  always @(posedge clk) begin
    if (decoded_pop) begin
      decoded_queue_reg[0+:DECODED_W] <= decoded_queue_reg[DECODED_W+:DECODED_W];
    end
    if (decoded_push) begin
      if (decoded_count_reg == 2'd0 || (decoded_count_reg == 2'd1 && decoded_pop)) begin
        decoded_queue_reg[0+:DECODED_W] <= decoded_entry;
      end else begin
        decoded_queue_reg[DECODED_W+:DECODED_W] <= decoded_entry;
      end
    end
  end

  // BEAT ISSUE
  // The release 1.1 order is the base. A bypass packet takes the stream between any two beats
  // from the decoded packet, bypass packets start in arrival order, and a bypass TLAST with
  // another bypass packet waiting lets the decoded packet at the queue head, open or not, run
  // to its TLAST first (the finish rule). A 2 KiB bypass packet can arrive while another bypass
  // packet is open, so without back-pressure it goes first and takes the stream from that
  // packet too. Without back-pressure the finish rule starts only for a waiting 4 KiB packet
  // that has not started, as in release 1.1. Once data out has held a beat while a bypass
  // packet was open or queued, the release 1.1 order applies to every format until no bypass
  // packet is left. A started packet is never overtaken by one that has not started.
  reg [`PLS_COL_W-1:0] decoded_col_reg;
  reg held_reg;  // data out held a beat since the bypass queue was last empty
  reg finish_decoded_reg;
  reg [PTR_W:0] fifo_count_reg;
  reg [1:0] read_valid_reg;
  wire head_valid;
  wire out_valid;

  wire [PTR_W:0] in_use = fifo_count_reg + {{PTR_W{1'b0}}, read_valid_reg[0]}
      + {{PTR_W{1'b0}}, read_valid_reg[1]};
  wire credit = in_use < FIFO_DEPTH[PTR_W:0];
  wire bypass_waiting = bypass_count_reg != 2'd0;
  wire decoded_waiting = decoded_count_reg != 2'd0;
  wire old_started = bypass_col_reg[0+:`PLS_COL_W] != {`PLS_COL_W{1'b0}};
  wire new_started = bypass_col_reg[`PLS_COL_W+:`PLS_COL_W] != {`PLS_COL_W{1'b0}};
  wire hold_for_decoded = finish_decoded_reg && decoded_waiting;
  wire another_bypass = bypass_count_reg == 2'd2 || bypass_push;
  wire old_ready = bypass_waiting && (old_started || !hold_for_decoded);
  wire new_ready = bypass_count_reg == 2'd2
      && (new_started || (!hold_for_decoded && !held_reg && bypass_new[0]));
  wire pick_bypass = old_ready || new_ready;

  assign bypass_pick_new = new_ready;

  // A stripe member goes to the accumulator, so it needs no room in the beat FIFO. Members
  // come one at a time, because the next one is read only after this one's done.
  wire bypass_end_col = bypass_head_col == end_col(bypass_head_member, bypass_head_fmt);
  wire decoded_end_col = decoded_col_reg == end_col(decoded_head_member, decoded_head_fmt);
  wire issue_bypass = pick_bypass && (bypass_head_member || credit);
  wire issue_decoded = !pick_bypass && decoded_waiting && (decoded_head_member || credit);
  wire decoded_end = issue_decoded && decoded_end_col;
  wire bypass_held = bypass_waiting && out_valid && !m_data_tready;
  wire waiting_4k_fresh = bypass_count_reg == 2'd2
      ? (bypass_pick_new ? !bypass_old[0] && !old_started : !bypass_new[0] && !new_started)
      : !bypass_fmt;  // the bypass packet left waiting is 4 KiB and has not started
  wire finish_start = bypass_end && another_bypass && decoded_waiting
      && (held_reg || waiting_4k_fresh);

  assign bypass_issue = issue_bypass;
  assign bypass_end   = issue_bypass && bypass_end_col;
  assign decoded_pop  = decoded_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      decoded_col_reg <= {`PLS_COL_W{1'b0}};
      held_reg <= 1'b0;
      finish_decoded_reg <= 1'b0;
    end else begin
      if (decoded_end) begin
        decoded_col_reg <= {`PLS_COL_W{1'b0}};
      end else if (issue_decoded) begin
        decoded_col_reg <= decoded_col_reg + 1'b1;
      end

      if (bypass_count_next == 2'd0) begin
        held_reg <= 1'b0;
      end else if (bypass_held) begin
        held_reg <= 1'b1;
      end

      if (decoded_end) begin
        finish_decoded_reg <= 1'b0;
      end else if (finish_start) begin
        finish_decoded_reg <= 1'b1;
      end
    end
  end

  assign raw_rd_en   = issue_bypass;
  assign raw_rd_slot = bypass_head_slot;
  assign raw_rd_col  = bypass_head_col;

  wire                   head_bf = decoded_head_decoder[DECODER_W-1];
  wire [`PLS_CORE_W-1:0] head_unit = decoded_head_decoder[STORE_W+:`PLS_CORE_W];

  genvar core;
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core_en
      assign hd_rd_en[core] = issue_decoded && !decoded_head_final && !head_bf && head_unit == core;
    end
  endgenerate
  assign hd_rd_half = decoded_head_decoder[0];
  assign hd_rd_col  = decoded_col_reg;

  genvar engine;
  generate
    for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin : g_engine_en
      assign bf_rd_en[engine] = issue_decoded && !decoded_head_final && head_bf
          && head_unit == engine;
    end
  endgenerate
  assign bf_rd_buffer = decoded_head_decoder[0+:STORE_W];
  assign bf_rd_col    = decoded_col_reg;
  assign acc_rd_en  = issue_decoded && decoded_head_final;
  assign acc_rd_col = decoded_col_reg;

  // READ DATA ALIGNMENT
  reg [2*CTX_W-1:0] read_ctx_reg;
  reg [1:0] read_last_reg;

  reg [2*`PLS_COL_W-1:0] read_col_reg;

  wire [CTX_W-1:0] bypass_ctx = {
    bypass_head_tag,
    1'b1,
    {DECODER_W{1'b0}},
    bypass_head_member,
    1'b0,
    bypass_head_fmt,
    {`PLS_FLIPS_W{1'b0}}
  };
  wire [CTX_W-1:0] decoded_ctx = {
    decoded_head_tag,
    1'b0,
    decoded_head_decoder,
    decoded_head_member,
    decoded_head_final,
    decoded_head_fmt,
    decoded_head_flips
  };
  wire [CTX_W-1:0] issue_ctx = issue_bypass ? bypass_ctx : decoded_ctx;
  wire [CTX_W-1:0] arrive_ctx = read_ctx_reg[CTX_W+:CTX_W];
  wire arrive_bypass = arrive_ctx[CTX_BYPASS_BIT];
  reg [Z-1:0] arrive_hd_data;
  wire arrive_member = arrive_ctx[MEMBER_BIT];
  wire arrive_final = arrive_ctx[FINAL_BIT];
  wire [Z-1:0] arrive_data = arrive_final ? acc_rd_data
      : arrive_bypass ? raw_rd_data : arrive_hd_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 2'b00;
    end else begin
      read_valid_reg <= {read_valid_reg[0], issue_bypass || issue_decoded};
    end
  end

  always @(posedge clk) begin
    read_ctx_reg <= {read_ctx_reg[0+:CTX_W], issue_ctx};
    read_last_reg <= {read_last_reg[0], bypass_end || decoded_end};
    read_col_reg <= {read_col_reg[0+:`PLS_COL_W], issue_bypass ? bypass_head_col : decoded_col_reg};
  end

  // HARD-DECISION SELECT
  // An AND-OR select over the cores and engines that exist, so that an index past NUM_CORES or
  // BF_ENGINES reads zero instead of indexing past the end of the bus.
  wire [DECODER_W-1:0] arrive_decoder = arrive_ctx[DECODER_LSB+:DECODER_W];
  wire arrive_bf = arrive_decoder[DECODER_W-1];
  wire [`PLS_CORE_W-1:0] arrive_unit = arrive_decoder[STORE_W+:`PLS_CORE_W];
  integer source;

  always @(*) begin
    arrive_hd_data = {Z{1'b0}};
    for (source = 0; source < NUM_CORES; source = source + 1) begin
      arrive_hd_data = arrive_hd_data |
          ({Z{!arrive_bf && arrive_unit == source[`PLS_CORE_W-1:0]}} & hd_rd_data[source*Z+:Z]);
    end
    for (source = 0; source < BF_ENGINES; source = source + 1) begin
      arrive_hd_data = arrive_hd_data |
          ({Z{arrive_bf && arrive_unit == source[`PLS_CORE_W-1:0]}} & bf_rd_data[source*Z+:Z]);
    end
  end

  // ACCUMULATION
  wire member_arrive = read_valid_reg[1] && arrive_member;
  reg member_done_valid_reg;
  reg [`PLS_TAG_W-1:0] member_done_tag_reg;
  reg member_done_bypass_reg;
  reg [`PLS_CORE_W-1:0] member_done_core_reg;
  reg member_done_half_reg;
  reg member_done_fmt_reg;
  reg [`PLS_FLIPS_W-1:0] member_done_flips_reg;

  assign acc_xor_en   = member_arrive;
  assign acc_xor_col  = read_col_reg[`PLS_COL_W+:`PLS_COL_W];
  assign acc_xor_data = arrive_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      member_done_valid_reg <= 1'b0;
    end else begin
      if (member_arrive && read_last_reg[1]) begin
        member_done_valid_reg <= 1'b1;
      end else if (member_done_ready) begin
        member_done_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (member_arrive && read_last_reg[1]) begin
      member_done_tag_reg <= arrive_ctx[CTX_TAG_LSB+:`PLS_TAG_W];
      member_done_bypass_reg <= arrive_bypass;
      member_done_core_reg <= arrive_unit;
      member_done_half_reg <= arrive_decoder[0];
      member_done_fmt_reg <= arrive_ctx[FMT_BIT];
      member_done_flips_reg <= arrive_ctx[0+:`PLS_FLIPS_W];
    end
  end

  assign member_done_valid = member_done_valid_reg && rst_n;
  assign member_done_tag = member_done_tag_reg;
  assign member_done_bypass = member_done_bypass_reg;
  assign member_done_core = member_done_core_reg;
  assign member_done_half = member_done_half_reg;
  assign member_done_fmt = member_done_fmt_reg;
  assign member_done_flips = member_done_flips_reg;

  // BEAT FIFO
  reg [BEAT_W*FIFO_DEPTH-1:0] fifo_reg;
  reg [PTR_W-1:0] fifo_head_reg;
  reg [PTR_W-1:0] fifo_tail_reg;

  wire fifo_push = read_valid_reg[1] && !arrive_member;
  wire [BEAT_W-1:0] head_beat = fifo_reg[fifo_head_reg*BEAT_W+:BEAT_W];
  wire head_last = head_beat[BEAT_CTX_W];
  wire [BEAT_CTX_W-1:0] head_ctx = head_beat[BEAT_CTX_W-1:0];
  wire head_final = head_ctx[FINAL_BIT];

  assign head_valid = fifo_count_reg != {(PTR_W + 1) {1'b0}};
  assign out_valid  = head_valid && (!head_last || (head_final ? allow_final_last : allow_last));
  wire fifo_pop = out_valid && m_data_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_count_reg <= {(PTR_W + 1) {1'b0}};
      fifo_head_reg  <= {PTR_W{1'b0}};
      fifo_tail_reg  <= {PTR_W{1'b0}};
    end else begin
      fifo_count_reg <= fifo_count_reg + {{PTR_W{1'b0}}, fifo_push} - {{PTR_W{1'b0}}, fifo_pop};
      if (fifo_push) begin
        fifo_tail_reg <= fifo_tail_reg + 1'b1;
      end
      if (fifo_pop) begin
        fifo_head_reg <= fifo_head_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_reg[fifo_tail_reg*BEAT_W+:BEAT_W] <= {
        arrive_data, read_last_reg[1], arrive_ctx[CTX_W-1:MEMBER_BIT+1], arrive_ctx[FINAL_BIT:0]
      };
    end
  end

  assign m_data_tvalid = out_valid && rst_n;
  assign m_data_tdata = head_beat[BEAT_CTX_W+1+:Z];
  assign m_data_tlast = head_last;
  assign m_data_tid = head_ctx[BEAT_TAG_LSB+:`PLS_TAG_W];
  assign m_data_tuser = m_data_tid;

  // RETIREMENT
  assign last_presented = head_valid && head_last && !head_final;
  assign retire_valid = fifo_pop && head_last && rst_n;
  assign retire_final = head_final;
  assign retire_tag = m_data_tid;
  assign retire_bypass = head_ctx[BEAT_BYPASS_BIT];
  assign retire_decoder = head_ctx[BEAT_DECODER_LSB+:DECODER_W];
  assign retire_fmt = head_ctx[FMT_BIT];
  assign retire_flips = head_ctx[0+:`PLS_FLIPS_W];

endmodule
