// Report and progress proof of the rebuild control at four tags and four dies.

`include "pls_defs.vh"

// Four tags fill the request queue and the done queue, and four dies give up to three members.
`undef PLS_TAG_W
`define PLS_TAG_W 2
`undef PLS_TAGS
`define PLS_TAGS 4
`undef PLS_DIE_W
`define PLS_DIE_W 2
`undef PLS_DIES
`define PLS_DIES 4

module pls_rebuild_formal (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_rbreq_valid,
    input wire [   `PLS_TAG_W-1:0] s_rbreq_tag,
    input wire [   `PLS_DIE_W-1:0] s_rbreq_die,
    input wire [    `PLS_DIES-1:0] s_rbreq_mask,
    input wire                     s_rbreq_fmt,
    input wire                     m_mstart_ready,
    input wire                     s_mdone_valid,
    input wire [   `PLS_TAG_W-1:0] s_mdone_tag,
    input wire [`PLS_STATUS_W-1:0] s_mdone_status,
    input wire [ `PLS_FLIPS_W-1:0] s_mdone_flips,
    input wire                     m_rbdone_ready,
    input wire                     m_frel_ready,
    input wire                     s_fdone_valid,
    input wire                     s_fdone_pass
);

  localparam [1:0] TAG_IDLE = 2'd0;
  localparam [1:0] TAG_QUEUED = 2'd1;  // accepted, waiting in the request queue
  localparam [1:0] TAG_RUNNING = 2'd2;
  localparam [1:0] TAG_REPORTED = 2'd3;  // report queued, not yet taken

  // Cycles from the end of a rebuild to its report, counting only cycles in which the report
  // port is ready and no refused request takes the done queue.
  localparam integer REPORT_BOUND = 3;

  wire                     s_rbreq_ready;
  wire                     m_mstart_valid;
  wire [   `PLS_TAG_W-1:0] m_mstart_tag;
  wire [   `PLS_DIE_W-1:0] m_mstart_die;
  wire                     s_mdone_ready;
  wire                     m_rbdone_valid;
  wire [   `PLS_TAG_W-1:0] m_rbdone_tag;
  wire [`PLS_STATUS_W-1:0] m_rbdone_status;
  wire [ `PLS_FLIPS_W-1:0] m_rbdone_flips;
  wire                     acc_start;
  wire                     acc_start_even;
  wire                     acc_start_fmt;
  wire                     m_frel_valid;
  wire [   `PLS_TAG_W-1:0] m_frel_tag;
  wire                     m_frel_fmt;
  wire                     s_fdone_ready;

  pls_rebuild dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rbreq_valid  (s_rbreq_valid),
      .s_rbreq_ready  (s_rbreq_ready),
      .s_rbreq_tag    (s_rbreq_tag),
      .s_rbreq_die    (s_rbreq_die),
      .s_rbreq_mask   (s_rbreq_mask),
      .s_rbreq_fmt    (s_rbreq_fmt),
      .m_mstart_valid (m_mstart_valid),
      .m_mstart_ready (m_mstart_ready),
      .m_mstart_tag   (m_mstart_tag),
      .m_mstart_die   (m_mstart_die),
      .s_mdone_valid  (s_mdone_valid),
      .s_mdone_ready  (s_mdone_ready),
      .s_mdone_tag    (s_mdone_tag),
      .s_mdone_status (s_mdone_status),
      .s_mdone_flips  (s_mdone_flips),
      .m_rbdone_valid (m_rbdone_valid),
      .m_rbdone_ready (m_rbdone_ready),
      .m_rbdone_tag   (m_rbdone_tag),
      .m_rbdone_status(m_rbdone_status),
      .m_rbdone_flips (m_rbdone_flips),
      .acc_start      (acc_start),
      .acc_start_even (acc_start_even),
      .acc_start_fmt  (acc_start_fmt),
      .m_frel_valid   (m_frel_valid),
      .m_frel_ready   (m_frel_ready),
      .m_frel_tag     (m_frel_tag),
      .m_frel_fmt     (m_frel_fmt),
      .s_fdone_valid  (s_fdone_valid),
      .s_fdone_ready  (s_fdone_ready),
      .s_fdone_pass   (s_fdone_pass)
  );

  // RESET AT START
  reg started_reg = 1'b0;
  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @* begin
    if (!started_reg) assume (!rst_n);
  end

  // SHADOW REQUESTS
  wire                          rbreq_take = s_rbreq_valid && s_rbreq_ready;
  wire                          mstart_take = m_mstart_valid && m_mstart_ready;
  wire                          mdone_take = s_mdone_valid && s_mdone_ready;
  wire                          rbdone_take = m_rbdone_valid && m_rbdone_ready;
  wire                          frel_take = m_frel_valid && m_frel_ready;
  wire                          fdone_take = s_fdone_valid && s_fdone_ready;
  wire                          refused = rbreq_take && !dut.request_allowed;

  reg     [ `PLS_TAGS-1:0][1:0] state_reg;
  reg     [ `PLS_TAGS-1:0]      fmt_reg;  // format of each accepted request
  reg                           running_reg;
  reg     [`PLS_TAG_W-1:0]      running_tag_reg;
  reg     [ `PLS_DIES-1:0]      members_reg;  // member dies not yet started
  reg                           member_open_reg;
  reg                           final_open_reg;
  reg                           next_member_due_reg;
  reg                           final_due_reg;
  reg                           ending_reg;  // last result in, report not yet taken
  reg     [`PLS_TAG_W-1:0]      ending_tag_reg;
  reg     [           3:0]      wait_reg;
  integer                       tag;

  wire    [ `PLS_DIES-1:0]      queue_own = {{(`PLS_DIES - 1) {1'b0}}, 1'b1} << dut.queue_die;
  wire    [ `PLS_DIES-1:0]      members_left = members_reg & ~(mstart_take ? 1 << m_mstart_die : 0);
  wire                          member_ok = mdone_take && s_mdone_status == `PLS_ST_OK;
  wire                          ends = (mdone_take && s_mdone_status != `PLS_ST_OK) || fdone_take;

  always @(posedge clk) begin
    next_member_due_reg <= rst_n && member_ok && members_reg != {`PLS_DIES{1'b0}};
    final_due_reg <= rst_n && member_ok && members_reg == {`PLS_DIES{1'b0}};

    if (!rst_n) begin
      state_reg       <= {`PLS_TAGS{TAG_IDLE}};
      running_reg     <= 1'b0;
      member_open_reg <= 1'b0;
      final_open_reg  <= 1'b0;
      ending_reg      <= 1'b0;
    end else begin
      if (rbreq_take) state_reg[s_rbreq_tag] <= dut.request_allowed ? TAG_QUEUED : TAG_REPORTED;
      if (rbreq_take) fmt_reg[s_rbreq_tag] <= s_rbreq_fmt;
      if (dut.queue_pop) begin
        state_reg[dut.queue_tag] <= TAG_RUNNING;
        running_reg <= 1'b1;
        running_tag_reg <= dut.queue_tag;
        members_reg <= dut.queue_mask & ~queue_own;
      end
      if (dut.end_push) begin
        state_reg[dut.tag_reg] <= TAG_REPORTED;
        running_reg <= 1'b0;
      end
      if (rbdone_take) begin
        state_reg[m_rbdone_tag] <= TAG_IDLE;
        if (ending_reg && m_rbdone_tag == ending_tag_reg) ending_reg <= 1'b0;
      end

      if (mstart_take) begin
        member_open_reg <= 1'b1;
        members_reg <= members_left;
      end
      if (mdone_take) member_open_reg <= 1'b0;
      if (frel_take) final_open_reg <= 1'b1;
      if (fdone_take) final_open_reg <= 1'b0;

      if (ends) begin
        ending_reg     <= 1'b1;
        ending_tag_reg <= running_tag_reg;
        wait_reg       <= 4'd0;
      end else if (ending_reg && m_rbdone_ready && !refused && wait_reg != 4'd15) begin
        wait_reg <= wait_reg + 1'b1;
      end
    end
  end

  // SEQUENCER RULES
  // One request per job at a time, a member result only for the member read started last,
  // and a final-release result only for the final release sent.
  always @* begin
    if (rst_n && s_rbreq_valid) assume (state_reg[s_rbreq_tag] == TAG_IDLE);
    if (rst_n && s_mdone_valid) assume (member_open_reg && s_mdone_tag == running_tag_reg);
    if (rst_n && s_fdone_valid) assume (final_open_reg);
  end

  // PROPERTIES
  // Every accepted request ends with exactly one report.
  a_pop_queued :
  assert property (@(posedge clk) !(rst_n && dut.queue_pop) || state_reg[dut.queue_tag] == TAG_QUEUED);

  a_end_running :
  assert property (@(posedge clk)
      !(rst_n && dut.end_push) || (running_reg && state_reg[dut.tag_reg] == TAG_RUNNING
      && dut.tag_reg == running_tag_reg && !member_open_reg && !final_open_reg));

  a_report_reported :
  assert property (@(posedge clk) !(rst_n && m_rbdone_valid) || state_reg[m_rbdone_tag] == TAG_REPORTED);

  a_running_one :
  assert property (@(posedge clk) !(rst_n && dut.queue_pop) || !running_reg);

  // A member result with members left starts the next member in the following cycle, and the
  // last one sends the final release in the following cycle.
  a_next_member :
  assert property (@(posedge clk) !(rst_n && next_member_due_reg) || m_mstart_valid);

  a_final_release :
  assert property (@(posedge clk) !(rst_n && final_due_reg) || m_frel_valid);

  // The accumulator start and the final release carry the running request's format.
  a_start_fmt :
  assert property (@(posedge clk) !(rst_n && acc_start) || acc_start_fmt == fmt_reg[running_tag_reg]);

  a_frel_fmt :
  assert property (@(posedge clk) !(rst_n && m_frel_valid) || m_frel_fmt == fmt_reg[running_tag_reg]);

  // A failed member or the final-release result leads to the report within the bound.
  a_report_bound :
  assert property (@(posedge clk) !(rst_n && ending_reg) || wait_reg <= REPORT_BOUND);

  // STRENGTHENING INVARIANTS
  // The request queue and the done queue hold exactly the tags of their shadow state, each
  // once, and the control state follows the shadow rebuild.
  localparam integer DEPTH = `PLS_TAGS;
  localparam integer DONE_DEPTH = 4;
  localparam integer REQ_TAG_LSB = `PLS_DIE_W + `PLS_DIES;
  localparam integer REQ_FMT_BIT = `PLS_TAG_W + `PLS_DIE_W + `PLS_DIES;
  localparam integer DONE_W = `PLS_TAG_W + `PLS_STATUS_W + `PLS_FLIPS_W;
  localparam integer DONE_TAG_LSB = `PLS_STATUS_W + `PLS_FLIPS_W;
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_MEMBER = 3'd2;
  localparam [2:0] STATE_MEMBER_WAIT = 3'd3;
  localparam [2:0] STATE_FINAL = 3'd4;
  localparam [2:0] STATE_FINAL_WAIT = 3'd5;
  localparam [2:0] STATE_END = 3'd6;

  reg [`PLS_TAG_W-1:0] request_entry[DEPTH+1];  // entry 0 is the output stage
  reg request_entry_fmt[DEPTH+1];
  reg [`PLS_TAG_W-1:0] done_entry[DONE_DEPTH];
  reg request_queue_ok;
  reg done_queue_ok;
  reg control_ok;
  reg ending_ok;
  integer queued_tags;
  integer running_tags;
  integer reported_tags;
  integer entry;
  integer other;

  always @* begin
    queued_tags   = 0;
    running_tags  = 0;
    reported_tags = 0;
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      if (state_reg[tag] == TAG_QUEUED) queued_tags = queued_tags + 1;
      if (state_reg[tag] == TAG_RUNNING) running_tags = running_tags + 1;
      if (state_reg[tag] == TAG_REPORTED) reported_tags = reported_tags + 1;
    end

    request_entry[0] = dut.u_request_fifo.fetched_reg
        ? dut.u_request_fifo.u_ram.g_flops.g_group[0].rd_data_reg[REQ_TAG_LSB+:`PLS_TAG_W]
        : dut.u_request_fifo.hold_data_reg[REQ_TAG_LSB+:`PLS_TAG_W];
    request_entry_fmt[0] = dut.u_request_fifo.fetched_reg
        ? dut.u_request_fifo.u_ram.g_flops.g_group[0].rd_data_reg[REQ_FMT_BIT]
        : dut.u_request_fifo.hold_data_reg[REQ_FMT_BIT];
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      request_entry[entry+1] = dut.u_request_fifo.u_ram.g_flops.g_group[0].mem[
          (dut.u_request_fifo.rd_ptr_reg + entry) % DEPTH][REQ_TAG_LSB+:`PLS_TAG_W];
      request_entry_fmt[entry+1] = dut.u_request_fifo.u_ram.g_flops.g_group[0].mem[
          (dut.u_request_fifo.rd_ptr_reg + entry) % DEPTH][REQ_FMT_BIT];
    end
    for (entry = 0; entry < DONE_DEPTH; entry = entry + 1) begin
      done_entry[entry] = dut.done_queue_reg[entry*DONE_W+DONE_TAG_LSB+:`PLS_TAG_W];
    end

    request_queue_ok = dut.u_request_fifo.count_reg == dut.u_request_fifo.ram_count_reg
        + dut.u_request_fifo.out_valid_reg
        && dut.u_request_fifo.wr_ptr_reg
        == (dut.u_request_fifo.rd_ptr_reg + dut.u_request_fifo.ram_count_reg) % DEPTH
        && dut.u_request_fifo.count_reg == queued_tags
        && (!dut.u_request_fifo.fetched_reg || dut.u_request_fifo.out_valid_reg);
    for (entry = 0; entry <= DEPTH; entry = entry + 1) begin
      if (entry == 0 ? dut.u_request_fifo.out_valid_reg
          : entry <= dut.u_request_fifo.ram_count_reg) begin
        if (state_reg[request_entry[entry]] != TAG_QUEUED) request_queue_ok = 1'b0;
        if (request_entry_fmt[entry] != fmt_reg[request_entry[entry]]) request_queue_ok = 1'b0;
        for (other = entry + 1; other <= DEPTH; other = other + 1) begin
          if (other <= dut.u_request_fifo.ram_count_reg
              && request_entry[other] == request_entry[entry]) begin
            request_queue_ok = 1'b0;
          end
        end
      end
    end

    done_queue_ok = dut.done_count_reg == reported_tags;
    for (entry = 0; entry < DONE_DEPTH; entry = entry + 1) begin
      if (entry < dut.done_count_reg) begin
        if (state_reg[done_entry[entry]] != TAG_REPORTED) done_queue_ok = 1'b0;
        for (other = entry + 1; other < DONE_DEPTH; other = other + 1) begin
          if (other < dut.done_count_reg && done_entry[other] == done_entry[entry]) begin
            done_queue_ok = 1'b0;
          end
        end
      end
    end

    control_ok = running_reg == (dut.state_reg != STATE_IDLE) && dut.state_reg <= STATE_END
        && running_tags == (running_reg ? 1 : 0)
        && (!running_reg || (dut.tag_reg == running_tag_reg
        && state_reg[running_tag_reg] == TAG_RUNNING && dut.remaining_reg == members_reg
        && dut.fmt_reg == fmt_reg[running_tag_reg]))
        && member_open_reg == (dut.state_reg == STATE_MEMBER_WAIT)
        && final_open_reg == (dut.state_reg == STATE_FINAL_WAIT)
        && (!next_member_due_reg || dut.state_reg == STATE_MEMBER)
        && (!final_due_reg || dut.state_reg == STATE_FINAL);

    // The report of the ending rebuild is at place entry of the done queue.
    ending_ok = dut.state_reg != STATE_END
        || (ending_reg && ending_tag_reg == running_tag_reg && wait_reg == 4'd0);
    if (ending_reg) begin
      if (state_reg[ending_tag_reg] == TAG_RUNNING) begin
        if (dut.state_reg != STATE_END) ending_ok = 1'b0;
      end else if (state_reg[ending_tag_reg] == TAG_REPORTED) begin
        for (entry = 0; entry < DONE_DEPTH; entry = entry + 1) begin
          if (entry < dut.done_count_reg && done_entry[entry] == ending_tag_reg
              && wait_reg + entry > REPORT_BOUND) begin
            ending_ok = 1'b0;
          end
        end
      end else begin
        ending_ok = 1'b0;
      end
    end
  end

  a_request_queue :
  assert property (@(posedge clk) !rst_n || request_queue_ok);

  a_done_queue :
  assert property (@(posedge clk) !rst_n || done_queue_ok);

  a_control :
  assert property (@(posedge clk) !rst_n || control_ok);

  a_ending :
  assert property (@(posedge clk) !rst_n || ending_ok);

endmodule
