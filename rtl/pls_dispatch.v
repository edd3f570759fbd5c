// Decode request queue, core and bit-flipping engine assignment, and collection of core results.

`include "pls_defs.vh"

module pls_dispatch #(
    parameter integer NUM_CORES   = 4,
    parameter integer BF_ENGINES  = 2,
    parameter integer QUEUE_DEPTH = 8   // the proof runs a smaller queue
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION, sampled at the decode request handshake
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

    // DECODE REQUESTS
    input  wire                     s_dec_valid,
    output wire                     s_dec_ready,
    input  wire [   `PLS_TAG_W-1:0] s_dec_tag,
    input  wire [  `PLS_SLOT_W-1:0] s_dec_slot,
    input  wire                     s_dec_soft,
    input  wire                     s_dec_set,
    input  wire [ `PLS_CLASS_W-1:0] s_dec_rclass,
    input  wire                     s_dec_member,
    input  wire [`PLS_WEIGHT_W-1:0] s_dec_weight,
    input  wire                     s_dec_fmt,

    // CORE REQUESTS
    output wire [        NUM_CORES-1:0] m_creq_valid,
    input  wire [        NUM_CORES-1:0] m_creq_ready,
    output reg  [       `PLS_TAG_W-1:0] m_creq_tag,
    output reg  [      `PLS_SLOT_W-1:0] m_creq_slot,
    output reg                          m_creq_soft,
    output reg                          m_creq_set,
    output reg  [ `PLS_LLR_TABLE_W-1:0] m_creq_llr,
    output reg  [      `PLS_ITER_W-1:0] m_creq_max_iter,
    output reg  [     `PLS_STALL_W-1:0] m_creq_stall_iters,
    output reg  [`PLS_DEC_OFFSET_W-1:0] m_creq_offset,
    output reg                          m_creq_fmt,

    // CORE RESULTS
    input  wire [                  NUM_CORES-1:0] s_cdone_valid,
    output wire [                  NUM_CORES-1:0] s_cdone_ready,
    input  wire [       `PLS_TAG_W*NUM_CORES-1:0] s_cdone_tag,
    input  wire [                  NUM_CORES-1:0] s_cdone_half,
    input  wire [    `PLS_REASON_W*NUM_CORES-1:0] s_cdone_reason,
    input  wire [`PLS_LAYERS_RUN_W*NUM_CORES-1:0] s_cdone_layers,

    // DECODE RESULTS
    output wire                         m_dd_valid,
    input  wire                         m_dd_ready,
    output reg  [       `PLS_TAG_W-1:0] m_dd_tag,
    output reg  [      `PLS_CORE_W-1:0] m_dd_core,
    output reg                          m_dd_half,
    output reg  [    `PLS_REASON_W-1:0] m_dd_reason,
    output reg  [`PLS_LAYERS_RUN_W-1:0] m_dd_layers,

    // BF REQUESTS
    output wire [         BF_ENGINES-1:0] m_breq_valid,
    input  wire [         BF_ENGINES-1:0] m_breq_ready,
    output reg  [         `PLS_TAG_W-1:0] m_breq_tag,
    output reg  [        `PLS_SLOT_W-1:0] m_breq_slot,
    output reg  [     `PLS_BF_ITER_W-1:0] m_breq_max_iter,
    output reg  [`PLS_BF_THRESHOLD_W-1:0] m_breq_threshold_w4,
    output reg  [`PLS_BF_THRESHOLD_W-1:0] m_breq_threshold_w3,
    output reg  [`PLS_BF_THRESHOLD_W-1:0] m_breq_threshold_w2,
    output reg                            m_breq_fmt,

    // BF RESULTS, pulses
    input wire [              BF_ENGINES-1:0] s_bres_valid,
    input wire [   `PLS_TAG_W*BF_ENGINES-1:0] s_bres_tag,
    input wire [              BF_ENGINES-1:0] s_bres_converged,
    input wire [`PLS_BF_BUF_W*BF_ENGINES-1:0] s_bres_buffer,

    // BF RELEASE REQUESTS
    output wire                        m_brel_valid,
    input  wire                        m_brel_ready,
    output reg  [      `PLS_TAG_W-1:0] m_brel_tag,
    output reg  [     `PLS_SLOT_W-1:0] m_brel_slot,
    output reg  [`PLS_BF_ENGINE_W-1:0] m_brel_engine,
    output reg  [   `PLS_BF_BUF_W-1:0] m_brel_buffer,
    output reg                         m_brel_fmt,

    // BF CHECK VERDICTS, pulses
    input wire                  s_bver_valid,
    input wire [`PLS_TAG_W-1:0] s_bver_tag,
    input wire                  s_bver_pass,

    // COUNTS
    output wire       bf_decode_inc,
    output wire [1:0] bf_fallback_inc,

    // OBSERVATION
    output wire bf_waiting
);

  localparam integer COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer INDEX_W = $clog2(QUEUE_DEPTH);
  localparam integer RESERVED_CORE = NUM_CORES - 1;

  // REQUEST QUEUE
  // Entries do not move. Arrival order is kept in an age matrix: bit j of older_reg[i] is set
  // when entry j was already waiting as entry i arrived. A request parked at a BF engine keeps
  // its entry and its age, so a fallback is served ahead of every later arrival.
  reg [QUEUE_DEPTH-1:0] entry_valid_reg;
  reg [QUEUE_DEPTH-1:0] entry_bf_reg;  // waits for or runs on a BF engine
  reg [QUEUE_DEPTH-1:0] entry_parked_reg;  // given to a BF engine
  reg [QUEUE_DEPTH-1:0] entry_converged_reg;  // engine converged, check to come
  reg [QUEUE_DEPTH-1:0] entry_released_reg;  // BF release request chosen
  reg [QUEUE_DEPTH-1:0] entry_passed_reg;  // a member took the reserved core past it
  reg [QUEUE_DEPTH-1:0] older_reg[0:QUEUE_DEPTH-1];
  reg [`PLS_BF_ENGINE_W-1:0] entry_engine_reg[0:QUEUE_DEPTH-1];
  reg [`PLS_BF_BUF_W-1:0] entry_buffer_reg[0:QUEUE_DEPTH-1];
  reg [COUNT_W-1:0] count_reg;

  // Request fields and the settings sampled with them
  reg [`PLS_TAG_W-1:0] queue_tag_reg[0:QUEUE_DEPTH-1];
  reg [`PLS_SLOT_W-1:0] queue_slot_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_soft_reg;
  reg [QUEUE_DEPTH-1:0] queue_set_reg;
  reg [QUEUE_DEPTH-1:0] queue_member_reg;
  reg [QUEUE_DEPTH-1:0] queue_fmt_reg;
  reg [`PLS_LLR_TABLE_W-1:0] queue_llr_reg[0:QUEUE_DEPTH-1];
  reg [`PLS_ITER_W-1:0] queue_max_iter_reg[0:QUEUE_DEPTH-1];
  reg [`PLS_STALL_W-1:0] queue_stall_reg[0:QUEUE_DEPTH-1];
  reg [`PLS_DEC_OFFSET_W-1:0] queue_offset_reg[0:QUEUE_DEPTH-1];
  reg [`PLS_BF_ITER_W-1:0] queue_bf_iter_reg[0:QUEUE_DEPTH-1];
  reg [`PLS_BF_THRESHOLD_W-1:0] queue_threshold_w4_reg[0:QUEUE_DEPTH-1];
  reg [`PLS_BF_THRESHOLD_W-1:0] queue_threshold_w3_reg[0:QUEUE_DEPTH-1];
  reg [`PLS_BF_THRESHOLD_W-1:0] queue_threshold_w2_reg[0:QUEUE_DEPTH-1];

  reg out_valid_reg;
  reg [`PLS_CORE_W-1:0] out_core_reg;
  reg [NUM_CORES-1:0] ready_reg;  // core readies of the previous cycle
  reg [NUM_CORES-1:0] granted_last_reg;  // cores that took a request last cycle
  reg [NUM_CORES-1:0] granted_prev_reg;  // and the cycle before

  reg bf_out_valid_reg;
  reg [`PLS_BF_ENGINE_W-1:0] bf_out_engine_reg;
  reg [BF_ENGINES-1:0] bf_ready_reg;
  reg [BF_ENGINES-1:0] bf_granted_last_reg;
  reg [BF_ENGINES-1:0] bf_granted_prev_reg;

  reg release_valid_reg;

  // Engine results and verdicts, registered on arrival
  reg [BF_ENGINES-1:0] result_valid_reg;
  reg [`PLS_TAG_W-1:0] result_tag_reg[0:BF_ENGINES-1];
  reg [BF_ENGINES-1:0] result_converged_reg;
  reg [`PLS_BF_BUF_W-1:0] result_buffer_reg[0:BF_ENGINES-1];
  reg verdict_valid_reg;
  reg [`PLS_TAG_W-1:0] verdict_tag_reg;
  reg verdict_pass_reg;

  wire dec_take;
  wire out_take;
  wire [NUM_CORES-1:0] out_take_vec;
  wire can_issue;
  wire [NUM_CORES-1:0] free_core;
  wire [BF_ENGINES-1:0] bf_take_vec;
  wire [BF_ENGINES-1:0] free_engine;

  assign s_dec_ready = rst_n && (count_reg != QUEUE_DEPTH[COUNT_W-1:0]);
  assign dec_take = s_dec_valid && (count_reg != QUEUE_DEPTH[COUNT_W-1:0]);

  genvar core_index;
  generate
    for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin : g_creq
      assign m_creq_valid[core_index] = rst_n && out_valid_reg &&
          (out_core_reg == core_index[`PLS_CORE_W-1:0]);
      assign out_take_vec[core_index] = out_valid_reg &&
          (out_core_reg == core_index[`PLS_CORE_W-1:0]) && m_creq_ready[core_index];
    end
  endgenerate

  genvar engine_index;
  generate
    for (
        engine_index = 0; engine_index < BF_ENGINES; engine_index = engine_index + 1
    ) begin : g_breq
      assign m_breq_valid[engine_index] = rst_n && bf_out_valid_reg &&
          (bf_out_engine_reg == engine_index[`PLS_BF_ENGINE_W-1:0]);
      assign bf_take_vec[engine_index] = bf_out_valid_reg &&
          (bf_out_engine_reg == engine_index[`PLS_BF_ENGINE_W-1:0]) && m_breq_ready[engine_index];
    end
  endgenerate

  assign out_take = |out_take_vec;
  // Choose only while the output stage is empty (one request every two cycles at most). This
  // keeps the core ready inputs out of the queue logic.
  assign can_issue = !out_valid_reg;

  // The choice uses last cycle's readies. A core may still show ready in the cycle after its
  // handshake, and the core is left out for the two cycles that can see that stale ready. The
  // engines are chosen the same way.
  assign free_core = ready_reg & ~granted_last_reg & ~granted_prev_reg;
  assign free_engine = bf_ready_reg & ~bf_granted_last_reg & ~bf_granted_prev_reg;

  // OLDEST ENTRY OF EACH KIND
  wire [QUEUE_DEPTH-1:0] core_wait;
  wire [QUEUE_DEPTH-1:0] member_wait;
  wire [QUEUE_DEPTH-1:0] bf_wait;
  wire [QUEUE_DEPTH-1:0] release_wait;
  wire [QUEUE_DEPTH-1:0] head_pick;
  wire [QUEUE_DEPTH-1:0] member_pick;
  wire [QUEUE_DEPTH-1:0] bf_pick;
  wire [QUEUE_DEPTH-1:0] release_pick;

  assign core_wait = entry_valid_reg & ~entry_bf_reg;
  assign member_wait = core_wait & queue_member_reg;
  assign bf_wait = entry_valid_reg & entry_bf_reg & ~entry_parked_reg;
  assign release_wait = entry_valid_reg & entry_converged_reg & ~entry_released_reg;

  genvar entry_index;
  generate
    for (entry_index = 0; entry_index < QUEUE_DEPTH; entry_index = entry_index + 1) begin : g_age
      assign head_pick[entry_index] = core_wait[entry_index] &&
          !(|(core_wait & older_reg[entry_index]));
      assign member_pick[entry_index] = member_wait[entry_index] &&
          !(|(member_wait & older_reg[entry_index]));
      assign bf_pick[entry_index] = bf_wait[entry_index] && !(|(bf_wait & older_reg[entry_index]));
      assign release_pick[entry_index] = release_wait[entry_index] &&
          !(|(release_wait & older_reg[entry_index]));
    end
  endgenerate

  // CHOICE OF CORE
  reg                       low_found;
  reg     [`PLS_CORE_W-1:0] low_core;
  wire                      take_member;
  wire                      pick_valid;
  wire    [`PLS_CORE_W-1:0] pick_core;
  wire    [QUEUE_DEPTH-1:0] core_pick;
  integer                   core;

  always @(*) begin
    low_found = 1'b0;
    low_core  = {`PLS_CORE_W{1'b0}};
    for (core = NUM_CORES - 1; core >= 0; core = core - 1) begin
      if (free_core[core]) begin
        low_found = 1'b1;
        low_core  = core[`PLS_CORE_W-1:0];
      end
    end
  end

  // A job request that a member has passed is served before the next member, so no job
  // request is passed twice.
  wire                      passed_wait;
  reg     [QUEUE_DEPTH-1:0] member_older;
  integer                   member_entry;

  always @(*) begin
    member_older = {QUEUE_DEPTH{1'b0}};
    for (member_entry = 0; member_entry < QUEUE_DEPTH; member_entry = member_entry + 1) begin
      if (member_pick[member_entry]) member_older = member_older | older_reg[member_entry];
    end
  end

  assign passed_wait = |(core_wait & ~queue_member_reg & entry_passed_reg);
  assign take_member = (|member_wait) && free_core[RESERVED_CORE] && !passed_wait;
  assign pick_valid  = take_member || ((|core_wait) && low_found);
  assign pick_core   = take_member ? RESERVED_CORE[`PLS_CORE_W-1:0] : low_core;
  assign core_pick   = take_member ? member_pick : head_pick;

  wire issue;
  assign issue = can_issue && pick_valid;

  // CHOICE OF ENGINE
  reg                            engine_found;
  reg     [`PLS_BF_ENGINE_W-1:0] low_engine;
  wire                           bf_issue;
  integer                        engine;

  always @(*) begin
    engine_found = 1'b0;
    low_engine   = {`PLS_BF_ENGINE_W{1'b0}};
    for (engine = BF_ENGINES - 1; engine >= 0; engine = engine - 1) begin
      if (free_engine[engine]) begin
        engine_found = 1'b1;
        low_engine   = engine[`PLS_BF_ENGINE_W-1:0];
      end
    end
  end

  assign bf_issue = !bf_out_valid_reg && (|bf_wait) && engine_found;

  // One BF release request at a time, chosen while the output register is empty
  wire release_issue;
  assign release_issue = !release_valid_reg && (|release_wait);

  // ENGINE RESULTS AND VERDICTS
  // Tags are unique in the queue, so each result or verdict names at most one entry.
  reg     [  QUEUE_DEPTH-1:0] converged_hit;
  reg     [  QUEUE_DEPTH-1:0] stopped_hit;  // not converged
  reg     [  QUEUE_DEPTH-1:0] pass_hit;
  reg     [  QUEUE_DEPTH-1:0] fail_hit;
  reg     [`PLS_BF_BUF_W-1:0] hit_buffer                    [0:QUEUE_DEPTH-1];
  reg     [   BF_ENGINES-1:0] stopped_found;
  reg                         fail_found;
  reg                         pass_found;
  reg                         result_hit;
  integer                     entry;
  integer                     port;

  always @(*) begin
    stopped_found = {BF_ENGINES{1'b0}};
    fail_found = 1'b0;
    pass_found = 1'b0;
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      converged_hit[entry] = 1'b0;
      stopped_hit[entry] = 1'b0;
      hit_buffer[entry] = {`PLS_BF_BUF_W{1'b0}};
      for (port = 0; port < BF_ENGINES; port = port + 1) begin
        result_hit = result_valid_reg[port] && entry_parked_reg[entry] &&
            !entry_converged_reg[entry] &&
            entry_engine_reg[entry] == port[`PLS_BF_ENGINE_W-1:0] &&
            queue_tag_reg[entry] == result_tag_reg[port];
        if (result_hit && result_converged_reg[port]) converged_hit[entry] = 1'b1;
        if (result_hit && !result_converged_reg[port]) begin
          stopped_hit[entry]  = 1'b1;
          stopped_found[port] = 1'b1;
        end
        hit_buffer[entry] = hit_buffer[entry] |
            ({`PLS_BF_BUF_W{result_hit}} & result_buffer_reg[port]);
      end
      pass_hit[entry] = verdict_valid_reg && verdict_pass_reg && entry_released_reg[entry] &&
          queue_tag_reg[entry] == verdict_tag_reg;
      fail_hit[entry] = verdict_valid_reg && !verdict_pass_reg && entry_released_reg[entry] &&
          queue_tag_reg[entry] == verdict_tag_reg;
      if (fail_hit[entry]) fail_found = 1'b1;
      if (pass_hit[entry]) pass_found = 1'b1;
    end
  end

  // COUNTS
  reg [1:0] fallbacks;
  always @(*) begin
    fallbacks = {1'b0, fail_found};
    for (port = 0; port < BF_ENGINES; port = port + 1) begin
      fallbacks = fallbacks + {1'b0, stopped_found[port]};
    end
  end

  // A decode is counted in the cycle after the engine takes it, so that the engine's ready never
  // reaches the counter in the register file.
  assign bf_decode_inc = |bf_granted_last_reg;
  assign bf_fallback_inc = fallbacks;
  assign bf_waiting = |bf_wait;

  // QUEUE UPDATE
  // A new request takes the lowest free entry. Up to two entries leave in one cycle: one to a
  // core and one whose BF result passed its check.
  reg     [    INDEX_W-1:0] free_index;
  reg     [QUEUE_DEPTH-1:0] free_entry;
  reg     [QUEUE_DEPTH-1:0] insert;
  wire    [QUEUE_DEPTH-1:0] leave;
  wire    [QUEUE_DEPTH-1:0] fallback;
  reg     [    COUNT_W-1:0] count_after_issue;
  integer                   slot;

  always @(*) begin
    free_index = {INDEX_W{1'b0}};
    for (slot = QUEUE_DEPTH - 1; slot >= 0; slot = slot - 1) begin
      if (!entry_valid_reg[slot]) free_index = slot[INDEX_W-1:0];
    end
    free_entry = {QUEUE_DEPTH{1'b0}};
    free_entry[free_index] = !entry_valid_reg[free_index];
    insert = free_entry & {QUEUE_DEPTH{dec_take}};
    count_after_issue = count_reg - {{(COUNT_W - 1) {1'b0}}, issue} -
        {{(COUNT_W - 1) {1'b0}}, pass_found};
  end

  assign leave = ({QUEUE_DEPTH{issue}} & core_pick) | pass_hit;
  assign fallback = stopped_hit | fail_hit;

  // Settings of the request at the handshake
  wire eligible;
  wire [`PLS_WEIGHT_W-1:0] weight_limit;
  wire [`PLS_LLR_TABLE_W-1:0] class_llr;

  // The limit counts checks of a 4 KiB codeword, so a 2 KiB one is held to half of it.
  assign weight_limit = s_dec_fmt ? {1'b0, cfg_bf_weight_limit[`PLS_WEIGHT_W-1:1]} :
      cfg_bf_weight_limit;
  assign eligible = !s_dec_soft && !s_dec_member && cfg_bf_enable && (s_dec_weight <= weight_limit);
  assign class_llr = cfg_llr_tables[s_dec_rclass*`PLS_LLR_TABLE_W+:`PLS_LLR_TABLE_W];

  always @(posedge clk) begin
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      if (free_entry[slot]) begin
        queue_tag_reg[slot] <= s_dec_tag;
        queue_slot_reg[slot] <= s_dec_slot;
        queue_soft_reg[slot] <= s_dec_soft;
        queue_set_reg[slot] <= s_dec_set;
        queue_member_reg[slot] <= s_dec_member;
        queue_fmt_reg[slot] <= s_dec_fmt;
        queue_llr_reg[slot] <= class_llr;
        queue_max_iter_reg[slot] <= cfg_max_iter;
        queue_stall_reg[slot] <= cfg_stall_iters;
        queue_offset_reg[slot] <= cfg_offset;
        queue_bf_iter_reg[slot] <= cfg_bf_max_iter;
        queue_threshold_w4_reg[slot] <= cfg_bf_threshold_w4;
        queue_threshold_w3_reg[slot] <= cfg_bf_threshold_w3;
        queue_threshold_w2_reg[slot] <= cfg_bf_threshold_w2;
      end
      if (bf_issue && bf_pick[slot]) entry_engine_reg[slot] <= low_engine;
      if (converged_hit[slot]) entry_buffer_reg[slot] <= hit_buffer[slot];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      entry_valid_reg <= {QUEUE_DEPTH{1'b0}};
      entry_bf_reg <= {QUEUE_DEPTH{1'b0}};
      entry_parked_reg <= {QUEUE_DEPTH{1'b0}};
      entry_converged_reg <= {QUEUE_DEPTH{1'b0}};
      entry_released_reg <= {QUEUE_DEPTH{1'b0}};
      entry_passed_reg <= {QUEUE_DEPTH{1'b0}};
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        older_reg[slot] <= {QUEUE_DEPTH{1'b0}};
      end
    end else begin
      count_reg <= count_after_issue + {{(COUNT_W - 1) {1'b0}}, dec_take};
      entry_valid_reg <= (entry_valid_reg & ~leave) | insert;
      // An entry chosen for a core is core class with none of the engine bits set, so only a
      // passing verdict has to clear them.
      entry_bf_reg <= (entry_bf_reg & ~fallback & ~pass_hit & ~insert) |
          (insert & {QUEUE_DEPTH{eligible}});
      entry_parked_reg <= (entry_parked_reg & ~fallback & ~pass_hit) |
          ({QUEUE_DEPTH{bf_issue}} & bf_pick);
      entry_converged_reg <= (entry_converged_reg & ~fail_hit & ~pass_hit) | converged_hit;
      entry_released_reg <= (entry_released_reg & ~fail_hit & ~pass_hit) |
          ({QUEUE_DEPTH{release_issue}} & release_pick);
      entry_passed_reg <= (entry_passed_reg & ~leave & ~insert) |
          ({QUEUE_DEPTH{issue && take_member}} & core_wait & ~queue_member_reg & member_older);
      // The free entry's row and column are written whether a request arrives or not, which
      // keeps s_dec_valid off the 64 age bits. A free entry's age is never read.
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        if (free_entry[slot]) begin
          older_reg[slot] <= entry_valid_reg;
        end else begin
          older_reg[slot] <= older_reg[slot] & ~free_entry;
        end
      end
    end
  end

  // OUTPUT STAGES
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_core_reg <= {`PLS_CORE_W{1'b0}};
      ready_reg <= {NUM_CORES{1'b0}};
      granted_last_reg <= {NUM_CORES{1'b0}};
      granted_prev_reg <= {NUM_CORES{1'b0}};
      bf_out_valid_reg <= 1'b0;
      bf_out_engine_reg <= {`PLS_BF_ENGINE_W{1'b0}};
      bf_ready_reg <= {BF_ENGINES{1'b0}};
      bf_granted_last_reg <= {BF_ENGINES{1'b0}};
      bf_granted_prev_reg <= {BF_ENGINES{1'b0}};
      release_valid_reg <= 1'b0;
      result_valid_reg <= {BF_ENGINES{1'b0}};
      verdict_valid_reg <= 1'b0;
    end else begin
      ready_reg <= m_creq_ready;
      granted_last_reg <= out_take_vec;
      granted_prev_reg <= granted_last_reg;
      if (issue) begin
        out_valid_reg <= 1'b1;
        out_core_reg  <= pick_core;
      end else if (out_take) begin
        out_valid_reg <= 1'b0;
      end

      bf_ready_reg <= m_breq_ready;
      bf_granted_last_reg <= bf_take_vec;
      bf_granted_prev_reg <= bf_granted_last_reg;
      if (bf_issue) begin
        bf_out_valid_reg  <= 1'b1;
        bf_out_engine_reg <= low_engine;
      end else if (|bf_take_vec) begin
        bf_out_valid_reg <= 1'b0;
      end

      if (release_issue) begin
        release_valid_reg <= 1'b1;
      end else if (m_brel_ready) begin
        release_valid_reg <= 1'b0;
      end

      result_valid_reg  <= s_bres_valid;
      verdict_valid_reg <= s_bver_valid;
    end
  end

  // Results and verdicts
  always @(posedge clk) begin
    for (port = 0; port < BF_ENGINES; port = port + 1) begin
      result_tag_reg[port] <= s_bres_tag[port*`PLS_TAG_W+:`PLS_TAG_W];
      result_buffer_reg[port] <= s_bres_buffer[port*`PLS_BF_BUF_W+:`PLS_BF_BUF_W];
    end
    result_converged_reg <= s_bres_converged;
    verdict_tag_reg <= s_bver_tag;
    verdict_pass_reg <= s_bver_pass;
  end

  assign m_brel_valid = rst_n && release_valid_reg;

  // REQUEST PAYLOADS
  reg [`PLS_TAG_W-1:0] core_tag;
  reg [`PLS_SLOT_W-1:0] core_slot;
  reg core_soft;
  reg core_set;
  reg [`PLS_LLR_TABLE_W-1:0] core_llr;
  reg [`PLS_ITER_W-1:0] core_max_iter;
  reg [`PLS_STALL_W-1:0] core_stall;
  reg [`PLS_DEC_OFFSET_W-1:0] core_offset;
  reg core_fmt;
  reg [`PLS_TAG_W-1:0] bf_tag;
  reg [`PLS_SLOT_W-1:0] bf_slot;
  reg [`PLS_BF_ITER_W-1:0] bf_max_iter;
  reg [`PLS_BF_THRESHOLD_W-1:0] bf_threshold_w4;
  reg [`PLS_BF_THRESHOLD_W-1:0] bf_threshold_w3;
  reg [`PLS_BF_THRESHOLD_W-1:0] bf_threshold_w2;
  reg bf_fmt;
  reg [`PLS_TAG_W-1:0] release_tag;
  reg [`PLS_SLOT_W-1:0] release_slot;
  reg [`PLS_BF_ENGINE_W-1:0] release_engine;
  reg [`PLS_BF_BUF_W-1:0] release_buffer;
  reg release_fmt;

  always @(*) begin
    core_tag = {`PLS_TAG_W{1'b0}};
    core_slot = {`PLS_SLOT_W{1'b0}};
    core_soft = 1'b0;
    core_set = 1'b0;
    core_llr = {`PLS_LLR_TABLE_W{1'b0}};
    core_max_iter = {`PLS_ITER_W{1'b0}};
    core_stall = {`PLS_STALL_W{1'b0}};
    core_offset = {`PLS_DEC_OFFSET_W{1'b0}};
    core_fmt = 1'b0;
    bf_tag = {`PLS_TAG_W{1'b0}};
    bf_slot = {`PLS_SLOT_W{1'b0}};
    bf_max_iter = {`PLS_BF_ITER_W{1'b0}};
    bf_threshold_w4 = {`PLS_BF_THRESHOLD_W{1'b0}};
    bf_threshold_w3 = {`PLS_BF_THRESHOLD_W{1'b0}};
    bf_threshold_w2 = {`PLS_BF_THRESHOLD_W{1'b0}};
    bf_fmt = 1'b0;
    release_tag = {`PLS_TAG_W{1'b0}};
    release_slot = {`PLS_SLOT_W{1'b0}};
    release_engine = {`PLS_BF_ENGINE_W{1'b0}};
    release_buffer = {`PLS_BF_BUF_W{1'b0}};
    release_fmt = 1'b0;
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      core_tag = core_tag | ({`PLS_TAG_W{core_pick[entry]}} & queue_tag_reg[entry]);
      core_slot = core_slot | ({`PLS_SLOT_W{core_pick[entry]}} & queue_slot_reg[entry]);
      core_soft = core_soft | (core_pick[entry] & queue_soft_reg[entry]);
      core_set = core_set | (core_pick[entry] & queue_set_reg[entry]);
      core_llr = core_llr | ({`PLS_LLR_TABLE_W{core_pick[entry]}} & queue_llr_reg[entry]);
      core_max_iter = core_max_iter | ({`PLS_ITER_W{core_pick[entry]}} & queue_max_iter_reg[entry]);
      core_stall = core_stall | ({`PLS_STALL_W{core_pick[entry]}} & queue_stall_reg[entry]);
      core_offset = core_offset | ({`PLS_DEC_OFFSET_W{core_pick[entry]}} & queue_offset_reg[entry]);
      core_fmt = core_fmt | (core_pick[entry] & queue_fmt_reg[entry]);
      bf_tag = bf_tag | ({`PLS_TAG_W{bf_pick[entry]}} & queue_tag_reg[entry]);
      bf_slot = bf_slot | ({`PLS_SLOT_W{bf_pick[entry]}} & queue_slot_reg[entry]);
      bf_max_iter = bf_max_iter | ({`PLS_BF_ITER_W{bf_pick[entry]}} & queue_bf_iter_reg[entry]);
      bf_threshold_w4 = bf_threshold_w4 |
          ({`PLS_BF_THRESHOLD_W{bf_pick[entry]}} & queue_threshold_w4_reg[entry]);
      bf_threshold_w3 = bf_threshold_w3 |
          ({`PLS_BF_THRESHOLD_W{bf_pick[entry]}} & queue_threshold_w3_reg[entry]);
      bf_threshold_w2 = bf_threshold_w2 |
          ({`PLS_BF_THRESHOLD_W{bf_pick[entry]}} & queue_threshold_w2_reg[entry]);
      bf_fmt = bf_fmt | (bf_pick[entry] & queue_fmt_reg[entry]);
      release_tag = release_tag | ({`PLS_TAG_W{release_pick[entry]}} & queue_tag_reg[entry]);
      release_slot = release_slot | ({`PLS_SLOT_W{release_pick[entry]}} & queue_slot_reg[entry]);
      release_engine = release_engine |
          ({`PLS_BF_ENGINE_W{release_pick[entry]}} & entry_engine_reg[entry]);
      release_buffer = release_buffer |
          ({`PLS_BF_BUF_W{release_pick[entry]}} & entry_buffer_reg[entry]);
      release_fmt = release_fmt | (release_pick[entry] & queue_fmt_reg[entry]);
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      m_creq_tag <= core_tag;
      m_creq_slot <= core_slot;
      m_creq_soft <= core_soft;
      m_creq_set <= core_set;
      m_creq_llr <= core_llr;
      m_creq_max_iter <= core_max_iter;
      m_creq_stall_iters <= core_stall;
      m_creq_offset <= core_offset;
      m_creq_fmt <= core_fmt;
    end
    if (bf_issue) begin
      m_breq_tag <= bf_tag;
      m_breq_slot <= bf_slot;
      m_breq_max_iter <= bf_max_iter;
      m_breq_threshold_w4 <= bf_threshold_w4;
      m_breq_threshold_w3 <= bf_threshold_w3;
      m_breq_threshold_w2 <= bf_threshold_w2;
      m_breq_fmt <= bf_fmt;
    end
    if (release_issue) begin
      m_brel_tag <= release_tag;
      m_brel_slot <= release_slot;
      m_brel_engine <= release_engine;
      m_brel_buffer <= release_buffer;
      m_brel_fmt <= release_fmt;
    end
  end

  // RESULT COLLECTION
  // A token passes from core to core every cycle that it is not used, and only the core that
  // holds it is ready. No valid input reaches a ready output, and no core waits for more than
  // NUM_CORES - 1 others.
  reg                             dd_valid_reg;
  reg     [        NUM_CORES-1:0] token_reg;
  wire    [        NUM_CORES-1:0] grant;
  reg     [      `PLS_CORE_W-1:0] grant_core;
  reg     [       `PLS_TAG_W-1:0] grant_tag;
  reg                             grant_half;
  reg     [    `PLS_REASON_W-1:0] grant_reason;
  reg     [`PLS_LAYERS_RUN_W-1:0] grant_layers;
  wire                            dd_load_ok;
  wire                            dd_load;
  integer                         source;

  assign dd_load_ok = !dd_valid_reg || m_dd_ready;
  assign m_dd_valid = rst_n && dd_valid_reg;
  assign s_cdone_ready = {NUM_CORES{rst_n && dd_load_ok}} & token_reg;
  assign grant = s_cdone_valid & token_reg;
  assign dd_load = dd_load_ok && (|grant);

  always @(*) begin
    grant_core = {`PLS_CORE_W{1'b0}};
    grant_tag = {`PLS_TAG_W{1'b0}};
    grant_half = 1'b0;
    grant_reason = {`PLS_REASON_W{1'b0}};
    grant_layers = {`PLS_LAYERS_RUN_W{1'b0}};
    for (source = 0; source < NUM_CORES; source = source + 1) begin
      grant_core = grant_core | ({`PLS_CORE_W{token_reg[source]}} & source[`PLS_CORE_W-1:0]);
      grant_tag = grant_tag | ({`PLS_TAG_W{token_reg[source]}} &
          s_cdone_tag[source*`PLS_TAG_W+:`PLS_TAG_W]);
      grant_half = grant_half | (token_reg[source] & s_cdone_half[source]);
      grant_reason = grant_reason | ({`PLS_REASON_W{token_reg[source]}} &
          s_cdone_reason[source*`PLS_REASON_W+:`PLS_REASON_W]);
      grant_layers = grant_layers | ({`PLS_LAYERS_RUN_W{token_reg[source]}} &
          s_cdone_layers[source*`PLS_LAYERS_RUN_W+:`PLS_LAYERS_RUN_W]);
    end
  end

  // The token stays while its core waits for the output stage.
  always @(posedge clk) begin
    if (!rst_n) begin
      dd_valid_reg <= 1'b0;
      token_reg <= {{(NUM_CORES - 1) {1'b0}}, 1'b1};
    end else begin
      if (dd_load) begin
        dd_valid_reg <= 1'b1;
      end else if (m_dd_ready) begin
        dd_valid_reg <= 1'b0;
      end
      if (dd_load || !(|grant)) begin
        token_reg <= (token_reg << 1) | (token_reg >> (NUM_CORES - 1));
      end
    end
  end

  always @(posedge clk) begin
    if (dd_load) begin
      m_dd_tag <= grant_tag;
      m_dd_core <= grant_core;
      m_dd_half <= grant_half;
      m_dd_reason <= grant_reason;
      m_dd_layers <= grant_layers;
    end
  end

endmodule
