// Protocol and read-ID rules of the recovery sequencer.

`include "pls_defs.vh"
`include "pls_seq_row.vh"

module pls_seq_checker (
    input wire clk,
    input wire rst_n,

    // PORTS
    input wire                      s_new_valid,
    input wire                      s_new_ready,
    input wire [    `PLS_TAG_W-1:0] s_new_tag,
    input wire                      s_new_mode,
    input wire                      s_new_fmt,
    input wire                      m_fin_valid,
    input wire                      m_fin_ready,
    input wire [    `PLS_TAG_W-1:0] m_fin_tag,
    input wire [ `PLS_STATUS_W-1:0] m_fin_status,
    input wire [   `PLS_STEP_W-1:0] m_fin_step,
    input wire [  `PLS_READS_W-1:0] m_fin_reads,
    input wire [  `PLS_FLIPS_W-1:0] m_fin_flips,
    input wire                      m_rd_valid,
    input wire                      m_rd_ready,
    input wire [    `PLS_RID_W-1:0] m_rd_id,
    input wire                      m_rd_soft,
    input wire [ `PLS_OFFSET_W-1:0] m_rd_soft_delta,
    input wire [`PLS_OFFSETS_W-1:0] m_rd_offsets,
    input wire                      m_rd_mode,
    input wire                      m_rd_fmt,
    input wire [ `PLS_OFFSET_W-1:0] cfg_soft_delta,
    input wire [ `PLS_OFFSET_W-1:0] cfg_soft_delta_qlc,
    input wire                      sticky_wr_en,
    input wire                      sticky_wr_mode,
    input wire [    `PLS_TAG_W-1:0] sticky_wr_tag,
    input wire                      m_dec_valid,
    input wire                      m_dec_ready,
    input wire [    `PLS_TAG_W-1:0] m_dec_tag,
    input wire [   `PLS_SLOT_W-1:0] m_dec_slot,
    input wire                      m_dec_fmt,
    input wire                      m_rel_valid,
    input wire                      m_rel_ready,
    input wire [    `PLS_TAG_W-1:0] m_rel_tag,
    input wire [   `PLS_SLOT_W-1:0] m_rel_slot,
    input wire                      m_rel_fmt,
    input wire                      m_byp_valid,
    input wire                      m_byp_ready,
    input wire [    `PLS_TAG_W-1:0] m_byp_tag,
    input wire [   `PLS_SLOT_W-1:0] m_byp_slot,
    input wire                      m_byp_member,
    input wire                      m_byp_fmt,
    input wire                      hdr_valid,
    input wire                      hdr_resp_valid,
    input wire [               1:0] hdr_resp_action,
    input wire [   `PLS_SLOT_W-1:0] hdr_resp_slot,
    input wire                      hdr_resp_soft,
    input wire                      hdr_resp_set,
    input wire                      hdr_resp_fmt,
    input wire                      m_rbreq_valid,
    input wire                      m_rbreq_ready,
    input wire [    `PLS_TAG_W-1:0] m_rbreq_tag,
    input wire [     `PLS_DIES-1:0] m_rbreq_mask,
    input wire                      m_rbreq_fmt,
    input wire                      m_mdone_valid,
    input wire                      m_mdone_ready,
    input wire [    `PLS_TAG_W-1:0] m_mdone_tag,
    input wire [ `PLS_STATUS_W-1:0] m_mdone_status,
    input wire [  `PLS_FLIPS_W-1:0] m_mdone_flips,
    input wire                      s_mstart_ready,
    input wire                      s_rbdone_ready,
    input wire                      e1_active,
    input wire [               2:0] e1_kind,
    input wire [               2:0] e1_phase,

    // INTERNALS
    input wire                            rid_issue,
    input wire                            rid_abandon,
    input wire                            issue_soft,
    input wire                            issue_member,
    input wire [`PLS_TAGS*`PLS_GEN_W-1:0] gens,
    input wire [          `PLS_TAG_W-1:0] e1_tag,
    input wire [          `PLS_GEN_W-1:0] e1_gen,
    input wire [        `PLS_SENSE_W-1:0] e1_sense,
    input wire                            e1_effect,
    input wire                            result_stale,
    input wire [        `PLS_SENSE_W-1:0] lookup_sense,
    input wire [          `PLS_GEN_W-1:0] issue_gen,
    input wire                            issue_ok,
    input wire [           `PLS_TAGS-1:0] outstanding,
    input wire                            lookup_active,
    input wire [          `PLS_TAG_W-1:0] lookup_tag,
    input wire [          `PLS_GEN_W-1:0] lookup_gen,
    input wire                            command_valid,
    input wire [          `PLS_SLOTS-1:0] slot_free,
    input wire [      `PLS_SOFT_SETS-1:0] set_free,
    input wire                            grant_valid,
    input wire [         `PLS_SLOT_W-1:0] grant_slot,
    input wire                            grant_set,
    input wire                            slot_alloc_valid,
    input wire [         `PLS_SLOT_W-1:0] slot_alloc_slot,
    input wire                            slot_release_valid,
    input wire [         `PLS_SLOT_W-1:0] slot_release_slot,
    input wire                            fin_push,
    input wire                            fin_push_ready,
    input wire                            dec_push,
    input wire                            dec_push_ready,
    input wire                            rel_push,
    input wire                            rel_push_ready,
    input wire                            byp_push,
    input wire                            byp_push_ready,
    input wire [           `PLS_SLOT_W:0] rel_level,
    input wire [           `PLS_SLOT_W:0] byp_level,
    input wire                            read_push,
    input wire                            read_push_ready,
    input wire                            copy_select_equal,
    input wire                            timer_first_equal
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

  // The registered timer event tag is the lowest pending tag.
  a_timer_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) timer_first_equal);

  // The copy select of the job state, compared a cycle ahead, matches the tags of this cycle.
  a_copy_select :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) copy_select_equal);

  // JOBS OPEN AT THE SEQUENCER
  reg [`PLS_TAGS-1:0] job_open_reg;
  reg [`PLS_GEN_W-1:0] issued_gen_reg[0:`PLS_TAGS-1];
  wire new_fire = s_new_valid && s_new_ready;
  wire fin_fire = m_fin_valid && m_fin_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_open_reg <= {`PLS_TAGS{1'b0}};
    end else begin
      if (fin_fire) begin
        job_open_reg[m_fin_tag] <= 1'b0;
      end
      if (new_fire) begin
        job_open_reg[s_new_tag] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rid_issue) begin
      issued_gen_reg[e1_tag] <= issue_gen;
    end
  end

  // Exactly one completion per job: none without a job, no second job on an open tag.
  a_fin_has_job :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) fin_fire |-> job_open_reg[m_fin_tag]);

  a_new_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      new_fire |-> !job_open_reg[s_new_tag] || (fin_fire && m_fin_tag == s_new_tag));

  // READ IDS
  a_one_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rid_issue |-> !outstanding[e1_tag]);

  a_issue_gen_usable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rid_issue |-> issue_ok);

  a_issue_for_open_job :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rid_issue |-> job_open_reg[e1_tag]);

  // A packet is only taken for the newest read of its tag.
  a_accept_newest_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) hdr_resp_valid && hdr_resp_action ==
  `PLS_HDR_ACCEPT
  |-> lookup_gen == issued_gen_reg[lookup_tag]);

  // OUTSTANDING READS
  // Per tag the newest read, whether it still expects packets and the senses it accepted.
  // Member reads run under the parent tag and share its entry.
  reg [`PLS_TAGS-1:0] live_reg;
  reg [`PLS_TAGS-1:0] live_soft_reg;
  reg [`PLS_TAGS-1:0] live_member_reg;
  reg [`PLS_GEN_W-1:0] live_gen_reg[0:`PLS_TAGS-1];
  reg [2:0] accepted_reg[0:`PLS_TAGS-1];
  wire lookup_accept = hdr_resp_valid && hdr_resp_action == `PLS_HDR_ACCEPT;
  wire lookup_fail = hdr_resp_valid && hdr_resp_action == `PLS_HDR_FAIL;
  wire [2:0] lookup_senses = live_soft_reg[lookup_tag] ? 3'd7 : 3'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {`PLS_TAGS{1'b0}};
    end else begin
      if (rid_issue) begin
        live_reg[e1_tag]        <= 1'b1;
        live_soft_reg[e1_tag]   <= issue_soft;
        live_member_reg[e1_tag] <= issue_member;
        live_gen_reg[e1_tag]    <= issue_gen;
        accepted_reg[e1_tag]    <= 3'd0;
      end
      if (rid_abandon) live_reg[e1_tag] <= 1'b0;
      if (lookup_accept) begin
        accepted_reg[lookup_tag] <= accepted_reg[lookup_tag] + 3'd1;
        if (accepted_reg[lookup_tag] + 3'd1 == lookup_senses) live_reg[lookup_tag] <= 1'b0;
      end
      if (lookup_fail) live_reg[lookup_tag] <= 1'b0;
    end
  end

  // A tag's entry is outstanding exactly while its newest read expects packets.
  a_outstanding_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) outstanding == live_reg);

  genvar gen_tag;
  generate
    for (gen_tag = 0; gen_tag < `PLS_TAGS; gen_tag = gen_tag + 1) begin : g_gen
      a_gen_current :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          live_reg[gen_tag] |-> gens[gen_tag*`PLS_GEN_W+:`PLS_GEN_W] == live_gen_reg[gen_tag]);
    end
  endgenerate

  // Packets are accepted in sense order and never past the read's last sense, and a lookup
  // fails only a read that still expects packets.
  a_accept_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      lookup_accept |-> live_reg[lookup_tag] && lookup_gen == live_gen_reg[lookup_tag]
      && lookup_sense == accepted_reg[lookup_tag] && accepted_reg[lookup_tag] < lookup_senses);

  a_fail_live :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      lookup_fail |-> live_reg[lookup_tag] && lookup_gen == live_gen_reg[lookup_tag]);

  // A hard packet takes slot 7 for a member read and one of 0 to 6 for a job read.
  a_alloc_member_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      slot_alloc_valid |-> !live_soft_reg[lookup_tag]
      && (slot_alloc_slot == `PLS_MEMBER_SLOT) == live_member_reg[lookup_tag]);

  // SLOT OWNERS
  // The job that took each slot, until that job releases it.
  reg [`PLS_SLOTS-1:0] owned_reg;
  reg [`PLS_TAG_W-1:0] owner_reg[0:`PLS_SLOTS-1];
  reg [`PLS_SLOT_W-1:0] set_slot_reg[0:`PLS_SOFT_SETS-1];  // slot of the set's last grant
  integer slot_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= {`PLS_SLOTS{1'b0}};
    end else begin
      for (slot_index = 0; slot_index < `PLS_SLOTS; slot_index = slot_index + 1) begin
        if (slot_alloc_valid && slot_alloc_slot == slot_index) begin
          owned_reg[slot_index] <= 1'b1;
          owner_reg[slot_index] <= lookup_tag;
        end else if (grant_valid && grant_slot == slot_index) begin
          owned_reg[slot_index] <= 1'b1;
          owner_reg[slot_index] <= e1_tag;
        end else if (slot_release_valid && slot_release_slot == slot_index
            && owner_reg[slot_index] == e1_tag) begin
          owned_reg[slot_index] <= 1'b0;
        end
      end
      if (grant_valid) set_slot_reg[grant_set] <= grant_slot;
    end
  end

  // A slot is taken only while no job holds it.
  a_alloc_unowned :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      slot_alloc_valid |-> !owned_reg[slot_alloc_slot]);

  a_grant_unowned :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) grant_valid |-> !owned_reg[grant_slot]);

  // A packet is written only into a slot that its own job holds, and a soft packet only into
  // the set paired with that slot.
  a_accept_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      lookup_accept |-> (hdr_resp_soft ? owned_reg[hdr_resp_slot]
      && owner_reg[hdr_resp_slot] == lookup_tag
      : slot_alloc_valid && slot_alloc_slot == hdr_resp_slot));

  a_accept_own_set :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      lookup_accept && hdr_resp_soft |-> !set_free[hdr_resp_set]
      && set_slot_reg[hdr_resp_set] == hdr_resp_slot);

  // STALE RESULTS
  // Accepted packets are queued with the number of reads their tag had issued. A result whose
  // number is behind its tag's belongs to an earlier read, and it may only give back its slot.
  localparam integer ACCEPT_DEPTH = 8;
  localparam integer ACCEPT_ADDR_W = 3;
  localparam integer ISSUE_W = 8;
  localparam integer ACCEPT_W = `PLS_TAG_W + `PLS_GEN_W + `PLS_SENSE_W + ISSUE_W;

  reg [ISSUE_W-1:0] issue_count_reg[0:`PLS_TAGS-1];
  reg [ACCEPT_W-1:0] accept_queue_reg[0:ACCEPT_DEPTH-1];
  reg [ACCEPT_ADDR_W-1:0] accept_wr_reg;
  reg [ACCEPT_ADDR_W-1:0] accept_rd_reg;
  reg [ACCEPT_ADDR_W:0] accept_level_reg;
  wire accept_push = hdr_resp_valid && hdr_resp_action == `PLS_HDR_ACCEPT;
  wire result_pop = e1_active && e1_kind == `PLS_EV_RESULT;
  wire [ACCEPT_W-1:0] accept_head = accept_queue_reg[accept_rd_reg];
  wire [`PLS_TAG_W-1:0] head_tag = accept_head[ACCEPT_W-1-:`PLS_TAG_W];
  wire [`PLS_GEN_W-1:0] head_gen = accept_head[ISSUE_W+`PLS_SENSE_W+:`PLS_GEN_W];
  wire [`PLS_SENSE_W-1:0] head_sense = accept_head[ISSUE_W+:`PLS_SENSE_W];
  wire [ISSUE_W-1:0] head_issue = accept_head[ISSUE_W-1:0];
  wire head_stale = head_issue != issue_count_reg[e1_tag];
  integer tag_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (tag_index = 0; tag_index < `PLS_TAGS; tag_index = tag_index + 1) begin
        issue_count_reg[tag_index] <= {ISSUE_W{1'b0}};
      end
      accept_wr_reg <= {ACCEPT_ADDR_W{1'b0}};
      accept_rd_reg <= {ACCEPT_ADDR_W{1'b0}};
      accept_level_reg <= {(ACCEPT_ADDR_W + 1) {1'b0}};
    end else begin
      if (rid_issue) begin
        issue_count_reg[e1_tag] <= issue_count_reg[e1_tag] + 1'b1;
      end
      if (accept_push) begin
        accept_queue_reg[accept_wr_reg] <= {
          lookup_tag, lookup_gen, lookup_sense, issue_count_reg[lookup_tag]
        };
        accept_wr_reg <= accept_wr_reg + 1'b1;
      end
      if (result_pop) begin
        accept_rd_reg <= accept_rd_reg + 1'b1;
      end
      accept_level_reg <= accept_level_reg + accept_push - result_pop;
    end
  end

  a_accept_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      accept_push |-> accept_level_reg < ACCEPT_DEPTH || result_pop);

  // The fix rests on the ingest returning results in the order their packets were accepted.
  a_result_in_packet_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      result_pop |-> accept_level_reg != 0 && head_tag == e1_tag && head_gen == e1_gen
      && head_sense == e1_sense);

  a_result_stale_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      result_pop && accept_level_reg != 0 |-> result_stale == head_stale);

  a_stale_result_inert :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      result_pop && accept_level_reg != 0 && head_stale |-> !e1_effect);

  a_hdr_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && hdr_valid |=> hdr_resp_valid);

  a_hdr_no_extra_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && !hdr_valid |=> !hdr_resp_valid);

  a_lookup_command_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      !(lookup_active && command_valid && lookup_tag == e1_tag));

  // SLOTS
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      slot_alloc_valid |-> slot_free[slot_alloc_slot]);

  // A hard read takes its slot at its first beat, slot 7 for a member and 0 to 6 otherwise.
  a_accept_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      hdr_resp_valid && hdr_resp_action == `PLS_HDR_ACCEPT && !hdr_resp_soft |-> slot_alloc_valid
      && hdr_resp_slot == slot_alloc_slot);

  a_release_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      slot_release_valid |-> !slot_free[slot_release_slot]);

  a_alloc_release_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      !(slot_alloc_valid && slot_release_valid && slot_alloc_slot == slot_release_slot));

  // QUEUES NEVER OVERFLOW
  a_fin_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) fin_push |-> fin_push_ready);

  a_dec_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) dec_push |-> dec_push_ready);

  a_rel_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rel_push |-> rel_push_ready);

  a_byp_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) byp_push |-> byp_push_ready);

  // A job has one release request at most, of either kind, and it holds its slot until the
  // release done, so the two release queues together hold one request per slot at most.
  a_release_levels :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rel_level + byp_level <= `PLS_SLOTS);

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) read_push |-> read_push_ready);

  // HANDSHAKES HOLD
  a_fin_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_fin_valid && !m_fin_ready |=> m_fin_valid
      && $stable(
      {m_fin_tag, m_fin_status, m_fin_step, m_fin_reads, m_fin_flips}
  ));

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      {m_rd_id, m_rd_soft, m_rd_soft_delta, m_rd_offsets, m_rd_mode, m_rd_fmt}
  ));

  // SOFT STEP
  // The step of the job's mode is taken in the cycle before the request is presented, in which
  // m_rd_valid is always low, and a hard read carries zero.
  reg rd_valid_last_reg;
  reg [`PLS_OFFSET_W-1:0] soft_delta_last_reg;
  reg [`PLS_OFFSET_W-1:0] soft_delta_qlc_last_reg;
  wire [`PLS_OFFSET_W-1:0] rd_step_expected = !m_rd_soft ? {`PLS_OFFSET_W{1'b0}}
      : m_rd_mode ? soft_delta_qlc_last_reg : soft_delta_last_reg;

  always @(posedge clk) begin
    rd_valid_last_reg <= m_rd_valid;
    soft_delta_last_reg <= cfg_soft_delta;
    soft_delta_qlc_last_reg <= cfg_soft_delta_qlc;
  end

  a_rd_gap_before_request :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_rd_valid && m_rd_ready |=> !m_rd_valid);

  a_rd_soft_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_rd_valid && !rd_valid_last_reg |-> m_rd_soft_delta == rd_step_expected);

  // CELL MODE
  // The mode is kept here from the new-job event, apart from the job state row.
  reg [`PLS_TAGS-1:0] job_mode_reg;
  reg [`PLS_TAGS-1:0] member_read_reg;  // the tag's latest read belongs to a member ladder
  wire [`PLS_TAG_W-1:0] rd_tag = m_rd_id[`PLS_TAG_W-1:0];
  wire rd_take = m_rd_valid && m_rd_ready;
  wire [`PLS_DIE_W-1:0] mstart_die = pls_seq.u_front.e1_new_die_reg;
  wire [`PLS_ENTRY_W-1:0] mstart_entry_tlc = pls_seq.sticky_table[mstart_die*`PLS_ENTRY_W+:`PLS_ENTRY_W];
  wire [`PLS_ENTRY_W-1:0] mstart_entry_qlc =
      pls_seq.sticky_qlc_table[mstart_die*`PLS_ENTRY_W+:`PLS_ENTRY_W];

  always @(posedge clk) begin
    if (new_fire) begin
      job_mode_reg[s_new_tag] <= s_new_mode;
    end
    if (rid_issue) begin
      member_read_reg[e1_tag] <= issue_member;
    end
  end

  a_rd_mode_of_job :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_rd_valid |-> m_rd_mode == job_mode_reg[rd_tag]);

  a_rd_tlc_levels_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_rd_valid && m_rd_mode == `PLS_MODE_TLC |->
      m_rd_offsets[`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W] == '0);

  a_sticky_write_mode :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      sticky_wr_en |-> sticky_wr_mode == job_mode_reg[sticky_wr_tag]);

  // A member starts at its die's entry in the table of its parent's mode.
  a_member_start_table :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && e1_kind == `PLS_EV_MSTART |->
      pls_seq.nx_job[`PLS_ROW_ENTRY+:`PLS_ENTRY_W]
      == (job_mode_reg[e1_tag] ? mstart_entry_qlc : mstart_entry_tlc));

  c_qlc_read :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rd_take && m_rd_mode);

  // CODEWORD FORMAT
  // The format is kept here from the new-job event, apart from the job state row, and every
  // request of the job carries it, member reads included.
  reg  [ `PLS_TAGS-1:0] job_fmt_reg;
  wire [`PLS_TAG_W-1:0] hdr_tag = pls_seq.u_rid.lk_tag;

  always @(posedge clk) begin
    if (new_fire) begin
      job_fmt_reg[s_new_tag] <= s_new_fmt;
    end
  end

  a_rd_fmt_of_job :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_rd_valid |-> m_rd_fmt == job_fmt_reg[rd_tag]);

  a_hdr_fmt_of_job :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      hdr_resp_valid && hdr_resp_action == `PLS_HDR_ACCEPT |->
      hdr_resp_fmt == job_fmt_reg[hdr_tag]);

  a_dec_fmt_of_job :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_dec_valid |-> m_dec_fmt == job_fmt_reg[m_dec_tag]);

  a_rel_fmt_of_job :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_rel_valid |-> m_rel_fmt == job_fmt_reg[m_rel_tag]);

  a_byp_fmt_of_job :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_byp_valid |-> m_byp_fmt == job_fmt_reg[m_byp_tag]);

  a_rbreq_fmt_of_job :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_rbreq_valid |-> m_rbreq_fmt == job_fmt_reg[m_rbreq_tag]);

  // A 2 KiB result at the halved ceiling or threshold, and one past it
  wire [`PLS_WEIGHT_W-1:0] res_weight = pls_seq.s_res_weight;
  wire [`PLS_COUNT_W-1:0] res_zeros = pls_seq.s_res_zeros;
  wire res_take = pls_seq.s_res_valid && pls_seq.s_res_ready;
  wire res_2k = job_fmt_reg[pls_seq.s_res_rid[`PLS_TAG_W-1:0]] == `PLS_FMT_2K;
  wire [`PLS_WEIGHT_W-1:0] ceiling_2k = pls_seq.cfg_syn_ceiling >> 1;
  wire [`PLS_COUNT_W-1:0] threshold_2k = pls_seq.cfg_erased_threshold >> 1;

  c_2k_read :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rd_take && m_rd_fmt == `PLS_FMT_2K);

  c_2k_member_read :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rd_take && m_rd_fmt == `PLS_FMT_2K && member_read_reg[rd_tag]);

  c_2k_ceiling_equal :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      res_take && res_2k && res_weight == ceiling_2k);

  c_2k_ceiling_above :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      res_take && res_2k && res_weight == ceiling_2k + 1'b1);

  c_2k_threshold_equal :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      res_take && res_2k && res_zeros == threshold_2k);

  c_2k_threshold_above :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      res_take && res_2k && res_zeros == threshold_2k + 1'b1);

  // a TLC read whose retry entry holds nonzero levels 8 to 15, which are sent as zero
  c_tlc_read_upper_levels_zeroed :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_seq.u_queues.u_read_out.p1_valid_reg && pls_seq.lookup_mode ==
  `PLS_MODE_TLC
  && pls_seq.rt_rd_offsets[`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W] != '0);

  c_qlc_sticky_write :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) sticky_wr_en && sticky_wr_mode);

  c_qlc_member_read :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rd_take && m_rd_mode && member_read_reg[rd_tag]);

  c_qlc_member_start :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && e1_kind == `PLS_EV_MSTART && job_mode_reg[e1_tag]
      && mstart_entry_qlc != mstart_entry_tlc);

  a_dec_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_dec_valid && !m_dec_ready |=> m_dec_valid && $stable(
      {m_dec_tag, m_dec_slot, pls_seq.m_dec_weight}
  ));

  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_rel_valid && !m_rel_ready |=> m_rel_valid && $stable(
      {m_rel_tag, m_rel_slot}
  ));

  a_byp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_byp_valid && !m_byp_ready |=> m_byp_valid && $stable(
      {m_byp_tag, m_byp_slot, m_byp_member, m_byp_fmt}
  ));

  // RELEASES AS READ NOT HELD
  // A release as read pushed into an empty queue is presented two cycles later, whatever the
  // decoded release queue holds and whatever m_rel_ready does.
  a_byp_not_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      byp_push && byp_level == '0 |-> ##2 m_byp_valid);

  c_byp_passes_held_rel :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_byp_valid && m_byp_ready && m_rel_valid && !m_rel_ready);

  a_rbreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_rbreq_valid && !m_rbreq_ready |=> m_rbreq_valid && $stable(
      {m_rbreq_tag, m_rbreq_mask}
  ));

  a_mdone_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_mdone_valid && !m_mdone_ready |=> m_mdone_valid && $stable(
      {m_mdone_tag, m_mdone_status, m_mdone_flips}
  ));

  // REBUILD EVENTS BELONG TO OPEN JOBS
  a_rbreq_open_job :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_rbreq_valid && m_rbreq_ready |-> job_open_reg[m_rbreq_tag]);

  a_mdone_open_job :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_mdone_valid && m_mdone_ready |-> job_open_reg[m_mdone_tag]);

  // Member starts and rebuild ends come only for a job that waits for them, and grants only
  // for a job in a wait queue.
  a_rebuild_event_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && (e1_kind == `PLS_EV_MSTART || e1_kind == `PLS_EV_RBDONE)
      |-> e1_phase == `PLS_PH_REBUILD);

  a_grant_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && e1_kind == `PLS_EV_GRANT |-> e1_phase == `PLS_PH_WAIT);

  // A decode result comes only in the decode phase. A release result comes in the release
  // phase, or passing in the decode phase for a result of a bit-flipping engine.
  a_decode_event_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && e1_kind == `PLS_EV_DECODE |-> e1_phase == `PLS_PH_DECODE);

  a_release_event_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && e1_kind == `PLS_EV_RELEASE |->
      (e1_phase == `PLS_PH_RELEASE)
      || (e1_phase == `PLS_PH_DECODE) && pls_seq.u_front.e1_rdone_pass_reg);

  // QUIET IN RESET
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !(m_fin_valid || m_rd_valid || m_dec_valid || m_rel_valid || m_byp_valid
      || s_new_ready
      || hdr_resp_valid || m_rbreq_valid || m_mdone_valid || s_mstart_ready || s_rbdone_ready));

  // EVENT WAIT BOUND
  // Every event but a timer event is taken within EVENT_WAIT_BOUND cycles of waiting, counting
  // the cycles in which the completion queue lets E0 take an event. The timer events are
  // bounded by their number, one per tag.
  localparam integer EVENT_WAIT_BOUND = 512;
  localparam integer EVENT_CLASSES = 7;

  wire [EVENT_CLASSES-1:0] event_valid = {
    pls_seq.s_new_valid,
    pls_seq.s_res_valid,
    pls_seq.grant_ev_valid,
    pls_seq.s_mstart_valid,
    pls_seq.s_rbdone_valid,
    pls_seq.s_dd_valid,
    pls_seq.s_rdone_valid
  };
  wire [EVENT_CLASSES-1:0] event_take = {
    pls_seq.u_front.take_new,
    pls_seq.u_front.take_result,
    pls_seq.u_front.take_grant,
    pls_seq.u_front.take_mstart,
    pls_seq.u_front.take_rbdone,
    pls_seq.u_front.take_decode,
    pls_seq.u_front.take_release
  };
  int event_wait[EVENT_CLASSES];

  always_ff @(posedge clk) begin
    for (int kind = 0; kind < EVENT_CLASSES; kind++) begin
      if (!rst_n || !event_valid[kind] || event_take[kind]) begin
        event_wait[kind] <= 0;
      end else if (!pls_seq.fin_stall) begin
        event_wait[kind] <= event_wait[kind] + 1;
      end
    end
  end

  generate
    for (genvar kind = 0; kind < EVENT_CLASSES; kind++) begin : g_event_wait
      a_event_wait :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          event_wait[kind] <= EVENT_WAIT_BOUND);
    end
  endgenerate

  // TIMER EVENT BOUND
  // A read whose count reached its deadline has its timer event pending within
  // TIMER_SCAN_BOUND cycles, and a pending timer event is taken within TIMER_EVENTS_AHEAD
  // cycles in which E0 can take an event and takes no ingest result. Each other tag pends at
  // most twice meanwhile, because the scan can find a read again before the abandonment of its
  // first event takes effect. The deadlines are copied at the request handshake.
  localparam integer TIMER_SCAN_BOUND = 10;
  localparam integer TIMER_EVENTS_AHEAD = 2 * (`PLS_TAGS - 1);

  logic [32:0] deadline_copy[`PLS_TAGS];
  wire [32:0] timer_count = pls_seq.u_timer.count_reg;
  wire [`PLS_TAGS-1:0] timer_pending = pls_seq.u_timer.pending_reg;
  wire [`PLS_TAGS-1:0] timer_run = pls_seq.u_timer.run_reg;
  wire timer_take = pls_seq.u_front.take_timer;
  int timer_scan_wait[`PLS_TAGS];
  int timer_event_wait[`PLS_TAGS];

  always_ff @(posedge clk) begin
    if (pls_seq.u_timer.start_ok) begin
      deadline_copy[pls_seq.u_timer.start_tag] <= pls_seq.u_timer.stamp_value;
    end
  end

  always_ff @(posedge clk) begin
    for (int tag = 0; tag < `PLS_TAGS; tag++) begin
      logic [32:0] remaining;
      remaining = timer_count - deadline_copy[tag];
      if (!rst_n || !timer_run[tag] || !outstanding[tag] || remaining[32] || timer_pending[tag]) begin
        timer_scan_wait[tag] <= 0;
      end else begin
        timer_scan_wait[tag] <= timer_scan_wait[tag] + 1;
      end
      if (!rst_n || !timer_pending[tag] || (timer_take && pls_seq.timer_ev_tag == tag)) begin
        timer_event_wait[tag] <= 0;
      end else if (pls_seq.u_front.e0_open && !pls_seq.u_front.take_result) begin
        timer_event_wait[tag] <= timer_event_wait[tag] + 1;
      end
    end
  end

  generate
    for (genvar tag = 0; tag < `PLS_TAGS; tag++) begin : g_timer_wait
      a_timer_scan_bound :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          timer_scan_wait[tag] <= TIMER_SCAN_BOUND);

      a_timer_event_bound :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          timer_event_wait[tag] <= TIMER_EVENTS_AHEAD);
    end
  endgenerate

  // INGEST RESULT WAIT BOUND
  // An ingest result goes ahead of every other event, so it waits only while the event in E1
  // is held for a lookup of its tag. Lookups come at least two cycles apart, so that is one
  // cycle. Cycles in which the completion queue stops E0 are not counted.
  localparam integer RESULT_WAIT_BOUND = 1;

  int result_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !pls_seq.s_res_valid || pls_seq.u_front.take_result) begin
      result_wait <= 0;
    end else if (!pls_seq.fin_stall) begin
      result_wait <= result_wait + 1;
    end
  end

  a_result_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_seq.s_res_valid && pls_seq.e0_load |-> pls_seq.u_front.take_result);

  a_result_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      result_wait <= RESULT_WAIT_BOUND);

  // FINISH QUEUE LEVEL
  // A finish record stays two cycles in its queue while the completion port is ready, so a
  // port that has been ready since reset keeps the queue at two records and E0 never stops
  // for it. The job tracker's port is always ready.
  localparam integer FIN_READY_LEVEL = 2;

  logic fin_ready_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fin_ready_since_reset <= 1'b1;
    end else if (!m_fin_ready) begin
      fin_ready_since_reset <= 1'b0;
    end
  end

  a_fin_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_ready_since_reset |-> pls_seq.u_queues.fin_level <= FIN_READY_LEVEL);

  // FIRST BEAT WAIT BOUND
  // A hard first beat answered RETRY is passed by at most one grant per soft-plane set while it
  // is looked up again with no other lookup between, as the sense stream holds it. Any other
  // answer ends the count.
  localparam integer FIRST_BEAT_PASS_BOUND = `PLS_SOFT_SETS;

  wire lookup_retry = hdr_resp_valid && hdr_resp_action == `PLS_HDR_RETRY;
  wire [`PLS_RID_W-1:0] lookup_rid = pls_seq.u_rid.hdr_q_rid_reg;
  wire grant_taken = pls_seq.e1_active && pls_seq.grant_alloc;
  reg beat_waits;
  reg [`PLS_RID_W-1:0] beat_rid;
  int beat_passes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_waits  <= 1'b0;
      beat_passes <= 0;
    end else if (hdr_resp_valid) begin
      beat_waits <= lookup_retry;
      beat_rid   <= lookup_rid;
      if (lookup_retry && beat_waits && lookup_rid == beat_rid) begin
        beat_passes <= beat_passes + int'(grant_taken);
      end else begin
        beat_passes <= lookup_retry ? int'(grant_taken) : 0;
      end
    end else if (beat_waits) begin
      beat_passes <= beat_passes + int'(grant_taken);
    end
  end

  a_first_beat_passes :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      beat_passes <= FIRST_BEAT_PASS_BOUND);

  // RETRY TABLE READ SPACING
  // The register file lets a RETRY_ENTRY read wait one cycle only because of this spacing.
  a_table_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && pls_seq.rt_rd_en |=> !pls_seq.rt_rd_en);

  // COVER POINTS
  wire fin_take = m_fin_valid && m_fin_ready;

  // a timer event pends behind 32 others
  c_timer_event_waits_long :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      timer_event_wait[`PLS_TAGS-1] >= 32);
  wire e1_result = e1_active && e1_kind == `PLS_EV_RESULT;

  // a passing bit-flipping result ends the decode phase
  c_bf_pass :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && e1_kind == `PLS_EV_RELEASE && e1_phase == `PLS_PH_DECODE);

  // completions the ladder allows, by status and step
  c_ok_sticky :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_OK && m_fin_step == `PLS_STEP_STICKY);
  c_ok_retry :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_OK && m_fin_step == `PLS_STEP_RETRY);
  c_ok_soft :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_OK && m_fin_step == `PLS_STEP_SOFT);
  c_ok_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_OK && m_fin_step == `PLS_STEP_REBUILD);
  c_erased_sticky :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_ERASED && m_fin_step == `PLS_STEP_STICKY);
  c_erased_retry :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_ERASED && m_fin_step == `PLS_STEP_RETRY);
  c_erased_soft :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_ERASED && m_fin_step == `PLS_STEP_SOFT);
  c_uncorrectable_sticky :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_UNCORRECTABLE && m_fin_step == `PLS_STEP_STICKY);
  c_uncorrectable_retry :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_UNCORRECTABLE && m_fin_step == `PLS_STEP_RETRY);
  c_uncorrectable_soft :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_UNCORRECTABLE && m_fin_step == `PLS_STEP_SOFT);
  c_uncorrectable_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_UNCORRECTABLE && m_fin_step == `PLS_STEP_REBUILD);
  c_read_error_sticky :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_READ_ERROR && m_fin_step == `PLS_STEP_STICKY);
  c_read_error_retry :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_READ_ERROR && m_fin_step == `PLS_STEP_RETRY);
  c_read_error_soft :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_READ_ERROR && m_fin_step == `PLS_STEP_SOFT);
  c_read_error_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      fin_take && m_fin_status == `PLS_ST_READ_ERROR && m_fin_step == `PLS_STEP_REBUILD);

  // decisions of a hard read
  c_weight_at_ceiling :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_result && !pls_seq.u_front.u_decide.cur_soft && pls_seq.u_front.u_decide.dec_push
      && pls_seq.u_front.e1_res_weight_reg == pls_seq.cfg_syn_ceiling);
  c_weight_above_ceiling :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_result && !pls_seq.u_front.u_decide.cur_soft && pls_seq.u_front.u_decide.step_failed
      && pls_seq.u_front.e1_res_weight_reg == pls_seq.cfg_syn_ceiling + 1'b1);
  c_erased_page :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_result && pls_seq.u_front.u_decide.ladder_end
      && pls_seq.u_front.u_decide.end_status == `PLS_ST_ERASED);

  // A walk of RETRY_LIMIT 31 has read every entry of the table.
  c_table_end_soft_fail_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && pls_seq.u_front.u_decide.rbreq_push
      && pls_seq.u_front.u_decide.cur_step ==
  `PLS_STEP_SOFT
  && pls_seq.u_front.u_decide.cur_walk == 5'd31);

  // reads of a job at its completion: the fewest, and sticky, 31 retries and soft
  c_one_read :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) fin_take && m_fin_reads == 11'd1);
  c_two_reads :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) fin_take && m_fin_reads == 11'd2);
  c_thirty_three_reads :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) fin_take && m_fin_reads == 11'd33);

  // zero count of a first sense against ERASED_THRESHOLD
  wire first_sense_taken = pls_seq.u_front.take_result && pls_seq.s_res_good
      && pls_seq.s_res_sense == {`PLS_SENSE_W{1'b0}};

  c_zeros_at_erased_threshold :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      first_sense_taken && pls_seq.s_res_zeros == pls_seq.cfg_erased_threshold);
  c_zeros_above_erased_threshold :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      first_sense_taken && pls_seq.s_res_zeros == pls_seq.cfg_erased_threshold + 1'b1);

  // read IDs run out
  c_no_read_id :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) pls_seq.err_no_read_id);

  // job slots of the header lookup
  wire retry_answer = hdr_resp_valid && hdr_resp_action == `PLS_HDR_RETRY;
  wire [`PLS_MEMBER_SLOT-1:0] job_slot_free = slot_free[`PLS_MEMBER_SLOT-1:0];
  wire [`PLS_MEMBER_SLOT-1:0] job_slot_claim = pls_seq.slot_claim[`PLS_MEMBER_SLOT-1:0];

  c_hard_packet_waits_for_slot :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      retry_answer && job_slot_free == {`PLS_MEMBER_SLOT{1'b0}});
  c_grant_takes_slot_ahead_of_first_beat :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      retry_answer && job_slot_claim != {`PLS_MEMBER_SLOT{1'b0}}
      && (job_slot_free & ~job_slot_claim) == {`PLS_MEMBER_SLOT{1'b0}});

  // The sequencer counts no cycle in which the sense port holds a beat that is not taken.
  c_timeout_while_sense_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && e1_kind == `PLS_EV_TIMER && rid_abandon && !pls_seq.sense_count_en);

  // the failure event of a read that a bad-length result already ended
  c_fail_event_after_read_end :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && e1_kind == `PLS_EV_TIMER && pls_seq.u_front.u_decide.view_fail
      && pls_seq.u_front.u_decide.view_gen == e1_gen && !pls_seq.u_front.u_decide.read_live);

  // events of one tag one to four cycles apart in E1
  localparam integer APART = 4;
  reg [APART-1:0] past_active_reg;
  reg [`PLS_TAG_W-1:0] past_tag_reg[0:APART-1];
  reg [APART-1:0] same_tag;
  integer past_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      past_active_reg <= {APART{1'b0}};
    end else begin
      past_active_reg <= {past_active_reg[APART-2:0], e1_active};
    end
    past_tag_reg[0] <= e1_tag;
    for (past_index = 1; past_index < APART; past_index = past_index + 1) begin
      past_tag_reg[past_index] <= past_tag_reg[past_index-1];
    end
  end

  always @* begin
    for (past_index = 0; past_index < APART; past_index = past_index + 1) begin
      same_tag[past_index] = e1_active && past_active_reg[past_index]
          && past_tag_reg[past_index] == e1_tag;
    end
  end

  c_tag_events_one_cycle_apart :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) same_tag[0]);
  c_tag_events_two_cycles_apart :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) same_tag[1] && same_tag[0:0] == 1'b0);
  c_tag_events_three_cycles_apart :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) same_tag[2] && same_tag[1:0] == 2'b00);
  c_tag_events_four_cycles_apart :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) same_tag[3] && same_tag[2:0] == 3'b000);

  // sources of the row that E1 decides on
  wire forward_write_back = pls_seq.u_front.u_state.e2_we_reg
      && pls_seq.u_front.u_state.e2_tag_reg == e1_tag;
  wire forward_last_write = pls_seq.u_front.u_state.w_valid_reg
      && pls_seq.u_front.u_state.w_tag_reg == e1_tag;

  c_forward_from_write_back :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) e1_active && forward_write_back);
  c_forward_from_held_copy :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && !forward_write_back && pls_seq.u_front.u_state.cap_valid_reg);
  c_forward_from_last_write :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      e1_active && !forward_write_back && !pls_seq.u_front.u_state.cap_valid_reg
      && forward_last_write);
  c_table_read_left_out :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_seq.e0_load && !pls_seq.u_front.u_state.job_rd_en);

  // A new job waits while E0 takes a higher event, and a timer event while E0 takes an
  // ingest result.
  c_new_job_waits_for_event :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_seq.s_new_valid && pls_seq.e0_load && !pls_seq.u_front.take_new);

  c_timer_waits_for_result :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_seq.timer_ev_valid && pls_seq.u_front.take_result);

  // a hard first beat passed by a grant on each soft-plane set
  c_first_beat_passed_per_set :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      beat_waits && beat_passes == FIRST_BEAT_PASS_BOUND);

