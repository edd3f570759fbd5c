// Handshakes, queue bound, core and engine selection rules and request lifetimes of dispatch.

`include "pls_defs.vh"

module pls_dispatch_checker #(
    parameter integer NUM_CORES  = 4,
    parameter integer BF_ENGINES = 2
) (
    input wire                                        clk,
    input wire                                        rst_n,
    input wire [                     `PLS_ITER_W-1:0] cfg_max_iter,
    input wire [                    `PLS_STALL_W-1:0] cfg_stall_iters,
    input wire [               `PLS_DEC_OFFSET_W-1:0] cfg_offset,
    input wire [`PLS_LLR_TABLES*`PLS_LLR_TABLE_W-1:0] cfg_llr_tables,
    input wire                                        cfg_bf_enable,
    input wire [                   `PLS_WEIGHT_W-1:0] cfg_bf_weight_limit,
    input wire [                  `PLS_BF_ITER_W-1:0] cfg_bf_max_iter,
    input wire [             `PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w4,
    input wire [             `PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w3,
    input wire [             `PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w2,
    input wire                                        s_dec_valid,
    input wire                                        s_dec_ready,
    input wire [                      `PLS_TAG_W-1:0] s_dec_tag,
    input wire [                     `PLS_SLOT_W-1:0] s_dec_slot,
    input wire                                        s_dec_soft,
    input wire                                        s_dec_set,
    input wire [                    `PLS_CLASS_W-1:0] s_dec_rclass,
    input wire                                        s_dec_member,
    input wire [                   `PLS_WEIGHT_W-1:0] s_dec_weight,
    input wire                                        s_dec_fmt,
    input wire [                       NUM_CORES-1:0] m_creq_valid,
    input wire [                       NUM_CORES-1:0] m_creq_ready,
    input wire [                      `PLS_TAG_W-1:0] m_creq_tag,
    input wire [                     `PLS_SLOT_W-1:0] m_creq_slot,
    input wire                                        m_creq_soft,
    input wire                                        m_creq_set,
    input wire [                `PLS_LLR_TABLE_W-1:0] m_creq_llr,
    input wire [                     `PLS_ITER_W-1:0] m_creq_max_iter,
    input wire [                    `PLS_STALL_W-1:0] m_creq_stall_iters,
    input wire [               `PLS_DEC_OFFSET_W-1:0] m_creq_offset,
    input wire                                        m_creq_fmt,
    input wire [                       NUM_CORES-1:0] s_cdone_valid,
    input wire [                       NUM_CORES-1:0] s_cdone_ready,
    input wire [            `PLS_TAG_W*NUM_CORES-1:0] s_cdone_tag,
    input wire                                        m_dd_valid,
    input wire                                        m_dd_ready,
    input wire [                      `PLS_TAG_W-1:0] m_dd_tag,
    input wire [                     `PLS_CORE_W-1:0] m_dd_core,
    input wire [                      BF_ENGINES-1:0] m_breq_valid,
    input wire [                      BF_ENGINES-1:0] m_breq_ready,
    input wire [                      `PLS_TAG_W-1:0] m_breq_tag,
    input wire [                     `PLS_SLOT_W-1:0] m_breq_slot,
    input wire [                  `PLS_BF_ITER_W-1:0] m_breq_max_iter,
    input wire [             `PLS_BF_THRESHOLD_W-1:0] m_breq_threshold_w4,
    input wire [             `PLS_BF_THRESHOLD_W-1:0] m_breq_threshold_w3,
    input wire [             `PLS_BF_THRESHOLD_W-1:0] m_breq_threshold_w2,
    input wire                                        m_breq_fmt,
    input wire [                      BF_ENGINES-1:0] s_bres_valid,
    input wire [           `PLS_TAG_W*BF_ENGINES-1:0] s_bres_tag,
    input wire [                      BF_ENGINES-1:0] s_bres_converged,
    input wire [        `PLS_BF_BUF_W*BF_ENGINES-1:0] s_bres_buffer,
    input wire                                        m_brel_valid,
    input wire                                        m_brel_ready,
    input wire [                      `PLS_TAG_W-1:0] m_brel_tag,
    input wire [                     `PLS_SLOT_W-1:0] m_brel_slot,
    input wire [                `PLS_BF_ENGINE_W-1:0] m_brel_engine,
    input wire [                   `PLS_BF_BUF_W-1:0] m_brel_buffer,
    input wire                                        m_brel_fmt,
    input wire                                        s_bver_valid,
    input wire [                      `PLS_TAG_W-1:0] s_bver_tag,
    input wire                                        s_bver_pass,
    input wire                                        bf_decode_inc,
    input wire [                                 1:0] bf_fallback_inc,
    input wire                                        bf_waiting,
    input wire [                                 3:0] count,
    input wire [                                 7:0] entry_valid,
    input wire                                        out_valid,
    input wire                                        bf_out_valid,
    input wire [                    8*`PLS_TAG_W-1:0] queue_tags
);

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // RESET HISTORY
  // Bit k is rst_n as sampled k + 1 edges back. The disable condition reads rst_n as it is
  // after the edge, so at the edge that samples a one-cycle reset the reset has already ended,
  // and bit 0 keeps that edge disabled.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  localparam integer QUEUE_DEPTH = 8;
  localparam integer RESERVED_CORE = NUM_CORES - 1;

  // SHADOW OF THE REQUESTS
  // The sequencer keeps one decode in flight per job, so the tag names a request. The checks
  // below hold while it does so and the engines and the release checker answer only for the
  // decode they hold, and checks of one slot per core while the cores and the sequencer also
  // keep a slot in one decode at a time.
  wire push = s_dec_valid && s_dec_ready;
  wire [NUM_CORES-1:0] give = m_creq_valid & m_creq_ready;
  wire [NUM_CORES-1:0] collect = s_cdone_valid & s_cdone_ready;
  wire [BF_ENGINES-1:0] engine_give = m_breq_valid & m_breq_ready;
  wire release_give = m_brel_valid && m_brel_ready;
  wire [`PLS_WEIGHT_W-1:0] weight_limit = s_dec_fmt ? cfg_bf_weight_limit >> 1 :
      cfg_bf_weight_limit;
  wire eligible = !s_dec_soft && !s_dec_member && cfg_bf_enable && s_dec_weight <= weight_limit;

  reg [NUM_CORES-1:0] out_last_reg;
  reg bf_out_last_reg;
  reg [`PLS_TAGS-1:0] queued_reg;  // waiting for a core
  reg [`PLS_TAGS-1:0] queued_last_reg;
  reg [`PLS_TAGS-1:0] bf_queued_reg;  // waiting for an engine
  reg [`PLS_TAGS-1:0] bf_queued_last_reg;
  reg [`PLS_TAGS-1:0] decoding_reg;  // given to an engine, no result yet
  reg [`PLS_TAGS-1:0] converged_reg;  // engine converged, release request not yet taken
  reg [`PLS_TAGS-1:0] checking_reg;  // release request taken, no verdict yet
  reg [`PLS_TAGS-1:0] member_reg;
  reg [`PLS_TAGS-1:0] passed_reg;  // a member took the reserved core past it
  reg [`PLS_TAGS-1:0] soft_reg;
  reg [`PLS_TAGS-1:0] set_reg;
  reg [`PLS_TAGS-1:0] fmt_reg;
  reg [`PLS_SLOT_W-1:0] slot_reg[0:`PLS_TAGS-1];
  reg [`PLS_LLR_TABLE_W-1:0] llr_reg[0:`PLS_TAGS-1];
  reg [`PLS_ITER_W+`PLS_STALL_W+`PLS_DEC_OFFSET_W-1:0] core_settings_reg[0:`PLS_TAGS-1];
  reg [`PLS_BF_ITER_W+3*`PLS_BF_THRESHOLD_W-1:0] bf_settings_reg[0:`PLS_TAGS-1];
  reg [`PLS_BF_ENGINE_W-1:0] engine_reg[0:`PLS_TAGS-1];
  reg [`PLS_BF_BUF_W-1:0] buffer_reg[0:`PLS_TAGS-1];
  reg [31:0] order_reg[0:`PLS_TAGS-1];  // push number
  reg [31:0] pushes_reg;
  reg [NUM_CORES-1:0] busy_reg;
  reg [`PLS_TAG_W-1:0] core_tag_reg[0:NUM_CORES-1];
  reg [`PLS_SLOT_W-1:0] core_slot_reg[0:NUM_CORES-1];
  reg [NUM_CORES-1:0] ready_last_reg;
  reg [NUM_CORES-1:0] give_last_reg;
  reg [NUM_CORES-1:0] give_prev_reg;
  reg [BF_ENGINES-1:0] engine_ready_last_reg;
  reg [BF_ENGINES-1:0] engine_give_last_reg;
  reg [BF_ENGINES-1:0] engine_give_prev_reg;
  reg [1:0] result_due_reg;
  reg collect_last_reg;
  reg [`PLS_TAG_W-1:0] collect_tag_reg;
  reg [`PLS_CORE_W-1:0] collect_core_reg;
  reg waiting_free_reg;
  reg engine_waiting_free_reg;
  reg [BF_ENGINES-1:0] result_valid_reg;  // engine results and verdicts act a cycle late
  reg [`PLS_TAG_W-1:0] result_tag_reg[0:BF_ENGINES-1];
  reg [BF_ENGINES-1:0] result_converged_reg;
  reg [`PLS_BF_BUF_W*BF_ENGINES-1:0] result_buffer_reg;
  reg verdict_valid_reg;
  reg [`PLS_TAG_W-1:0] verdict_tag_reg;
  reg verdict_pass_reg;
  reg [`PLS_TAGS-1:0] fell_back_reg;
  reg tags_apart_reg;  // no tag pushed while its request was in flight, answers kept their rules
  reg slots_apart_reg;  // the same for slots, and cores kept their rules
  reg [`PLS_TAG_W-1:0] collect_tag;
  reg [`PLS_CORE_W-1:0] collect_core;
  reg tag_in_core;
  reg slot_in_flight;
  reg cores_kept;
  reg answers_kept;
  reg core_free;
  reg engine_free;
  reg slot_decoding;
  reg [1:0] fallbacks;
  reg [`PLS_TAG_W-1:0] result_tag;
  integer tag;
  integer core_index;
  integer engine_index;

  // A request enters an output stage in the cycle after it was chosen.
  wire load = (|m_creq_valid) && !(|out_last_reg);
  wire bf_load = (|m_breq_valid) && !bf_out_last_reg;

  always @(*) begin
    collect_tag    = {`PLS_TAG_W{1'b0}};
    collect_core   = {`PLS_CORE_W{1'b0}};
    tag_in_core    = 1'b0;
    slot_in_flight = 1'b0;
    cores_kept     = 1'b1;
    answers_kept   = 1'b1;
    core_free      = 1'b0;
    engine_free    = 1'b0;
    slot_decoding  = 1'b0;
    fallbacks      = 2'd0;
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
    for (engine_index = 0; engine_index < BF_ENGINES; engine_index = engine_index + 1) begin
      result_tag = result_tag_reg[engine_index];
      if (result_valid_reg[engine_index]) begin
        if (!decoding_reg[result_tag] || engine_reg[result_tag] != engine_index[`PLS_BF_ENGINE_W-1:0]) begin
          answers_kept = 1'b0;
        end
        if (!result_converged_reg[engine_index]) fallbacks = fallbacks + 2'd1;
      end
      if (engine_ready_last_reg[engine_index] && !engine_give_last_reg[engine_index] &&
          !engine_give_prev_reg[engine_index]) begin
        engine_free = 1'b1;
      end
    end
    if (verdict_valid_reg && !checking_reg[verdict_tag_reg]) answers_kept = 1'b0;
    if (verdict_valid_reg && !verdict_pass_reg) fallbacks = fallbacks + 2'd1;
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      if ((queued_reg[tag] || bf_queued_reg[tag] || decoding_reg[tag] || converged_reg[tag] ||
           checking_reg[tag]) && slot_reg[tag] == s_dec_slot) begin
        slot_in_flight = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    out_last_reg            <= rst_n ? m_creq_valid : {NUM_CORES{1'b0}};
    bf_out_last_reg         <= rst_n && (|m_breq_valid);
    queued_last_reg         <= queued_reg;
    bf_queued_last_reg      <= bf_queued_reg;
    ready_last_reg          <= rst_n ? m_creq_ready : {NUM_CORES{1'b0}};
    give_last_reg           <= give;
    give_prev_reg           <= give_last_reg;
    engine_ready_last_reg   <= rst_n ? m_breq_ready : {BF_ENGINES{1'b0}};
    engine_give_last_reg    <= engine_give;
    engine_give_prev_reg    <= engine_give_last_reg;
    collect_last_reg        <= rst_n && (|collect);
    collect_tag_reg         <= collect_tag;
    collect_core_reg        <= collect_core;
    waiting_free_reg        <= rst_n && !(|m_creq_valid) && (|queued_reg) && core_free;
    engine_waiting_free_reg <= rst_n && !(|m_breq_valid) && (|bf_queued_reg) && engine_free;
    result_valid_reg        <= rst_n ? s_bres_valid : {BF_ENGINES{1'b0}};
    result_converged_reg    <= s_bres_converged;
    for (engine_index = 0; engine_index < BF_ENGINES; engine_index = engine_index + 1) begin
      result_tag_reg[engine_index] <= s_bres_tag[engine_index*`PLS_TAG_W+:`PLS_TAG_W];
    end
    result_buffer_reg <= s_bres_buffer;
    verdict_valid_reg <= rst_n && s_bver_valid;
    verdict_tag_reg   <= s_bver_tag;
    verdict_pass_reg  <= s_bver_pass;

    if (!rst_n) begin
      queued_reg      <= {`PLS_TAGS{1'b0}};
      bf_queued_reg   <= {`PLS_TAGS{1'b0}};
      decoding_reg    <= {`PLS_TAGS{1'b0}};
      converged_reg   <= {`PLS_TAGS{1'b0}};
      checking_reg    <= {`PLS_TAGS{1'b0}};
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
      if (|engine_give) begin
        bf_queued_reg[m_breq_tag] <= 1'b0;
        decoding_reg[m_breq_tag]  <= 1'b1;
        for (engine_index = 0; engine_index < BF_ENGINES; engine_index = engine_index + 1) begin
          if (engine_give[engine_index]) begin
            engine_reg[m_breq_tag] <= engine_index[`PLS_BF_ENGINE_W-1:0];
          end
        end
      end
      for (engine_index = 0; engine_index < BF_ENGINES; engine_index = engine_index + 1) begin
        if (result_valid_reg[engine_index] && decoding_reg[result_tag_reg[engine_index]]
            && engine_reg[result_tag_reg[engine_index]] == engine_index[`PLS_BF_ENGINE_W-1:0]) begin
          decoding_reg[result_tag_reg[engine_index]] <= 1'b0;
          if (result_converged_reg[engine_index]) begin
            converged_reg[result_tag_reg[engine_index]] <= 1'b1;
            buffer_reg[result_tag_reg[engine_index]] <= result_buffer_reg[engine_index*`PLS_BF_BUF_W+:`PLS_BF_BUF_W];
          end else begin
            queued_reg[result_tag_reg[engine_index]] <= 1'b1;
            fell_back_reg[result_tag_reg[engine_index]] <= 1'b1;
          end
        end
      end
      if (release_give) begin
        converged_reg[m_brel_tag] <= 1'b0;
        checking_reg[m_brel_tag]  <= 1'b1;
      end
      if (verdict_valid_reg && checking_reg[verdict_tag_reg]) begin
        checking_reg[verdict_tag_reg] <= 1'b0;
        if (!verdict_pass_reg) begin
          queued_reg[verdict_tag_reg] <= 1'b1;
          fell_back_reg[verdict_tag_reg] <= 1'b1;
        end
      end
      if (push) begin
        queued_reg[s_dec_tag] <= !eligible;
        bf_queued_reg[s_dec_tag] <= eligible;
        member_reg[s_dec_tag] <= s_dec_member;
        passed_reg[s_dec_tag] <= 1'b0;
        fell_back_reg[s_dec_tag] <= 1'b0;
        soft_reg[s_dec_tag] <= s_dec_soft;
        set_reg[s_dec_tag] <= s_dec_set;
        fmt_reg[s_dec_tag] <= s_dec_fmt;
        slot_reg[s_dec_tag] <= s_dec_slot;
        llr_reg[s_dec_tag] <= cfg_llr_tables[s_dec_rclass*`PLS_LLR_TABLE_W+:`PLS_LLR_TABLE_W];
        core_settings_reg[s_dec_tag] <= {cfg_max_iter, cfg_stall_iters, cfg_offset};
        bf_settings_reg[s_dec_tag] <= {
          cfg_bf_max_iter, cfg_bf_threshold_w4, cfg_bf_threshold_w3, cfg_bf_threshold_w2
        };
        order_reg[s_dec_tag] <= pushes_reg;
        pushes_reg <= pushes_reg + 32'd1;
        if (queued_reg[s_dec_tag] || bf_queued_reg[s_dec_tag] || decoding_reg[s_dec_tag] ||
            converged_reg[s_dec_tag] || checking_reg[s_dec_tag] || tag_in_core) begin
          tags_apart_reg <= 1'b0;
        end
        if (slot_in_flight) slots_apart_reg <= 1'b0;
      end
      if (load && m_creq_valid[RESERVED_CORE] && member_reg[m_creq_tag]) begin
        for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
          if (queued_last_reg[tag] && !member_reg[tag] && order_reg[tag] < order_reg[m_creq_tag]) begin
            passed_reg[tag] <= 1'b1;
          end
        end
      end
      if (!answers_kept) tags_apart_reg <= 1'b0;
      if (!cores_kept) slots_apart_reg <= 1'b0;
    end
  end

  // What the queue and the output stages hold, and the order of the waiting requests
  reg           held_once;
  reg           older_waited;
  reg           older_bf_waited;
  reg           younger_waited;
  reg           member_waited;
  reg           passed_waited;
  reg     [6:0] queued_count;
  reg     [6:0] bf_queued_count;
  reg     [6:0] parked_count;
  reg     [3:0] copies;
  integer       entry;

  always @(*) begin
    held_once = 1'b1;
    queued_count = 7'd0;
    bf_queued_count = 7'd0;
    parked_count = 7'd0;
    older_waited = 1'b0;
    older_bf_waited = 1'b0;
    younger_waited = 1'b0;
    member_waited = 1'b0;
    passed_waited = 1'b0;
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      copies = 4'd0;
      for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
        if (entry_valid[entry] && queue_tags[entry*`PLS_TAG_W+:`PLS_TAG_W] == tag[`PLS_TAG_W-1:0]) begin
          copies = copies + 4'd1;
        end
      end
      if (out_valid && m_creq_tag == tag[`PLS_TAG_W-1:0]) copies = copies + 4'd1;
      // A request waits in one entry or in the core output stage, and stays in its entry
      // while it is with an engine.
      if (copies != {3'd0, queued_reg[tag] || bf_queued_reg[tag] || decoding_reg[tag] ||
          converged_reg[tag] || checking_reg[tag]}) begin
        held_once = 1'b0;
      end
      if (queued_reg[tag]) queued_count = queued_count + 7'd1;
      if (bf_queued_reg[tag]) bf_queued_count = bf_queued_count + 7'd1;
      if (decoding_reg[tag] || converged_reg[tag] || checking_reg[tag]) begin
        parked_count = parked_count + 7'd1;
      end
      if (queued_last_reg[tag] && member_reg[tag]) member_waited = 1'b1;
      if (queued_last_reg[tag] && !member_reg[tag] && passed_reg[tag]) passed_waited = 1'b1;
      if (queued_last_reg[tag] && tag[`PLS_TAG_W-1:0] != m_creq_tag && order_reg[tag] < order_reg[m_creq_tag]
          && (member_reg[tag] || !member_reg[m_creq_tag])) begin
        older_waited = 1'b1;
      end
      if (queued_last_reg[tag] && tag[`PLS_TAG_W-1:0] != m_creq_tag && order_reg[tag] > order_reg[m_creq_tag]) begin
        younger_waited = 1'b1;
      end
      if (bf_queued_last_reg[tag] && tag[`PLS_TAG_W-1:0] != m_breq_tag &&
          order_reg[tag] < order_reg[m_breq_tag]) begin
        older_bf_waited = 1'b1;
      end
    end
  end

  // Nothing lost or duplicated: the queue and the output stage hold each waiting request once,
  // a request given to a core or an engine was waiting for one, and it carries the fields and
  // the settings it was queued with.
  a_held_once :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg |-> held_once
      && queued_count + bf_queued_count + parked_count == {3'd0, count} + {6'd0, out_valid});

  a_give_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg && (|give) |-> queued_reg[m_creq_tag] && m_creq_slot == slot_reg[m_creq_tag]
      && m_creq_soft == soft_reg[m_creq_tag] && m_creq_set == set_reg[m_creq_tag]
      && m_creq_fmt == fmt_reg[m_creq_tag]);

  a_give_settings :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg && (|give) |-> m_creq_llr == llr_reg[m_creq_tag]
      && {m_creq_max_iter, m_creq_stall_iters, m_creq_offset} == core_settings_reg[m_creq_tag]);

  // A request is with one decoder at a time: an engine takes only an eligible request that
  // waits for one, and a core only a request that no engine holds.
  a_engine_give_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg && (|engine_give) |-> bf_queued_reg[m_breq_tag]
      && m_breq_slot == slot_reg[m_breq_tag] && m_breq_fmt == fmt_reg[m_breq_tag] && {
        m_breq_max_iter, m_breq_threshold_w4, m_breq_threshold_w3, m_breq_threshold_w2
      } == bf_settings_reg[m_breq_tag]);

  a_release_converged :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg && release_give |-> converged_reg[m_brel_tag]
      && m_brel_slot == slot_reg[m_brel_tag] && m_brel_engine == engine_reg[m_brel_tag]
      && m_brel_buffer == buffer_reg[m_brel_tag] && m_brel_fmt == fmt_reg[m_brel_tag]);

  // Arrival order within each kind, members ahead of jobs, members first on the reserved
  // core unless a job request that a member passed waits, and the oldest eligible request
  // first to an engine. A fallback keeps its push number.
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg && load |-> queued_last_reg[m_creq_tag] && !older_waited);

  a_engine_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg && bf_load |-> bf_queued_last_reg[m_breq_tag] && !older_bf_waited);

  a_reserved_members_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg && load && m_creq_valid[RESERVED_CORE] && member_waited && !passed_waited
      |-> member_reg[m_creq_tag]);

  // A job request that a member passed is not passed again.
  a_passed_job_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg && load && m_creq_valid[RESERVED_CORE] && passed_waited
      |-> !member_reg[m_creq_tag]);

  // A free core or engine takes a waiting request in the next cycle.
  a_issue_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg && waiting_free_reg |-> |m_creq_valid);

  a_engine_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg && engine_waiting_free_reg |-> |m_breq_valid);

  // BOUNDED WAIT
  // A core request that waits is passed by no request that arrived after it, except a member
  // that takes the reserved core. Bit j of later_pick[i] marks entry j, chosen for a core,
  // arriving while entry i was already waiting.
  wire [QUEUE_DEPTH-1:0] later_pick[QUEUE_DEPTH];
  wire [QUEUE_DEPTH-1:0] passed;
  genvar waiting_index;
  genvar later_index;
  generate
    for (waiting_index = 0; waiting_index < QUEUE_DEPTH; waiting_index++) begin : g_passed
      for (later_index = 0; later_index < QUEUE_DEPTH; later_index++) begin : g_later
        assign later_pick[waiting_index][later_index] = pls_dispatch.core_pick[later_index]
            && pls_dispatch.older_reg[later_index][waiting_index];
      end
      assign passed[waiting_index] = pls_dispatch.issue && pls_dispatch.core_wait[waiting_index]
          && (|later_pick[waiting_index]);
    end
  endgenerate

  a_passed_only_by_member :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      (|passed) |-> pls_dispatch.take_member);

  // Counted per entry from the cycle it waits for a core: member passes and decodes given to
  // cores ahead of a job request, and decodes given to the reserved core ahead of a member.
  localparam integer JOB_AHEAD_BOUND = QUEUE_DEPTH;
  localparam integer MEMBER_AHEAD_BOUND = QUEUE_DEPTH - 1;

  wire [QUEUE_DEPTH-1:0] job_wait = pls_dispatch.core_wait & ~pls_dispatch.queue_member_reg;
  wire issue_reserved = pls_dispatch.issue
      && pls_dispatch.pick_core == RESERVED_CORE[`PLS_CORE_W-1:0];
  int member_passes[QUEUE_DEPTH];
  int job_ahead[QUEUE_DEPTH];
  int member_ahead[QUEUE_DEPTH];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (!rst_n || !job_wait[entry]) begin
        member_passes[entry] <= 0;
        job_ahead[entry] <= 0;
      end else begin
        if (passed[entry]) member_passes[entry] <= member_passes[entry] + 1;
        if (pls_dispatch.issue && !pls_dispatch.core_pick[entry]) begin
          job_ahead[entry] <= job_ahead[entry] + 1;
        end
      end
      if (!rst_n || !pls_dispatch.member_wait[entry]) begin
        member_ahead[entry] <= 0;
      end else if (issue_reserved && !pls_dispatch.core_pick[entry]) begin
        member_ahead[entry] <= member_ahead[entry] + 1;
      end
    end
  end

  generate
    for (waiting_index = 0; waiting_index < QUEUE_DEPTH; waiting_index++) begin : g_ahead
      a_job_passed_once :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          member_passes[waiting_index] <= 1);

      a_job_ahead_bound :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          job_ahead[waiting_index] <= JOB_AHEAD_BOUND);

      a_member_ahead_bound :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          member_ahead[waiting_index] <= MEMBER_AHEAD_BOUND);
    end
  endgenerate

  // Counts and observation
  a_fallback_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg |-> bf_fallback_inc == fallbacks);

  a_decode_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      bf_decode_inc == (|engine_give_last_reg));

  a_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg |-> bf_waiting == (bf_queued_count > {6'd0, bf_out_valid}));

  // One core per slot
  a_slot_one_core :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      slots_apart_reg && tags_apart_reg && (|give) |-> !slot_decoding);

  // Every result collected is passed on exactly once.
  a_result_passed :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      collect_last_reg |-> m_dd_valid && m_dd_tag == collect_tag_reg
      && m_dd_core == collect_core_reg);

  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) result_due_reg == {1'b0, m_dd_valid});

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      count <= 4'd8 && count == $countones(
      entry_valid
  ));

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && count == 4'd8 |-> !s_dec_ready);

  a_creq_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) $onehot0(
      m_creq_valid
  ));

  a_breq_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) $onehot0(
      m_breq_valid
  ));

  a_creq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && |(m_creq_valid & ~m_creq_ready) |=>
      m_creq_valid == $past(
      m_creq_valid
  ) && $stable(
      {m_creq_tag, m_creq_slot, m_creq_llr}
  ));

  a_breq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && |(m_breq_valid & ~m_breq_ready) |=>
      m_breq_valid == $past(
      m_breq_valid
  ) && $stable(
      {m_breq_tag, m_breq_slot, m_breq_max_iter, m_breq_threshold_w4}
  ));

  a_brel_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_brel_valid && !m_brel_ready |=> m_brel_valid && $stable(
      {m_brel_tag, m_brel_slot, m_brel_engine, m_brel_buffer}
  ));

  a_cdone_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) $onehot0(
      s_cdone_ready
  ));

  a_dd_from_waiting_core :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_dd_valid |-> m_dd_core < NUM_CORES);

  genvar core;
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core
      a_cdone_hold :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n &&     s_cdone_valid[core] && !s_cdone_ready[core] |=> s_cdone_valid[core]);
    end
  endgenerate

  a_dd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_dd_valid && !m_dd_ready |=> m_dd_valid && $stable(
      {m_dd_tag, m_dd_core}
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_dec_ready && m_creq_valid == '0 && s_cdone_ready == '0 && !m_dd_valid
      && m_breq_valid == '0 && !m_brel_valid);

  // COVER POINTS
  // The reserved core takes a member that queued behind an older job.
  c_member_ahead_of_older_decode :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_dispatch.issue && pls_dispatch.take_member
      && pls_dispatch.head_pick != pls_dispatch.member_pick);

  // Every core holds a request that it has taken and not yet reported.
  // a member waits on the reserved core for a job request that a member passed
  c_member_waits_for_passed_job :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      (|pls_dispatch.member_wait) && pls_dispatch.free_core[RESERVED_CORE]
      && pls_dispatch.passed_wait && pls_dispatch.issue);

  c_all_cores_busy :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) busy_reg == {NUM_CORES{1'b1}});

  // A fallback goes to a core ahead of a request that arrived after it.
  c_fallback_ahead :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      tags_apart_reg && load && fell_back_reg[m_creq_tag] && younger_waited);

  // Three fallbacks in one cycle, two engine results and a failed verdict
  c_three_fallbacks :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) bf_fallback_inc == 2'd3);

  // A core decode and an engine decode start in the same cycle.
  c_core_and_engine_issue :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_dispatch.issue && pls_dispatch.bf_issue);

