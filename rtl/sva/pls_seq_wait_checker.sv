// Order and resource rules of the soft wait queues.

`include "pls_defs.vh"

module pls_seq_wait_checker (
    input wire clk,
    input wire rst_n,
    input wire push_valid,
    input wire [`PLS_TAG_W-1:0] push_tag,
    input wire push_member,
    input wire [`PLS_SLOTS-1:0] slot_free,
    input wire [`PLS_SOFT_SETS-1:0] set_free,
    input wire [`PLS_SLOTS-1:0] claim,
    input wire [`PLS_SLOT_W-1:0] grant_slot,
    input wire grant_set,
    input wire grant_ready,
    input wire ev_valid,
    input wire ev_ready,
    input wire [`PLS_TAG_W-1:0] ev_tag,
    input wire serve_member,
    input wire busy,
    input wire done,
    input wire [`PLS_TAG_W:0] job_level,
    input wire [1:0] member_level
);

  // RESET HISTORY
  // The edge that ends a reset cycle is disabled by the reset sampled before it, because
  // the simulator reads the disable condition after the edge.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // SHADOW OF THE QUEUES
  // Each waiting tag keeps the number of its push, so order is checked by comparison.
  reg [`PLS_TAGS-1:0] waiting_reg;
  reg [`PLS_TAGS-1:0] member_reg;
  reg [15:0] stamp_reg[0:`PLS_TAGS-1];
  reg [15:0] push_count_reg;
  reg [`PLS_TAG_W-1:0] granted_tag_reg;
  wire take = ev_valid && ev_ready;
  integer tag_index;
  integer waiting_jobs;
  integer waiting_members;
  reg older_waits;
  reg member_waits;
  bit [31:0] cycle_reg;
  reg [31:0] push_cycle_reg[0:`PLS_TAGS-1];
  reg all_fetched;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg    <= {`PLS_TAGS{1'b0}};
      member_reg     <= {`PLS_TAGS{1'b0}};
      push_count_reg <= 16'd0;
      cycle_reg      <= 32'd0;
    end else begin
      cycle_reg <= cycle_reg + 32'd1;
      if (done) begin
        waiting_reg[granted_tag_reg] <= 1'b0;
      end
      if (push_valid) begin
        waiting_reg[push_tag]    <= 1'b1;
        member_reg[push_tag]     <= push_member;
        stamp_reg[push_tag]      <= push_count_reg;
        push_cycle_reg[push_tag] <= cycle_reg;
        push_count_reg           <= push_count_reg + 16'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      granted_tag_reg <= ev_tag;
    end
  end

  always @* begin
    waiting_jobs = 0;
    waiting_members = 0;
    older_waits = 1'b0;
    member_waits = 1'b0;
    all_fetched = 1'b1;
    for (tag_index = 0; tag_index < `PLS_TAGS; tag_index = tag_index + 1) begin
      if (waiting_reg[tag_index]) begin
        if (member_reg[tag_index]) waiting_members = waiting_members + 1;
        else waiting_jobs = waiting_jobs + 1;
        member_waits = member_waits || member_reg[tag_index];
        if (cycle_reg - push_cycle_reg[tag_index] < 32'd2) all_fetched = 1'b0;
        if (member_reg[tag_index] == member_reg[ev_tag]
            && stamp_reg[tag_index] < stamp_reg[ev_tag]) begin
          older_waits = 1'b1;
        end
      end
    end
  end

  // NO LOSS, NO DUPLICATE, FIFO ORDER
  a_push_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) push_valid |-> !waiting_reg[push_tag]);

  a_levels_match :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      job_level == waiting_jobs && member_level == waiting_members);

  a_grant_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      take |-> waiting_reg[ev_tag] && member_reg[ev_tag] == serve_member);

  a_grant_oldest :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) take |-> !older_waits);

  a_one_grant_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) take |-> !busy);

  // A waiting head is offered within two cycles of its push once the grant before it is done.
  a_grant_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !busy && (|waiting_reg) && all_fetched && (|set_free) && slot_free[`PLS_MEMBER_SLOT]
      && (|slot_free[`PLS_MEMBER_SLOT-1:0]) |-> ev_valid);

  // RESOURCES
  a_grant_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && take |-> member_reg[ev_tag] == (grant_slot == `PLS_MEMBER_SLOT));

  a_grant_set_free :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && ev_valid |-> set_free[grant_set]);

  a_claim_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && ev_valid |-> $onehot(
      claim
  ));

  a_grant_has_resources :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) ev_valid |-> grant_ready && (|set_free));

  a_done_has_resources :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) done |-> busy && grant_ready);

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) (claim & ~slot_free) == '0);

  // MEMBERS FIRST AND JOB HEAD PASSES
  // Member grants made while the head of the job queue has a set and one of slots 0 to 6 free
  // are counted against that head until it is popped. A job goes ahead of a waiting member
  // only once its head has been passed, and then it has the next grant.
  localparam integer JOB_PASS_BOUND = 1;

  wire job_room = (|set_free) && (|slot_free[`PLS_MEMBER_SLOT-1:0]);
  wire job_pop = done && !serve_member;
  wire member_passes = take && serve_member && job_room && job_level != '0;
  int  job_passes;

  always_ff @(posedge clk) begin
    if (!rst_n || job_level == '0 || job_pop) begin
      job_passes <= 0;
    end else if (member_passes) begin
      job_passes <= job_passes + 1;
    end
  end

  a_members_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      take && !serve_member && member_waits |-> job_passes != 0);

  a_passed_head_next :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) take && job_passes != 0 |-> !serve_member);

  a_job_head_passed_once :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) job_passes <= JOB_PASS_BOUND);

  // COVER POINTS
  reg cover_older_job;

  always @* begin
    cover_older_job = 1'b0;
    for (int index = 0; index < `PLS_TAGS; index++) begin
      if (waiting_reg[index] && !member_reg[index] && stamp_reg[index] < stamp_reg[ev_tag]) begin
        cover_older_job = 1'b1;
      end
    end
  end

  c_member_ahead_of_older_job :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) take && serve_member && cover_older_job);

  c_sets_busy_job_waits :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      set_free == {`PLS_SOFT_SETS{1'b0}} && job_level != {(`PLS_TAG_W + 1) {1'b0}});

  // a member grant passes a job head that has a set and a job slot
  c_member_passes_job_with_room :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) member_passes);

  // the passed job head is granted while a member waits
  c_passed_head_before_member :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) take && !serve_member && member_waits);

endmodule

bind pls_seq_wait pls_seq_wait_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid  (push_valid),
    .push_tag    (push_tag),
    .push_member (push_member),
    .slot_free   (slot_free),
    .set_free    (set_free),
    .claim       (claim),
    .grant_slot  (grant_slot),
    .grant_set   (grant_set),
    .grant_ready (grant_ready),
    .ev_valid    (ev_valid),
    .ev_ready    (ev_ready),
    .ev_tag      (ev_tag),
    .serve_member(serve_member),
    .busy        (busy_reg),
    .done        (done),
    .job_level   (job_level),
    .member_level(member_level)
);
