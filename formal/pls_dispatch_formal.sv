// Loss, duplication, order, member priority, engine fallback and slot ownership proof of dispatch.

`include "pls_defs.vh"

// A queue of four entries, with eight tags so that it fills with unique tags. The settings
// only travel with their request, so narrow ones are enough.
`undef PLS_TAG_W
`define PLS_TAG_W 3
`undef PLS_TAGS
`define PLS_TAGS 8
`undef PLS_LLR_W
`define PLS_LLR_W 1
`undef PLS_BF_THRESHOLD_W
`define PLS_BF_THRESHOLD_W 1
`undef PLS_WEIGHT_W
`define PLS_WEIGHT_W 4
`undef PLS_ITER_W
`define PLS_ITER_W 1
`undef PLS_STALL_W
`define PLS_STALL_W 1
`undef PLS_DEC_OFFSET_W
`define PLS_DEC_OFFSET_W 1
`undef PLS_BF_ITER_W
`define PLS_BF_ITER_W 1
`undef PLS_LAYERS_RUN_W
`define PLS_LAYERS_RUN_W 1

module pls_dispatch_formal #(
    parameter integer NUM_CORES   = 2,
    parameter integer BF_ENGINES  = 2,
    parameter integer QUEUE_DEPTH = 4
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
    input wire [                      `PLS_TAG_W-1:0] s_dec_tag,
    input wire [                     `PLS_SLOT_W-1:0] s_dec_slot,
    input wire                                        s_dec_soft,
    input wire                                        s_dec_set,
    input wire [                    `PLS_CLASS_W-1:0] s_dec_rclass,
    input wire                                        s_dec_member,
    input wire [                   `PLS_WEIGHT_W-1:0] s_dec_weight,
    input wire                                        s_dec_fmt,
    input wire [                       NUM_CORES-1:0] m_creq_ready,
    input wire [                       NUM_CORES-1:0] s_cdone_valid,
    input wire [                       NUM_CORES-1:0] s_cdone_half,
    input wire [         `PLS_REASON_W*NUM_CORES-1:0] s_cdone_reason,
    input wire [     `PLS_LAYERS_RUN_W*NUM_CORES-1:0] s_cdone_layers,
    input wire                                        m_dd_ready,
    input wire [                      BF_ENGINES-1:0] m_breq_ready,
    input wire [                      BF_ENGINES-1:0] s_bres_valid,
    input wire [                      BF_ENGINES-1:0] s_bres_converged,
    input wire [        `PLS_BF_BUF_W*BF_ENGINES-1:0] s_bres_buffer,
    input wire                                        m_brel_ready,
    input wire                                        s_bver_valid,
    input wire [                      `PLS_TAG_W-1:0] s_bver_tag,
    input wire                                        s_bver_pass
);

  localparam integer RESERVED_CORE = NUM_CORES - 1;

  wire                             s_dec_ready;
  wire [            NUM_CORES-1:0] m_creq_valid;
  wire [           `PLS_TAG_W-1:0] m_creq_tag;
  wire [          `PLS_SLOT_W-1:0] m_creq_slot;
  wire                             m_creq_soft;
  wire                             m_creq_set;
  wire [     `PLS_LLR_TABLE_W-1:0] m_creq_llr;
  wire [          `PLS_ITER_W-1:0] m_creq_max_iter;
  wire [         `PLS_STALL_W-1:0] m_creq_stall_iters;
  wire [    `PLS_DEC_OFFSET_W-1:0] m_creq_offset;
  wire                             m_creq_fmt;
  wire [            NUM_CORES-1:0] s_cdone_ready;
  wire                             m_dd_valid;
  wire [           `PLS_TAG_W-1:0] m_dd_tag;
  wire [          `PLS_CORE_W-1:0] m_dd_core;
  wire                             m_dd_half;
  wire [        `PLS_REASON_W-1:0] m_dd_reason;
  wire [    `PLS_LAYERS_RUN_W-1:0] m_dd_layers;
  reg  [ `PLS_TAG_W*NUM_CORES-1:0] s_cdone_tag;
  wire [           BF_ENGINES-1:0] m_breq_valid;
  wire [           `PLS_TAG_W-1:0] m_breq_tag;
  wire [          `PLS_SLOT_W-1:0] m_breq_slot;
  wire [       `PLS_BF_ITER_W-1:0] m_breq_max_iter;
  wire [  `PLS_BF_THRESHOLD_W-1:0] m_breq_threshold_w4;
  wire [  `PLS_BF_THRESHOLD_W-1:0] m_breq_threshold_w3;
  wire [  `PLS_BF_THRESHOLD_W-1:0] m_breq_threshold_w2;
  wire                             m_breq_fmt;
  reg  [`PLS_TAG_W*BF_ENGINES-1:0] s_bres_tag;
  wire                             m_brel_valid;
  wire [           `PLS_TAG_W-1:0] m_brel_tag;
  wire [          `PLS_SLOT_W-1:0] m_brel_slot;
  wire [     `PLS_BF_ENGINE_W-1:0] m_brel_engine;
  wire [        `PLS_BF_BUF_W-1:0] m_brel_buffer;
  wire                             m_brel_fmt;
  wire                             bf_decode_inc;
  wire [                      1:0] bf_fallback_inc;
  wire                             bf_waiting;

  pls_dispatch #(
      .NUM_CORES  (NUM_CORES),
      .BF_ENGINES (BF_ENGINES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_max_iter       (cfg_max_iter),
      .cfg_stall_iters    (cfg_stall_iters),
      .cfg_offset         (cfg_offset),
      .cfg_llr_tables     (cfg_llr_tables),
      .cfg_bf_enable      (cfg_bf_enable),
      .cfg_bf_weight_limit(cfg_bf_weight_limit),
      .cfg_bf_max_iter    (cfg_bf_max_iter),
      .cfg_bf_threshold_w4(cfg_bf_threshold_w4),
      .cfg_bf_threshold_w3(cfg_bf_threshold_w3),
      .cfg_bf_threshold_w2(cfg_bf_threshold_w2),
      .s_dec_valid        (s_dec_valid),
      .s_dec_ready        (s_dec_ready),
      .s_dec_tag          (s_dec_tag),
      .s_dec_slot         (s_dec_slot),
      .s_dec_soft         (s_dec_soft),
      .s_dec_set          (s_dec_set),
      .s_dec_rclass       (s_dec_rclass),
      .s_dec_member       (s_dec_member),
      .s_dec_weight       (s_dec_weight),
      .s_dec_fmt          (s_dec_fmt),
      .m_creq_valid       (m_creq_valid),
      .m_creq_ready       (m_creq_ready),
      .m_creq_tag         (m_creq_tag),
      .m_creq_slot        (m_creq_slot),
      .m_creq_soft        (m_creq_soft),
      .m_creq_set         (m_creq_set),
      .m_creq_llr         (m_creq_llr),
      .m_creq_max_iter    (m_creq_max_iter),
      .m_creq_stall_iters (m_creq_stall_iters),
      .m_creq_offset      (m_creq_offset),
      .m_creq_fmt         (m_creq_fmt),
      .s_cdone_valid      (s_cdone_valid),
      .s_cdone_ready      (s_cdone_ready),
      .s_cdone_tag        (s_cdone_tag),
      .s_cdone_half       (s_cdone_half),
      .s_cdone_reason     (s_cdone_reason),
      .s_cdone_layers     (s_cdone_layers),
      .m_dd_valid         (m_dd_valid),
      .m_dd_ready         (m_dd_ready),
      .m_dd_tag           (m_dd_tag),
      .m_dd_core          (m_dd_core),
      .m_dd_half          (m_dd_half),
      .m_dd_reason        (m_dd_reason),
      .m_dd_layers        (m_dd_layers),
      .m_breq_valid       (m_breq_valid),
      .m_breq_ready       (m_breq_ready),
      .m_breq_tag         (m_breq_tag),
      .m_breq_slot        (m_breq_slot),
      .m_breq_max_iter    (m_breq_max_iter),
      .m_breq_threshold_w4(m_breq_threshold_w4),
      .m_breq_threshold_w3(m_breq_threshold_w3),
      .m_breq_threshold_w2(m_breq_threshold_w2),
      .m_breq_fmt         (m_breq_fmt),
      .s_bres_valid       (s_bres_valid),
      .s_bres_tag         (s_bres_tag),
      .s_bres_converged   (s_bres_converged),
      .s_bres_buffer      (s_bres_buffer),
      .m_brel_valid       (m_brel_valid),
      .m_brel_ready       (m_brel_ready),
      .m_brel_tag         (m_brel_tag),
      .m_brel_slot        (m_brel_slot),
      .m_brel_engine      (m_brel_engine),
      .m_brel_buffer      (m_brel_buffer),
      .m_brel_fmt         (m_brel_fmt),
      .s_bver_valid       (s_bver_valid),
      .s_bver_tag         (s_bver_tag),
      .s_bver_pass        (s_bver_pass),
      .bf_decode_inc      (bf_decode_inc),
      .bf_fallback_inc    (bf_fallback_inc),
      .bf_waiting         (bf_waiting)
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
  // Two tags and a slot, chosen freely and then kept, are followed through the queue.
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

  // ENVIRONMENT STATE
  // Every tag is in flight from its push until its core result is taken or its BF result
  // passes the check. Engines and the release checker answer only for what they hold.
  wire push = s_dec_valid && s_dec_ready;
  wire [NUM_CORES-1:0] give = m_creq_valid & m_creq_ready;
  wire [NUM_CORES-1:0] collect = s_cdone_valid & s_cdone_ready;
  wire [BF_ENGINES-1:0] engine_give = m_breq_valid & m_breq_ready;
  wire release_give = m_brel_valid && m_brel_ready;
  wire [`PLS_WEIGHT_W-1:0] weight_limit = s_dec_fmt ? cfg_bf_weight_limit >> 1 :
      cfg_bf_weight_limit;
  wire eligible = !s_dec_soft && !s_dec_member && cfg_bf_enable && s_dec_weight <= weight_limit;

  reg [`PLS_TAGS-1:0] in_flight_reg;
  reg [`PLS_TAGS-1:0] checking_reg;  // release request taken, no verdict yet
  reg [`PLS_SLOT_W-1:0] tag_slot_reg[0:`PLS_TAGS-1];
  reg [NUM_CORES-1:0] busy_reg;  // core decodes, from request to result
  reg [NUM_CORES-1:0][`PLS_TAG_W-1:0] core_tag_reg;
  reg [NUM_CORES-1:0][`PLS_SLOT_W-1:0] core_slot_reg;
  reg [BF_ENGINES-1:0] engine_busy_reg;
  reg [BF_ENGINES-1:0][`PLS_TAG_W-1:0] engine_tag_reg;
  reg [BF_ENGINES-1:0] result_valid_reg;  // answers act one cycle late in dispatch
  reg [BF_ENGINES-1:0] result_converged_reg;
  reg [BF_ENGINES-1:0][`PLS_TAG_W-1:0] result_tag_reg;
  reg [BF_ENGINES-1:0][`PLS_BF_BUF_W-1:0] result_buffer_reg;
  reg verdict_valid_reg;
  reg [`PLS_TAG_W-1:0] verdict_tag_reg;
  reg verdict_pass_reg;
  integer core;
  integer engine;
  integer entry;
  integer other;
  integer third;

  // Cores and engines answer with the tag of the request they took.
  always @* begin
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      s_cdone_tag[core*`PLS_TAG_W+:`PLS_TAG_W] = core_tag_reg[core];
    end
    for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
      s_bres_tag[engine*`PLS_TAG_W+:`PLS_TAG_W] = engine_tag_reg[engine];
    end
  end

  always @(posedge clk) begin
    result_valid_reg     <= rst_n ? s_bres_valid : {BF_ENGINES{1'b0}};
    result_converged_reg <= s_bres_converged;
    verdict_valid_reg    <= rst_n && s_bver_valid;
    verdict_tag_reg      <= s_bver_tag;
    verdict_pass_reg     <= s_bver_pass;
    for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
      result_tag_reg[engine]    <= engine_tag_reg[engine];
      result_buffer_reg[engine] <= s_bres_buffer[engine*`PLS_BF_BUF_W+:`PLS_BF_BUF_W];
    end
    if (!rst_n) begin
      in_flight_reg   <= {`PLS_TAGS{1'b0}};
      checking_reg    <= {`PLS_TAGS{1'b0}};
      busy_reg        <= {NUM_CORES{1'b0}};
      engine_busy_reg <= {BF_ENGINES{1'b0}};
    end else begin
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (give[core]) begin
          busy_reg[core]      <= 1'b1;
          core_tag_reg[core]  <= m_creq_tag;
          core_slot_reg[core] <= m_creq_slot;
        end else if (collect[core]) begin
          busy_reg[core] <= 1'b0;
          in_flight_reg[core_tag_reg[core]] <= 1'b0;
        end
      end
      for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
        if (engine_give[engine]) begin
          engine_busy_reg[engine] <= 1'b1;
          engine_tag_reg[engine]  <= m_breq_tag;
        end else if (s_bres_valid[engine]) begin
          engine_busy_reg[engine] <= 1'b0;
        end
      end
      if (release_give) checking_reg[m_brel_tag] <= 1'b1;
      if (verdict_valid_reg) begin
        checking_reg[verdict_tag_reg] <= 1'b0;
        if (verdict_pass_reg) in_flight_reg[verdict_tag_reg] <= 1'b0;
      end
      if (push) begin
        in_flight_reg[s_dec_tag] <= 1'b1;
        tag_slot_reg[s_dec_tag]  <= s_dec_slot;
      end
    end
  end

  // Input rules. A tag is pushed only while it is not in flight, and the picked slot only while
  // no decode of it is in flight. A core or an engine is ready only while it decodes nothing
  // and answers only for the request it took, a core holding its result until it is taken. A
  // verdict comes only for a release request taken and not yet answered.
  reg [NUM_CORES-1:0] cdone_wait_reg;
  reg [3:0] slot_flight_reg;  // requests of the picked slot in flight
  reg collect_slot;
  reg pass_slot;

  always @(posedge clk) begin
    cdone_wait_reg <= rst_n ? (s_cdone_valid & ~s_cdone_ready) : {NUM_CORES{1'b0}};
  end

  always @* begin
    if (rst_n) begin
      if (s_dec_valid) assume (!in_flight_reg[s_dec_tag]);
      if (s_dec_valid && s_dec_slot == slot_pick) assume (slot_flight_reg == 4'd0);
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (m_creq_ready[core]) assume (!busy_reg[core]);
        if (s_cdone_valid[core]) assume (busy_reg[core]);
      end
      assume ((cdone_wait_reg & ~s_cdone_valid) == {NUM_CORES{1'b0}});
      for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
        if (m_breq_ready[engine]) assume (!engine_busy_reg[engine]);
        if (s_bres_valid[engine]) assume (engine_busy_reg[engine]);
      end
      if (s_bver_valid) begin
        assume (checking_reg[s_bver_tag] && !(verdict_valid_reg && verdict_tag_reg == s_bver_tag));
      end
    end else begin
      assume (!s_bver_valid && s_bres_valid == {BF_ENGINES{1'b0}});
    end
  end

  // SHADOW OF THE TRACKED REQUEST
  // The request of first_tag is in one of these states while it is in dispatch.
  localparam [2:0] IDLE = 3'd0;
  localparam [2:0] CORE_WAIT = 3'd1;  // waits for a core, in the queue or the output stage
  localparam [2:0] ENGINE_WAIT = 3'd2;  // eligible, not yet taken by an engine
  localparam [2:0] ENGINE_RUN = 3'd3;
  localparam [2:0] CONVERGED = 3'd4;  // release request not yet taken
  localparam [2:0] CHECKING = 3'd5;

  wire give_first = (|give) && m_creq_tag == first_tag;
  wire give_second = (|give) && m_creq_tag == second_tag;
  wire engine_give_first = (|engine_give) && m_breq_tag == first_tag;
  wire engine_give_second = (|engine_give) && m_breq_tag == second_tag;
  wire give_slot = (|give) && m_creq_slot == slot_pick;

  reg [2:0] first_state_reg;
  reg [2:0] second_state_reg;
  reg [2:0] first_state_last_reg;
  reg passed_wait_last_reg;  // a job request that a member passed waited at the choice
  reg [2:0] first_state_next;
  reg [2:0] second_state_next;
  reg first_member_reg;
  reg second_member_reg;
  reg [`PLS_SLOT_W-1:0] first_slot_reg;
  reg first_soft_reg;
  reg first_set_reg;
  reg first_fmt_reg;
  reg [`PLS_LLR_TABLE_W-1:0] first_llr_reg;
  reg [`PLS_ITER_W+`PLS_STALL_W+`PLS_DEC_OFFSET_W-1:0] first_core_settings_reg;
  reg [`PLS_BF_ITER_W+3*`PLS_BF_THRESHOLD_W-1:0] first_bf_settings_reg;
  reg [`PLS_BF_ENGINE_W-1:0] first_engine_reg;
  reg [`PLS_BF_BUF_W-1:0] first_buffer_reg;
  reg [`PLS_BF_ENGINE_W-1:0] second_engine_reg;
  reg [`PLS_BF_BUF_W-1:0] second_buffer_reg;
  reg first_older_reg;  // both in dispatch, the first tag pushed earlier
  reg first_older_last_reg;
  reg [NUM_CORES-1:0] out_last_reg;
  reg bf_out_last_reg;
  reg [NUM_CORES-1:0] ready_last_reg;
  reg [NUM_CORES-1:0] give_last_reg;
  reg [NUM_CORES-1:0] give_prev_reg;
  reg [BF_ENGINES-1:0] engine_ready_last_reg;
  reg [BF_ENGINES-1:0] engine_give_last_reg;
  reg [BF_ENGINES-1:0] engine_give_prev_reg;
  reg [1:0] result_due_reg;  // collected, not yet passed on
  reg collect_last_reg;
  reg [`PLS_TAG_W-1:0] collect_tag_reg;
  reg [`PLS_CORE_W-1:0] collect_core_reg;
  reg waiting_free_reg;
  reg engine_waiting_free_reg;
  reg [`PLS_TAG_W-1:0] collect_tag;
  reg [`PLS_CORE_W-1:0] collect_core;
  reg core_free;
  reg engine_free;
  reg slot_decoding;
  reg [1:0] fallbacks;

  // A request enters an output stage in the cycle after it was chosen.
  wire load = (|m_creq_valid) && !(|out_last_reg);
  wire load_second = load && m_creq_tag == second_tag;
  wire engine_load_second = (|m_breq_valid) && !bf_out_last_reg && m_breq_tag == second_tag;

  // Next state of a tracked tag from the handshakes and the answers of this cycle
  function automatic [2:0] next_state(input [2:0] state, input [`PLS_TAG_W-1:0] tag);
    integer index;
    begin
      next_state = state;
      if ((|give) && m_creq_tag == tag) next_state = IDLE;
      if ((|engine_give) && m_breq_tag == tag) next_state = ENGINE_RUN;
      for (index = 0; index < BF_ENGINES; index = index + 1) begin
        if (result_valid_reg[index] && result_tag_reg[index] == tag && state == ENGINE_RUN) begin
          next_state = result_converged_reg[index] ? CONVERGED : CORE_WAIT;
        end
      end
      if (release_give && m_brel_tag == tag) next_state = CHECKING;
      if (verdict_valid_reg && verdict_tag_reg == tag && state == CHECKING) begin
        next_state = verdict_pass_reg ? IDLE : CORE_WAIT;
      end
      if (push && s_dec_tag == tag) next_state = eligible ? ENGINE_WAIT : CORE_WAIT;
    end
  endfunction

  always @* begin
    first_state_next  = next_state(first_state_reg, first_tag);
    second_state_next = next_state(second_state_reg, second_tag);
    collect_tag       = {`PLS_TAG_W{1'b0}};
    collect_core      = {`PLS_CORE_W{1'b0}};
    collect_slot      = 1'b0;
    core_free         = 1'b0;
    engine_free       = 1'b0;
    slot_decoding     = 1'b0;
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (collect[core]) begin
        collect_tag  = core_tag_reg[core];
        collect_core = core[`PLS_CORE_W-1:0];
        collect_slot = core_slot_reg[core] == slot_pick;
      end
      if (ready_last_reg[core] && !give_last_reg[core] && !give_prev_reg[core]) core_free = 1'b1;
      if (busy_reg[core] && core_slot_reg[core] == slot_pick) slot_decoding = 1'b1;
    end
    fallbacks = {1'b0, verdict_valid_reg && !verdict_pass_reg};
    for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
      if (engine_ready_last_reg[engine] && !engine_give_last_reg[engine] &&
          !engine_give_prev_reg[engine]) begin
        engine_free = 1'b1;
      end
      if (result_valid_reg[engine] && !result_converged_reg[engine]) fallbacks = fallbacks + 2'd1;
    end
  end

  always @(posedge clk) begin
    out_last_reg <= rst_n ? m_creq_valid : {NUM_CORES{1'b0}};
    bf_out_last_reg <= rst_n && (|m_breq_valid);
    first_state_last_reg <= first_state_reg;
    passed_wait_last_reg <= dut.passed_wait;
    first_older_last_reg <= first_older_reg;
    ready_last_reg <= rst_n ? m_creq_ready : {NUM_CORES{1'b0}};
    give_last_reg <= give;
    give_prev_reg <= rst_n ? give_last_reg : {NUM_CORES{1'b0}};
    engine_ready_last_reg <= rst_n ? m_breq_ready : {BF_ENGINES{1'b0}};
    engine_give_last_reg <= engine_give;
    engine_give_prev_reg <= rst_n ? engine_give_last_reg : {BF_ENGINES{1'b0}};
    collect_last_reg <= rst_n && (|collect);
    collect_tag_reg <= collect_tag;
    collect_core_reg <= collect_core;
    waiting_free_reg <= rst_n && !(|m_creq_valid) && first_state_reg == CORE_WAIT && core_free;
    engine_waiting_free_reg <= rst_n && !(|m_breq_valid) && first_state_reg == ENGINE_WAIT
        && engine_free;

    if (!rst_n) begin
      first_state_reg  <= IDLE;
      second_state_reg <= IDLE;
      first_older_reg  <= 1'b0;
      slot_flight_reg  <= 4'd0;
      result_due_reg   <= 2'd0;
    end else begin
      first_state_reg <= first_state_next;
      second_state_reg <= second_state_next;
      result_due_reg <= result_due_reg + (|collect) - (m_dd_valid && m_dd_ready);
      slot_flight_reg  <= slot_flight_reg + (push && s_dec_slot == slot_pick) - collect_slot
          - pass_slot;

      if (first_state_next == IDLE || second_state_next == IDLE) first_older_reg <= 1'b0;
      if (engine_give_first) first_engine_reg <= engine_give_which(engine_give);
      if (engine_give_second) second_engine_reg <= engine_give_which(engine_give);
      for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
        if (result_valid_reg[engine] && result_tag_reg[engine] == first_tag &&
            first_state_reg == ENGINE_RUN) begin
          first_buffer_reg <= result_buffer_reg[engine];
        end
        if (result_valid_reg[engine] && result_tag_reg[engine] == second_tag &&
            second_state_reg == ENGINE_RUN) begin
          second_buffer_reg <= result_buffer_reg[engine];
        end
      end

      if (push && s_dec_tag == first_tag) begin
        first_member_reg <= s_dec_member;
        first_slot_reg <= s_dec_slot;
        first_soft_reg <= s_dec_soft;
        first_set_reg <= s_dec_set;
        first_fmt_reg <= s_dec_fmt;
        first_llr_reg <= cfg_llr_tables[s_dec_rclass*`PLS_LLR_TABLE_W+:`PLS_LLR_TABLE_W];
        first_core_settings_reg <= {cfg_max_iter, cfg_stall_iters, cfg_offset};
        first_bf_settings_reg <= {
          cfg_bf_max_iter, cfg_bf_threshold_w4, cfg_bf_threshold_w3, cfg_bf_threshold_w2
        };
        first_older_reg <= 1'b0;
      end
      if (push && s_dec_tag == second_tag) begin
        second_member_reg <= s_dec_member;
        first_older_reg   <= first_state_next != IDLE;
      end
    end
  end

  function automatic [`PLS_BF_ENGINE_W-1:0] engine_give_which(input [BF_ENGINES-1:0] gives);
    integer index;
    begin
      engine_give_which = {`PLS_BF_ENGINE_W{1'b0}};
      for (index = 0; index < BF_ENGINES; index = index + 1) begin
        if (gives[index]) engine_give_which = index[`PLS_BF_ENGINE_W-1:0];
      end
    end
  endfunction

  // The picked slot leaves flight when its core result is taken or its BF result passes.
  always @* begin
    pass_slot = verdict_valid_reg && verdict_pass_reg && tag_slot_reg[verdict_tag_reg] == slot_pick;
  end

  // What the queue and the output stage hold of the tracked requests
  reg     [                 3:0] first_held;
  reg     [                 3:0] second_held;
  reg     [                 3:0] slot_held;
  reg     [                 3:0] entries_held;
  reg                            class_kept;
  reg                            fields_kept;
  reg                            order_kept;
  reg                            ages_kept;
  reg                            entry_clean;
  reg                            answers_kept;
  reg     [                 3:0] places;
  integer                        tag;
  reg     [      `PLS_TAG_W-1:0] track_tag;
  reg     [                 2:0] track_state;
  reg     [`PLS_BF_ENGINE_W-1:0] track_engine;
  reg     [   `PLS_BF_BUF_W-1:0] track_buffer;
  reg                            track_in_core;
  integer                        track;
  reg                            found;

  always @* begin
    first_held   = 4'd0;
    second_held  = 4'd0;
    slot_held    = 4'd0;
    entries_held = 4'd0;
    class_kept   = 1'b1;
    fields_kept  = 1'b1;
    order_kept   = 1'b1;
    ages_kept    = 1'b1;
    entry_clean  = 1'b1;
    answers_kept = 1'b1;
    // Every engine decode and every answer in flight has its parked entry.
    for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
      if (engine_busy_reg[engine] || result_valid_reg[engine]) begin
        found = 1'b0;
        for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
          if (dut.entry_valid_reg[entry] && dut.entry_parked_reg[entry] &&
              dut.entry_bf_reg[entry] && !dut.entry_converged_reg[entry] &&
              !dut.entry_released_reg[entry] &&
              dut.entry_engine_reg[entry] == engine[`PLS_BF_ENGINE_W-1:0] &&
              dut.queue_tag_reg[entry] == (engine_busy_reg[engine] ? engine_tag_reg[engine] :
              result_tag_reg[engine])) begin
            found = 1'b1;
          end
        end
        if (!found) answers_kept = 1'b0;
      end
      if (engine_busy_reg[engine] && result_valid_reg[engine]) answers_kept = 1'b0;
      if (dut.bf_out_valid_reg && dut.bf_out_engine_reg == engine[`PLS_BF_ENGINE_W-1:0] &&
          engine_busy_reg[engine]) begin
        answers_kept = 1'b0;
      end
      for (other = 0; other < BF_ENGINES; other = other + 1) begin
        if (other != engine && (engine_busy_reg[engine] || result_valid_reg[engine]) &&
            (engine_busy_reg[other] || result_valid_reg[other]) &&
            (engine_busy_reg[engine] ? engine_tag_reg[engine] : result_tag_reg[engine]) ==
            (engine_busy_reg[other] ? engine_tag_reg[other] : result_tag_reg[other])) begin
          answers_kept = 1'b0;
        end
      end
    end
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (dut.entry_valid_reg[entry]) begin
        if (dut.entry_released_reg[entry] !=
            (checking_reg[dut.queue_tag_reg[entry]] ||
             (dut.release_valid_reg && m_brel_tag == dut.queue_tag_reg[entry]))) begin
          answers_kept = 1'b0;
        end
        if (dut.entry_released_reg[entry] && !dut.entry_converged_reg[entry]) answers_kept = 1'b0;
        if (dut.entry_converged_reg[entry] && !dut.entry_parked_reg[entry]) answers_kept = 1'b0;
        if (dut.entry_parked_reg[entry] && !dut.entry_bf_reg[entry]) answers_kept = 1'b0;
        if (dut.entry_bf_reg[entry] && dut.queue_member_reg[entry]) answers_kept = 1'b0;
        if (dut.entry_parked_reg[entry] && !dut.entry_converged_reg[entry] &&
            !(dut.bf_out_valid_reg && m_breq_tag == dut.queue_tag_reg[entry])) begin
          found = 1'b0;
          for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
            if ((engine_busy_reg[engine] && engine_tag_reg[engine] == dut.queue_tag_reg[entry]) ||
                (result_valid_reg[engine] && result_tag_reg[engine] == dut.queue_tag_reg[entry])) begin
              found = 1'b1;
            end
          end
          if (!found) answers_kept = 1'b0;
        end
      end
    end
    if (dut.release_valid_reg) begin
      found = 1'b0;
      for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
        if (dut.entry_valid_reg[entry] && dut.queue_tag_reg[entry] == m_brel_tag &&
            dut.entry_released_reg[entry]) begin
          found = 1'b1;
        end
      end
      if (!found || checking_reg[m_brel_tag]) answers_kept = 1'b0;
    end
    if (verdict_valid_reg && !checking_reg[verdict_tag_reg]) answers_kept = 1'b0;
    if ((checking_reg & ~in_flight_reg) != {`PLS_TAGS{1'b0}}) answers_kept = 1'b0;
    // Each tag in flight is in exactly one place: an entry, the core output stage or a core.
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      places = 4'd0;
      found  = 1'b0;
      for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
        if (dut.entry_valid_reg[entry] && dut.queue_tag_reg[entry] == tag[`PLS_TAG_W-1:0]) begin
          places = places + 4'd1;
          if (dut.entry_released_reg[entry]) found = 1'b1;
        end
      end
      if (dut.out_valid_reg && m_creq_tag == tag[`PLS_TAG_W-1:0]) places = places + 4'd1;
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (busy_reg[core] && core_tag_reg[core] == tag[`PLS_TAG_W-1:0]) places = places + 4'd1;
      end
      if (places != {3'd0, in_flight_reg[tag]}) answers_kept = 1'b0;
      for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
        if (dut.entry_valid_reg[entry] && dut.queue_tag_reg[entry] == tag[`PLS_TAG_W-1:0] &&
            dut.queue_slot_reg[entry] != tag_slot_reg[tag]) begin
          answers_kept = 1'b0;
        end
      end
      if (dut.out_valid_reg && m_creq_tag == tag[`PLS_TAG_W-1:0] && m_creq_slot != tag_slot_reg[tag]) begin
        answers_kept = 1'b0;
      end
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (busy_reg[core] && core_tag_reg[core] == tag[`PLS_TAG_W-1:0] &&
            core_slot_reg[core] != tag_slot_reg[tag]) begin
          answers_kept = 1'b0;
        end
      end
      if (checking_reg[tag] && !found) answers_kept = 1'b0;
    end
    for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
      if (engine_busy_reg[engine] && !in_flight_reg[engine_tag_reg[engine]]) answers_kept = 1'b0;
      if (result_valid_reg[engine] && !in_flight_reg[result_tag_reg[engine]]) answers_kept = 1'b0;
    end
    // The unit's registered readies and grants are the harness's.
    if (dut.ready_reg != ready_last_reg || dut.granted_last_reg != give_last_reg ||
        dut.granted_prev_reg != give_prev_reg || dut.bf_ready_reg != engine_ready_last_reg ||
        dut.bf_granted_last_reg != engine_give_last_reg ||
        dut.bf_granted_prev_reg != engine_give_prev_reg) begin
      answers_kept = 1'b0;
    end
    // The unit's input registers hold the answers the harness registered.
    if (dut.result_valid_reg != result_valid_reg || dut.verdict_valid_reg != verdict_valid_reg ||
        (verdict_valid_reg && (dut.verdict_tag_reg != verdict_tag_reg ||
        dut.verdict_pass_reg != verdict_pass_reg))) begin
      answers_kept = 1'b0;
    end
    for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
      if (result_valid_reg[engine] && (dut.result_tag_reg[engine] != result_tag_reg[engine] ||
          dut.result_converged_reg[engine] != result_converged_reg[engine] ||
          dut.result_buffer_reg[engine] != result_buffer_reg[engine])) begin
        answers_kept = 1'b0;
      end
    end
    if (dut.bf_out_valid_reg) begin
      found = 1'b0;
      for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
        if (dut.entry_valid_reg[entry] && dut.queue_tag_reg[entry] == m_breq_tag &&
            dut.entry_parked_reg[entry] && !dut.entry_converged_reg[entry] &&
            dut.entry_engine_reg[entry] == dut.bf_out_engine_reg) begin
          found = 1'b1;
        end
      end
      if (!found) answers_kept = 1'b0;
    end
    if (dut.out_valid_reg) begin
      for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
        if (dut.entry_valid_reg[entry] && dut.queue_tag_reg[entry] == m_creq_tag) begin
          answers_kept = 1'b0;
        end
      end
      if (!in_flight_reg[m_creq_tag]) answers_kept = 1'b0;
    end
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (busy_reg[core]) begin
        if (!in_flight_reg[core_tag_reg[core]]) answers_kept = 1'b0;
        for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
          if (dut.entry_valid_reg[entry] && dut.queue_tag_reg[entry] == core_tag_reg[core]) begin
            answers_kept = 1'b0;
          end
        end
        if (dut.out_valid_reg && m_creq_tag == core_tag_reg[core]) answers_kept = 1'b0;
      end
    end
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (dut.older_reg[entry][entry]) ages_kept = 1'b0;
      if (dut.entry_valid_reg[entry]) begin
        entries_held = entries_held + 4'd1;
        if (!in_flight_reg[dut.queue_tag_reg[entry]]) ages_kept = 1'b0;
        for (track = 0; track < 2; track = track + 1) begin
          track_tag = track == 0 ? first_tag : second_tag;
          track_state = track == 0 ? first_state_reg : second_state_reg;
          track_engine = track == 0 ? first_engine_reg : second_engine_reg;
          track_buffer = track == 0 ? first_buffer_reg : second_buffer_reg;
          if (dut.queue_tag_reg[entry] == track_tag) begin
            case (track_state)
              CORE_WAIT:
              if (dut.entry_bf_reg[entry] || dut.entry_parked_reg[entry]) class_kept = 1'b0;
              ENGINE_WAIT:
              if (!dut.entry_bf_reg[entry] || dut.entry_converged_reg[entry] ||
                    dut.entry_released_reg[entry] ||
                    dut.entry_parked_reg[entry] != (dut.bf_out_valid_reg && m_breq_tag == track_tag) ||
                    (dut.entry_parked_reg[entry] &&
                     dut.entry_engine_reg[entry] != dut.bf_out_engine_reg)) begin
                class_kept = 1'b0;
              end
              ENGINE_RUN:
              if (!dut.entry_bf_reg[entry] || !dut.entry_parked_reg[entry] ||
                    dut.entry_converged_reg[entry] || dut.entry_released_reg[entry] ||
                    dut.entry_engine_reg[entry] != track_engine) begin
                class_kept = 1'b0;
              end
              CONVERGED:
              if (!dut.entry_bf_reg[entry] || !dut.entry_parked_reg[entry] ||
                    !dut.entry_converged_reg[entry] ||
                    dut.entry_released_reg[entry] != (dut.release_valid_reg && m_brel_tag == track_tag) ||
                    dut.entry_engine_reg[entry] != track_engine ||
                    dut.entry_buffer_reg[entry] != track_buffer) begin
                class_kept = 1'b0;
              end
              CHECKING:
              if (!dut.entry_bf_reg[entry] || !dut.entry_parked_reg[entry] ||
                    !dut.entry_converged_reg[entry] || !dut.entry_released_reg[entry]) begin
                class_kept = 1'b0;
              end
              default: class_kept = 1'b0;
            endcase
          end
        end
        if (dut.queue_tag_reg[entry] == first_tag) begin
          first_held = first_held + 4'd1;
          if (dut.queue_member_reg[entry] != first_member_reg ||
              dut.queue_slot_reg[entry] != first_slot_reg ||
              dut.queue_soft_reg[entry] != first_soft_reg ||
              dut.queue_set_reg[entry] != first_set_reg ||
              dut.queue_fmt_reg[entry] != first_fmt_reg ||
              dut.queue_llr_reg[entry] != first_llr_reg || {
                dut.queue_max_iter_reg[entry], dut.queue_stall_reg[entry], dut.queue_offset_reg[entry]
              } != first_core_settings_reg || {
                dut.queue_bf_iter_reg[entry],
                dut.queue_threshold_w4_reg[entry],
                dut.queue_threshold_w3_reg[entry],
                dut.queue_threshold_w2_reg[entry]
              } != first_bf_settings_reg) begin
            fields_kept = 1'b0;
          end
        end
        if (dut.queue_tag_reg[entry] == second_tag) begin
          second_held = second_held + 4'd1;
          if (dut.queue_member_reg[entry] != second_member_reg) class_kept = 1'b0;
        end
        if (dut.queue_slot_reg[entry] == slot_pick) slot_held = slot_held + 4'd1;
        for (other = 0; other < QUEUE_DEPTH; other = other + 1) begin
          if (other != entry && dut.entry_valid_reg[other]) begin
            if (dut.queue_tag_reg[other] == dut.queue_tag_reg[entry]) ages_kept = 1'b0;
            if (dut.older_reg[entry][other] == dut.older_reg[other][entry]) ages_kept = 1'b0;
            for (third = 0; third < QUEUE_DEPTH; third = third + 1) begin
              if (dut.entry_valid_reg[third] && dut.older_reg[entry][other] &&
                  dut.older_reg[other][third] && !dut.older_reg[entry][third]) begin
                ages_kept = 1'b0;
              end
            end
            if (dut.queue_tag_reg[entry] == second_tag && dut.queue_tag_reg[other] == first_tag
                && dut.older_reg[entry][other] != first_older_reg) begin
              order_kept = 1'b0;
            end
          end
        end
      end else begin
        if (dut.entry_parked_reg[entry] || dut.entry_converged_reg[entry] ||
            dut.entry_released_reg[entry]) begin
          entry_clean = 1'b0;
        end
      end
    end
    if (dut.out_valid_reg && m_creq_tag == first_tag) begin
      first_held = first_held + 4'd1;
      if (first_state_reg != CORE_WAIT || m_creq_slot != first_slot_reg ||
          m_creq_soft != first_soft_reg || m_creq_set != first_set_reg ||
          m_creq_fmt != first_fmt_reg ||
          m_creq_llr != first_llr_reg ||
          {m_creq_max_iter, m_creq_stall_iters, m_creq_offset} != first_core_settings_reg) begin
        fields_kept = 1'b0;
      end
    end
    if (dut.bf_out_valid_reg && m_breq_tag == first_tag) begin
      if (first_state_reg != ENGINE_WAIT || m_breq_slot != first_slot_reg ||
          m_breq_fmt != first_fmt_reg || {
            m_breq_max_iter, m_breq_threshold_w4, m_breq_threshold_w3, m_breq_threshold_w2
          } != first_bf_settings_reg) begin
        fields_kept = 1'b0;
      end
    end
    if (dut.release_valid_reg && m_brel_tag == first_tag) begin
      if (first_state_reg != CONVERGED || m_brel_slot != first_slot_reg ||
          m_brel_engine != first_engine_reg || m_brel_buffer != first_buffer_reg ||
          m_brel_fmt != first_fmt_reg) begin
        fields_kept = 1'b0;
      end
    end
    if (dut.out_valid_reg && m_creq_tag == second_tag) second_held = second_held + 4'd1;
    for (track = 0; track < 2; track = track + 1) begin
      track_tag = track == 0 ? first_tag : second_tag;
      track_state = track == 0 ? first_state_reg : second_state_reg;
      track_engine = track == 0 ? first_engine_reg : second_engine_reg;
      if (dut.out_valid_reg && m_creq_tag == track_tag && track_state != CORE_WAIT) begin
        class_kept = 1'b0;
      end
      if (dut.bf_out_valid_reg && m_breq_tag == track_tag && track_state != ENGINE_WAIT) begin
        class_kept = 1'b0;
      end
      if (dut.release_valid_reg && m_brel_tag == track_tag && track_state != CONVERGED) begin
        class_kept = 1'b0;
      end
      if (checking_reg[track_tag] != (track_state == CHECKING)) class_kept = 1'b0;
      if (verdict_valid_reg && verdict_tag_reg == track_tag && track_state != CHECKING) begin
        class_kept = 1'b0;
      end
      track_in_core = 1'b0;
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (busy_reg[core] && core_tag_reg[core] == track_tag) begin
          track_in_core = 1'b1;
          if (track_state != IDLE) class_kept = 1'b0;
        end
      end
      if (in_flight_reg[track_tag] != (track_state != IDLE || track_in_core)) class_kept = 1'b0;
      for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
        if (((engine_busy_reg[engine] && engine_tag_reg[engine] == track_tag) ||
             (result_valid_reg[engine] && result_tag_reg[engine] == track_tag)) &&
            (track_state != ENGINE_RUN || track_engine != engine[`PLS_BF_ENGINE_W-1:0])) begin
          class_kept = 1'b0;
        end
      end
    end
    if (dut.out_valid_reg && m_creq_slot == slot_pick) slot_held = slot_held + 4'd1;
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (busy_reg[core] && core_slot_reg[core] == slot_pick) slot_held = slot_held + 4'd1;
    end
  end

  // PROPERTIES
  // Nothing lost or duplicated, and one decoder at a time: the tracked request is held exactly
  // once while it is in dispatch, in an entry whose class matches its state, with the fields
  // and settings of its handshake. A core gets it only while it waits for a core, an engine
  // only while it is eligible and waits for one, and the release checker only after the
  // engine converged. A passing verdict ends it.
`ifdef PROVE_QUEUE
  a_count :
  assert property (@(posedge clk) !rst_n || (dut.count_reg == entries_held));

  a_ages :
  assert property (@(posedge clk) !rst_n || (ages_kept && entry_clean && answers_kept));

  a_out_core :
  assert property (@(posedge clk) !(rst_n && dut.out_valid_reg) || dut.out_core_reg < NUM_CORES);

  a_bf_out_engine :
  assert property (@(posedge clk)
      !(rst_n && dut.bf_out_valid_reg) || dut.bf_out_engine_reg < BF_ENGINES);

  a_held_once :
  assert property (@(posedge clk) !rst_n || first_held == {3'd0, first_state_reg != IDLE});

  a_class_kept :
  assert property (@(posedge clk) !rst_n || class_kept);

  a_fields_kept :
  assert property (@(posedge clk) !rst_n || fields_kept);

  a_give_waiting :
  assert property (@(posedge clk) !(rst_n && give_first) || first_state_reg == CORE_WAIT);

  a_engine_give_waiting :
  assert property (@(posedge clk) !(rst_n && engine_give_first) || first_state_reg == ENGINE_WAIT);

  a_release_converged :
  assert property (@(posedge clk)
      !(rst_n && release_give && m_brel_tag == first_tag) || first_state_reg == CONVERGED);

  a_fallback_count :
  assert property (@(posedge clk) !rst_n || bf_fallback_inc == fallbacks);
`endif

  // Arrival order within each kind, members ahead of jobs, a fallback ahead of every later
  // arrival, and the oldest eligible request first to an engine
`ifdef PROVE_ORDER
  a_count :
  assert property (@(posedge clk) !rst_n || (dut.count_reg == entries_held));

  a_ages :
  assert property (@(posedge clk) !rst_n || (ages_kept && entry_clean && answers_kept));

  a_held_once :
  assert property (@(posedge clk) !rst_n || first_held == {3'd0, first_state_reg != IDLE});

  a_second_held_once :
  assert property (@(posedge clk) !rst_n || second_held == {3'd0, second_state_reg != IDLE});

  a_class_kept :
  assert property (@(posedge clk) !rst_n || class_kept);

  a_fields_kept :
  assert property (@(posedge clk) !rst_n || fields_kept);

  a_older_both_held :
  assert property (@(posedge clk)
      !(rst_n && first_older_reg) || (first_state_reg != IDLE && second_state_reg != IDLE));

  a_queue_order :
  assert property (@(posedge clk) !rst_n || order_kept);

  a_order :
  assert property (@(posedge clk)
      !(rst_n && load_second && first_state_last_reg == CORE_WAIT && first_older_last_reg)
      || (second_member_reg && !first_member_reg));

  // A job request that a member passed goes ahead of the next member.
  a_reserved_members_first :
  assert property (@(posedge clk)
      !(rst_n && load_second && m_creq_valid[RESERVED_CORE] && first_state_last_reg == CORE_WAIT
      && first_member_reg && !passed_wait_last_reg) || second_member_reg);

  a_engine_order :
  assert property (@(posedge clk)
      !(rst_n && engine_load_second && first_state_last_reg == ENGINE_WAIT
      && first_older_last_reg));
`endif

  // A free core or engine takes a waiting request in the next cycle.
`ifdef PROVE_PROGRESS
  a_count :
  assert property (@(posedge clk) !rst_n || (dut.count_reg == entries_held));

  a_ages :
  assert property (@(posedge clk) !rst_n || (ages_kept && entry_clean && answers_kept));

  a_out_core :
  assert property (@(posedge clk) !(rst_n && dut.out_valid_reg) || dut.out_core_reg < NUM_CORES);

  a_held_once :
  assert property (@(posedge clk) !rst_n || first_held == {3'd0, first_state_reg != IDLE});

  a_class_kept :
  assert property (@(posedge clk) !rst_n || class_kept);

  a_fields_kept :
  assert property (@(posedge clk) !rst_n || fields_kept);

  a_issue_progress :
  assert property (@(posedge clk) !(rst_n && waiting_free_reg) || (|m_creq_valid));

  a_engine_progress :
  assert property (@(posedge clk) !(rst_n && engine_waiting_free_reg) || (|m_breq_valid));
`endif

  // One core per slot
`ifdef PROVE_SLOT
  a_count :
  assert property (@(posedge clk) !rst_n || (dut.count_reg == entries_held));

  a_ages :
  assert property (@(posedge clk) !rst_n || (ages_kept && entry_clean && answers_kept));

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
