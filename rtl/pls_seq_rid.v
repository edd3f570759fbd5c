// Read-ID table and header lookup of the recovery sequencer.

`include "pls_defs.vh"

module pls_seq_rid (
    input wire clk,
    input wire rst_n,

    // HEADER LOOKUP
    input  wire                    hdr_valid,
    input  wire [  `PLS_RID_W-1:0] hdr_rid,
    input  wire [`PLS_SENSE_W-1:0] hdr_sense,
    output wire                    hdr_resp_valid,
    output reg  [             1:0] hdr_resp_action,
    output reg  [ `PLS_SLOT_W-1:0] hdr_resp_slot,
    output wire                    hdr_resp_soft,
    output wire                    hdr_resp_set,
    output wire                    hdr_resp_fmt,
    output wire                    lookup_active,
    output wire [  `PLS_TAG_W-1:0] lookup_active_tag,

    // SLOTS
    input  wire [ `PLS_SLOTS-1:0] slot_free,
    output wire                   slot_alloc_valid,
    output wire [`PLS_SLOT_W-1:0] slot_alloc_slot,

    // FIRMWARE RETIRE
    input wire                  retire_valid,
    input wire [`PLS_TAG_W-1:0] retire_tag,

    // SEQUENCER COMMANDS AND VIEW
    input  wire                   cmd_load,
    input  wire [ `PLS_TAG_W-1:0] cmd_load_tag,
    input  wire                   cmd_next_valid,
    input  wire                   cmd_valid,
    input  wire [            1:0] cmd_op,
    input  wire                   cmd_soft,
    input  wire                   cmd_member,
    input  wire                   cmd_set,
    input  wire [`PLS_SLOT_W-1:0] cmd_slot,
    input  wire                   cmd_fmt,
    input  wire                   cmd_result,
    output wire                   view_outstanding,
    output wire [ `PLS_GEN_W-1:0] view_gen,
    output wire                   view_fail,
    output wire                   view_stale,
    output reg                    view_issue_ok,
    output reg  [ `PLS_GEN_W-1:0] view_issue_gen,

    // TIMER
    output wire [           `PLS_TAGS-1:0] outstanding,
    output wire [`PLS_TAGS*`PLS_GEN_W-1:0] gens,
    output wire                            fail_valid,
    output wire [          `PLS_TAG_W-1:0] fail_tag
);

  // COMMANDS
  localparam [1:0] CMD_ISSUE = 2'd0;
  localparam [1:0] CMD_ABANDON = 2'd1;
  localparam [1:0] CMD_CLEAR_FAIL = 2'd2;

  // ENTRY FIELDS
  localparam integer F_NEXT_GEN = 0;
  localparam integer F_OUTSTANDING = 2;
  localparam integer F_GEN = 3;
  localparam integer F_SOFT = 5;
  localparam integer F_MEMBER = 6;
  localparam integer F_SET = 7;
  localparam integer F_SLOT = 8;
  localparam integer F_ACCEPTED = 11;
  localparam integer F_FAIL = 14;
  localparam integer F_LIVE = 15;  // results owed to the current read
  localparam integer F_STALE = 18;  // results owed to earlier reads
  localparam integer F_ABANDONED = 21;
  localparam integer COUNT_W = 3;  // packets still due per generation
  localparam integer GENS = 4;
  localparam integer ABANDONED_W = GENS * COUNT_W;
  localparam integer F_FMT = F_ABANDONED + ABANDONED_W;  // codeword format of the read
  localparam integer ENTRY_W = F_FMT + 1;

  localparam [COUNT_W-1:0] HARD_SENSES = 3'd1;
  localparam [COUNT_W-1:0] SOFT_SENSES = 3'd7;
  localparam integer LAST_JOB_SLOT = `PLS_MEMBER_SLOT - 1;

  reg  [`PLS_TAGS*ENTRY_W-1:0] entry_reg;
  wire [`PLS_TAGS*ENTRY_W-1:0] entry_now;  // the table with the pending command write applied

  // LOOKUP REQUEST
  // The lookup is answered from the registered request, so the engine can hold an event
  // on the same tag for one cycle instead of merging the two updates.
  reg                          hdr_q_valid_reg;
  reg  [       `PLS_RID_W-1:0] hdr_q_rid_reg;
  reg  [     `PLS_SENSE_W-1:0] hdr_q_sense_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_q_valid_reg <= 1'b0;
    end else begin
      hdr_q_valid_reg <= hdr_valid;
    end
  end

  always @(posedge clk) begin
    if (hdr_valid) begin
      hdr_q_rid_reg   <= hdr_rid;
      hdr_q_sense_reg <= hdr_sense;
    end
  end

  // The write select is decoded to one bit per entry a cycle ahead, because the header queue's
  // tag drove every entry's compare.
  reg [`PLS_TAGS-1:0] hdr_q_hit_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_q_hit_reg <= {`PLS_TAGS{1'b0}};
    end else if (hdr_valid) begin
      hdr_q_hit_reg <= {{(`PLS_TAGS - 1) {1'b0}}, 1'b1} << hdr_rid[`PLS_TAG_W-1:0];
    end else begin
      hdr_q_hit_reg <= {`PLS_TAGS{1'b0}};
    end
  end

  // LOOKUP DECISION
  wire [`PLS_TAG_W-1:0] lk_tag = hdr_q_rid_reg[`PLS_TAG_W-1:0];
  wire [`PLS_GEN_W-1:0] lk_gen = hdr_q_rid_reg[`PLS_RID_W-1:`PLS_TAG_W];
  reg [ENTRY_W-1:0] lk_entry_reg;  // the entry of lk_tag, read a cycle ahead
  wire [ENTRY_W-1:0] lk_entry = lk_entry_reg;
  wire lk_live = lk_entry[F_OUTSTANDING] && (lk_entry[F_GEN+:`PLS_GEN_W] == lk_gen);
  wire lk_soft = lk_entry[F_SOFT];
  wire lk_member = lk_entry[F_MEMBER];
  wire [COUNT_W-1:0] lk_accepted = lk_entry[F_ACCEPTED+:COUNT_W];
  wire [COUNT_W-1:0] lk_total = lk_soft ? SOFT_SENSES : HARD_SENSES;
  wire lk_expected = (hdr_q_sense_reg == lk_accepted) && (lk_accepted < lk_total);
  wire [COUNT_W-1:0] lk_due = lk_entry[F_ABANDONED+lk_gen*COUNT_W+:COUNT_W];
  reg pick_ok;
  reg [`PLS_SLOT_W-1:0] pick_slot;
  reg [ENTRY_W-1:0] lk_new;
  reg [ABANDONED_W-1:0] lk_fresh;
  reg lk_alloc;
  reg lk_fail;
  integer slot_index;

  // Job reads take the lowest free slot of 0 to 6, member reads only slot 7.
  always @* begin
    pick_ok   = 1'b0;
    pick_slot = {`PLS_SLOT_W{1'b0}};
    if (lk_member) begin
      pick_ok   = slot_free[`PLS_MEMBER_SLOT];
      pick_slot = `PLS_MEMBER_SLOT;
    end else begin
      for (slot_index = LAST_JOB_SLOT; slot_index >= 0; slot_index = slot_index - 1) begin
        if (slot_free[slot_index]) begin
          pick_ok   = 1'b1;
          pick_slot = slot_index[`PLS_SLOT_W-1:0];
        end
      end
    end
  end

  always @* begin
    lk_new          = lk_entry;
    lk_fresh        = {ABANDONED_W{1'b0}};
    lk_alloc        = 1'b0;
    lk_fail         = 1'b0;
    hdr_resp_action = `PLS_HDR_DROP;
    hdr_resp_slot   = lk_entry[F_SLOT+:`PLS_SLOT_W];
    if (lk_live && lk_expected) begin
      if (!lk_soft && !pick_ok) begin
        hdr_resp_action = `PLS_HDR_RETRY;
      end else begin
        hdr_resp_action = `PLS_HDR_ACCEPT;
        lk_new[F_ACCEPTED+:COUNT_W] = lk_accepted + 1'b1;
        lk_new[F_LIVE+:COUNT_W] = lk_entry[F_LIVE+:COUNT_W] + 1'b1;
        if (lk_accepted + 1'b1 == lk_total) begin
          lk_new[F_OUTSTANDING] = 1'b0;
        end
        if (!lk_soft) begin
          lk_alloc = 1'b1;
          hdr_resp_slot = pick_slot;
          lk_new[F_SLOT+:`PLS_SLOT_W] = pick_slot;
        end
      end
    end else if (lk_live) begin
      hdr_resp_action = `PLS_HDR_FAIL;
      lk_fail = 1'b1;
      lk_new[F_OUTSTANDING] = 1'b0;
      lk_new[F_FAIL] = 1'b1;
      lk_new[F_ABANDONED+lk_gen*COUNT_W+:COUNT_W] = lk_total - lk_accepted;
      lk_fresh[lk_gen*COUNT_W+:COUNT_W] = lk_total - lk_accepted;
    end else if (lk_due != {COUNT_W{1'b0}}) begin
      lk_new[F_ABANDONED+lk_gen*COUNT_W+:COUNT_W] = lk_due - 1'b1;
    end
  end

  assign hdr_resp_valid    = rst_n && hdr_q_valid_reg;
  assign hdr_resp_soft     = lk_soft && lk_live;
  assign hdr_resp_set      = lk_entry[F_SET];
  assign hdr_resp_fmt      = lk_entry[F_FMT];
  assign lookup_active     = hdr_q_valid_reg;
  assign lookup_active_tag = lk_tag;
  assign slot_alloc_valid  = hdr_q_valid_reg && lk_alloc;
  assign slot_alloc_slot   = pick_slot;
  assign fail_valid        = hdr_q_valid_reg && lk_fail;
  assign fail_tag          = lk_tag;

  // SEQUENCER VIEW
  reg     [ `PLS_TAG_W-1:0] cmd_tag_reg;
  reg     [  `PLS_TAGS-1:0] cmd_hit_reg;
  reg     [    ENTRY_W-1:0] cmd_entry_reg;  // the entry of cmd_tag, read a cycle ahead
  wire    [ `PLS_TAG_W-1:0] cmd_tag = cmd_tag_reg;
  wire    [    ENTRY_W-1:0] cmd_entry = cmd_entry_reg;
  wire    [ `PLS_GEN_W-1:0] cmd_next_gen = cmd_entry[F_NEXT_GEN+:`PLS_GEN_W];
  wire    [ `PLS_GEN_W-1:0] cmd_gen = cmd_entry[F_GEN+:`PLS_GEN_W];
  wire    [    COUNT_W-1:0] cmd_accepted = cmd_entry[F_ACCEPTED+:COUNT_W];
  wire    [    COUNT_W-1:0] cmd_total = cmd_entry[F_SOFT] ? SOFT_SENSES : HARD_SENSES;
  wire    [    COUNT_W-1:0] cmd_live = cmd_entry[F_LIVE+:COUNT_W];
  wire    [    COUNT_W-1:0] cmd_stale = cmd_entry[F_STALE+:COUNT_W];
  reg     [    COUNT_W-1:0] live_left;
  reg     [    COUNT_W-1:0] stale_left;
  reg     [    ENTRY_W-1:0] cmd_new;
  reg     [ABANDONED_W-1:0] cmd_fresh;
  reg     [ `PLS_GEN_W-1:0] candidate;
  integer                   step_index;

  assign view_outstanding = cmd_entry[F_OUTSTANDING];
  assign view_gen         = cmd_gen;
  assign view_fail        = cmd_entry[F_FAIL];
  assign view_stale       = cmd_stale != {COUNT_W{1'b0}};

  // RESULT COUNTS
  // The ingest returns results in packet order, so the results owed to earlier reads of a tag
  // all come before any result of its current read, however late they are.
  always @* begin
    live_left  = cmd_live;
    stale_left = cmd_stale;
    if (cmd_result && view_stale) begin
      stale_left = cmd_stale - 1'b1;
    end else if (cmd_result) begin
      live_left = cmd_live - 1'b1;
    end
  end

  // Generations are tried in the order g+1, g+2, g+3, g after the last one used.
  always @* begin
    view_issue_ok  = 1'b0;
    view_issue_gen = cmd_next_gen;
    for (step_index = GENS - 1; step_index >= 0; step_index = step_index - 1) begin
      candidate = cmd_next_gen + step_index[`PLS_GEN_W-1:0];
      if (cmd_entry[F_ABANDONED+candidate*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}}) begin
        view_issue_ok  = 1'b1;
        view_issue_gen = candidate;
      end
    end
  end

  // A result taken with a command is counted first, so an issue moves what is left.
  always @* begin
    cmd_new                   = cmd_entry;
    cmd_new[F_LIVE+:COUNT_W]  = live_left;
    cmd_new[F_STALE+:COUNT_W] = stale_left;
    cmd_fresh                 = {ABANDONED_W{1'b0}};
    if (cmd_valid && cmd_op == CMD_ISSUE) begin
      cmd_new[F_NEXT_GEN+:`PLS_GEN_W] = view_issue_gen + 1'b1;
      cmd_new[F_OUTSTANDING]          = 1'b1;
      cmd_new[F_GEN+:`PLS_GEN_W]      = view_issue_gen;
      cmd_new[F_SOFT]                 = cmd_soft;
      cmd_new[F_MEMBER]               = cmd_member;
      cmd_new[F_SET]                  = cmd_set;
      cmd_new[F_SLOT+:`PLS_SLOT_W]    = cmd_slot;
      cmd_new[F_FMT]                  = cmd_fmt;
      cmd_new[F_ACCEPTED+:COUNT_W]    = {COUNT_W{1'b0}};
      cmd_new[F_FAIL]                 = 1'b0;
      cmd_new[F_LIVE+:COUNT_W]        = {COUNT_W{1'b0}};
      cmd_new[F_STALE+:COUNT_W]       = stale_left + live_left;
    end
    if (cmd_valid && cmd_op == CMD_ABANDON) begin
      cmd_new[F_OUTSTANDING] = 1'b0;
      cmd_new[F_ABANDONED+cmd_gen*COUNT_W+:COUNT_W] = cmd_total - cmd_accepted;
      cmd_fresh[cmd_gen*COUNT_W+:COUNT_W] = cmd_total - cmd_accepted;
    end
    if (cmd_valid && cmd_op == CMD_CLEAR_FAIL) begin
      cmd_new[F_FAIL] = 1'b0;
    end
  end

  // LOOKUP READ AHEAD
  // The entry of the next cycle's lookup tag is registered here, so that the decision starts
  // from a register and not from the 64-way entry multiplexer. An entry that changes on this
  // edge is taken as it will be written, from the lookup, the command or the retire.
  wire [`PLS_TAG_W-1:0] ahead_tag = hdr_valid ? hdr_rid[`PLS_TAG_W-1:0] : lk_tag;
  wire ahead_lookup = hdr_q_valid_reg && lk_tag == ahead_tag;
  wire ahead_command = (cmd_valid || cmd_result) && cmd_tag == ahead_tag;
  wire ahead_retire = retire_valid && retire_tag == ahead_tag;
  reg [ENTRY_W-1:0] ahead_entry;

  always @* begin
    if (ahead_lookup) begin
      ahead_entry = lk_new;
    end else if (ahead_command) begin
      ahead_entry = cmd_new;
    end else begin
      ahead_entry = entry_now[ahead_tag*ENTRY_W+:ENTRY_W];
    end
    if (ahead_retire) begin
      ahead_entry[F_ABANDONED+:ABANDONED_W] = ahead_lookup ? lk_fresh :
          ahead_command ? cmd_fresh : {ABANDONED_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      lk_entry_reg <= ahead_entry;
    end
  end

  // COMMAND READ AHEAD
  // The engine's next entry is read the same way, so the view and the command start from a
  // register. The loaded tag arrives late, so both candidates are read and the load selects.
  // The write select is decoded from the next tag too, and an entry selected without a command
  // is written back unchanged.
  wire [`PLS_TAG_W-1:0] cmd_next_tag = cmd_load ? cmd_load_tag : cmd_tag_reg;
  wire load_lookup = hdr_q_valid_reg && lk_tag == cmd_load_tag;
  wire load_command = (cmd_valid || cmd_result) && cmd_tag == cmd_load_tag;
  wire load_retire = retire_valid && retire_tag == cmd_load_tag;
  wire stay_lookup = hdr_q_valid_reg && lk_tag == cmd_tag;
  wire stay_retire = retire_valid && retire_tag == cmd_tag;
  reg [ENTRY_W-1:0] load_entry;
  reg [ENTRY_W-1:0] stay_entry;

  always @* begin
    if (load_lookup) begin
      load_entry = lk_new;
    end else if (load_command) begin
      load_entry = cmd_new;
    end else begin
      load_entry = entry_now[cmd_load_tag*ENTRY_W+:ENTRY_W];
    end
    if (load_retire) begin
      load_entry[F_ABANDONED+:ABANDONED_W] = load_lookup ? lk_fresh :
          load_command ? cmd_fresh : {ABANDONED_W{1'b0}};
    end
  end

  always @* begin
    stay_entry = stay_lookup ? lk_new : cmd_new;
    if (stay_retire) begin
      stay_entry[F_ABANDONED+:ABANDONED_W] = stay_lookup ? lk_fresh : cmd_fresh;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_tag_reg   <= {`PLS_TAG_W{1'b0}};
      cmd_hit_reg   <= {`PLS_TAGS{1'b0}};
      cmd_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      cmd_tag_reg <= cmd_next_tag;
      cmd_hit_reg   <= cmd_next_valid ? {{(`PLS_TAGS - 1) {1'b0}}, 1'b1} << cmd_next_tag :
          {`PLS_TAGS{1'b0}};
      cmd_entry_reg <= cmd_load ? load_entry : stay_entry;
    end
  end

  // COMMAND WRITE-BACK
  // The command's entry is written to the table a cycle later from a register, so that the late
  // command decision drives one register and not a write into every entry. Every read takes
  // the pending write through entry_now. A lookup of the same tag supersedes it.
  reg [`PLS_TAGS-1:0] wb_hit_reg;
  reg [  ENTRY_W-1:0] wb_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_hit_reg   <= {`PLS_TAGS{1'b0}};
      wb_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      wb_hit_reg   <= cmd_hit_reg & ~hdr_q_hit_reg;
      wb_entry_reg <= stay_entry;
    end
  end

  // ENTRY UPDATE
  // The engine holds any event whose tag is being looked up, so a lookup never meets a command
  // or a result on one entry. A retire clears the counts left before this cycle and keeps one set now.
  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < `PLS_TAGS; tag_index = tag_index + 1) begin : g_entry
      wire lookup_hit = hdr_q_hit_reg[tag_index];
      wire retire_hit = retire_valid && (retire_tag == tag_index);
      reg [ENTRY_W-1:0] entry_next;

      assign entry_now[tag_index*ENTRY_W+:ENTRY_W] = wb_hit_reg[tag_index] ? wb_entry_reg :
          entry_reg[tag_index*ENTRY_W+:ENTRY_W];

      always @* begin
        if (lookup_hit) begin
          entry_next = lk_new;
        end else begin
          entry_next = entry_now[tag_index*ENTRY_W+:ENTRY_W];
        end
        if (retire_hit) begin
          entry_next[F_ABANDONED+:ABANDONED_W] = lookup_hit ? lk_fresh : {ABANDONED_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          entry_reg[tag_index*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
        end else begin
          entry_reg[tag_index*ENTRY_W+:ENTRY_W] <= entry_next;
        end
      end

      assign outstanding[tag_index] = entry_now[tag_index*ENTRY_W+F_OUTSTANDING];
      assign gens[tag_index*`PLS_GEN_W+:`PLS_GEN_W] = entry_now[tag_index*ENTRY_W+F_GEN+:`PLS_GEN_W];
    end
  endgenerate

endmodule
