// XOR rebuild control: one stripe rebuild at a time, members in increasing die order.

`include "pls_defs.vh"

module pls_rebuild (
    input wire clk,
    input wire rst_n,

    // REBUILD REQUESTS
    input  wire                  s_rbreq_valid,
    output wire                  s_rbreq_ready,
    input  wire [`PLS_TAG_W-1:0] s_rbreq_tag,
    input  wire [`PLS_DIE_W-1:0] s_rbreq_die,
    input  wire [ `PLS_DIES-1:0] s_rbreq_mask,
    input  wire                  s_rbreq_fmt,

    // MEMBER START
    output wire                  m_mstart_valid,
    input  wire                  m_mstart_ready,
    output wire [`PLS_TAG_W-1:0] m_mstart_tag,
    output wire [`PLS_DIE_W-1:0] m_mstart_die,

    // MEMBER DONE
    input  wire                     s_mdone_valid,
    output wire                     s_mdone_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // checked against the running job by the bound checker
    input  wire [   `PLS_TAG_W-1:0] s_mdone_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`PLS_STATUS_W-1:0] s_mdone_status,
    input  wire [ `PLS_FLIPS_W-1:0] s_mdone_flips,

    // REBUILD DONE
    output wire                     m_rbdone_valid,
    input  wire                     m_rbdone_ready,
    output wire [   `PLS_TAG_W-1:0] m_rbdone_tag,
    output wire [`PLS_STATUS_W-1:0] m_rbdone_status,
    output wire [ `PLS_FLIPS_W-1:0] m_rbdone_flips,

    // ACCUMULATOR START
    output wire acc_start,
    output wire acc_start_even,
    output wire acc_start_fmt,

    // FINAL RELEASE
    output wire                  m_frel_valid,
    input  wire                  m_frel_ready,
    output wire [`PLS_TAG_W-1:0] m_frel_tag,
    output wire                  m_frel_fmt,
    input  wire                  s_fdone_valid,
    output wire                  s_fdone_ready,
    input  wire                  s_fdone_pass
);

  localparam integer REQ_W = 1 + `PLS_TAG_W + `PLS_DIE_W + `PLS_DIES;
  localparam integer DONE_W = `PLS_TAG_W + `PLS_STATUS_W + `PLS_FLIPS_W;
  localparam integer DONE_DEPTH = 4;
  localparam [`PLS_FLIPS_W-1:0] FLIPS_MAX = {`PLS_FLIPS_W{1'b1}};

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_START = 3'd1;
  localparam [2:0] STATE_MEMBER = 3'd2;
  localparam [2:0] STATE_MEMBER_WAIT = 3'd3;
  localparam [2:0] STATE_FINAL = 3'd4;
  localparam [2:0] STATE_FINAL_WAIT = 3'd5;
  localparam [2:0] STATE_END = 3'd6;

  // ENTRY RULE
  wire [`PLS_DIES-1:0] request_own = {{(`PLS_DIES - 1) {1'b0}}, 1'b1} << s_rbreq_die;
  wire request_allowed = (s_rbreq_mask & request_own) != {`PLS_DIES{1'b0}}
      && (s_rbreq_mask & ~request_own) != {`PLS_DIES{1'b0}};

  // DONE QUEUE
  // Refusals and finished rebuilds share one queue, so their reports leave in the order they
  // arose. No request is taken from the cycle in which a rebuild ends until its report is
  // queued, so a run of refusals cannot keep it out of the queue.
  reg [DONE_W*DONE_DEPTH-1:0] done_queue_reg;
  reg [2:0] done_count_reg;
  wire done_pop = m_rbdone_valid && m_rbdone_ready;
  wire done_has_room = done_count_reg != DONE_DEPTH[2:0];
  wire request_fifo_ready;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  // A request met in the cycle in which the rebuild ends would take the room that its report
  // needs in the next cycle, so the port is closed in that cycle too.
  wire rebuild_ending = (state_reg == STATE_FINAL_WAIT && s_fdone_valid)
      || (state_reg == STATE_MEMBER_WAIT && s_mdone_valid && s_mdone_status != `PLS_ST_OK);

  assign s_rbreq_ready = rst_n && request_fifo_ready && done_has_room && state_reg != STATE_END
      && !rebuild_ending;

  wire request_take = s_rbreq_valid && s_rbreq_ready;
  wire refuse_push = request_take && !request_allowed;

  reg [`PLS_TAG_W-1:0] tag_reg;
  reg fmt_reg;
  reg [`PLS_STATUS_W-1:0] status_reg;
  reg [`PLS_FLIPS_W-1:0] flips_reg;
  wire end_push = state_reg == STATE_END && done_has_room;
  wire done_push = refuse_push || end_push;
  wire [DONE_W-1:0] done_entry = refuse_push
      ? {s_rbreq_tag, `PLS_ST_UNCORRECTABLE, {`PLS_FLIPS_W{1'b0}}}
      : {tag_reg, status_reg, flips_reg};
  wire [2:0] done_slot = done_count_reg - {2'd0, done_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      done_count_reg <= 3'd0;
    end else begin
      done_count_reg <= done_count_reg + {2'd0, done_push} - {2'd0, done_pop};
    end
  end

  integer entry;
  always @(posedge clk) begin
    if (done_pop) begin
      for (entry = 0; entry < DONE_DEPTH - 1; entry = entry + 1) begin
        done_queue_reg[entry*DONE_W+:DONE_W] <= done_queue_reg[(entry+1)*DONE_W+:DONE_W];
      end
    end
    if (done_push) begin
      done_queue_reg[done_slot*DONE_W+:DONE_W] <= done_entry;
    end
  end

  assign m_rbdone_valid  = rst_n && done_count_reg != 3'd0;
  assign m_rbdone_tag    = done_queue_reg[`PLS_STATUS_W+`PLS_FLIPS_W+:`PLS_TAG_W];
  assign m_rbdone_status = done_queue_reg[`PLS_FLIPS_W+:`PLS_STATUS_W];
  assign m_rbdone_flips  = done_queue_reg[0+:`PLS_FLIPS_W];

  // REQUEST QUEUE
  wire             queue_valid;
  wire [REQ_W-1:0] queue_data;
  wire             queue_pop = queue_valid && state_reg == STATE_IDLE;

  pls_fifo #(
      .WIDTH (REQ_W),
      .DEPTH (`PLS_TAGS),
      .ADDR_W(`PLS_TAG_W)
  ) u_request_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(request_take && request_allowed),
      .s_ready(request_fifo_ready),
      .s_data({s_rbreq_fmt, s_rbreq_tag, s_rbreq_die, s_rbreq_mask}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data(queue_data)
  );

  wire                     queue_fmt = queue_data[REQ_W-1];
  wire    [`PLS_TAG_W-1:0] queue_tag = queue_data[`PLS_DIE_W+`PLS_DIES+:`PLS_TAG_W];
  wire    [`PLS_DIE_W-1:0] queue_die = queue_data[`PLS_DIES+:`PLS_DIE_W];
  wire    [ `PLS_DIES-1:0] queue_mask = queue_data[0+:`PLS_DIES];
  wire    [ `PLS_DIES-1:0] queue_own = {{(`PLS_DIES - 1) {1'b0}}, 1'b1} << queue_die;

  // MEMBER SELECTION
  reg     [ `PLS_DIES-1:0] remaining_reg;
  reg     [`PLS_DIE_W-1:0] member_die;
  integer                  die;

  always @(*) begin
    member_die = {`PLS_DIE_W{1'b0}};
    for (die = `PLS_DIES - 1; die >= 0; die = die - 1) begin
      if (remaining_reg[die]) begin
        member_die = die[`PLS_DIE_W-1:0];
      end
    end
  end

  wire [`PLS_DIES-1:0] member_bit = {{(`PLS_DIES - 1) {1'b0}}, 1'b1} << member_die;
  wire [`PLS_DIES-1:0] remaining_after = remaining_reg & ~member_bit;

  // MEMBER RESULTS
  wire mstart_take = m_mstart_valid && m_mstart_ready;
  wire mdone_take = s_mdone_valid && s_mdone_ready;
  wire fdone_take = s_fdone_valid && s_fdone_ready;
  wire frel_take = m_frel_valid && m_frel_ready;
  wire [`PLS_FLIPS_W:0] flips_total = {1'b0, flips_reg} + {1'b0, s_mdone_flips};
  wire [`PLS_FLIPS_W-1:0] flips_saturated = flips_total[`PLS_FLIPS_W] ? FLIPS_MAX
      : flips_total[`PLS_FLIPS_W-1:0];

  // JOB STATE
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_START: begin
        state_next = STATE_MEMBER;
      end
      STATE_MEMBER: begin
        if (mstart_take) begin
          state_next = STATE_MEMBER_WAIT;
        end
      end
      STATE_MEMBER_WAIT: begin
        if (mdone_take) begin
          if (s_mdone_status != `PLS_ST_OK) begin
            state_next = STATE_END;
          end else if (remaining_reg == {`PLS_DIES{1'b0}}) begin
            state_next = STATE_FINAL;
          end else begin
            state_next = STATE_MEMBER;
          end
        end
      end
      STATE_FINAL: begin
        if (frel_take) begin
          state_next = STATE_FINAL_WAIT;
        end
      end
      STATE_FINAL_WAIT: begin
        if (fdone_take) begin
          state_next = STATE_END;
        end
      end
      STATE_END: begin
        if (end_push) begin
          state_next = STATE_IDLE;
        end
      end
      // idle and the spare encoding
      default: begin
        state_next = queue_pop ? STATE_START : STATE_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      remaining_reg <= {`PLS_DIES{1'b0}};
      flips_reg <= {`PLS_FLIPS_W{1'b0}};
      status_reg <= `PLS_ST_OK;
      tag_reg <= {`PLS_TAG_W{1'b0}};
      fmt_reg <= `PLS_FMT_4K;
    end else begin
      state_reg <= state_next;

      if (queue_pop) begin
        tag_reg <= queue_tag;
        fmt_reg <= queue_fmt;
        remaining_reg <= queue_mask & ~queue_own;
        flips_reg <= {`PLS_FLIPS_W{1'b0}};
        status_reg <= `PLS_ST_OK;
      end else if (mstart_take) begin
        remaining_reg <= remaining_after;
      end

      if (mdone_take) begin
        case (s_mdone_status)
          `PLS_ST_OK: flips_reg <= flips_saturated;
          `PLS_ST_READ_ERROR: status_reg <= `PLS_ST_READ_ERROR;
          default: status_reg <= `PLS_ST_UNCORRECTABLE;
        endcase
      end

      if (fdone_take && !s_fdone_pass) begin
        status_reg <= `PLS_ST_UNCORRECTABLE;
      end

      if ((mdone_take && s_mdone_status != `PLS_ST_OK) || (fdone_take && !s_fdone_pass)) begin
        flips_reg <= {`PLS_FLIPS_W{1'b0}};
      end
    end
  end

  // OUTPUTS
  // An even member count starts from the constant codeword of the job's format, whose CRC field
  // makes the sum of an even number of valid codewords carry a valid CRC again.
  assign acc_start = state_reg == STATE_START;
  assign acc_start_even = ~^remaining_reg;
  assign acc_start_fmt = fmt_reg;

  assign m_mstart_valid = rst_n && state_reg == STATE_MEMBER;
  assign m_mstart_tag = tag_reg;
  assign m_mstart_die = member_die;

  assign s_mdone_ready = rst_n && state_reg == STATE_MEMBER_WAIT;

  assign m_frel_valid = rst_n && state_reg == STATE_FINAL;
  assign m_frel_tag = tag_reg;
  assign m_frel_fmt = fmt_reg;
  assign s_fdone_ready = rst_n && state_reg == STATE_FINAL_WAIT;

endmodule