endmodule

bind pls_dispatch pls_dispatch_checker #(
    .NUM_CORES (NUM_CORES),
    .BF_ENGINES(BF_ENGINES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_max_iter(cfg_max_iter),
    .cfg_stall_iters(cfg_stall_iters),
    .cfg_offset(cfg_offset),
    .cfg_llr_tables(cfg_llr_tables),
    .cfg_bf_enable(cfg_bf_enable),
    .cfg_bf_weight_limit(cfg_bf_weight_limit),
    .cfg_bf_max_iter(cfg_bf_max_iter),
    .cfg_bf_threshold_w4(cfg_bf_threshold_w4),
    .cfg_bf_threshold_w3(cfg_bf_threshold_w3),
    .cfg_bf_threshold_w2(cfg_bf_threshold_w2),
    .s_dec_valid(s_dec_valid),
    .s_dec_ready(s_dec_ready),
    .s_dec_tag(s_dec_tag),
    .s_dec_slot(s_dec_slot),
    .s_dec_soft(s_dec_soft),
    .s_dec_set(s_dec_set),
    .s_dec_rclass(s_dec_rclass),
    .s_dec_member(s_dec_member),
    .s_dec_weight(s_dec_weight),
    .s_dec_fmt(s_dec_fmt),
    .m_creq_valid(m_creq_valid),
    .m_creq_ready(m_creq_ready),
    .m_creq_tag(m_creq_tag),
    .m_creq_slot(m_creq_slot),
    .m_creq_soft(m_creq_soft),
    .m_creq_set(m_creq_set),
    .m_creq_llr(m_creq_llr),
    .m_creq_max_iter(m_creq_max_iter),
    .m_creq_stall_iters(m_creq_stall_iters),
    .m_creq_offset(m_creq_offset),
    .m_creq_fmt(m_creq_fmt),
    .s_cdone_valid(s_cdone_valid),
    .s_cdone_ready(s_cdone_ready),
    .s_cdone_tag(s_cdone_tag),
    .m_dd_valid(m_dd_valid),
    .m_dd_ready(m_dd_ready),
    .m_dd_tag(m_dd_tag),
    .m_dd_core(m_dd_core),
    .m_breq_valid(m_breq_valid),
    .m_breq_ready(m_breq_ready),
    .m_breq_tag(m_breq_tag),
    .m_breq_slot(m_breq_slot),
    .m_breq_max_iter(m_breq_max_iter),
    .m_breq_threshold_w4(m_breq_threshold_w4),
    .m_breq_threshold_w3(m_breq_threshold_w3),
    .m_breq_threshold_w2(m_breq_threshold_w2),
    .m_breq_fmt(m_breq_fmt),
    .s_bres_valid(s_bres_valid),
    .s_bres_tag(s_bres_tag),
    .s_bres_converged(s_bres_converged),
    .s_bres_buffer(s_bres_buffer),
    .m_brel_valid(m_brel_valid),
    .m_brel_ready(m_brel_ready),
    .m_brel_tag(m_brel_tag),
    .m_brel_slot(m_brel_slot),
    .m_brel_engine(m_brel_engine),
    .m_brel_buffer(m_brel_buffer),
    .m_brel_fmt(m_brel_fmt),
    .s_bver_valid(s_bver_valid),
    .s_bver_tag(s_bver_tag),
    .s_bver_pass(s_bver_pass),
    .bf_decode_inc(bf_decode_inc),
    .bf_fallback_inc(bf_fallback_inc),
    .bf_waiting(bf_waiting),
    .count(count_reg),
    .entry_valid(entry_valid_reg),
    .out_valid(out_valid_reg),
    .bf_out_valid(bf_out_valid_reg),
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
