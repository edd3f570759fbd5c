// Slot and set ownership proof of the read-ID table and the slot allocator together.

`include "pls_defs.vh"

// Two tags are two jobs that compete for the slots. Four slots, three for jobs and the member
// slot, show every case of eight, because the rules treat the job slots alike.
`undef PLS_TAG_W
`define PLS_TAG_W 1
`undef PLS_TAGS
`define PLS_TAGS 2
`undef PLS_SLOT_W
`define PLS_SLOT_W 2
`undef PLS_SLOTS
`define PLS_SLOTS 4
`undef PLS_MEMBER_SLOT
`define PLS_MEMBER_SLOT 3

module pls_seq_owner_formal (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    hdr_valid,
    input wire [  `PLS_RID_W-1:0] hdr_rid,
    input wire [`PLS_SENSE_W-1:0] hdr_sense,
    input wire                    retire_valid,
    input wire [  `PLS_TAG_W-1:0] retire_tag,
    input wire                    cmd_load,
    input wire [  `PLS_TAG_W-1:0] cmd_load_tag,
    input wire                    cmd_next_valid,
    input wire                    cmd_valid,
    input wire [             1:0] cmd_op,
    input wire                    cmd_soft,
    input wire                    cmd_member,
    input wire                    cmd_set,
    input wire [ `PLS_SLOT_W-1:0] cmd_slot,
    input wire                    cmd_fmt,
    input wire                    cmd_result,
    input wire [ `PLS_SLOT_W-1:0] result_slot,
    input wire [  `PLS_SLOTS-1:0] claim,
    input wire                    grant_valid,
    input wire                    release_valid,
    input wire [ `PLS_SLOT_W-1:0] release_slot
);

  localparam [1:0] CMD_ISSUE = 2'd0;
  localparam [1:0] CMD_ABANDON = 2'd1;
  localparam integer FLIGHT_MAX = 7;

  wire                            hdr_resp_valid;
  wire [                     1:0] hdr_resp_action;
  wire [         `PLS_SLOT_W-1:0] hdr_resp_slot;
  wire                            hdr_resp_soft;
  wire                            hdr_resp_set;
  wire                            hdr_resp_fmt;
  wire                            lookup_active;
  wire [          `PLS_TAG_W-1:0] lookup_active_tag;
  wire                            slot_alloc_valid;
  wire [         `PLS_SLOT_W-1:0] slot_alloc_slot;
  wire                            view_outstanding;
  wire [          `PLS_GEN_W-1:0] view_gen;
  wire                            view_fail;
  wire                            view_stale;
  wire                            view_issue_ok;
  wire [          `PLS_GEN_W-1:0] view_issue_gen;
  wire [           `PLS_TAGS-1:0] outstanding;
  wire [`PLS_TAGS*`PLS_GEN_W-1:0] gens;
  wire                            fail_valid;
  wire [          `PLS_TAG_W-1:0] fail_tag;
  wire [          `PLS_SLOTS-1:0] free;
  wire [      `PLS_SOFT_SETS-1:0] set_free;
  wire                            accept = hdr_resp_valid && hdr_resp_action == `PLS_HDR_ACCEPT;

  pls_seq_rid u_rid (
      .clk              (clk),
      .rst_n            (rst_n),
      .hdr_valid        (hdr_valid),
      .hdr_rid          (hdr_rid),
      .hdr_sense        (hdr_sense),
      .hdr_resp_valid   (hdr_resp_valid),
      .hdr_resp_action  (hdr_resp_action),
      .hdr_resp_slot    (hdr_resp_slot),
      .hdr_resp_soft    (hdr_resp_soft),
      .hdr_resp_set     (hdr_resp_set),
      .hdr_resp_fmt     (hdr_resp_fmt),
      .lookup_active    (lookup_active),
      .lookup_active_tag(lookup_active_tag),
      .slot_free        (free & ~claim),
      .slot_alloc_valid (slot_alloc_valid),
      .slot_alloc_slot  (slot_alloc_slot),
      .retire_valid     (retire_valid),
      .retire_tag       (retire_tag),
      .cmd_load         (cmd_load),
      .cmd_load_tag     (cmd_load_tag),
      .cmd_next_valid   (cmd_next_valid),
      .cmd_valid        (cmd_valid),
      .cmd_op           (cmd_op),
      .cmd_soft         (cmd_soft),
      .cmd_member       (cmd_member),
      .cmd_set          (cmd_set),
      .cmd_slot         (cmd_slot),
      .cmd_fmt          (cmd_fmt),
      .cmd_result       (cmd_result),
      .view_outstanding (view_outstanding),
      .view_gen         (view_gen),
      .view_fail        (view_fail),
      .view_stale       (view_stale),
      .view_issue_ok    (view_issue_ok),
      .view_issue_gen   (view_issue_gen),
      .outstanding      (outstanding),
      .gens             (gens),
      .fail_valid       (fail_valid),
      .fail_tag         (fail_tag)
  );

  pls_seq_slots u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .free         (free),
      .set_free     (set_free),
      .alloc_valid  (slot_alloc_valid),
      .alloc_slot   (slot_alloc_slot),
      .accept_valid (accept),
      .accept_slot  (hdr_resp_slot),
      .grant_valid  (grant_valid),
      .grant_slot   (cmd_slot),
      .grant_set    (cmd_set),
      .result_valid (cmd_result),
      .result_slot  (result_slot),
      .release_valid(release_valid),
      .release_slot (release_slot)
  );

  // RESET AT START
  reg started_reg = 1'b0;
  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @* begin
    if (!started_reg) assume (!rst_n);
  end

  // ENGINE STAGE
  // The engine names its tag a cycle before it sends a command or a result on it.
  reg  [`PLS_TAG_W-1:0] cmd_tag_reg;
  reg                   cmd_selected_reg;
  wire [`PLS_TAG_W-1:0] cmd_tag = cmd_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_tag_reg      <= {`PLS_TAG_W{1'b0}};
      cmd_selected_reg <= 1'b0;
    end else begin
      cmd_tag_reg      <= cmd_load ? cmd_load_tag : cmd_tag_reg;
      cmd_selected_reg <= cmd_next_valid;
    end
  end

  // SHADOW OWNERS
  wire issue = cmd_valid && cmd_op == CMD_ISSUE;
  wire abandon = cmd_valid && cmd_op == CMD_ABANDON;
  reg [`PLS_SLOTS-1:0] owned_reg;  // taken and not yet released by its job
  reg [`PLS_SLOTS-1:0][`PLS_TAG_W-1:0] owner_reg;
  reg [`PLS_SLOTS-1:0][2:0] flight_reg;  // accepted packets without a result
  reg [`PLS_SLOTS-1:0] claim_last_reg;
  reg [`PLS_SOFT_SETS-1:0][`PLS_SLOT_W-1:0] set_slot_reg;  // slot of the set's last grant
  reg [`PLS_TAGS-1:0][3:0] owed_reg;  // results owed to the tag
  integer slot;
  integer tag;

  always @(posedge clk) begin
    claim_last_reg <= rst_n ? claim : {`PLS_SLOTS{1'b0}};
    if (!rst_n) begin
      owned_reg <= {`PLS_SLOTS{1'b0}};
      for (slot = 0; slot < `PLS_SLOTS; slot = slot + 1) begin
        flight_reg[slot] <= 3'd0;
      end
      for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
        owed_reg[tag] <= 4'd0;
      end
    end else begin
      for (slot = 0; slot < `PLS_SLOTS; slot = slot + 1) begin
        if (slot_alloc_valid && slot_alloc_slot == slot) begin
          owned_reg[slot] <= 1'b1;
          owner_reg[slot] <= lookup_active_tag;
        end else if (grant_valid && cmd_slot == slot) begin
          owned_reg[slot] <= 1'b1;
          owner_reg[slot] <= cmd_tag;
        end else if (release_valid && release_slot == slot) begin
          owned_reg[slot] <= 1'b0;
        end
        flight_reg[slot] <= flight_reg[slot] + (accept && hdr_resp_slot == slot)
            - (cmd_result && result_slot == slot);
      end
      if (grant_valid) set_slot_reg[cmd_set] <= cmd_slot;
      for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
        owed_reg[tag] <= owed_reg[tag] + (accept && lookup_active_tag == tag)
            - (cmd_result && cmd_tag == tag);
      end
    end
  end

  // SEQUENCER RULES
  // The read-ID rules of the read-ID proof, and the slot rules. A claimed slot is free, and a
  // grant takes the slot claimed in this and the previous cycle with a free set, in the
  // decision that issues its soft read. A job releases its own slot, only once its read no
  // longer expects packets or with the abandon of that read. A result of an ended read gives
  // back the slot of its packet.
  always @* begin
    if (rst_n) begin
      assume (cmd_op != 2'd3);
      if (cmd_valid || cmd_result) assume (cmd_selected_reg);
      assume ((claim & (claim - 1'b1)) == {`PLS_SLOTS{1'b0}});
      assume ((claim & ~free) == {`PLS_SLOTS{1'b0}});
      if (lookup_active && (cmd_valid || cmd_result)) assume (cmd_tag != lookup_active_tag);
      if (issue) assume (!view_outstanding && view_issue_ok);
      if (abandon) assume (view_outstanding);
      assume (grant_valid == (issue && cmd_soft));
      if (grant_valid) begin
        assume (claim[cmd_slot] && claim_last_reg[cmd_slot] && set_free[cmd_set]);
      end
      if (cmd_result) begin
        assume (owed_reg[cmd_tag] != 4'd0);
        assume (flight_reg[result_slot] != 3'd0);
      end
      if (lookup_active) begin
        assume (owed_reg[lookup_active_tag] < 4'd7);
        for (slot = 0; slot < `PLS_SLOTS; slot = slot + 1) begin
          assume (flight_reg[slot] < FLIGHT_MAX);
        end
      end
      if (release_valid) begin
        if (owned_reg[release_slot]) begin
          assume (owner_reg[release_slot] == cmd_tag && (!view_outstanding || abandon));
        end else begin
          assume (cmd_result && result_slot == release_slot);
        end
      end
    end
  end

  // PROPERTIES
  // A slot is taken only while no job holds it.
  a_alloc_unowned :
  assert property (@(posedge clk) !(rst_n && slot_alloc_valid) || !owned_reg[slot_alloc_slot]);

  a_grant_unowned :
  assert property (@(posedge clk) !(rst_n && grant_valid) || !owned_reg[cmd_slot]);

  // A packet is written only into a slot that its own job holds, and a soft packet only into
  // the set paired with that slot.
  a_accept_own_slot :
  assert property (@(posedge clk)
      !(rst_n && accept) || (hdr_resp_soft ? (owned_reg[hdr_resp_slot]
      && owner_reg[hdr_resp_slot] == lookup_active_tag)
      : (slot_alloc_valid && slot_alloc_slot == hdr_resp_slot)));

  a_accept_own_set :
  assert property (@(posedge clk)
      !(rst_n && accept && hdr_resp_soft) || (!set_free[hdr_resp_set]
      && set_slot_reg[hdr_resp_set] == hdr_resp_slot));

endmodule