endmodule

bind pls_seq pls_seq_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_new_valid(s_new_valid),
    .s_new_ready(s_new_ready),
    .s_new_tag(s_new_tag),
    .s_new_mode(s_new_mode),
    .s_new_fmt(s_new_fmt),
    .m_fin_valid(m_fin_valid),
    .m_fin_ready(m_fin_ready),
    .m_fin_tag(m_fin_tag),
    .m_fin_status(m_fin_status),
    .m_fin_step(m_fin_step),
    .m_fin_reads(m_fin_reads),
    .m_fin_flips(m_fin_flips),
    .m_rd_valid(m_rd_valid),
    .m_rd_ready(m_rd_ready),
    .m_rd_id(m_rd_id),
    .m_rd_soft(m_rd_soft),
    .m_rd_soft_delta(m_rd_soft_delta),
    .m_rd_offsets(m_rd_offsets),
    .m_rd_mode(m_rd_mode),
    .m_rd_fmt(m_rd_fmt),
    .cfg_soft_delta(cfg_soft_delta),
    .cfg_soft_delta_qlc(cfg_soft_delta_qlc),
    .sticky_wr_en(sticky_wr_en),
    .sticky_wr_mode(sticky_wr_mode),
    .sticky_wr_tag(e2_tag),
    .m_dec_valid(m_dec_valid),
    .m_dec_ready(m_dec_ready),
    .m_dec_tag(m_dec_tag),
    .m_dec_slot(m_dec_slot),
    .m_dec_fmt(m_dec_fmt),
    .m_rel_valid(m_rel_valid),
    .m_rel_ready(m_rel_ready),
    .m_rel_tag(m_rel_tag),
    .m_rel_slot(m_rel_slot),
    .m_rel_fmt(m_rel_fmt),
    .m_byp_valid(m_byp_valid),
    .m_byp_ready(m_byp_ready),
    .m_byp_tag(m_byp_tag),
    .m_byp_slot(m_byp_slot),
    .m_byp_member(m_byp_member),
    .m_byp_fmt(m_byp_fmt),
    .hdr_valid(hdr_valid),
    .hdr_resp_valid(hdr_resp_valid),
    .hdr_resp_action(hdr_resp_action),
    .hdr_resp_slot(hdr_resp_slot),
    .hdr_resp_soft(hdr_resp_soft),
    .hdr_resp_set(hdr_resp_set),
    .hdr_resp_fmt(hdr_resp_fmt),
    .m_rbreq_valid(m_rbreq_valid),
    .m_rbreq_ready(m_rbreq_ready),
    .m_rbreq_tag(m_rbreq_tag),
    .m_rbreq_mask(m_rbreq_mask),
    .m_rbreq_fmt(m_rbreq_fmt),
    .m_mdone_valid(m_mdone_valid),
    .m_mdone_ready(m_mdone_ready),
    .m_mdone_tag(m_mdone_tag),
    .m_mdone_status(m_mdone_status),
    .m_mdone_flips(m_mdone_flips),
    .s_mstart_ready(s_mstart_ready),
    .s_rbdone_ready(s_rbdone_ready),
    .e1_active(e1_active),
    .e1_kind(u_front.e1_kind_reg),
    .e1_phase(u_front.job_cur[`PLS_ROW_PHASE+:3]),
    .rid_issue(rid_issue),
    .rid_abandon(e1_active && rid_cmd_valid && rid_cmd_op == `PLS_CMD_ABANDON),
    .issue_soft(nx_job[`PLS_ROW_SOFT]),
    .issue_member(nx_job[`PLS_ROW_MEMBER]),
    .gens(gens),
    .e1_tag(e1_tag),
    .e1_gen(u_front.e1_gen_reg),
    .e1_sense(u_front.e1_res_sense_reg),
    .e1_effect         (u_front.nx_we || rid_cmd_valid || fin_push || mdone_push || read_push
        || dec_push || rel_push || wait_push || rbreq_push),
    .result_stale(view_stale),
    .lookup_sense(u_rid.hdr_q_sense_reg),
    .issue_gen(view_issue_gen),
    .issue_ok(view_issue_ok),
    .outstanding(outstanding),
    .lookup_active(lookup_active),
    .lookup_tag(lookup_active_tag),
    .lookup_gen(u_rid.hdr_q_rid_reg[`PLS_RID_W-1:`PLS_TAG_W]),
    .command_valid(e1_active && (rid_cmd_valid || result_done)),
    .slot_free(slot_free),
    .set_free(set_free),
    .grant_valid(e1_active && grant_alloc),
    .grant_slot(grant_slot),
    .grant_set(grant_set),
    .slot_alloc_valid(slot_alloc_valid),
    .slot_alloc_slot(slot_alloc_slot),
    .slot_release_valid(e1_active && slot_release),
    .slot_release_slot(slot_release_slot),
    .fin_push(u_queues.e2_fin_reg),
    .fin_push_ready(u_queues.fin_s_ready),
    .dec_push(u_queues.e2_dec_reg),
    .dec_push_ready(u_queues.dec_s_ready),
    .rel_push(u_queues.e2_rel_reg),
    .rel_push_ready(u_queues.rel_s_ready),
    .byp_push(u_queues.e2_byp_reg),
    .byp_push_ready(u_queues.byp_s_ready),
    .rel_level(u_queues.rel_level),
    .byp_level(u_queues.byp_level),
    .read_push(u_queues.e2_read_reg),
    .read_push_ready(u_queues.u_read_out.queue_s_ready),
    .copy_select_equal((!u_front.u_state.e2_we_reg || u_front.u_state.e2_same_tag_reg
                        == (u_front.u_state.e2_tag_reg == e1_tag))
                       && (!u_front.u_state.w_valid_reg || u_front.u_state.w_same_tag_reg
                        == (u_front.u_state.w_tag_reg == e1_tag))),
    .timer_first_equal(!timer_ev_valid || (u_timer.pending_reg[timer_ev_tag]
                       && (u_timer.pending_reg & ((`PLS_TAGS'd1 << timer_ev_tag) - `PLS_TAGS'd1))
                       == {`PLS_TAGS{1'b0}}))
);
