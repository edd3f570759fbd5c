// Loss, duplication, order, member priority and slot ownership proof of dispatch.

`include "pls_defs.vh"

// Only the two tracked tags must be unique, so four tags are enough.
`undef PLS_TAG_W
`define PLS_TAG_W 2
`undef PLS_TAGS
`define PLS_TAGS 4

module pls_dispatch_formal #(
    parameter integer NUM_CORES = 2
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [                `PLS_ITER_W-1:0] cfg_max_iter,
    input wire [               `PLS_STALL_W-1:0] cfg_stall_iters,
    input wire [          `PLS_DEC_OFFSET_W-1:0] cfg_offset,
    input wire                                   s_dec_valid,
    input wire [                 `PLS_TAG_W-1:0] s_dec_tag,
    input wire [                `PLS_SLOT_W-1:0] s_dec_slot,
    input wire                                   s_dec_soft,
    input wire                                   s_dec_set,
    input wire [               `PLS_CLASS_W-1:0] s_dec_rclass,
    input wire                                   s_dec_member,
    input wire [                  NUM_CORES-1:0] m_creq_ready,
    input wire [                  NUM_CORES-1:0] s_cdone_valid,
    input wire [                  NUM_CORES-1:0] s_cdone_half,
    input wire [    `PLS_REASON_W*NUM_CORES-1:0] s_cdone_reason,
    input wire [`PLS_LAYERS_RUN_W*NUM_CORES-1:0] s_cdone_layers,
    input wire                                   m_dd_ready
);

  localparam integer RESERVED_CORE = NUM_CORES - 1;

  wire                            s_dec_ready;
  wire [           NUM_CORES-1:0] m_creq_valid;
  wire [          `PLS_TAG_W-1:0] m_creq_tag;
  wire [         `PLS_SLOT_W-1:0] m_creq_slot;
  wire                            m_creq_soft;
  wire                            m_creq_set;
  wire [    `PLS_LLR_TABLE_W-1:0] m_creq_llr;
  wire [         `PLS_ITER_W-1:0] m_creq_max_iter;
  wire [        `PLS_STALL_W-1:0] m_creq_stall_iters;
  wire [   `PLS_DEC_OFFSET_W-1:0] m_creq_offset;
  wire [           NUM_CORES-1:0] s_cdone_ready;
  wire                            m_dd_valid;
  wire [          `PLS_TAG_W-1:0] m_dd_tag;
  wire [         `PLS_CORE_W-1:0] m_dd_core;
  wire                            m_dd_half;
  wire [       `PLS_REASON_W-1:0] m_dd_reason;
  wire [   `PLS_LAYERS_RUN_W-1:0] m_dd_layers;
  reg  [`PLS_TAG_W*NUM_CORES-1:0] s_cdone_tag;

  pls_dispatch #(
      .NUM_CORES(NUM_CORES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_max_iter      (cfg_max_iter),
      .cfg_stall_iters   (cfg_stall_iters),
      .cfg_offset        (cfg_offset),
      .cfg_llr_tables    ({(`PLS_LLR_TABLES * `PLS_LLR_TABLE_W) {1'b0}}),
      .s_dec_valid       (s_dec_valid),
      .s_dec_ready       (s_dec_ready),
      .s_dec_tag         (s_dec_tag),
      .s_dec_slot        (s_dec_slot),
      .s_dec_soft        (s_dec_soft),
      .s_dec_set         (s_dec_set),
      .s_dec_rclass      (s_dec_rclass),
      .s_dec_member      (s_dec_member),
      .m_creq_valid      (m_creq_valid),
      .m_creq_ready      (m_creq_ready),
      .m_creq_tag        (m_creq_tag),
      .m_creq_slot       (m_creq_slot),
      .m_creq_soft       (m_creq_soft),
      .m_creq_set        (m_creq_set),
      .m_creq_llr        (m_creq_llr),
      .m_creq_max_iter   (m_creq_max_iter),
      .m_creq_stall_iters(m_creq_stall_iters),
      .m_creq_offset     (m_creq_offset),
      .s_cdone_valid     (s_cdone_valid),
      .s_cdone_ready     (s_cdone_ready),
      .s_cdone_tag       (s_cdone_tag),
      .s_cdone_half      (s_cdone_half),
      .s_cdone_reason    (s_cdone_reason),
      .s_cdone_layers    (s_cdone_layers),
      .m_dd_valid        (m_dd_valid),
      .m_dd_ready        (m_dd_ready),
      .m_dd_tag          (m_dd_tag),
      .m_dd_core         (m_dd_core),
      .m_dd_half         (m_dd_half),
      .m_dd_reason       (m_dd_reason),
      .m_dd_layers       (m_dd_layers)
  );

  // RESET AT START
  reg started_reg = 1'b0;
  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @* begin
    if (!started_reg) assume (!rst_n);
  end

  // TRACKED REQUESTS
  // Two tags and a slot, chosen freely and then kept, are followed through the queue. The
  // other tags are unconstrained, so they may even be queued twice.
  reg [ `PLS_TAG_W-1:0] first_tag;
  reg [ `PLS_TAG_W-1:0] second_tag;
  reg [`PLS_SLOT_W-1:0] slot_pick;

  always @(posedge clk) begin
    first_tag  <= first_tag;
    second_tag <= second_tag;
    slot_pick  <= slot_pick;
  end

  always @* begin
    assume (first_tag != second_tag);
  end

  // SHADOW OF THE TRACKED REQUESTS
  wire push = s_dec_valid && s_dec_ready;
  wire [NUM_CORES-1:0] give = m_creq_valid & m_creq_ready;
  wire [NUM_CORES-1:0] collect = s_cdone_valid & s_cdone_ready;
  wire give_first = (|give) && m_creq_tag == first_tag;
  wire give_second = (|give) && m_creq_tag == second_tag;
  wire give_slot = (|give) && m_creq_slot == slot_pick;

  reg [NUM_CORES-1:0] out_last_reg;
  reg first_queued_reg;  // pushed, not yet given to a core
  reg second_queued_reg;
  reg first_member_reg;
  reg second_member_reg;
  reg [`PLS_SLOT_W-1:0] first_slot_reg;
  reg first_soft_reg;
  reg first_set_reg;
  reg first_older_reg;  // both queued, the first tag pushed earlier
  reg first_queued_last_reg;
  reg first_older_last_reg;
  reg [3:0] slot_flight_reg;  // requests of the picked slot queued or in a core
  reg [NUM_CORES-1:0] busy_reg;  // core decodes, from request to result
  reg [NUM_CORES-1:0][`PLS_TAG_W-1:0] core_tag_reg;
  reg [NUM_CORES-1:0][`PLS_SLOT_W-1:0] core_slot_reg;
  reg [NUM_CORES-1:0] ready_last_reg;
  reg [NUM_CORES-1:0] give_last_reg;
  reg [NUM_CORES-1:0] give_prev_reg;
  reg [1:0] result_due_reg;  // collected, not yet passed on
  reg collect_last_reg;
  reg [`PLS_TAG_W-1:0] collect_tag_reg;
  reg [`PLS_CORE_W-1:0] collect_core_reg;
  reg waiting_free_reg;
  reg [`PLS_TAG_W-1:0] collect_tag;
  reg [`PLS_CORE_W-1:0] collect_core;
  reg collect_slot;
  reg core_free;
  reg slot_decoding;
  integer core;

  // A request enters the output stage in the cycle after it was chosen.
  wire load = (|m_creq_valid) && !(|out_last_reg);
  wire load_second = load && m_creq_tag == second_tag;

  always @* begin
    collect_tag   = {`PLS_TAG_W{1'b0}};
    collect_core  = {`PLS_CORE_W{1'b0}};
    collect_slot  = 1'b0;
    core_free     = 1'b0;
    slot_decoding = 1'b0;
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (collect[core]) begin
        collect_tag  = core_tag_reg[core];
        collect_core = core[`PLS_CORE_W-1:0];
        collect_slot = core_slot_reg[core] == slot_pick;
      end
      if (ready_last_reg[core] && !give_last_reg[core] && !give_prev_reg[core]) core_free = 1'b1;
      if (busy_reg[core] && core_slot_reg[core] == slot_pick) slot_decoding = 1'b1;
    end
  end

  // Cores answer with the tag of the request they took.
  always @* begin
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      s_cdone_tag[core*`PLS_TAG_W+:`PLS_TAG_W] = core_tag_reg[core];
    end
  end

  always @(posedge clk) begin
    out_last_reg          <= rst_n ? m_creq_valid : {NUM_CORES{1'b0}};
    first_queued_last_reg <= first_queued_reg;
    first_older_last_reg  <= first_older_reg;
    ready_last_reg        <= rst_n ? m_creq_ready : {NUM_CORES{1'b0}};
    give_last_reg         <= give;
    give_prev_reg         <= give_last_reg;
    collect_last_reg      <= rst_n && (|collect);
    collect_tag_reg       <= collect_tag;
    collect_core_reg      <= collect_core;
    waiting_free_reg      <= rst_n && !(|m_creq_valid) && first_queued_reg && core_free;

    if (!rst_n) begin
      first_queued_reg  <= 1'b0;
      second_queued_reg <= 1'b0;
      first_older_reg   <= 1'b0;
      slot_flight_reg   <= 4'd0;
      busy_reg          <= {NUM_CORES{1'b0}};
      result_due_reg    <= 2'd0;
    end else begin
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (give[core]) begin
          busy_reg[core]      <= 1'b1;
          core_tag_reg[core]  <= m_creq_tag;
          core_slot_reg[core] <= m_creq_slot;
        end else if (collect[core]) begin
          busy_reg[core] <= 1'b0;
        end
      end

      result_due_reg  <= result_due_reg + (|collect) - (m_dd_valid && m_dd_ready);

      slot_flight_reg <= slot_flight_reg + (push && s_dec_slot == slot_pick) - collect_slot;

      if (give_first) first_queued_reg <= 1'b0;
      if (give_second) second_queued_reg <= 1'b0;
      if (give_first || give_second) first_older_reg <= 1'b0;

      if (push && s_dec_tag == first_tag) begin
        first_queued_reg <= 1'b1;
        first_member_reg <= s_dec_member;
        first_slot_reg   <= s_dec_slot;
        first_soft_reg   <= s_dec_soft;
        first_set_reg    <= s_dec_set;
        first_older_reg  <= 1'b0;
      end
      if (push && s_dec_tag == second_tag) begin
        second_queued_reg <= 1'b1;
        second_member_reg <= s_dec_member;
        first_older_reg   <= first_queued_reg && !give_first;
      end
    end
  end

  // What the queue and the output stage hold of the tracked requests
  reg     [3:0] first_held;
  reg     [3:0] second_held;
  reg     [3:0] slot_held;
  reg           order_kept;
  reg           kinds_kept;
  reg           fields_kept;
  reg           second_seen;
  integer       entry;

  always @* begin
    first_held  = 4'd0;
    second_held = 4'd0;
    slot_held   = 4'd0;
    order_kept  = 1'b1;
    kinds_kept  = 1'b1;
    fields_kept = 1'b1;
    second_seen = 1'b0;
    for (entry = 0; entry < 8; entry = entry + 1) begin
      if (entry < dut.count_reg) begin
        if (dut.queue_tag_reg[entry] == first_tag) begin
          first_held = first_held + 4'd1;
          if (second_seen && first_older_reg) order_kept = 1'b0;
          if (dut.queue_member_reg[entry] != first_member_reg) kinds_kept = 1'b0;
          if (dut.queue_slot_reg[entry] != first_slot_reg || dut.queue_soft_reg[entry]
              != first_soft_reg || dut.queue_set_reg[entry] != first_set_reg) begin
            fields_kept = 1'b0;
          end
        end
        if (dut.queue_tag_reg[entry] == second_tag) begin
          second_seen = 1'b1;
          second_held = second_held + 4'd1;
          if (dut.queue_member_reg[entry] != second_member_reg) kinds_kept = 1'b0;
        end
        if (dut.queue_slot_reg[entry] == slot_pick) slot_held = slot_held + 4'd1;
      end
    end
    if (dut.out_valid_reg && m_creq_tag == first_tag) begin
      first_held = first_held + 4'd1;
      if (m_creq_slot != first_slot_reg || m_creq_soft != first_soft_reg
          || m_creq_set != first_set_reg) begin
        fields_kept = 1'b0;
      end
    end
    if (dut.out_valid_reg && m_creq_tag == second_tag) second_held = second_held + 4'd1;
    if (dut.out_valid_reg && m_creq_slot == slot_pick) slot_held = slot_held + 4'd1;
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (busy_reg[core] && core_slot_reg[core] == slot_pick) slot_held = slot_held + 4'd1;
    end
  end

  // SEQUENCER AND CORE RULES
  // A tracked job has one decode in flight, and the picked slot is in one decode at a time. A
  // core is ready only while it decodes nothing and offers a result only for the request it
  // took, held until taken.
  reg [NUM_CORES-1:0] cdone_wait_reg;
  always @(posedge clk) begin
    cdone_wait_reg <= rst_n ? (s_cdone_valid & ~s_cdone_ready) : {NUM_CORES{1'b0}};
  end

  always @* begin
    if (rst_n) begin
      if (s_dec_valid && s_dec_tag == first_tag) begin
        assume (!first_queued_reg);
        for (core = 0; core < NUM_CORES; core = core + 1) begin
          assume (!(busy_reg[core] && core_tag_reg[core] == first_tag));
        end
      end
      if (s_dec_valid && s_dec_tag == second_tag) begin
        assume (!second_queued_reg);
        for (core = 0; core < NUM_CORES; core = core + 1) begin
          assume (!(busy_reg[core] && core_tag_reg[core] == second_tag));
        end
      end
      if (s_dec_valid && s_dec_slot == slot_pick) assume (slot_flight_reg == 4'd0);
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (m_creq_ready[core]) assume (!busy_reg[core]);
        if (s_cdone_valid[core]) assume (busy_reg[core]);
      end
      assume ((cdone_wait_reg & ~s_cdone_valid) == {NUM_CORES{1'b0}});
    end
  end

  // PROPERTIES
  // Nothing lost or duplicated: a waiting request is held once, and a request given to a core
  // was waiting and carries the fields it was queued with.
`ifdef PROVE_QUEUE
  a_count_bound :
  assert property (@(posedge clk) !rst_n || dut.count_reg <= 4'd8);

  a_fields_kept :
  assert property (@(posedge clk) !rst_n || fields_kept);

  a_out_core :
  assert property (@(posedge clk) !(rst_n && dut.out_valid_reg) || dut.out_core_reg < NUM_CORES);


  a_held_once :
  assert property (@(posedge clk) !rst_n || first_held == {3'd0, first_queued_reg});

  a_give_queued :
  assert property (@(posedge clk)
      !(rst_n && give_first) || (first_queued_reg && m_creq_slot == first_slot_reg
      && m_creq_soft == first_soft_reg && m_creq_set == first_set_reg));

`endif

  // Arrival order within each kind, members ahead of jobs
`ifdef PROVE_ORDER
  // Helpers for induction
  a_count_bound :
  assert property (@(posedge clk) !rst_n || dut.count_reg <= 4'd8);

  a_held_once :
  assert property (@(posedge clk) !rst_n || first_held == {3'd0, first_queued_reg});

  a_second_held_once :
  assert property (@(posedge clk) !rst_n || second_held == {3'd0, second_queued_reg});

  a_older_both_queued :
  assert property (@(posedge clk)
      !(rst_n && first_older_reg) || (first_queued_reg && second_queued_reg));

  a_queue_order :
  assert property (@(posedge clk) !rst_n || (order_kept && kinds_kept));

  a_order :
  assert property (@(posedge clk)
      !(rst_n && load_second && first_queued_last_reg && first_older_last_reg)
      || (second_member_reg && !first_member_reg));

  a_reserved_members_first :
  assert property (@(posedge clk)
      !(rst_n && load_second && m_creq_valid[RESERVED_CORE] && first_queued_last_reg
      && first_member_reg) || second_member_reg);

`endif

  // A free core takes a waiting request in the next cycle.
`ifdef PROVE_PROGRESS
  a_count_bound :
  assert property (@(posedge clk) !rst_n || dut.count_reg <= 4'd8);

  a_out_core :
  assert property (@(posedge clk) !(rst_n && dut.out_valid_reg) || dut.out_core_reg < NUM_CORES);


  a_held_once :
  assert property (@(posedge clk) !rst_n || first_held == {3'd0, first_queued_reg});

  a_issue_progress :
  assert property (@(posedge clk) !(rst_n && waiting_free_reg) || (|m_creq_valid));

`endif

  // One core per slot
`ifdef PROVE_SLOT
  a_count_bound :
  assert property (@(posedge clk) !rst_n || dut.count_reg <= 4'd8);

  a_slot_held :
  assert property (@(posedge clk) !rst_n || slot_held == slot_flight_reg);

  a_slot_flight_bound :
  assert property (@(posedge clk) !rst_n || slot_flight_reg <= 4'd1);

  a_token_one_hot :
  assert property (@(posedge clk)
      !rst_n || (dut.token_reg != 0 && (dut.token_reg & (dut.token_reg - 1'b1)) == 0));

  a_out_core :
  assert property (@(posedge clk) !(rst_n && dut.out_valid_reg) || dut.out_core_reg < NUM_CORES);


  a_slot_one_core :
  assert property (@(posedge clk) !(rst_n && give_slot) || !slot_decoding);

`endif

  // Every result collected is passed on exactly once.
`ifdef PROVE_RESULT
  a_result_passed :
  assert property (@(posedge clk)
      !(rst_n && collect_last_reg)
      || (m_dd_valid && m_dd_tag == collect_tag_reg && m_dd_core == collect_core_reg));

  a_result_once :
  assert property (@(posedge clk) !rst_n || result_due_reg == {1'b0, m_dd_valid});

`endif

endmodule
