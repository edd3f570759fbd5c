// Outstanding read, packet acceptance, slot choice and read format proof of the read-ID table.

`include "pls_defs.vh"

// Two tags show every meeting of a lookup and a command on different entries.
`undef PLS_TAG_W
`define PLS_TAG_W 1
`undef PLS_TAGS
`define PLS_TAGS 2

module pls_seq_rid_formal (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    hdr_valid,
    input wire [  `PLS_RID_W-1:0] hdr_rid,
    input wire [`PLS_SENSE_W-1:0] hdr_sense,
    input wire [  `PLS_SLOTS-1:0] slot_free,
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
    input wire                    cmd_result
);

  localparam [1:0] CMD_ISSUE = 2'd0;
  localparam [1:0] CMD_ABANDON = 2'd1;
  localparam [1:0] CMD_CLEAR_FAIL = 2'd2;
  localparam integer LAST_JOB_SLOT = `PLS_MEMBER_SLOT - 1;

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

  pls_seq_rid dut (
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
      .slot_free        (slot_free),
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

  // SHADOW OF THE READS
  // Per tag: the newest read, whether it still expects packets, the senses it has accepted
  // and the results owed to it and to earlier reads.
  reg     [`PLS_SENSE_W-1:0]                 lookup_sense_reg;
  reg     [  `PLS_GEN_W-1:0]                 lookup_gen_reg;
  reg     [   `PLS_TAGS-1:0]                 live_reg;
  reg     [   `PLS_TAGS-1:0]                 soft_reg;
  reg     [   `PLS_TAGS-1:0]                 member_reg;
  reg     [   `PLS_TAGS-1:0]                 fmt_reg;
  reg     [   `PLS_TAGS-1:0][`PLS_GEN_W-1:0] gen_reg;
  reg     [   `PLS_TAGS-1:0][           2:0] accepted_reg;
  reg     [   `PLS_TAGS-1:0][           3:0] owed_current_reg;
  reg     [   `PLS_TAGS-1:0][           3:0] owed_earlier_reg;
  integer                                    tag;
  reg     [             3:0]                 earlier_left;
  reg     [             3:0]                 current_left;

  wire                                       issue = cmd_valid && cmd_op == CMD_ISSUE;
  wire                                       abandon = cmd_valid && cmd_op == CMD_ABANDON;
  wire                                       answer = hdr_resp_valid;
  wire                                       accept = answer && hdr_resp_action == `PLS_HDR_ACCEPT;
  wire                                       fail = answer && hdr_resp_action == `PLS_HDR_FAIL;
  wire    [             2:0]                 senses = soft_reg[lookup_active_tag] ? 3'd7 : 3'd1;

  always @(posedge clk) begin
    if (hdr_valid) begin
      lookup_sense_reg <= hdr_sense;
      lookup_gen_reg   <= hdr_rid[`PLS_RID_W-1:`PLS_TAG_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {`PLS_TAGS{1'b0}};
      for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
        owed_current_reg[tag] <= 4'd0;
        owed_earlier_reg[tag] <= 4'd0;
      end
    end else begin
      for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
        earlier_left = owed_earlier_reg[tag];
        current_left = owed_current_reg[tag];
        if (cmd_result && cmd_tag == tag) begin
          if (earlier_left != 4'd0) earlier_left = earlier_left - 4'd1;
          else current_left = current_left - 4'd1;
        end
        owed_earlier_reg[tag] <= earlier_left;
        owed_current_reg[tag] <= current_left;
        if (issue && cmd_tag == tag) begin
          live_reg[tag]         <= 1'b1;
          gen_reg[tag]          <= view_issue_gen;
          soft_reg[tag]         <= cmd_soft;
          member_reg[tag]       <= cmd_member;
          fmt_reg[tag]          <= cmd_fmt;
          accepted_reg[tag]     <= 3'd0;
          owed_current_reg[tag] <= 4'd0;
          owed_earlier_reg[tag] <= earlier_left + current_left;
        end
        if (abandon && cmd_tag == tag) live_reg[tag] <= 1'b0;
        if (accept && lookup_active_tag == tag) begin
          accepted_reg[tag]     <= accepted_reg[tag] + 3'd1;
          owed_current_reg[tag] <= owed_current_reg[tag] + 4'd1;
          if (accepted_reg[tag] + 3'd1 == senses) live_reg[tag] <= 1'b0;
        end
        if (fail && lookup_active_tag == tag) live_reg[tag] <= 1'b0;
      end
    end
  end

  // SEQUENCER RULES
  // The engine holds an event whose tag is being looked up. It issues a read only when the
  // tag has none outstanding and a generation is usable, abandons only an outstanding read,
  // and takes a result only for a packet that was accepted. The ingest keeps fewer than seven
  // results of one tag waiting. The checker of pls_seq asserts the
  // first three in simulation.
  always @* begin
    if (rst_n) begin
      assume (cmd_op != 2'd3);
      if (cmd_valid || cmd_result) assume (cmd_selected_reg);
      if (lookup_active && (cmd_valid || cmd_result)) assume (cmd_tag != lookup_active_tag);
      if (issue) assume (!view_outstanding && view_issue_ok);
      if (abandon) assume (view_outstanding);
      if (cmd_result) begin
        assume (owed_current_reg[cmd_tag] != 4'd0 || owed_earlier_reg[cmd_tag] != 4'd0);
      end
      if (lookup_active) begin
        assume (owed_current_reg[lookup_active_tag] + owed_earlier_reg[lookup_active_tag] < 4'd7);
      end
    end
  end

  // PROPERTIES
  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < `PLS_TAGS; tag_index = tag_index + 1) begin : g_tag
      // One read at most per tag: its entry is outstanding exactly while the newest read
      // expects packets.
      a_outstanding_exact :
      assert property (@(posedge clk) !rst_n || outstanding[tag_index] == live_reg[tag_index]);

      a_gen_current :
      assert property (@(posedge clk)
          !(rst_n && live_reg[tag_index])
          || gens[tag_index*`PLS_GEN_W+:`PLS_GEN_W] == gen_reg[tag_index]);
    end
  endgenerate

  // A packet is accepted only for the newest read of its tag, in sense order, and never past
  // the read's last sense.
  a_accept_newest :
  assert property (@(posedge clk)
      !(rst_n && accept) || (live_reg[lookup_active_tag]
      && lookup_gen_reg == gen_reg[lookup_active_tag]
      && lookup_sense_reg == accepted_reg[lookup_active_tag]
      && accepted_reg[lookup_active_tag] < senses));

  // An accepted packet is given the format of the read it belongs to.
  a_accept_fmt :
  assert property (@(posedge clk)
      !(rst_n && accept) || hdr_resp_fmt == fmt_reg[lookup_active_tag]);

  // A lookup never answers for a read that has ended.
  a_fail_live :
  assert property (@(posedge clk)
      !(rst_n && fail) || (live_reg[lookup_active_tag]
      && lookup_gen_reg == gen_reg[lookup_active_tag]));

  // A hard packet takes a free slot, slot 7 for a member read and 0 to 6 for a job read.
  a_alloc_slot :
  assert property (@(posedge clk)
      !(rst_n && slot_alloc_valid) || (slot_free[slot_alloc_slot] && !soft_reg[lookup_active_tag]
      && ((slot_alloc_slot == `PLS_MEMBER_SLOT) == member_reg[lookup_active_tag])));

  // A result is stale exactly when an earlier read of its tag is still owed one.
  a_stale_exact :
  assert property (@(posedge clk)
      !(rst_n && cmd_result) || view_stale == (owed_earlier_reg[cmd_tag] != 4'd0));

endmodule
