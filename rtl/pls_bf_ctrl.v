// Bit-flipping engine control: requests, group issue, stage tables, stop test and buffers.

`include "pls_defs.vh"

module pls_bf_ctrl #(
    parameter integer Z = 256
) (
    input wire clk,
    input wire rst_n,
    // DECODE REQUESTS
    input wire s_req_valid,
    output wire s_req_ready,
    input wire [`PLS_TAG_W-1:0] s_req_tag,
    input wire [`PLS_SLOT_W-1:0] s_req_slot,
    input wire [`PLS_BF_ITER_W-1:0] s_req_max_iter,
    input wire [`PLS_BF_THRESHOLD_W-1:0] s_req_threshold_w4,
    input wire [`PLS_BF_THRESHOLD_W-1:0] s_req_threshold_w3,
    input wire [`PLS_BF_THRESHOLD_W-1:0] s_req_threshold_w2,
    input wire s_req_fmt,
    // DECODE RESULTS
    output wire m_res_valid,
    output wire [`PLS_TAG_W-1:0] m_res_tag,
    output wire m_res_converged,
    output wire [`PLS_BF_BUF_W-1:0] m_res_buffer,
    output wire [`PLS_BF_ITER_W-1:0] m_res_iterations,
    // CODEWORD BUFFER READS
    output wire ch_rd_en,
    output wire [`PLS_SLOT_W-1:0] ch_rd_slot,
    output wire [`PLS_BANK_ADDR_W-1:0] ch_rd_addr,
    // BUFFER RELEASE
    input wire buf_free_valid,
    input wire [`PLS_BF_BUF_W-1:0] buf_free_buffer,
    // ACTIVE BUFFER
    output wire [`PLS_BF_BUF_W-1:0] active_buffer,
    // S1 SYNDROME READ AND COARSE ALIGNMENT
    output wire [Z/64*256-1:0] s1_row_select,  // one-hot row per edge, a copy per 64 lanes
    output wire [Z/64*64-1:0] s1_coarse,
    // S2 FINE ALIGNMENT, DECISION AND CHANNEL READ
    output wire [Z/64*64-1:0] s2_fine,
    output wire [3:0] s2_rd_en,
    output wire [5:0] s2_rd_addr,
    // S3 ENERGY AND COMPARE
    output wire s3_load,
    output wire [3:0] s3_mask,
    output wire [11:0] s3_threshold,
    // S4 COARSE RESTORE
    output wire [Z/64*64-1:0] s4_coarse,
    // S5 FINE RESTORE AND COMMIT
    output wire [Z/64*64-1:0] s5_fine,
    output wire [Z/64*256-1:0] s5_row_hit,
    output wire s5_commit,
    output wire [3:0] s5_decision_wr_en,
    output wire [3:0] s5_channel_wr_en,
    output wire [5:0] s5_wr_addr,
    output wire synd_clear,
    input wire [15:0] row_zero,
    // OBSERVATION
    output wire busy,
    output wire idle_no_buffer
);

  /* verilator lint_off UNUSEDPARAM */  // the table serves every unit, not every entry is used here
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [0:0] Z64 = (Z == 64);
  localparam integer SLOTS = 4;  // A0, A1, B0, B1
  localparam integer EDGES = 16;  // four edges per slot
  localparam integer ROWS = `PLS_LAYERS;
  localparam integer GROUPS = `PLS_BF_GROUPS;
  localparam integer TABLE_GROUPS = 1 << `PLS_BF_GROUP_W;  // entries past the last group are empty
  localparam integer COPIES = Z / 64;
  localparam integer GW = `PLS_BF_GROUP_W;
  localparam integer IW = `PLS_BF_ITER_W;
  localparam integer BUFFERS = `PLS_BF_BUFFERS;
  localparam integer LAST_GROUP_INT = GROUPS - 1;
  localparam [GW-1:0] LAST_GROUP = LAST_GROUP_INT[GW-1:0];
  localparam [7:0] NO_COL = 8'hFF;

  // WEIGHT CLASSES
  localparam [1:0] CLASS_W4 = 2'd0;
  localparam [1:0] CLASS_W3 = 2'd1;
  localparam [1:0] CLASS_W2 = 2'd2;

  // STAGE WORD FIELDS
  localparam integer F_VALID = 0;
  localparam integer F_LOAD = 1;
  localparam integer F_ODD = 2;  // load pair at an odd slot address
  localparam integer F_LAST = 3;  // last pair of the load or last group of an iteration
  localparam integer F_MASK = 4;
  localparam integer F_GROUP = F_MASK + SLOTS;
  localparam integer F_ITER = F_GROUP + GW;
  localparam integer STAGE_W = F_ITER + IW;

  // GROUP TABLE
  // Group g holds slot addresses 2g and 2g + 1 of banks A and B. Slot j of a group is bank
  // j / 2 at slot address 2g + j mod 2. A 2 KiB column sits where the 4 KiB column of the same
  // index does, so both codes share this map and differ only in their column count.
  function automatic [7:0] group_col;
    input integer group;
    input integer slot;
    input integer cols;
    integer col;
    integer address;
    integer bank;
    begin
      group_col = NO_COL;
      for (col = 0; col < cols; col = col + 1) begin
        address = {25'd0, pls_col_addr(col[7:0])};
        bank = {31'd0, pls_col_bank(col[7:0])};
        if (address == 2 * group + slot % 2 && bank == slot / 2) begin
          group_col = col[7:0];
        end
      end
    end
  endfunction

  // The load reads slot addresses up to 2 x last group, so the highest address of a code must
  // be even (72 for 4 KiB, 40 for 2 KiB).
  function automatic integer last_group_of;
    input integer cols;
    integer col;
    integer address;
    begin
      last_group_of = 0;
      for (col = 0; col < cols; col = col + 1) begin
        address = {25'd0, pls_col_addr(col[7:0])};
        if (address / 2 > last_group_of) last_group_of = address / 2;
      end
    end
  endfunction

  localparam integer LAST_GROUP_2K_INT = last_group_of(`PLS_COLS_2K);
  localparam [GW-1:0] LAST_GROUP_2K = LAST_GROUP_2K_INT[GW-1:0];
  localparam integer BEFORE_LAST_INT = LAST_GROUP_INT - 1;
  localparam [GW-1:0] BEFORE_LAST = BEFORE_LAST_INT[GW-1:0];
  localparam integer BEFORE_LAST_2K_INT = LAST_GROUP_2K_INT - 1;
  localparam [GW-1:0] BEFORE_LAST_2K = BEFORE_LAST_2K_INT[GW-1:0];

  // Each code has its own constant tables, read side by side, and the format register of the
  // decode picks one read. The reads keep their depth and each gains one 2:1 mux at its end,
  // whose select is settled long before the data.
  reg                                fmt_reg;
  wire [TABLE_GROUPS*EDGES*ROWS-1:0] table_row_hit;
  wire [   TABLE_GROUPS*EDGES*8-1:0] table_shift;
  wire [     TABLE_GROUPS*SLOTS-1:0] table_present;
  wire [   TABLE_GROUPS*SLOTS*2-1:0] table_class;
  wire [TABLE_GROUPS*EDGES*ROWS-1:0] table_row_hit_2k;
  wire [   TABLE_GROUPS*EDGES*8-1:0] table_shift_2k;
  wire [     TABLE_GROUPS*SLOTS-1:0] table_present_2k;
  wire [   TABLE_GROUPS*SLOTS*2-1:0] table_class_2k;

  genvar group;
  genvar slot;
  genvar edge_k;

  generate
    for (group = 0; group < TABLE_GROUPS; group = group + 1) begin : g_table
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        // 4 KiB code
        localparam [7:0] COL = group_col(group, slot, `PLS_COLS);
        localparam [0:0] PRESENT = COL != NO_COL;
        localparam [2:0] WEIGHT = PRESENT ? pls_col_weight(COL) : 3'd0;
        localparam [1:0] CLASS = WEIGHT == 3'd4 ? CLASS_W4 : WEIGHT == 3'd3 ? CLASS_W3 : CLASS_W2;

        // 2 KiB code
        localparam [7:0] COL_2K = group_col(group, slot, `PLS_COLS_2K);
        localparam [0:0] PRESENT_2K = COL_2K != NO_COL;
        localparam [2:0] WEIGHT_2K = PRESENT_2K ? pls_col_weight_2k(COL_2K) : 3'd0;
        localparam [1:0] CLASS_2K = WEIGHT_2K == 3'd4 ? CLASS_W4 :
            WEIGHT_2K == 3'd3 ? CLASS_W3 : CLASS_W2;

        assign table_present[group*SLOTS+slot] = PRESENT;
        assign table_class[(group*SLOTS+slot)*2+:2] = CLASS;
        assign table_present_2k[group*SLOTS+slot] = PRESENT_2K;
        assign table_class_2k[(group*SLOTS+slot)*2+:2] = CLASS_2K;

        for (edge_k = 0; edge_k < 4; edge_k = edge_k + 1) begin : g_edge
          localparam [1:0] K = edge_k;
          localparam integer EDGE = group * EDGES + slot * 4 + edge_k;
          localparam [0:0] VALID = PRESENT && edge_k < WEIGHT;
          localparam [3:0] ROW = VALID ? pls_col_row(COL, K) : 4'd0;
          localparam [7:0] SHIFT = VALID ? pls_col_shift(COL, K, Z64) : 8'd0;
          localparam [0:0] VALID_2K = PRESENT_2K && edge_k < WEIGHT_2K;
          localparam [3:0] ROW_2K = VALID_2K ? pls_col_row_2k(COL_2K, K) : 4'd0;
          localparam [7:0] SHIFT_2K = VALID_2K ? pls_col_shift_2k(COL_2K, K, Z64) : 8'd0;
          localparam [ROWS-1:0] HIT = VALID ? (16'd1 << ROW) : 16'd0;
          localparam [ROWS-1:0] HIT_2K = VALID_2K ? (16'd1 << ROW_2K) : 16'd0;

          assign table_row_hit[EDGE*ROWS+:ROWS] = HIT;
          assign table_shift[EDGE*8+:8] = SHIFT;
          assign table_row_hit_2k[EDGE*ROWS+:ROWS] = HIT_2K;
          assign table_shift_2k[EDGE*8+:8] = SHIFT_2K;
        end
      end
    end
  endgenerate

  // REQUEST REGISTERS
  reg                            busy_reg;
  reg  [         `PLS_TAG_W-1:0] tag_reg;
  reg  [        `PLS_SLOT_W-1:0] slot_reg;
  reg  [                 IW-1:0] limit_reg;
  reg  [`PLS_BF_THRESHOLD_W-1:0] threshold_w4_reg;
  reg  [`PLS_BF_THRESHOLD_W-1:0] threshold_w3_reg;
  reg  [`PLS_BF_THRESHOLD_W-1:0] threshold_w2_reg;
  reg  [      `PLS_BF_BUF_W-1:0] active_reg;
  reg  [            BUFFERS-1:0] held_reg;

  // STAGE WORDS
  reg  [            STAGE_W-1:0] s1_reg;
  reg  [            STAGE_W-1:0] s2_reg;
  reg  [            STAGE_W-1:0] s3_reg;
  reg  [            STAGE_W-1:0] s4_reg;
  reg  [            STAGE_W-1:0] s5_reg;
  reg  [            STAGE_W-1:0] s1_next;

  // STAGE TABLE REGISTERS
  reg  [  COPIES*EDGES*ROWS-1:0] s1_row_select_reg;
  reg  [     COPIES*EDGES*4-1:0] s1_coarse_reg;
  reg  [            EDGES*4-1:0] s1_fine_reg;
  reg  [            SLOTS*2-1:0] s1_class_reg;
  reg  [     COPIES*EDGES*4-1:0] s2_fine_reg;
  reg  [            SLOTS*2-1:0] s2_class_reg;
  reg  [            SLOTS*3-1:0] s3_threshold_reg;
  reg  [     COPIES*EDGES*4-1:0] s4_coarse_reg;
  reg  [            EDGES*4-1:0] s4_coarse_next;
  reg  [            EDGES*4-1:0] s4_fine_reg;
  reg  [         EDGES*ROWS-1:0] s4_row_hit_reg;
  reg  [     COPIES*EDGES*4-1:0] s5_fine_reg;
  reg  [  COPIES*EDGES*ROWS-1:0] s5_row_hit_reg;
  reg  [            EDGES*4-1:0] s1_coarse_next;
  reg  [            EDGES*4-1:0] s1_fine_next;

  // STOP TEST AND RESULTS
  reg                            test_reg;
  reg  [                 IW-1:0] test_iter_reg;
  reg                            at_limit_reg;
  reg                            clear_reg;
  reg                            res_valid_reg;
  reg  [         `PLS_TAG_W-1:0] res_tag_reg;
  reg                            res_converged_reg;
  reg  [      `PLS_BF_BUF_W-1:0] res_buffer_reg;
  reg  [                 IW-1:0] res_iterations_reg;

  wire                           zero_all;
  wire                           stop_now;
  wire                           handshake;
  wire [            BUFFERS-1:0] active_onehot;
  wire [            BUFFERS-1:0] engine_use;
  wire [            BUFFERS-1:0] available;
  wire [      `PLS_BF_BUF_W-1:0] chosen;
  wire [            BUFFERS-1:0] free_onehot;

  // STOP TEST
  // The per-row zero flags are registered from the syndrome's next state, so the test is a
  // 16-input AND in the cycle after the last commit.
  assign zero_all = &row_zero;
  assign stop_now = test_reg && (zero_all || at_limit_reg);

  // BUFFER OWNERSHIP
  assign active_onehot = {{(BUFFERS - 1) {1'b0}}, 1'b1} << active_reg;
  assign free_onehot = {{(BUFFERS - 1) {1'b0}}, 1'b1} << buf_free_buffer;
  assign engine_use = (busy_reg && !(stop_now && !zero_all)) ? active_onehot : {BUFFERS{1'b0}};
  assign available = ~held_reg & ~engine_use;
  assign chosen = available[0] ? 2'd0 : available[1] ? 2'd1 : 2'd2;
  assign s_req_ready = rst_n && (!busy_reg || stop_now) && (|available);
  assign handshake = s_req_valid && s_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= 1'b0;
      active_reg <= 2'd0;
      held_reg   <= {BUFFERS{1'b0}};
      fmt_reg    <= `PLS_FMT_4K;
    end else begin
      if (handshake) begin
        busy_reg   <= 1'b1;
        active_reg <= chosen;
        fmt_reg    <= s_req_fmt;
      end else if (stop_now) begin
        busy_reg <= 1'b0;
      end
      held_reg <= (held_reg | ((stop_now && zero_all) ? active_onehot : {BUFFERS{1'b0}}))
          & ~(buf_free_valid ? free_onehot : {BUFFERS{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (handshake) begin
      tag_reg <= s_req_tag;
      slot_reg <= s_req_slot;
      limit_reg <= (s_req_max_iter == {IW{1'b0}}) ? {{(IW - 1) {1'b0}}, 1'b1} : s_req_max_iter;
      threshold_w4_reg <= s_req_threshold_w4;
      threshold_w3_reg <= s_req_threshold_w3;
      threshold_w2_reg <= s_req_threshold_w2;
    end
  end

  // ISSUE
  // A load pair or a group enters S1. The load reads slot addresses 0 to 72 in order (0 to 40
  // for 2 KiB), and the first group follows when the last pair is in S5, so that it issues in
  // the test cycle.
  wire [GW-1:0] s1_group = s1_reg[F_GROUP+:GW];
  wire [IW-1:0] s1_iter = s1_reg[F_ITER+:IW];
  wire s1_odd = s1_reg[F_ODD];
  wire s1_running = s1_reg[F_VALID] && !s1_reg[F_LOAD];
  wire s1_loading = s1_reg[F_VALID] && s1_reg[F_LOAD] && !s1_reg[F_LAST];
  wire s5_load_done = s5_reg[F_VALID] && s5_reg[F_LOAD] && s5_reg[F_LAST];

  // Both codes' compares run side by side and the format register picks one, so the end of
  // an iteration costs one 2:1 mux more than with a single code.
  wire s1_at_last_4k = s1_group == LAST_GROUP;
  wire s1_at_last_2k = s1_group == LAST_GROUP_2K;
  wire s1_at_last = fmt_reg ? s1_at_last_2k : s1_at_last_4k;
  wire s1_before_last = fmt_reg ? s1_group == BEFORE_LAST_2K : s1_group == BEFORE_LAST;
  wire [GW-1:0] group_after = s1_group + 1'b1;
  wire [GW-1:0] wrap_group = s1_at_last ? {GW{1'b0}} : group_after;
  wire [IW-1:0] wrap_iter = s1_at_last ? s1_iter + 1'b1 : s1_iter;
  wire [GW-1:0] pair_group = s1_odd ? s1_group + 1'b1 : s1_group;

  // The tables of S1 are read for the group that the running schedule issues next, whether or
  // not it issues. A load ignores the rows and selects of S1 and a stop empties S1, so the stop
  // test and the request handshake stay off these wide registers.
  wire [GW-1:0] run_group_4k = (s5_load_done || s1_at_last_4k) ? {GW{1'b0}} : group_after;
  wire [GW-1:0] run_group_2k = (s5_load_done || s1_at_last_2k) ? {GW{1'b0}} : group_after;

  // TABLE READS of both codes
  wire [EDGES*ROWS-1:0] run_row_hit = fmt_reg ?
      table_row_hit_2k[run_group_2k*EDGES*ROWS+:EDGES*ROWS] :
      table_row_hit[run_group_4k*EDGES*ROWS+:EDGES*ROWS];
  wire [EDGES*8-1:0] run_shift = fmt_reg ? table_shift_2k[run_group_2k*EDGES*8+:EDGES*8] :
      table_shift[run_group_4k*EDGES*8+:EDGES*8];
  wire [SLOTS-1:0] run_present = fmt_reg ? table_present_2k[run_group_2k*SLOTS+:SLOTS] :
      table_present[run_group_4k*SLOTS+:SLOTS];
  wire [SLOTS*2-1:0] class_next = fmt_reg ? table_class_2k[run_group_2k*SLOTS*2+:SLOTS*2] :
      table_class[run_group_4k*SLOTS*2+:SLOTS*2];

  always @* begin
    s1_next = {STAGE_W{1'b0}};
    if (handshake) begin
      s1_next[F_VALID]       = 1'b1;
      s1_next[F_LOAD]        = 1'b1;
      s1_next[F_MASK+:SLOTS] = 4'b0101;
    end else if (stop_now) begin
      s1_next = {STAGE_W{1'b0}};
    end else if (s1_loading) begin
      s1_next[F_VALID]       = 1'b1;
      s1_next[F_LOAD]        = 1'b1;
      s1_next[F_ODD]         = !s1_odd;
      s1_next[F_GROUP+:GW]   = pair_group;
      s1_next[F_LAST]        = s1_odd && s1_before_last;
      s1_next[F_MASK+:SLOTS] = s1_odd ? 4'b0101 : 4'b1010;
    end else if (s5_load_done || s1_running) begin
      s1_next[F_VALID]       = 1'b1;
      s1_next[F_GROUP+:GW]   = s5_load_done ? {GW{1'b0}} : wrap_group;
      s1_next[F_ITER+:IW]    = s5_load_done ? {{(IW - 1) {1'b0}}, 1'b1} : wrap_iter;
      s1_next[F_LAST]        = !s5_load_done && s1_before_last;
      s1_next[F_MASK+:SLOTS] = run_present;
    end
  end

  // PIPELINE
  // A stop ends the groups in S1 to S4. The group in S5 reaches the syndrome, which is cleared
  // in the next cycle, and its decision write is gated below.
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_reg <= {STAGE_W{1'b0}};
      s2_reg <= {STAGE_W{1'b0}};
      s3_reg <= {STAGE_W{1'b0}};
      s4_reg <= {STAGE_W{1'b0}};
      s5_reg <= {STAGE_W{1'b0}};
    end else begin
      s1_reg <= s1_next;
      s2_reg <= s1_reg & ~{{(STAGE_W - 1) {1'b0}}, stop_now};
      s3_reg <= s2_reg & ~{{(STAGE_W - 1) {1'b0}}, stop_now};
      s4_reg <= s3_reg & ~{{(STAGE_W - 1) {1'b0}}, stop_now};
      s5_reg <= s4_reg & ~{{(STAGE_W - 1) {1'b0}}, stop_now};
    end
  end

  // STAGE TABLES
  // The table is read for a group one cycle ahead of S1 and again when it is in S3, so that
  // every select of the datapath comes from a register. The selects of the rotations and the
  // row selects have one register copy per 64 lanes, kept apart in synthesis, because a single
  // copy would drive every lane of 16 edges.
  integer e;
  integer j;

  wire [GW-1:0] s3_group = s3_reg[F_GROUP+:GW];
  wire [EDGES*ROWS-1:0] s3_row_hit = fmt_reg ?
      table_row_hit_2k[s3_group*EDGES*ROWS+:EDGES*ROWS] :
      table_row_hit[s3_group*EDGES*ROWS+:EDGES*ROWS];
  wire [EDGES*8-1:0] s3_shift = fmt_reg ? table_shift_2k[s3_group*EDGES*8+:EDGES*8] :
      table_shift[s3_group*EDGES*8+:EDGES*8];

  always @* begin
    for (e = 0; e < EDGES; e = e + 1) begin
      s1_coarse_next[e*4+:4] = run_shift[e*8+4+:4];
      s1_fine_next[e*4+:4]   = run_shift[e*8+:4];
      s4_coarse_next[e*4+:4] = s3_shift[e*8+4+:4];
    end
  end

  (* keep *)
  always @(posedge clk) begin
    s1_row_select_reg <= {COPIES{run_row_hit}};
    s1_coarse_reg <= {COPIES{s1_coarse_next}};
    s2_fine_reg <= {COPIES{s1_fine_reg}};
    s4_coarse_reg <= {COPIES{s4_coarse_next}};
    s5_fine_reg <= {COPIES{s4_fine_reg}};
    s5_row_hit_reg <= {COPIES{s4_row_hit_reg}};
  end

  always @(posedge clk) begin
    s1_fine_reg  <= s1_fine_next;
    s1_class_reg <= class_next;
    s2_class_reg <= s1_class_reg;
  end

  // Iteration i takes bits 3m + 2 to 3m of each row, with m = (i - 1) mod 8.
  wire [2:0] s2_phase = s2_reg[F_ITER+:3] - 1'b1;
  wire [2:0] s2_w4 = threshold_w4_reg[s2_phase*3+:3];
  wire [2:0] s2_w3 = threshold_w3_reg[s2_phase*3+:3];
  wire [2:0] s2_w2 = threshold_w2_reg[s2_phase*3+:3];

  always @(posedge clk) begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      case (s2_class_reg[j*2+:2])
        CLASS_W4: s3_threshold_reg[j*3+:3] <= s2_w4;
        CLASS_W3: s3_threshold_reg[j*3+:3] <= s2_w3;
        default:  s3_threshold_reg[j*3+:3] <= s2_w2;
      endcase
    end
  end


  always @(posedge clk) begin
    for (e = 0; e < EDGES; e = e + 1) begin
      s4_fine_reg[e*4+:4] <= s3_shift[e*8+:4];
      s4_row_hit_reg[e*ROWS+:ROWS] <= s3_reg[F_MASK+e/4] ? s3_row_hit[e*ROWS+:ROWS] : {ROWS{1'b0}};
    end
  end

  // TEST SCHEDULE
  // The test follows the last commit of the load or of an iteration by one cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      test_reg      <= 1'b0;
      test_iter_reg <= {IW{1'b0}};
      at_limit_reg  <= 1'b0;
      clear_reg     <= 1'b0;
    end else begin
      test_reg      <= s5_reg[F_VALID] && s5_reg[F_LAST];
      test_iter_reg <= s5_reg[F_ITER+:IW];
      at_limit_reg  <= !s5_reg[F_LOAD] && s5_reg[F_ITER+:IW] == limit_reg;
      clear_reg     <= stop_now;
    end
  end

  // RESULTS
  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= stop_now;
    end
  end

  always @(posedge clk) begin
    if (stop_now) begin
      res_tag_reg        <= tag_reg;
      res_converged_reg  <= zero_all;
      res_buffer_reg     <= active_reg;
      res_iterations_reg <= test_iter_reg;
    end
  end

  // OUTPUTS
  // Ready and valid outputs are gated by the reset, because the registers hold their power-up
  // values until its first edge.
  assign m_res_valid = rst_n && res_valid_reg;
  assign m_res_tag = res_tag_reg;
  assign m_res_converged = res_converged_reg;
  assign m_res_buffer = res_buffer_reg;
  assign m_res_iterations = res_iterations_reg;

  assign ch_rd_en = rst_n && s1_reg[F_VALID] && s1_reg[F_LOAD];
  assign ch_rd_slot = slot_reg;
  assign ch_rd_addr = {s1_group, s1_odd};

  assign active_buffer = active_reg;

  assign s1_row_select = s1_row_select_reg;
  assign s1_coarse = s1_coarse_reg;
  assign s2_fine = s2_fine_reg;
  assign s2_rd_en = (s2_reg[F_VALID] && !s2_reg[F_LOAD]) ? s2_reg[F_MASK+:SLOTS] : 4'b0000;
  assign s2_rd_addr = s2_reg[F_GROUP+:GW];
  assign s3_load = s3_reg[F_LOAD];
  assign s3_mask = s3_reg[F_VALID] ? s3_reg[F_MASK+:SLOTS] : 4'b0000;
  assign s3_threshold = s3_threshold_reg;
  assign s4_coarse = s4_coarse_reg;
  assign s5_fine = s5_fine_reg;
  assign s5_row_hit = s5_row_hit_reg;

  // The syndrome takes the commit in S5 even on a stop. It is cleared in the next cycle, so the
  // stop gates only the four decision write enables.
  assign s5_commit = s5_reg[F_VALID];
  assign s5_decision_wr_en = (s5_reg[F_VALID] && !stop_now) ? s5_reg[F_MASK+:SLOTS] : 4'b0000;
  assign s5_channel_wr_en = (s5_reg[F_VALID] && s5_reg[F_LOAD]) ? s5_reg[F_MASK+:SLOTS] : 4'b0000;
  assign s5_wr_addr = s5_reg[F_GROUP+:GW];
  assign synd_clear = clear_reg;

  assign busy = busy_reg;
  assign idle_no_buffer = !busy_reg && (&held_reg);

endmodule
