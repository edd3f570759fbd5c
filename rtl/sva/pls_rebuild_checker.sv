// Request order, one rebuild at a time and handshakes of the rebuild control.

`include "pls_defs.vh"

module pls_rebuild_checker (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_rbreq_valid,
    input wire                     s_rbreq_ready,
    input wire [   `PLS_TAG_W-1:0] s_rbreq_tag,
    input wire [   `PLS_DIE_W-1:0] s_rbreq_die,
    input wire [    `PLS_DIES-1:0] s_rbreq_mask,
    input wire                     s_rbreq_fmt,
    input wire                     m_mstart_valid,
    input wire                     m_mstart_ready,
    input wire [   `PLS_TAG_W-1:0] m_mstart_tag,
    input wire [   `PLS_DIE_W-1:0] m_mstart_die,
    input wire                     s_mdone_valid,
    input wire                     s_mdone_ready,
    input wire [   `PLS_TAG_W-1:0] s_mdone_tag,
    input wire [`PLS_STATUS_W-1:0] s_mdone_status,
    input wire                     m_rbdone_valid,
    input wire                     m_rbdone_ready,
    input wire [   `PLS_TAG_W-1:0] m_rbdone_tag,
    input wire [`PLS_STATUS_W-1:0] m_rbdone_status,
    input wire [ `PLS_FLIPS_W-1:0] m_rbdone_flips,
    input wire                     acc_start,
    input wire                     acc_start_fmt,
    input wire                     m_frel_valid,
    input wire                     m_frel_ready,
    input wire [   `PLS_TAG_W-1:0] m_frel_tag,
    input wire                     m_frel_fmt,
    input wire                     s_fdone_valid,
    input wire                     s_fdone_ready,
    input wire                     request_allowed,
    input wire                     queue_pop,
    input wire [   `PLS_TAG_W-1:0] queue_tag,
    input wire [   `PLS_DIE_W-1:0] queue_die,
    input wire [    `PLS_DIES-1:0] queue_mask,
    input wire                     end_push,
    input wire [`PLS_STATUS_W-1:0] end_status
);

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // RESET HISTORY
  // Bit k is rst_n as sampled k + 1 edges back.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  default clocking cb @(posedge clk);
  endclocking

  wire rbreq_take = s_rbreq_valid && s_rbreq_ready;
  wire mstart_take = m_mstart_valid && m_mstart_ready;
  wire mdone_take = s_mdone_valid && s_mdone_ready;
  wire rbdone_take = m_rbdone_valid && m_rbdone_ready;
  wire frel_take = m_frel_valid && m_frel_ready;
  wire fdone_take = s_fdone_valid && s_fdone_ready;

  // REQUEST BOOKKEEPING
  // Every request is answered exactly once, and accepted requests start in arrival order.
  logic [`PLS_TAGS-1:0] pending;
  logic [`PLS_TAG_W-1:0] accepted[$];
  logic running;
  logic [`PLS_TAG_W-1:0] running_tag;
  logic [`PLS_DIE_W-1:0] running_die;
  logic [`PLS_DIES-1:0] running_mask;
  logic member_open;
  logic final_sent;
  logic [`PLS_DIES-1:0] started;
  int last_member;
  logic [`PLS_TAGS-1:0] request_fmt;  // format of each pending request

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      accepted.delete();
      running <= 1'b0;
      member_open <= 1'b0;
      final_sent <= 1'b0;
      started <= '0;
      last_member <= -1;
    end else begin
      if (rbreq_take) begin
        pending[s_rbreq_tag] <= 1'b1;
        request_fmt[s_rbreq_tag] <= s_rbreq_fmt;
        if (request_allowed) accepted.push_back(s_rbreq_tag);
      end
      if (rbdone_take) begin
        pending[m_rbdone_tag] <= 1'b0;
      end
      if (queue_pop) begin
        if (accepted.size() > 0) void'(accepted.pop_front());
        running <= 1'b1;
        running_tag <= queue_tag;
        running_die <= queue_die;
        running_mask <= queue_mask;
        final_sent <= 1'b0;
        started <= '0;
        last_member <= -1;
      end
      if (mstart_take) begin
        member_open <= 1'b1;
        started[m_mstart_die] <= 1'b1;
        last_member <= int'(m_mstart_die);
      end
      if (mdone_take) begin
        member_open <= 1'b0;
      end
      if (frel_take) begin
        final_sent <= 1'b1;
      end
      if (end_push) begin
        running <= 1'b0;
      end
    end
  end

  a_tag_once :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) rbreq_take |-> !pending[s_rbreq_tag]);

  a_done_was_requested :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) m_rbdone_valid |-> pending[m_rbdone_tag]);

  a_pop_in_arrival_order :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked)
                   queue_pop |-> accepted.size() > 0 && accepted[0] == queue_tag);

  // ONE REBUILD AT A TIME
  a_one_rebuild :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) queue_pop |-> !running);

  a_start_only_at_pop :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) rst_n_past[0] && acc_start |-> $past(
      queue_pop
  ));

  a_member_of_running_job :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked)
                   m_mstart_valid |-> running && m_mstart_tag == running_tag && !member_open
                   && !final_sent);

  a_member_in_mask :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked)
                   m_mstart_valid |-> running_mask[m_mstart_die] && m_mstart_die != running_die);

  a_members_increasing :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) m_mstart_valid |-> int'(m_mstart_die) > last_member);

  a_mdone_of_open_member :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) mdone_take |-> member_open && s_mdone_tag == running_tag);

  a_final_after_every_member :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked)
                   m_frel_valid |-> running && m_frel_tag == running_tag && !member_open
                   && started == (running_mask & ~(`PLS_DIES'(1) << running_die)));

  // FORMAT
  // The accumulator's start and the final release carry the format of the running request.
  a_start_fmt :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) acc_start |-> acc_start_fmt == request_fmt[running_tag]);

  a_frel_fmt :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) m_frel_valid |-> m_frel_fmt == request_fmt[running_tag]);

  a_fdone_after_final :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) fdone_take |-> final_sent);

  a_flips_only_when_ok :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked)
                   m_rbdone_valid && m_rbdone_status != `PLS_ST_OK |-> m_rbdone_flips == '0);

  a_end_of_running_job :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) end_push |-> running && !member_open);

  a_ok_only_after_final :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) end_push && end_status == `PLS_ST_OK |-> final_sent);

  // PROGRESS
  // A rebuild's report leaves within REPORT_BOUND cycles of its failed member or final-release
  // result, counting cycles in which the report port is ready. Refusals are counted too,
  // because none is taken until the report is queued. The done queue can be full at the end,
  // and the report then leaves behind the DONE_DEPTH reports queued before it.
  localparam integer REPORT_BOUND = 4;
  localparam integer REPORTS_AHEAD = 4;

  wire refused = rbreq_take && !request_allowed;
  wire member_ok = mdone_take && s_mdone_status == `PLS_ST_OK;
  wire [`PLS_DIES-1:0] members_left = running_mask & ~(`PLS_DIES'(1) << running_die) & ~started;
  logic next_member_due;
  logic final_due;
  logic ending;
  logic [`PLS_TAG_W-1:0] ending_tag;
  int wait_count;
  int ahead_count;

  always_ff @(posedge clk) begin
    next_member_due <= rst_n && member_ok && members_left != '0;
    final_due <= rst_n && member_ok && members_left == '0;
    if (!rst_n) begin
      ending <= 1'b0;
      wait_count <= 0;
      ahead_count <= 0;
    end else begin
      if (rbdone_take && ending && m_rbdone_tag == ending_tag) begin
        ending <= 1'b0;
      end
      if ((mdone_take && s_mdone_status != `PLS_ST_OK) || fdone_take) begin
        ending <= 1'b1;
        ending_tag <= running_tag;
        wait_count <= 0;
        ahead_count <= 0;
      end else if (ending) begin
        if (m_rbdone_ready) wait_count <= wait_count + 1;
        if (rbdone_take && m_rbdone_tag != ending_tag) ahead_count <= ahead_count + 1;
      end
    end
  end

  // A report is queued once per request, for a refusal at once and otherwise at the end.
  logic [`PLS_TAGS-1:0] reported;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reported <= '0;
    end else begin
      if (rbdone_take) begin
        reported[m_rbdone_tag] <= 1'b0;
      end
      if (refused) begin
        reported[s_rbreq_tag] <= 1'b1;
      end
      if (end_push) begin
        reported[running_tag] <= 1'b1;
      end
    end
  end

  a_report_queued :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) m_rbdone_valid |-> reported[m_rbdone_tag]);

  a_end_not_reported :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) end_push |-> !reported[running_tag]);

  a_next_member :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) next_member_due |-> m_mstart_valid);

  a_final_release :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) final_due |-> m_frel_valid);

  a_report_bound :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) ending |-> wait_count <= REPORT_BOUND);

  // DONE QUEUE ORDER
  // A finished report has the done queue ahead of refusals.
  wire report_waits = ending && !reported[ending_tag];

  a_no_request_while_report_waits :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) report_waits |-> !rbreq_take);

  a_reports_ahead :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) ending |-> ahead_count <= REPORTS_AHEAD);

  // No request is taken in the cycle in which the final done or a failing member ends the
  // rebuild, because its report needs the queue's room in the next cycle.
  a_no_request_at_rebuild_end :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked)
      fdone_take || (mdone_take && s_mdone_status != `PLS_ST_OK) |-> !s_rbreq_ready);

  // HANDSHAKES
  a_quiet_in_reset :
  assert property (!rst_n |-> !s_rbreq_ready && !m_mstart_valid && !s_mdone_ready
                   && !m_rbdone_valid && !m_frel_valid && !s_fdone_ready);

  a_mstart_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) rst_n && m_mstart_valid && !m_mstart_ready |=> m_mstart_valid
                   && $stable(
      m_mstart_tag
  ) && $stable(
      m_mstart_die
  ));

  a_rbdone_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) rst_n && m_rbdone_valid && !m_rbdone_ready |=> m_rbdone_valid
                   && $stable(
      m_rbdone_tag
  ) && $stable(
      m_rbdone_status
  ) && $stable(
      m_rbdone_flips
  ));

  a_frel_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !clocked) rst_n && m_frel_valid && !m_frel_ready |=> m_frel_valid && $stable(
      m_frel_fmt
  ) && $stable(
      m_frel_tag
  ));

  // COVER POINTS
  c_refusal_waits_for_report :
  cover property (disable iff (!rst_n || !rst_n_past[0] || !clocked) report_waits && s_rbreq_valid && !s_rbreq_ready);

  c_report_waits_for_room :
  cover property (disable iff (!rst_n || !rst_n_past[0] || !clocked) report_waits && !end_push && s_rbreq_valid);

  c_report_behind_full_queue :
  cover property (disable iff (!rst_n || !rst_n_past[0] || !clocked)
                  ending && rbdone_take && m_rbdone_tag == ending_tag
                  && ahead_count == REPORTS_AHEAD);

endmodule

bind pls_rebuild pls_rebuild_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_rbreq_valid(s_rbreq_valid),
    .s_rbreq_ready(s_rbreq_ready),
    .s_rbreq_tag(s_rbreq_tag),
    .s_rbreq_die(s_rbreq_die),
    .s_rbreq_mask(s_rbreq_mask),
    .s_rbreq_fmt(s_rbreq_fmt),
    .m_mstart_valid(m_mstart_valid),
    .m_mstart_ready(m_mstart_ready),
    .m_mstart_tag(m_mstart_tag),
    .m_mstart_die(m_mstart_die),
    .s_mdone_valid(s_mdone_valid),
    .s_mdone_ready(s_mdone_ready),
    .s_mdone_tag(s_mdone_tag),
    .s_mdone_status(s_mdone_status),
    .m_rbdone_valid(m_rbdone_valid),
    .m_rbdone_ready(m_rbdone_ready),
    .m_rbdone_tag(m_rbdone_tag),
    .m_rbdone_status(m_rbdone_status),
    .m_rbdone_flips(m_rbdone_flips),
    .acc_start(acc_start),
    .acc_start_fmt(acc_start_fmt),
    .m_frel_valid(m_frel_valid),
    .m_frel_ready(m_frel_ready),
    .m_frel_tag(m_frel_tag),
    .m_frel_fmt(m_frel_fmt),
    .s_fdone_valid(s_fdone_valid),
    .s_fdone_ready(s_fdone_ready),
    .request_allowed(request_allowed),
    .queue_pop(queue_pop),
    .queue_tag(queue_tag),
    .queue_die(queue_die),
    .queue_mask(queue_mask),
    .end_push(end_push),
    .end_status(status_reg)
);
