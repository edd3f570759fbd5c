// Order, ownership, pass bound and progress proof of the soft wait queues at four tags.

`include "pls_defs.vh"

// Four tags are enough for every ordering of two queues and keep the job queue at four entries.
`undef PLS_TAG_W
`define PLS_TAG_W 2
`undef PLS_TAGS
`define PLS_TAGS 4

module pls_seq_wait_formal (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      push_valid,
    input wire [    `PLS_TAG_W-1:0] push_tag,
    input wire                      push_member,
    input wire [    `PLS_SLOTS-1:0] slot_free,
    input wire [`PLS_SOFT_SETS-1:0] set_free,
    input wire                      ev_ready,
    input wire                      done
);

  localparam integer MEMBER_DEPTH = 2;
  localparam integer LAST_JOB_SLOT = `PLS_MEMBER_SLOT - 1;

  wire [ `PLS_SLOTS-1:0] claim;
  wire [`PLS_SLOT_W-1:0] grant_slot;
  wire                   grant_set;
  wire                   grant_ready;
  wire                   ev_valid;
  wire [ `PLS_TAG_W-1:0] ev_tag;
  wire [   `PLS_TAG_W:0] job_level;
  wire [            1:0] member_level;

  pls_seq_wait dut (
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
      .done        (done),
      .job_level   (job_level),
      .member_level(member_level)
  );

  // RESET AT START
  reg started_reg = 1'b0;
  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @* begin
    if (!started_reg) assume (!rst_n);
  end

  // SHADOW OF THE QUEUES
  // older_reg[a][b] is set while both tags wait and a was pushed first.
  wire                                    take = ev_valid && ev_ready;
  reg     [ `PLS_TAGS-1:0]                waiting_reg;
  reg     [ `PLS_TAGS-1:0]                member_reg;
  reg     [ `PLS_TAGS-1:0][`PLS_TAGS-1:0] older_reg;
  reg     [ `PLS_TAGS-1:0][          1:0] age_reg;  // cycles since the push, saturating
  reg                                     busy_reg;
  reg     [`PLS_TAG_W-1:0]                granted_tag_reg;
  integer                                 tag;
  integer                                 other;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= {`PLS_TAGS{1'b0}};
      busy_reg    <= 1'b0;
    end else begin
      if (take) begin
        busy_reg        <= 1'b1;
        granted_tag_reg <= ev_tag;
      end else if (done) begin
        busy_reg <= 1'b0;
      end

      for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
        if (age_reg[tag] != 2'd3) age_reg[tag] <= age_reg[tag] + 1'b1;
      end

      if (done) begin
        waiting_reg[granted_tag_reg] <= 1'b0;
        for (other = 0; other < `PLS_TAGS; other = other + 1) begin
          older_reg[granted_tag_reg][other] <= 1'b0;
        end
      end

      if (push_valid) begin
        waiting_reg[push_tag] <= 1'b1;
        member_reg[push_tag]  <= push_member;
        age_reg[push_tag]     <= 2'd1;
        for (other = 0; other < `PLS_TAGS; other = other + 1) begin
          older_reg[push_tag][other] <= 1'b0;
          older_reg[other][push_tag] <= waiting_reg[other] && !(done && granted_tag_reg == other);
        end
      end
    end
  end

  // Counts and order of the waiting tags
  integer waiting_jobs;
  integer waiting_members;
  reg     older_waits;
  reg     member_waits;
  reg     all_fetched;

  always @* begin
    waiting_jobs    = 0;
    waiting_members = 0;
    older_waits     = 1'b0;
    member_waits    = 1'b0;
    all_fetched     = 1'b1;
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      if (waiting_reg[tag]) begin
        if (member_reg[tag]) waiting_members = waiting_members + 1;
        else waiting_jobs = waiting_jobs + 1;
        member_waits = member_waits || member_reg[tag];
        if (member_reg[tag] == member_reg[ev_tag] && older_reg[tag][ev_tag]) older_waits = 1'b1;
        if (age_reg[tag] < 2'd2) all_fetched = 1'b0;
      end
    end
  end

  // QUEUE CONTENTS
  // Each queue holds exactly the waiting tags of its kind, each once and oldest first, and the
  // head of the queue in service is the granted tag. These invariants make the properties
  // inductive.
  localparam integer JOB_DEPTH = `PLS_TAGS;

  reg     [`PLS_TAG_W-1:0] job_entry     [JOB_DEPTH+1];  // entry 0 is the head register
  reg     [`PLS_TAG_W-1:0] member_entry  [MEMBER_DEPTH+1];
  reg     [     JOB_DEPTH:0] job_live;
  reg     [  MEMBER_DEPTH:0] member_live;
  reg                      job_queue_ok;
  reg                      member_queue_ok;
  reg                      busy_ok;
  integer                  entry;
  integer                  later;

  always @* begin
    job_entry[0]    = dut.u_job_queue.u_ram.g_flops.g_group[0].rd_data_reg;
    member_entry[0] = dut.u_member_queue.u_ram.g_flops.g_group[0].rd_data_reg;
    for (entry = 0; entry < JOB_DEPTH; entry = entry + 1) begin
      job_entry[entry+1] = dut.u_job_queue.u_ram.g_flops.g_group[0].mem[
          (dut.u_job_queue.rd_ptr_reg + entry) % JOB_DEPTH];
    end
    for (entry = 0; entry < MEMBER_DEPTH; entry = entry + 1) begin
      member_entry[entry+1] = dut.u_member_queue.u_ram.g_flops.g_group[0].mem[
          (dut.u_member_queue.rd_ptr_reg + entry) % MEMBER_DEPTH];
    end

    // Pointers, levels and the head still being fetched after a push into an empty queue
    job_queue_ok = dut.u_job_queue.wr_ptr_reg
        == (dut.u_job_queue.rd_ptr_reg + dut.u_job_queue.stored_reg) % JOB_DEPTH
        && (dut.u_job_queue.head_valid_reg || dut.u_job_queue.stored_reg == 0
        || (dut.u_job_queue.stored_reg == 1 && age_reg[job_entry[1]] == 2'd1));
    member_queue_ok = dut.u_member_queue.wr_ptr_reg
        == (dut.u_member_queue.rd_ptr_reg + dut.u_member_queue.stored_reg) % MEMBER_DEPTH
        && (dut.u_member_queue.head_valid_reg || dut.u_member_queue.stored_reg == 0
        || (dut.u_member_queue.stored_reg == 1 && age_reg[member_entry[1]] == 2'd1));

    // Entry e is live if it is held, in order from the head
    job_live[0] = dut.u_job_queue.head_valid_reg;
    member_live[0] = dut.u_member_queue.head_valid_reg;
    for (entry = 1; entry <= JOB_DEPTH; entry = entry + 1) begin
      job_live[entry] = entry <= dut.u_job_queue.stored_reg;
    end
    for (entry = 1; entry <= MEMBER_DEPTH; entry = entry + 1) begin
      member_live[entry] = entry <= dut.u_member_queue.stored_reg;
    end

    for (entry = 0; entry <= JOB_DEPTH; entry = entry + 1) begin
      if (job_live[entry]) begin
        if (!waiting_reg[job_entry[entry]] || member_reg[job_entry[entry]]
            || older_reg[job_entry[entry]][job_entry[entry]]) begin
          job_queue_ok = 1'b0;
        end
        for (later = entry + 1; later <= JOB_DEPTH; later = later + 1) begin
          if (job_live[later] && (job_entry[later] == job_entry[entry]
              || !older_reg[job_entry[entry]][job_entry[later]]
              || older_reg[job_entry[later]][job_entry[entry]])) begin
            job_queue_ok = 1'b0;
          end
        end
      end
    end
    for (entry = 0; entry <= MEMBER_DEPTH; entry = entry + 1) begin
      if (member_live[entry]) begin
        if (!waiting_reg[member_entry[entry]] || !member_reg[member_entry[entry]]
            || older_reg[member_entry[entry]][member_entry[entry]]) begin
          member_queue_ok = 1'b0;
        end
        for (later = entry + 1; later <= MEMBER_DEPTH; later = later + 1) begin
          if (member_live[later] && (member_entry[later] == member_entry[entry]
              || !older_reg[member_entry[entry]][member_entry[later]]
              || older_reg[member_entry[later]][member_entry[entry]])) begin
            member_queue_ok = 1'b0;
          end
        end
      end
    end

    // A grant in flight is the head of its queue
    busy_ok = dut.busy_reg == busy_reg;
    if (busy_reg) begin
      if (dut.busy_member_reg) begin
        busy_ok = busy_ok && member_live[0] && member_entry[0] == granted_tag_reg;
      end else begin
        busy_ok = busy_ok && job_live[0] && job_entry[0] == granted_tag_reg;
      end
    end
  end

  // JOB HEAD PASSES
  // Member grants made while a job waits and a set and one of slots 0 to 6 are free count
  // against the head of the job queue until it is popped. The count saturates at 3.
  reg [1:0] job_passes_reg;
  wire member_passes = take && member_reg[ev_tag] && (|set_free) && (|slot_free[LAST_JOB_SLOT:0])
      && waiting_jobs != 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_passes_reg <= 2'd0;
    end else if (done && !member_reg[granted_tag_reg]) begin
      job_passes_reg <= 2'd0;
    end else if (member_passes && job_passes_reg != 2'd3) begin
      job_passes_reg <= job_passes_reg + 2'd1;
    end
  end

  // SEQUENCER RULES
  // A tag waits once, the member queue is never pushed full, and a grant ends only while its
  // resources are still free.
  always @* begin
    if (rst_n) begin
      if (push_valid) begin
        assume (!waiting_reg[push_tag]);
        if (push_member) assume (waiting_members < MEMBER_DEPTH);
      end
      if (done) assume (busy_reg && grant_ready);
    end
  end

  // PROPERTIES
  a_levels :
  assert property (@(posedge clk)
      !rst_n || (job_level == waiting_jobs && member_level == waiting_members));

  a_grant_waiting :
  assert property (@(posedge clk) !(rst_n && take) || waiting_reg[ev_tag]);

  a_grant_oldest :
  assert property (@(posedge clk) !(rst_n && take) || !older_waits);

  a_members_first :
  assert property (@(posedge clk)
      !(rst_n && take && !member_reg[ev_tag] && member_waits) || job_passes_reg != 2'd0);

  a_passed_head_next :
  assert property (@(posedge clk) !(rst_n && take && job_passes_reg != 2'd0) || !member_reg[ev_tag]);

  a_job_head_passed_once :
  assert property (@(posedge clk) !rst_n || job_passes_reg <= 2'd1);

  a_one_grant_in_flight :
  assert property (@(posedge clk) !(rst_n && ev_valid) || !busy_reg);

  a_grant_resources :
  assert property (@(posedge clk)
      !(rst_n && ev_valid) || ((|set_free) && (claim & slot_free) == claim && claim != 0 && (claim & (claim - 1)) == 0));

  a_grant_slot :
  assert property (@(posedge clk)
      !(rst_n && take) || (member_reg[ev_tag] == (grant_slot == `PLS_MEMBER_SLOT)));

  a_grant_set_free :
  assert property (@(posedge clk) !(rst_n && ev_valid) || set_free[grant_set]);

  a_grant_progress :
  assert property (@(posedge clk)
      !(rst_n && !busy_reg && (|waiting_reg) && all_fetched && (|set_free)
      && slot_free[`PLS_MEMBER_SLOT] && (|slot_free[LAST_JOB_SLOT:0])) || ev_valid);

  // STRENGTHENING INVARIANTS
  a_job_queue :
  assert property (@(posedge clk) !rst_n || job_queue_ok);

  a_member_queue :
  assert property (@(posedge clk) !rst_n || member_queue_ok);

  a_busy :
  assert property (@(posedge clk) !rst_n || busy_ok);

  a_passed :
  assert property (@(posedge clk)
      !rst_n || (dut.passed_reg == (job_passes_reg != 2'd0) && (!dut.passed_reg || waiting_jobs != 0)));

endmodule
