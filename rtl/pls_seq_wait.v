// Soft-read wait queues of the recovery sequencer and their grant events.

`include "pls_defs.vh"

module pls_seq_wait (
    input wire clk,
    input wire rst_n,

    // JOBS REACHING THE SOFT STEP
    input wire                  push_valid,
    input wire [`PLS_TAG_W-1:0] push_tag,
    input wire                  push_member,

    // RESOURCES
    input  wire [    `PLS_SLOTS-1:0] slot_free,
    input  wire [`PLS_SOFT_SETS-1:0] set_free,
    output wire [    `PLS_SLOTS-1:0] claim,       // slot kept from the header lookup
    output wire [   `PLS_SLOT_W-1:0] grant_slot,
    output wire                      grant_set,
    output wire                      grant_ready, // the queue head can be served now

    // GRANT EVENTS
    output wire                  ev_valid,
    input  wire                  ev_ready,
    output wire [`PLS_TAG_W-1:0] ev_tag,
    input  wire                  done,      // the grant left E1, its head is popped

    // BOUND CHECKER
    output wire [`PLS_TAG_W:0] job_level,
    output wire [         1:0] member_level
);

  localparam integer MEMBER_DEPTH = 2;  // one job in rebuild at a time
  localparam integer MEMBER_ADDR_W = 1;
  localparam integer JOB_DEPTH = `PLS_TAGS;  // one entry per tag
  localparam integer JOB_ADDR_W = `PLS_TAG_W;
  localparam integer LAST_JOB_SLOT = `PLS_MEMBER_SLOT - 1;

  wire                      member_valid;
  wire    [ `PLS_TAG_W-1:0] member_tag;
  wire                      job_valid;
  wire    [ `PLS_TAG_W-1:0] job_tag;
  reg                       busy_reg;  // a grant is between E0 and the end of E1
  reg                       busy_member_reg;
  reg                       passed_reg;  // a member grant passed the job head with room for it
  wire                      job_room;
  wire                      serve_member;
  wire                      head_valid;
  reg                       job_slot_ok;
  reg     [`PLS_SLOT_W-1:0] job_slot;
  integer                   slot_index;

  /* verilator lint_off UNUSEDSIGNAL */
  wire                      member_s_ready;  // never low, one member at a time
  wire                      job_s_ready;  // never low, one entry per tag
  /* verilator lint_on UNUSEDSIGNAL */

  // QUEUES
  pls_seq_fifo #(
      .WIDTH (`PLS_TAG_W),
      .DEPTH (MEMBER_DEPTH),
      .ADDR_W(MEMBER_ADDR_W)
  ) u_member_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_valid && push_member),
      .s_ready(member_s_ready),
      .s_data (push_tag),
      .m_valid(member_valid),
      .m_ready(done && busy_member_reg),
      .m_data (member_tag),
      .level  (member_level)
  );

  pls_seq_fifo #(
      .WIDTH (`PLS_TAG_W),
      .DEPTH (JOB_DEPTH),
      .ADDR_W(JOB_ADDR_W)
  ) u_job_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_valid && !push_member),
      .s_ready(job_s_ready),
      .s_data (push_tag),
      .m_valid(job_valid),
      .m_ready(done && !busy_member_reg),
      .m_data (job_tag),
      .level  (job_level)
  );

  // HEAD AND RESOURCES
  // Members go first, except that a job head passed once by a member is served next. The
  // queue in service is fixed from the grant event to its E1, so the claimed slot cannot move
  // to the other queue while the grant is in flight. A member still being fetched into the
  // queue head already counts, so no job is granted ahead of it.
  assign serve_member = busy_reg ? busy_member_reg : (member_level != 2'd0 && !passed_reg);
  assign head_valid   = serve_member ? member_valid : job_valid;

  always @* begin
    job_slot_ok = 1'b0;
    job_slot    = {`PLS_SLOT_W{1'b0}};
    for (slot_index = LAST_JOB_SLOT; slot_index >= 0; slot_index = slot_index - 1) begin
      if (slot_free[slot_index]) begin
        job_slot_ok = 1'b1;
        job_slot    = slot_index[`PLS_SLOT_W-1:0];
      end
    end
  end

  assign job_room = (|set_free) && job_slot_ok;
  assign grant_slot = serve_member ? `PLS_MEMBER_SLOT : job_slot;
  assign grant_set = !set_free[0];
  assign grant_ready = head_valid && (|set_free)
      && (serve_member ? slot_free[`PLS_MEMBER_SLOT] : job_slot_ok);
  assign claim = grant_ready ? (`PLS_SLOTS'd1 << grant_slot) : {`PLS_SLOTS{1'b0}};

  // GRANT EVENT
  assign ev_valid = grant_ready && !busy_reg;
  assign ev_tag = serve_member ? member_tag : job_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      busy_member_reg <= 1'b0;
    end else if (ev_valid && ev_ready) begin
      busy_reg        <= 1'b1;
      busy_member_reg <= serve_member;
    end else if (done) begin
      busy_reg <= 1'b0;
    end
  end

  // JOB HEAD PASSED
  // Set only when the head could have had the grant, so a job short of a slot does not hold
  // the members back. It clears as the head leaves its queue.
  always @(posedge clk) begin
    if (!rst_n) begin
      passed_reg <= 1'b0;
    end else if (ev_valid && ev_ready && serve_member && job_room
        && job_level != {(`PLS_TAG_W + 1){1'b0}}) begin
      passed_reg <= 1'b1;
    end else if (done && !busy_member_reg) begin
      passed_reg <= 1'b0;
    end
  end

endmodule
