// Decode request, run state and result of the min-sum core, with its two hard-decision halves.

`include "pls_defs.vh"

module pls_core_request #(
    parameter integer Z = 256
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // decode request
    input  wire                             s_req_valid,
    output wire                             s_req_ready,
    input  wire [           `PLS_TAG_W-1:0] s_req_tag,
    input  wire [          `PLS_SLOT_W-1:0] s_req_slot,
    input  wire                             s_req_soft,
    input  wire                             s_req_set,
    input  wire [     `PLS_LLR_TABLE_W-1:0] s_req_llr,
    input  wire [          `PLS_ITER_W-1:0] s_req_max_iter,
    input  wire [         `PLS_STALL_W-1:0] s_req_stall_iters,
    input  wire [    `PLS_DEC_OFFSET_W-1:0] s_req_offset,
    input  wire                             s_req_fmt,
    // decode result
    output wire                             m_done_valid,
    input  wire                             m_done_ready,
    output wire [           `PLS_TAG_W-1:0] m_done_tag,
    output wire                             m_done_half,
    output wire [        `PLS_REASON_W-1:0] m_done_reason,
    output wire [    `PLS_LAYERS_RUN_W-1:0] m_done_layers,
    input  wire [                      1:0] hd_free,
    // stop decision of the convergence monitor
    input  wire                             stop,
    input  wire [        `PLS_REASON_W-1:0] stop_reason,
    input  wire [    `PLS_LAYERS_RUN_W-1:0] stop_layers,
    // settings and state of the decode in flight
    output wire                             accept,
    output wire                             kill,
    output wire                             running,
    output wire                             half,
    output wire                             fmt,
    output wire [          `PLS_SLOT_W-1:0] ch_rd_slot,
    output wire                             ch_rd_soft,
    output wire                             ch_rd_set,
    output wire [          `PLS_ITER_W-1:0] max_iter,
    output wire [         `PLS_STALL_W-1:0] stall_iters,
    output wire [    `PLS_DEC_OFFSET_W-1:0] offset,
    output wire [`PLS_LLR_TABLE_W*Z/16-1:0] llr_table           // one copy per 16 lanes
);

  localparam integer LANE_COPIES = Z / 16;  // LLR table copies, one per 16 lanes

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  // REQUEST AND RESULT
  reg  [                  1:0] state_reg;
  reg  [                  1:0] hd_busy_reg;
  reg                          half_reg;
  reg                          fmt_reg;
  reg  [       `PLS_TAG_W-1:0] tag_reg;
  reg  [      `PLS_SLOT_W-1:0] slot_reg;
  reg                          soft_reg;
  reg                          set_reg;
  reg  [      `PLS_ITER_W-1:0] max_iter_reg;
  reg  [     `PLS_STALL_W-1:0] stall_iters_reg;
  reg  [`PLS_DEC_OFFSET_W-1:0] offset_reg;
  reg  [    `PLS_REASON_W-1:0] reason_reg;
  reg  [`PLS_LAYERS_RUN_W-1:0] layers_reg;

  wire [                  1:0] half_taken;

  assign s_req_ready = rst_n && state_reg == ST_IDLE && hd_busy_reg != 2'b11;
  assign accept = s_req_valid && s_req_ready;
  assign half_taken = !accept ? 2'b00 : hd_busy_reg[0] ? 2'b10 : 2'b01;
  assign running = state_reg == ST_RUN;
  assign kill = state_reg == ST_RUN && stop;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      hd_busy_reg <= 2'b00;
      half_reg    <= 1'b0;
      fmt_reg     <= `PLS_FMT_4K;
    end else begin
      case (state_reg)
        ST_RUN: begin
          if (stop) begin
            state_reg <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (m_done_ready) begin
            state_reg <= ST_IDLE;
          end
        end
        // idle and the spare encoding
        default: begin
          if (accept) begin
            state_reg <= ST_RUN;
            half_reg  <= hd_busy_reg[0];
            fmt_reg   <= s_req_fmt;
          end else begin
            state_reg <= ST_IDLE;
          end
        end
      endcase

      hd_busy_reg <= (hd_busy_reg & ~hd_free) | half_taken;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      tag_reg         <= s_req_tag;
      slot_reg        <= s_req_slot;
      soft_reg        <= s_req_soft;
      set_reg         <= s_req_set;
      max_iter_reg    <= s_req_max_iter;
      stall_iters_reg <= s_req_stall_iters;
      offset_reg      <= s_req_offset;
    end

    if (kill) begin
      reason_reg <= stop_reason;
      layers_reg <= stop_layers;
    end
  end

  // The LLR table has one register copy per 16 lanes, kept apart in synthesis, because every
  // bit of a single copy would select in every lane of both sides.
  reg [`PLS_LLR_TABLE_W*LANE_COPIES-1:0] llr_reg;

  (* keep *)
  always @(posedge clk) begin
    if (accept) begin
      llr_reg <= {LANE_COPIES{s_req_llr}};
    end
  end

  assign m_done_valid  = rst_n && state_reg == ST_DONE;
  assign m_done_tag    = tag_reg;
  assign m_done_half   = half_reg;
  assign m_done_reason = reason_reg;
  assign m_done_layers = layers_reg;

  // SETTINGS OF THE RUNNING DECODE
  assign half          = half_reg;
  assign fmt           = fmt_reg;
  assign ch_rd_slot    = slot_reg;
  assign ch_rd_soft    = soft_reg;
  assign ch_rd_set     = set_reg;
  assign max_iter      = max_iter_reg;
  assign stall_iters   = stall_iters_reg;
  assign offset        = offset_reg;
  assign llr_table     = llr_reg;

endmodule
