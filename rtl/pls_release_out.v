// Release output engine: bypass and decoded packets on the data-out stream.

`include "pls_defs.vh"

module pls_release_out #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4
) (
    input wire clk,
    input wire rst_n,

    // BYPASS REQUESTS
    input  wire                   bypass_push,
    output wire                   bypass_can_take,
    input  wire [ `PLS_TAG_W-1:0] bypass_tag,
    input  wire [`PLS_SLOT_W-1:0] bypass_slot,

    // CHECKED CODEWORDS
    input  wire                    decoded_push,
    output wire                    decoded_can_take,
    input  wire [  `PLS_TAG_W-1:0] decoded_tag,
    input  wire [ `PLS_CORE_W-1:0] decoded_core,
    input  wire                    decoded_half,
    input  wire [`PLS_FLIPS_W-1:0] decoded_flips,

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

    // DECODED DATA OUT
    output wire                  m_data_tvalid,
    input  wire                  m_data_tready,
    output wire [         Z-1:0] m_data_tdata,
    output wire                  m_data_tlast,
    output wire [`PLS_TAG_W-1:0] m_data_tid,
    output wire [`PLS_TAG_W-1:0] m_data_tuser,

    // PACKET RETIREMENT
    input  wire                    allow_last,      // a last beat may be presented
    output wire                    last_presented,
    output wire                    retire_valid,
    output wire [  `PLS_TAG_W-1:0] retire_tag,
    output wire                    retire_bypass,
    output wire [ `PLS_CORE_W-1:0] retire_core,
    output wire                    retire_half,
    output wire [`PLS_FLIPS_W-1:0] retire_flips
);

  localparam integer BYPASS_W = `PLS_TAG_W + `PLS_SLOT_W;
  localparam integer DECODED_W = `PLS_TAG_W + `PLS_CORE_W + 1 + `PLS_FLIPS_W;
  localparam integer CTX_W = `PLS_TAG_W + 1 + `PLS_CORE_W + 1 + `PLS_FLIPS_W;  // with bypass flag
  localparam integer BEAT_W = Z + 1 + CTX_W;  // data, last, context
  localparam integer FIFO_DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam [`PLS_COL_W-1:0] LAST_COL = `PLS_INFO_COLS - 1;

  // BYPASS QUEUE
  reg  [ 2*BYPASS_W-1:0] bypass_queue_reg;
  reg  [            1:0] bypass_count_reg;
  wire                   bypass_pop;

  wire [ `PLS_TAG_W-1:0] bypass_head_tag = bypass_queue_reg[`PLS_SLOT_W+:`PLS_TAG_W];
  wire [`PLS_SLOT_W-1:0] bypass_head_slot = bypass_queue_reg[0+:`PLS_SLOT_W];

  assign bypass_can_take = rst_n && bypass_count_reg != 2'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_count_reg <= 2'd0;
    end else begin
      bypass_count_reg <= bypass_count_reg + {1'b0, bypass_push} - {1'b0, bypass_pop};
    end
  end

  always @(posedge clk) begin
    if (bypass_pop) begin
      bypass_queue_reg[0+:BYPASS_W] <= bypass_queue_reg[BYPASS_W+:BYPASS_W];
    end
    if (bypass_push) begin
      if (bypass_count_reg == 2'd0 || (bypass_count_reg == 2'd1 && bypass_pop)) begin
        bypass_queue_reg[0+:BYPASS_W] <= {bypass_tag, bypass_slot};
      end else begin
        bypass_queue_reg[BYPASS_W+:BYPASS_W] <= {bypass_tag, bypass_slot};
      end
    end
  end

  // DECODED QUEUE
  reg [2*DECODED_W-1:0] decoded_queue_reg;
  reg [1:0] decoded_count_reg;
  wire decoded_pop;

  wire [  `PLS_TAG_W-1:0] decoded_head_tag =
      decoded_queue_reg[`PLS_CORE_W+1+`PLS_FLIPS_W+:`PLS_TAG_W];
  wire [`PLS_CORE_W-1:0] decoded_head_core = decoded_queue_reg[1+`PLS_FLIPS_W+:`PLS_CORE_W];
  wire decoded_head_half = decoded_queue_reg[`PLS_FLIPS_W];
  wire [`PLS_FLIPS_W-1:0] decoded_head_flips = decoded_queue_reg[0+:`PLS_FLIPS_W];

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
        decoded_queue_reg[0+:DECODED_W] <= {decoded_tag, decoded_core, decoded_half, decoded_flips};
      end else begin
        decoded_queue_reg[DECODED_W+:DECODED_W] <= {
          decoded_tag, decoded_core, decoded_half, decoded_flips
        };
      end
    end
  end

  // BEAT ISSUE
  // A waiting bypass packet takes the stream from an open decoded packet between beats. When a
  // bypass packet ends with another one queued, the decoded packet is finished first so that
  // it cannot be held off without bound.
  reg [`PLS_COL_W-1:0] bypass_col_reg;
  reg [`PLS_COL_W-1:0] decoded_col_reg;
  reg finish_decoded_reg;
  reg [PTR_W:0] fifo_count_reg;
  reg [1:0] read_valid_reg;

  wire [PTR_W:0] in_use = fifo_count_reg + {{PTR_W{1'b0}}, read_valid_reg[0]}
      + {{PTR_W{1'b0}}, read_valid_reg[1]};
  wire credit = in_use < FIFO_DEPTH[PTR_W:0];
  wire bypass_waiting = bypass_count_reg != 2'd0;
  wire decoded_waiting = decoded_count_reg != 2'd0;
  wire decoded_open = decoded_col_reg != {`PLS_COL_W{1'b0}};
  wire pick_bypass = bypass_waiting && !finish_decoded_reg;
  wire issue_bypass = credit && pick_bypass;
  wire issue_decoded = credit && !pick_bypass && decoded_waiting;
  wire bypass_end = issue_bypass && bypass_col_reg == LAST_COL;
  wire decoded_end = issue_decoded && decoded_col_reg == LAST_COL;

  assign bypass_pop  = bypass_end;
  assign decoded_pop = decoded_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_col_reg <= {`PLS_COL_W{1'b0}};
      decoded_col_reg <= {`PLS_COL_W{1'b0}};
      finish_decoded_reg <= 1'b0;
    end else begin
      if (bypass_end) begin
        bypass_col_reg <= {`PLS_COL_W{1'b0}};
      end else if (issue_bypass) begin
        bypass_col_reg <= bypass_col_reg + 1'b1;
      end

      if (decoded_end) begin
        decoded_col_reg <= {`PLS_COL_W{1'b0}};
      end else if (issue_decoded) begin
        decoded_col_reg <= decoded_col_reg + 1'b1;
      end

      if (decoded_end) begin
        finish_decoded_reg <= 1'b0;
      end else if (bypass_end && decoded_open && (bypass_count_reg == 2'd2 || bypass_push)) begin
        finish_decoded_reg <= 1'b1;
      end
    end
  end

  assign raw_rd_en   = issue_bypass;
  assign raw_rd_slot = bypass_head_slot;
  assign raw_rd_col  = bypass_col_reg;

  genvar core;
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core_en
      assign hd_rd_en[core] = issue_decoded && decoded_head_core == core;
    end
  endgenerate
  assign hd_rd_half = decoded_head_half;
  assign hd_rd_col  = decoded_col_reg;

  // READ DATA ALIGNMENT
  reg [2*CTX_W-1:0] read_ctx_reg;
  reg [1:0] read_last_reg;

  wire [CTX_W-1:0] issue_ctx = issue_bypass
      ? {bypass_head_tag, 1'b1, {`PLS_CORE_W{1'b0}}, 1'b0, {`PLS_FLIPS_W{1'b0}}}
      : {decoded_head_tag, 1'b0, decoded_head_core, decoded_head_half, decoded_head_flips};
  wire [CTX_W-1:0] arrive_ctx = read_ctx_reg[CTX_W+:CTX_W];
  wire arrive_bypass = arrive_ctx[`PLS_CORE_W+1+`PLS_FLIPS_W];
  wire [`PLS_CORE_W-1:0] arrive_core = arrive_ctx[1+`PLS_FLIPS_W+:`PLS_CORE_W];
  wire [Z-1:0] arrive_data = arrive_bypass ? raw_rd_data : hd_rd_data[arrive_core*Z+:Z];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 2'b00;
    end else begin
      read_valid_reg <= {read_valid_reg[0], issue_bypass || issue_decoded};
    end
  end

  always @(posedge clk) begin
    read_ctx_reg  <= {read_ctx_reg[0+:CTX_W], issue_ctx};
    read_last_reg <= {read_last_reg[0], bypass_end || decoded_end};
  end

  // BEAT FIFO
  reg  [BEAT_W*FIFO_DEPTH-1:0] fifo_reg;
  reg  [            PTR_W-1:0] fifo_head_reg;
  reg  [            PTR_W-1:0] fifo_tail_reg;

  wire                         fifo_push = read_valid_reg[1];
  wire [           BEAT_W-1:0] head_beat = fifo_reg[fifo_head_reg*BEAT_W+:BEAT_W];
  wire                         head_valid = fifo_count_reg != {(PTR_W + 1) {1'b0}};
  wire                         head_last = head_beat[CTX_W];
  wire [            CTX_W-1:0] head_ctx = head_beat[CTX_W-1:0];
  wire                         out_valid = head_valid && (!head_last || allow_last);
  wire                         fifo_pop = out_valid && m_data_tready;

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
      fifo_reg[fifo_tail_reg*BEAT_W+:BEAT_W] <= {arrive_data, read_last_reg[1], arrive_ctx};
    end
  end

  assign m_data_tvalid = out_valid && rst_n;
  assign m_data_tdata = head_beat[CTX_W+1+:Z];
  assign m_data_tlast = head_last;
  assign m_data_tid = head_ctx[`PLS_CORE_W+2+`PLS_FLIPS_W+:`PLS_TAG_W];
  assign m_data_tuser = m_data_tid;

  // RETIREMENT
  assign last_presented = head_valid && head_last;
  assign retire_valid = fifo_pop && head_last && rst_n;
  assign retire_tag = m_data_tid;
  assign retire_bypass = head_ctx[`PLS_CORE_W+1+`PLS_FLIPS_W];
  assign retire_core = head_ctx[1+`PLS_FLIPS_W+:`PLS_CORE_W];
  assign retire_half = head_ctx[`PLS_FLIPS_W];
  assign retire_flips = head_ctx[0+:`PLS_FLIPS_W];

endmodule
