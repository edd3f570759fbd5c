// Decode request queue, core assignment and collection of core results.

`include "pls_defs.vh"

module pls_dispatch #(
    parameter integer NUM_CORES = 4
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [                     `PLS_ITER_W-1:0] cfg_max_iter,
    input wire [                    `PLS_STALL_W-1:0] cfg_stall_iters,
    input wire [               `PLS_DEC_OFFSET_W-1:0] cfg_offset,
    input wire [`PLS_LLR_TABLES*`PLS_LLR_TABLE_W-1:0] cfg_llr_tables,

    // DECODE REQUESTS
    input  wire                    s_dec_valid,
    output wire                    s_dec_ready,
    input  wire [  `PLS_TAG_W-1:0] s_dec_tag,
    input  wire [ `PLS_SLOT_W-1:0] s_dec_slot,
    input  wire                    s_dec_soft,
    input  wire                    s_dec_set,
    input  wire [`PLS_CLASS_W-1:0] s_dec_rclass,
    input  wire                    s_dec_member,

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
    output reg  [`PLS_LAYERS_RUN_W-1:0] m_dd_layers
);

  localparam integer QUEUE_DEPTH = 8;
  localparam integer COUNT_W = 4;
  localparam integer INDEX_W = 3;
  localparam integer RESERVED_CORE = NUM_CORES - 1;

  // REQUEST QUEUE
  // Entry 0 is the oldest. An entry leaves from any position, so the queue is a small
  // collapsing register file rather than a ring.
  reg [`PLS_TAG_W-1:0] queue_tag_reg[0:QUEUE_DEPTH-1];
  reg [`PLS_SLOT_W-1:0] queue_slot_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_soft_reg;
  reg [QUEUE_DEPTH-1:0] queue_set_reg;
  reg [`PLS_CLASS_W-1:0] queue_rclass_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_member_reg;
  reg [COUNT_W-1:0] count_reg;

  reg out_valid_reg;
  reg [`PLS_CORE_W-1:0] out_core_reg;
  reg [NUM_CORES-1:0] ready_reg;  // core readies of the previous cycle
  reg [NUM_CORES-1:0] granted_last_reg;  // cores that took a request last cycle
  reg [NUM_CORES-1:0] granted_prev_reg;  // and the cycle before

  wire dec_take;
  wire out_take;
  wire [NUM_CORES-1:0] out_take_vec;
  wire can_issue;
  wire [NUM_CORES-1:0] free_core;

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

  assign out_take  = |out_take_vec;
  // Choose only while the output stage is empty (one request every two cycles at most). This
  // keeps the core ready inputs out of the queue logic.
  assign can_issue = !out_valid_reg;

  // The choice uses last cycle's readies. A core may still show ready in the cycle after its
  // handshake, and the core is left out for the two cycles that can see that stale ready.
  assign free_core = ready_reg & ~granted_last_reg & ~granted_prev_reg;

  // CHOICE OF ENTRY AND CORE
  // Both candidates, the head and the oldest member, are prepared from the queue alone. The
  // core readies steer only the last select.
  reg                       member_found;
  reg     [    INDEX_W-1:0] member_index;
  reg                       low_found;
  reg     [`PLS_CORE_W-1:0] low_core;
  wire                      take_member;
  wire                      pick_valid;
  wire    [`PLS_CORE_W-1:0] pick_core;
  integer                   entry;
  integer                   core;

  always @(*) begin
    member_found = 1'b0;
    member_index = {INDEX_W{1'b0}};
    for (entry = QUEUE_DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (entry < count_reg && queue_member_reg[entry]) begin
        member_found = 1'b1;
        member_index = entry[INDEX_W-1:0];
      end
    end

    low_found = 1'b0;
    low_core  = {`PLS_CORE_W{1'b0}};
    for (core = NUM_CORES - 1; core >= 0; core = core - 1) begin
      if (free_core[core]) begin
        low_found = 1'b1;
        low_core  = core[`PLS_CORE_W-1:0];
      end
    end
  end

  assign take_member = member_found && free_core[RESERVED_CORE];
  assign pick_valid  = take_member || ((count_reg != {COUNT_W{1'b0}}) && low_found);
  assign pick_core   = take_member ? RESERVED_CORE[`PLS_CORE_W-1:0] : low_core;

  wire issue;
  assign issue = can_issue && pick_valid;

  // QUEUE UPDATE
  reg     [    COUNT_W-1:0] count_after_issue;
  wire    [QUEUE_DEPTH-1:0] shift;
  integer                   slot;

  always @(*) begin
    count_after_issue = count_reg - {{(COUNT_W - 1) {1'b0}}, issue};
  end

  // Entries at and above the one taken move down by one.
  assign shift = {QUEUE_DEPTH{issue}} &
      (take_member ? ({QUEUE_DEPTH{1'b1}} << member_index) : {QUEUE_DEPTH{1'b1}});

  always @(posedge clk) begin
    for (slot = 0; slot < QUEUE_DEPTH - 1; slot = slot + 1) begin
      if (shift[slot]) begin
        queue_tag_reg[slot] <= queue_tag_reg[slot+1];
        queue_slot_reg[slot] <= queue_slot_reg[slot+1];
        queue_soft_reg[slot] <= queue_soft_reg[slot+1];
        queue_set_reg[slot] <= queue_set_reg[slot+1];
        queue_rclass_reg[slot] <= queue_rclass_reg[slot+1];
        queue_member_reg[slot] <= queue_member_reg[slot+1];
      end
    end
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      if (dec_take && slot[COUNT_W-1:0] == count_after_issue) begin
        queue_tag_reg[slot] <= s_dec_tag;
        queue_slot_reg[slot] <= s_dec_slot;
        queue_soft_reg[slot] <= s_dec_soft;
        queue_set_reg[slot] <= s_dec_set;
        queue_rclass_reg[slot] <= s_dec_rclass;
        queue_member_reg[slot] <= s_dec_member;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      out_valid_reg <= 1'b0;
      out_core_reg <= {`PLS_CORE_W{1'b0}};
      ready_reg <= {NUM_CORES{1'b0}};
      granted_last_reg <= {NUM_CORES{1'b0}};
      granted_prev_reg <= {NUM_CORES{1'b0}};
    end else begin
      count_reg <= count_after_issue + {{(COUNT_W - 1) {1'b0}}, dec_take};
      ready_reg <= m_creq_ready;
      granted_last_reg <= out_take_vec;
      granted_prev_reg <= granted_last_reg;
      if (issue) begin
        out_valid_reg <= 1'b1;
        out_core_reg  <= pick_core;
      end else if (out_take) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // REQUEST PAYLOAD
  // Decoder settings and the LLR table are sampled when the request is given to a core.
  wire [`PLS_LLR_TABLE_W-1:0] head_llr;
  wire [`PLS_LLR_TABLE_W-1:0] member_llr;

  assign head_llr = cfg_llr_tables[queue_rclass_reg[0]*`PLS_LLR_TABLE_W+:`PLS_LLR_TABLE_W];
  assign member_llr =
      cfg_llr_tables[queue_rclass_reg[member_index]*`PLS_LLR_TABLE_W+:`PLS_LLR_TABLE_W];

  always @(posedge clk) begin
    if (issue) begin
      m_creq_tag <= take_member ? queue_tag_reg[member_index] : queue_tag_reg[0];
      m_creq_slot <= take_member ? queue_slot_reg[member_index] : queue_slot_reg[0];
      m_creq_soft <= take_member ? queue_soft_reg[member_index] : queue_soft_reg[0];
      m_creq_set <= take_member ? queue_set_reg[member_index] : queue_set_reg[0];
      m_creq_llr <= take_member ? member_llr : head_llr;
      m_creq_max_iter <= cfg_max_iter;
      m_creq_stall_iters <= cfg_stall_iters;
      m_creq_offset <= cfg_offset;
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
