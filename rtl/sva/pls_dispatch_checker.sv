// Handshakes, queue bound and core selection rules of dispatch.

`include "pls_defs.vh"

module pls_dispatch_checker #(
    parameter integer NUM_CORES = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            s_dec_valid,
    input wire                            s_dec_ready,
    input wire [          `PLS_TAG_W-1:0] s_dec_tag,
    input wire [         `PLS_SLOT_W-1:0] s_dec_slot,
    input wire                            s_dec_soft,
    input wire                            s_dec_set,
    input wire                            s_dec_member,
    input wire [           NUM_CORES-1:0] m_creq_valid,
    input wire [           NUM_CORES-1:0] m_creq_ready,
    input wire [          `PLS_TAG_W-1:0] m_creq_tag,
    input wire [         `PLS_SLOT_W-1:0] m_creq_slot,
    input wire                            m_creq_soft,
    input wire                            m_creq_set,
    input wire [    `PLS_LLR_TABLE_W-1:0] m_creq_llr,
    input wire [           NUM_CORES-1:0] s_cdone_valid,
    input wire [           NUM_CORES-1:0] s_cdone_ready,
    input wire [`PLS_TAG_W*NUM_CORES-1:0] s_cdone_tag,
    input wire                            m_dd_valid,
    input wire                            m_dd_ready,
    input wire [          `PLS_TAG_W-1:0] m_dd_tag,
    input wire [         `PLS_CORE_W-1:0] m_dd_core,
    input wire [                     3:0] count,
    input wire                            out_valid,
    input wire [        8*`PLS_TAG_W-1:0] queue_tags
);

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  localparam integer QUEUE_DEPTH = 8;
  localparam integer RESERVED_CORE = NUM_CORES - 1;

  // SHADOW OF THE REQUESTS
  // The sequencer keeps one decode in flight per job, so the tag names a request. The checks
  // below hold while it does so, and checks of one slot per core while the cores and the
  // sequencer also keep a slot in one decode at a time.
  wire push = s_dec_valid && s_dec_ready;
  wire [NUM_CORES-1:0] give = m_creq_valid & m_creq_ready;
  wire [NUM_CORES-1:0] collect = s_cdone_valid & s_cdone_ready;

  reg [NUM_CORES-1:0] out_last_reg;
  reg [`PLS_TAGS-1:0] queued_reg;  // pushed, not yet given to a core
  reg [`PLS_TAGS-1:0] queued_last_reg;
  reg [`PLS_TAGS-1:0] member_reg;
  reg [`PLS_TAGS-1:0] soft_reg;
  reg [`PLS_TAGS-1:0] set_reg;
  reg [`PLS_SLOT_W-1:0] slot_reg[0:`PLS_TAGS-1];
  reg [31:0] order_reg[0:`PLS_TAGS-1];  // push number
  reg [31:0] pushes_reg;
  reg [NUM_CORES-1:0] busy_reg;
  reg [`PLS_TAG_W-1:0] core_tag_reg[0:NUM_CORES-1];
  reg [`PLS_SLOT_W-1:0] core_slot_reg[0:NUM_CORES-1];
  reg [NUM_CORES-1:0] ready_last_reg;
  reg [NUM_CORES-1:0] give_last_reg;
  reg [NUM_CORES-1:0] give_prev_reg;
  reg [1:0] result_due_reg;
  reg collect_last_reg;
  reg [`PLS_TAG_W-1:0] collect_tag_reg;
  reg [`PLS_CORE_W-1:0] collect_core_reg;
  reg waiting_free_reg;
  reg tags_apart_reg;  // no tag pushed while its request was in flight
  reg slots_apart_reg;  // the same for slots, and cores kept their rules
  reg [`PLS_TAG_W-1:0] collect_tag;
  reg [`PLS_CORE_W-1:0] collect_core;
  reg tag_in_core;
  reg slot_in_flight;
  reg cores_kept;
  reg core_free;
  reg slot_decoding;
  integer tag;
  integer core_index;

  // A request enters the output stage in the cycle after it was chosen.
  wire load = (|m_creq_valid) && !(|out_last_reg);

  always @(*) begin
    collect_tag    = {`PLS_TAG_W{1'b0}};
    collect_core   = {`PLS_CORE_W{1'b0}};
    tag_in_core    = 1'b0;
    slot_in_flight = 1'b0;
    cores_kept     = 1'b1;
    core_free      = 1'b0;
    slot_decoding  = 1'b0;
    for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin
      if (collect[core_index]) begin
        collect_tag  = s_cdone_tag[core_index*`PLS_TAG_W+:`PLS_TAG_W];
        collect_core = core_index[`PLS_CORE_W-1:0];
      end
      if (busy_reg[core_index] && core_tag_reg[core_index] == s_dec_tag) tag_in_core = 1'b1;
      if (busy_reg[core_index] && core_slot_reg[core_index] == s_dec_slot) slot_in_flight = 1'b1;
      if ((m_creq_ready[core_index] && busy_reg[core_index]) || (s_cdone_valid[core_index] && !busy_reg[core_index])) begin
        cores_kept = 1'b0;
      end
      if (ready_last_reg[core_index] && !give_last_reg[core_index] && !give_prev_reg[core_index])
        core_free = 1'b1;
      if (busy_reg[core_index] && core_slot_reg[core_index] == m_creq_slot) slot_decoding = 1'b1;
    end
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      if (queued_reg[tag] && slot_reg[tag] == s_dec_slot) slot_in_flight = 1'b1;
    end
  end

  always @(posedge clk) begin
    out_last_reg     <= rst_n ? m_creq_valid : {NUM_CORES{1'b0}};
    queued_last_reg  <= queued_reg;
    ready_last_reg   <= rst_n ? m_creq_ready : {NUM_CORES{1'b0}};
    give_last_reg    <= give;
    give_prev_reg    <= give_last_reg;
    collect_last_reg <= rst_n && (|collect);
    collect_tag_reg  <= collect_tag;
    collect_core_reg <= collect_core;
    waiting_free_reg <= rst_n && !(|m_creq_valid) && (|queued_reg) && core_free;

    if (!rst_n) begin
      queued_reg      <= {`PLS_TAGS{1'b0}};
      busy_reg        <= {NUM_CORES{1'b0}};
      result_due_reg  <= 2'd0;
      pushes_reg      <= 32'd0;
      tags_apart_reg  <= 1'b1;
      slots_apart_reg <= 1'b1;
    end else begin
      for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin
        if (give[core_index]) begin
          busy_reg[core_index]      <= 1'b1;
          core_tag_reg[core_index]  <= m_creq_tag;
          core_slot_reg[core_index] <= m_creq_slot;
        end else if (collect[core_index]) begin
          busy_reg[core_index] <= 1'b0;
        end
      end

      result_due_reg <= result_due_reg + (|collect) - (m_dd_valid && m_dd_ready);

      if (|give) queued_reg[m_creq_tag] <= 1'b0;
      if (push) begin
        queued_reg[s_dec_tag] <= 1'b1;
        member_reg[s_dec_tag] <= s_dec_member;
        soft_reg[s_dec_tag]   <= s_dec_soft;
        set_reg[s_dec_tag]    <= s_dec_set;
        slot_reg[s_dec_tag]   <= s_dec_slot;
        order_reg[s_dec_tag]  <= pushes_reg;
        pushes_reg            <= pushes_reg + 32'd1;
        if (queued_reg[s_dec_tag] || tag_in_core) tags_apart_reg <= 1'b0;
        if (slot_in_flight) slots_apart_reg <= 1'b0;
      end
      if (!cores_kept) slots_apart_reg <= 1'b0;
    end
  end

  // What the queue and the output stage hold, and the order of the waiting requests
  reg           held_once;
  reg           older_waited;
  reg           member_waited;
  reg     [4:0] queued_count;
  integer       entry;
  integer       other;

  always @(*) begin
    held_once = 1'b1;
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (entry < count) begin
        if (!queued_reg[queue_tags[entry*`PLS_TAG_W+:`PLS_TAG_W]]) held_once = 1'b0;
        if (out_valid && queue_tags[entry*`PLS_TAG_W+:`PLS_TAG_W] == m_creq_tag) held_once = 1'b0;
        for (other = 0; other < entry; other = other + 1) begin
          if (queue_tags[entry*`PLS_TAG_W+:`PLS_TAG_W]
              == queue_tags[other*`PLS_TAG_W+:`PLS_TAG_W]) begin
            held_once = 1'b0;
          end
        end
      end
    end
    if (out_valid && !queued_reg[m_creq_tag]) held_once = 1'b0;
    queued_count  = 5'd0;
    older_waited  = 1'b0;
    member_waited = 1'b0;
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      if (queued_reg[tag]) queued_count = queued_count + 5'd1;
      if (queued_last_reg[tag] && member_reg[tag]) member_waited = 1'b1;
      if (queued_last_reg[tag] && tag != m_creq_tag && order_reg[tag] < order_reg[m_creq_tag]
          && (member_reg[tag] || !member_reg[m_creq_tag])) begin
        older_waited = 1'b1;
      end
    end
  end

  // Nothing lost or duplicated: the queue and the output stage hold each waiting request once,
  // and a request given to a core was waiting and carries the fields it was queued with.
  a_held_once :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      tags_apart_reg |-> held_once && queued_count == count + out_valid);

  a_give_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      tags_apart_reg && (|give) |-> queued_reg[m_creq_tag] && m_creq_slot == slot_reg[m_creq_tag]
      && m_creq_soft == soft_reg[m_creq_tag] && m_creq_set == set_reg[m_creq_tag]);

  // Arrival order within each kind, members ahead of jobs, and members first on the reserved
  // core
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      tags_apart_reg && load |-> queued_last_reg[m_creq_tag] && !older_waited);

  a_reserved_members_first :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      tags_apart_reg && load && m_creq_valid[RESERVED_CORE] && member_waited
      |-> member_reg[m_creq_tag]);

  // A free core takes a waiting request in the next cycle.
  a_issue_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      tags_apart_reg && waiting_free_reg |-> |m_creq_valid);

  // One core per slot
  a_slot_one_core :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      slots_apart_reg && (|give) |-> !slot_decoding);

  // Every result collected is passed on exactly once.
  a_result_passed :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      collect_last_reg |-> m_dd_valid && m_dd_tag == collect_tag_reg
      && m_dd_core == collect_core_reg);

  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n || !started) result_due_reg == {1'b0, m_dd_valid});

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !started) count <= 4'd8);

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n || !started) rst_n && count == 4'd8 |-> !s_dec_ready);

  a_creq_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !started) $onehot0(m_creq_valid));

  a_creq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      rst_n && |(m_creq_valid & ~m_creq_ready) |=>
      m_creq_valid == $past(
      m_creq_valid
  ) && $stable(
      {m_creq_tag, m_creq_slot, m_creq_llr}
  ));

  a_cdone_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !started) $onehot0(s_cdone_ready));

  a_dd_from_waiting_core :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      rst_n && m_dd_valid |-> m_dd_core < NUM_CORES);

  genvar core;
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core
      a_cdone_hold :
      assert property (@(posedge clk) disable iff (!rst_n || !started)
      rst_n &&     s_cdone_valid[core] && !s_cdone_ready[core] |=> s_cdone_valid[core]);
    end
  endgenerate

  a_dd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      rst_n && m_dd_valid && !m_dd_ready |=> m_dd_valid && $stable(
      {m_dd_tag, m_dd_core}
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_dec_ready && m_creq_valid == '0 && s_cdone_ready == '0 && !m_dd_valid);

  // COVER POINTS
  // The reserved core takes a member that queued behind an older job.
  c_member_ahead_of_older_decode :
  cover property (@(posedge clk) disable iff (!rst_n || !started)
      pls_dispatch.issue && pls_dispatch.take_member && pls_dispatch.member_index != '0);

  // Every core holds a request that it has taken and not yet reported.
  c_all_cores_busy :
  cover property (@(posedge clk) disable iff (!rst_n || !started) busy_reg == {NUM_CORES{1'b1}});

endmodule

bind pls_dispatch pls_dispatch_checker #(
    .NUM_CORES(NUM_CORES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_dec_valid(s_dec_valid),
    .s_dec_ready(s_dec_ready),
    .s_dec_tag(s_dec_tag),
    .s_dec_slot(s_dec_slot),
    .s_dec_soft(s_dec_soft),
    .s_dec_set(s_dec_set),
    .s_dec_member(s_dec_member),
    .m_creq_valid(m_creq_valid),
    .m_creq_ready(m_creq_ready),
    .m_creq_tag(m_creq_tag),
    .m_creq_slot(m_creq_slot),
    .m_creq_soft(m_creq_soft),
    .m_creq_set(m_creq_set),
    .m_creq_llr(m_creq_llr),
    .s_cdone_valid(s_cdone_valid),
    .s_cdone_ready(s_cdone_ready),
    .s_cdone_tag(s_cdone_tag),
    .m_dd_valid(m_dd_valid),
    .m_dd_ready(m_dd_ready),
    .m_dd_tag(m_dd_tag),
    .m_dd_core(m_dd_core),
    .count(count_reg),
    .out_valid(out_valid_reg),
    .queue_tags({
      queue_tag_reg[7],
      queue_tag_reg[6],
      queue_tag_reg[5],
      queue_tag_reg[4],
      queue_tag_reg[3],
      queue_tag_reg[2],
      queue_tag_reg[1],
      queue_tag_reg[0]
    })
);
