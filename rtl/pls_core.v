// Layered offset min-sum decoder core, two circulant columns per cycle.

`include "pls_defs.vh"

module pls_core #(
    parameter integer Z = 256
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // decode request
    input  wire                         s_req_valid,
    output wire                         s_req_ready,
    input  wire [       `PLS_TAG_W-1:0] s_req_tag,
    input  wire [      `PLS_SLOT_W-1:0] s_req_slot,
    input  wire                         s_req_soft,
    input  wire                         s_req_set,
    input  wire [ `PLS_LLR_TABLE_W-1:0] s_req_llr,
    input  wire [      `PLS_ITER_W-1:0] s_req_max_iter,
    input  wire [     `PLS_STALL_W-1:0] s_req_stall_iters,
    input  wire [`PLS_DEC_OFFSET_W-1:0] s_req_offset,
    // decode result
    output wire                         m_done_valid,
    input  wire                         m_done_ready,
    output wire [       `PLS_TAG_W-1:0] m_done_tag,
    output wire                         m_done_half,
    output wire [    `PLS_REASON_W-1:0] m_done_reason,
    output wire [`PLS_LAYERS_RUN_W-1:0] m_done_layers,
    // channel values from the codeword buffer
    output wire                         ch_rd_en,
    output wire [      `PLS_SLOT_W-1:0] ch_rd_slot,
    output wire                         ch_rd_soft,
    output wire                         ch_rd_set,
    output wire [ `PLS_BANK_ADDR_W-1:0] ch_rd_addr_a,
    output wire [ `PLS_BANK_ADDR_W-1:0] ch_rd_addr_b,
    input  wire [     `PLS_BIN_W*Z-1:0] ch_rd_bins_a,
    input  wire [     `PLS_BIN_W*Z-1:0] ch_rd_bins_b,
    // hard decisions to the release checker
    input  wire                         chk_rd_en,
    input  wire                         chk_rd_half,
    input  wire [       `PLS_COL_W-1:0] chk_rd_col,
    output wire [                Z-1:0] chk_rd_data,
    input  wire                         out_rd_en,
    input  wire                         out_rd_half,
    input  wire [       `PLS_COL_W-1:0] out_rd_col,
    output wire [                Z-1:0] out_rd_data,
    input  wire [                  1:0] hd_free,
    output wire                         hazard_stall
);

  /* verilator lint_off UNUSEDPARAM */  // the table serves every unit, not every entry is used here
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [0:0] Z64 = (Z == 64);
  localparam integer AW = `PLS_APP_W;
  localparam integer BA = `PLS_BANK_ADDR_W;
  localparam integer FIFO_DEPTH = 32;
  localparam integer FIFO_ADDR_W = 5;
  localparam integer FIFO_W = (2 * AW + 2) * Z;  // q and phase-1 hard decision of both sides
  localparam integer GROUPS = 8;  // control copies of the FIFO and check-state arrays
  localparam integer LANE_COPIES = Z / 16;  // lane select copies, one per 16 lanes
  localparam integer APP_COPIES = 4;  // write-back copies per APP array
  localparam integer MW = `PLS_MAG_W;
  localparam integer IW = 6;  // edge position in a layer
  localparam integer STATE_W = (IW + 2 * MW) * Z;  // index, min2 and min1 per lane
  localparam integer LAST_INDEX_INT = PLS_SCHED_LEN - 1;
  localparam [8:0] LAST_INDEX = LAST_INDEX_INT[8:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  // REQUEST AND RESULT
  reg  [                  1:0] state_reg;
  reg  [                  1:0] hd_busy_reg;
  reg                          half_reg;
  reg  [       `PLS_TAG_W-1:0] tag_reg;
  reg  [      `PLS_SLOT_W-1:0] slot_reg;
  reg                          soft_reg;
  reg                          set_reg;
  reg  [      `PLS_ITER_W-1:0] max_iter_reg;
  reg  [     `PLS_STALL_W-1:0] stall_iters_reg;
  reg  [`PLS_DEC_OFFSET_W-1:0] offset_reg;
  reg  [    `PLS_REASON_W-1:0] reason_reg;
  reg  [`PLS_LAYERS_RUN_W-1:0] layers_reg;

  wire                         accept;
  wire                         kill;
  wire [                  1:0] half_taken;
  wire                         stop;
  wire [    `PLS_REASON_W-1:0] stop_reason;
  wire [`PLS_LAYERS_RUN_W-1:0] stop_layers;

  assign s_req_ready = rst_n && state_reg == ST_IDLE && hd_busy_reg != 2'b11;
  assign accept = s_req_valid && s_req_ready;
  assign half_taken = !accept ? 2'b00 : hd_busy_reg[0] ? 2'b10 : 2'b01;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      hd_busy_reg <= 2'b00;
      half_reg    <= 1'b0;
    end else begin
      case (state_reg)
        ST_RUN: begin
          if (stop) begin
            state_reg <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (m_done_ready) begin
            state_reg <= ST_IDLE;
          end
        end
        // idle and the spare encoding
        default: begin
          if (accept) begin
            state_reg <= ST_RUN;
            half_reg  <= hd_busy_reg[0];
          end else begin
            state_reg <= ST_IDLE;
          end
        end
      endcase

      hd_busy_reg <= (hd_busy_reg & ~hd_free) | half_taken;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      tag_reg         <= s_req_tag;
      slot_reg        <= s_req_slot;
      soft_reg        <= s_req_soft;
      set_reg         <= s_req_set;
      max_iter_reg    <= s_req_max_iter;
      stall_iters_reg <= s_req_stall_iters;
      offset_reg      <= s_req_offset;
    end

    if (kill) begin
      reason_reg <= stop_reason;
      layers_reg <= stop_layers;
    end
  end

  // The LLR table has one register copy per 16 lanes, kept apart in synthesis, because every
  // bit of a single copy would select in every lane of both sides.
  reg [`PLS_LLR_TABLE_W*LANE_COPIES-1:0] llr_reg;

  (* keep *)
  always @(posedge clk) begin
    if (accept) begin
      llr_reg <= {LANE_COPIES{s_req_llr}};
    end
  end

  assign m_done_valid  = rst_n && state_reg == ST_DONE;
  assign m_done_tag    = tag_reg;
  assign m_done_half   = half_reg;
  assign m_done_reason = reason_reg;
  assign m_done_layers = layers_reg;

  // PHASE 1 ISSUE
  wire                     p2_wr_en_a;
  wire                     p2_wr_en_b;
  wire                     p2_clear_next_a;
  wire                     p2_clear_next_b;
  reg  [           BA-1:0] p2c_addr_a_reg;
  reg  [           BA-1:0] p2c_addr_b_reg;
  reg  [           BA-1:0] p2d_addr_a_reg;
  reg  [           BA-1:0] p2d_addr_b_reg;

  wire                     s1_valid;
  wire                     s1_iter1;
  wire                     s1_first;
  wire                     s1_last;
  wire [              3:0] s1_layer;
  wire [              4:0] s1_pair;
  wire [              8:0] s1_index;
  wire                     s1_valid_a;
  wire                     s1_valid_b;
  wire                     s1_init_a;
  wire                     s1_init_b;
  wire [              7:0] s1_shift_a;
  wire [              7:0] s1_shift_b;
  /* verilator lint_off UNUSEDSIGNAL */  // the APP reads take the copies, the checker this one
  wire [           BA-1:0] s1_addr_a;
  wire [           BA-1:0] s1_addr_b;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   APP_COPIES-1:0] s1_app_rd_en_a;
  wire [   APP_COPIES-1:0] s1_app_rd_en_b;
  wire [BA*APP_COPIES-1:0] s1_app_rd_addr_a;
  wire [BA*APP_COPIES-1:0] s1_app_rd_addr_b;

  assign kill = state_reg == ST_RUN && stop;

  pls_core_issue #(
      .Z(Z),
      .APP_COPIES(APP_COPIES)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .kill(kill),
      .max_iter(max_iter_reg),
      .clear_next_en_a(p2_clear_next_a),
      .clear_next_addr_a(p2c_addr_a_reg),
      .clear_next_en_b(p2_clear_next_b),
      .clear_next_addr_b(p2c_addr_b_reg),
      .ch_rd_en(ch_rd_en),
      .ch_rd_addr_a(ch_rd_addr_a),
      .ch_rd_addr_b(ch_rd_addr_b),
      .hazard_stall(hazard_stall),
      .s1_valid(s1_valid),
      .s1_iter1(s1_iter1),
      .s1_first(s1_first),
      .s1_last(s1_last),
      .s1_layer(s1_layer),
      .s1_pair(s1_pair),
      .s1_index(s1_index),
      .s1_valid_a(s1_valid_a),
      .s1_valid_b(s1_valid_b),
      .s1_init_a(s1_init_a),
      .s1_init_b(s1_init_b),
      .s1_shift_a(s1_shift_a),
      .s1_shift_b(s1_shift_b),
      .s1_addr_a(s1_addr_a),
      .s1_addr_b(s1_addr_b),
      .s1_app_rd_en_a(s1_app_rd_en_a),
      .s1_app_rd_en_b(s1_app_rd_en_b),
      .s1_app_rd_addr_a(s1_app_rd_addr_a),
      .s1_app_rd_addr_b(s1_app_rd_addr_b)
  );

  assign ch_rd_slot = slot_reg;
  assign ch_rd_soft = soft_reg;
  assign ch_rd_set  = set_reg;

  // PHASE 1 CONTROL PIPELINE
  reg [            7:0] s2_shift_a_reg;
  reg [            7:0] s2_shift_b_reg;
  reg                   s2_valid_reg;
  reg                   s2_iter1_reg;
  reg                   s2_first_reg;
  reg                   s2_last_reg;
  reg [            3:0] s2_layer_reg;
  reg [            4:0] s2_pair_reg;
  reg [            8:0] s2_index_reg;
  reg                   s2_valid_a_reg;
  reg                   s2_valid_b_reg;

  reg                   s3_valid_reg;
  reg                   s3_iter1_reg;
  reg                   s3_first_reg;
  reg                   s3_last_reg;
  reg [            3:0] s3_layer_reg;
  reg [            4:0] s3_pair_reg;
  reg [            8:0] s3_index_reg;
  reg                   s3_valid_a_reg;
  reg                   s3_valid_b_reg;

  reg                   s4_valid_reg;
  reg                   s4_first_reg;
  reg                   s4_last_reg;
  reg [            3:0] s4_layer_reg;
  reg [            4:0] s4_pair_reg;
  reg                   s4_valid_a_reg;
  reg                   s4_valid_b_reg;

  reg                   s5_valid_reg;
  reg                   s5_first_reg;
  reg                   s5_last_reg;
  reg [            3:0] s5_layer_reg;
  reg [            4:0] s5_pair_reg;
  reg                   s5_valid_a_reg;
  reg                   s5_valid_b_reg;

  reg                   s6_valid_reg;
  reg                   s6_last_reg;
  reg [            3:0] s6_layer_reg;
  reg [            4:0] s6_pair_reg;

  // The channel selects and the first-pair flag of the running minimum have one register per 16
  // lanes, kept apart in synthesis, so that no single register drives a whole column.
  reg [LANE_COPIES-1:0] s2_chan_a_reg;
  reg [LANE_COPIES-1:0] s2_chan_b_reg;
  reg [LANE_COPIES-1:0] s6_first_reg;

  (* keep *)
  always @(posedge clk) begin
    s2_chan_a_reg <= {LANE_COPIES{s1_iter1 && s1_init_a}};
    s2_chan_b_reg <= {LANE_COPIES{s1_iter1 && s1_init_b}};
    s6_first_reg  <= {LANE_COPIES{s5_first_reg}};
  end

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
      s6_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s5_valid_reg <= s4_valid_reg;
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_shift_a_reg <= s1_shift_a;
    s2_shift_b_reg <= s1_shift_b;
    s2_iter1_reg   <= s1_iter1;
    s2_first_reg   <= s1_first;
    s2_last_reg    <= s1_last;
    s2_layer_reg   <= s1_layer;
    s2_pair_reg    <= s1_pair;
    s2_index_reg   <= s1_index;
    s2_valid_a_reg <= s1_valid_a;
    s2_valid_b_reg <= s1_valid_b;

    s3_iter1_reg   <= s2_iter1_reg;
    s3_first_reg   <= s2_first_reg;
    s3_last_reg    <= s2_last_reg;
    s3_layer_reg   <= s2_layer_reg;
    s3_pair_reg    <= s2_pair_reg;
    s3_index_reg   <= s2_index_reg;
    s3_valid_a_reg <= s2_valid_a_reg;
    s3_valid_b_reg <= s2_valid_b_reg;

    s4_first_reg   <= s3_first_reg;
    s4_last_reg    <= s3_last_reg;
    s4_layer_reg   <= s3_layer_reg;
    s4_pair_reg    <= s3_pair_reg;
    s4_valid_a_reg <= s3_valid_a_reg;
    s4_valid_b_reg <= s3_valid_b_reg;

    s5_first_reg   <= s4_first_reg;
    s5_last_reg    <= s4_last_reg;
    s5_layer_reg   <= s4_layer_reg;
    s5_pair_reg    <= s4_pair_reg;
    s5_valid_a_reg <= s4_valid_a_reg;
    s5_valid_b_reg <= s4_valid_b_reg;

    s6_last_reg    <= s5_last_reg;
    s6_layer_reg   <= s5_layer_reg;
    s6_pair_reg    <= s5_pair_reg;
  end

  // APP MEMORY
  // Array enables are gated by reset so that no access starts from a register that is not reset yet.
  wire [AW*Z-1:0] app_rd_a;
  wire [AW*Z-1:0] app_rd_b;
  wire [AW*Z-1:0] app_wr_a;
  wire [AW*Z-1:0] app_wr_b;

  // The write-back enable and address have a kept register per group of APP tiles, loaded in
  // the write-back section below, apart from the pair that the hard-decision store reads.
  reg  [   APP_COPIES-1:0] app_wr_en_a_reg;
  reg  [   APP_COPIES-1:0] app_wr_en_b_reg;
  reg  [BA*APP_COPIES-1:0] app_wr_addr_a_reg;
  reg  [BA*APP_COPIES-1:0] app_wr_addr_b_reg;

  pls_ram_1r1w #(
      .WIDTH (AW * Z),
      .DEPTH (`PLS_BANK_COLS),
      .ADDR_W(BA),
      .GROUPS(APP_COPIES)
  ) u_app_a (
      .clk(clk),
      .wr_en({APP_COPIES{rst_n}} & app_wr_en_a_reg),
      .wr_addr(app_wr_addr_a_reg),
      .wr_data(app_wr_a),
      .rd_en({APP_COPIES{rst_n}} & s1_app_rd_en_a),
      .rd_addr(s1_app_rd_addr_a),
      .rd_data(app_rd_a)
  );

  pls_ram_1r1w #(
      .WIDTH (AW * Z),
      .DEPTH (`PLS_BANK_COLS),
      .ADDR_W(BA),
      .GROUPS(APP_COPIES)
  ) u_app_b (
      .clk(clk),
      .wr_en({APP_COPIES{rst_n}} & app_wr_en_b_reg),
      .wr_addr(app_wr_addr_b_reg),
      .wr_data(app_wr_b),
      .rd_en({APP_COPIES{rst_n}} & s1_app_rd_en_b),
      .rd_addr(s1_app_rd_addr_b),
      .rd_data(app_rd_b)
  );

  // EDGE SIGNS, ADDRESSED BY SCHEDULE INDEX
  wire [Z-1:0] sign_rd_a;
  wire [Z-1:0] sign_rd_b;
  wire [Z-1:0] sign_wr_a;
  wire [Z-1:0] sign_wr_b;
  reg          p2b_valid_reg;
  reg          p2b_valid_a_reg;
  reg          p2b_valid_b_reg;
  reg  [  8:0] p2b_index_reg;

  pls_ram_1r1w #(
      .WIDTH (Z),
      .DEPTH (PLS_SCHED_LEN),
      .ADDR_W(9)
  ) u_sign_a (
      .clk(clk),
      .wr_en(rst_n && p2b_valid_reg && p2b_valid_a_reg),
      .wr_addr(p2b_index_reg),
      .wr_data(sign_wr_a),
      .rd_en(rst_n && s3_valid_reg && s3_valid_a_reg && !s3_iter1_reg),
      .rd_addr(s3_index_reg),
      .rd_data(sign_rd_a)
  );

  pls_ram_1r1w #(
      .WIDTH (Z),
      .DEPTH (PLS_SCHED_LEN),
      .ADDR_W(9)
  ) u_sign_b (
      .clk(clk),
      .wr_en(rst_n && p2b_valid_reg && p2b_valid_b_reg),
      .wr_addr(p2b_index_reg),
      .wr_data(sign_wr_b),
      .rd_en(rst_n && s3_valid_reg && s3_valid_b_reg && !s3_iter1_reg),
      .rd_addr(s3_index_reg),
      .rd_data(sign_rd_b)
  );

  // CHECK STATE PER LAYER
  // The old state is read with the first pair of a layer at stage 2 and held by the array for
  // the whole layer, so phase 1 picks each old magnitude at stage 3.
  wire    [     STATE_W-1:0] state_rd;
  wire    [`PLS_MAG_W*Z-1:0] d_min1;
  wire    [`PLS_MAG_W*Z-1:0] d_min2;
  wire    [         6*Z-1:0] d_index;
  wire    [           Z-1:0] d_sign;
  wire    [           Z-1:0] d_parity;
  wire                       d_load;
  reg                        d_valid_reg;
  reg     [      GROUPS-1:0] d_write_reg;
  reg     [    GROUPS*4-1:0] d_layer_reg;
  reg     [      GROUPS-1:0] state_rd_en_reg;
  reg     [    GROUPS*4-1:0] state_rd_layer_reg;
  reg     [     STATE_W-1:0] state_wr;

  integer                    lane;

  always @* begin
    for (lane = 0; lane < Z; lane = lane + 1) begin
      state_wr[lane*(IW+2*MW)+:IW+2*MW] = {
        d_index[lane*IW+:IW], d_min2[lane*MW+:MW], d_min1[lane*MW+:MW]
      };
    end
  end

  // Every group of check-state tiles has its own enable and address registers. The block is
  // kept so that synthesis does not join the equal copies back into one wide fan-out.
  (* keep *)
  always @(posedge clk) begin
    if (!rst_n || kill) begin
      d_write_reg     <= {GROUPS{1'b0}};
      state_rd_en_reg <= {GROUPS{1'b0}};
    end else begin
      d_write_reg     <= {GROUPS{d_load}};
      state_rd_en_reg <= {GROUPS{s1_valid && s1_first && !s1_iter1}};
    end

    if (d_load) begin
      d_layer_reg <= {GROUPS{s6_layer_reg}};
    end
    state_rd_layer_reg <= {GROUPS{s1_layer}};
  end

  pls_ram_1r1w #(
      .WIDTH (STATE_W),
      .DEPTH (`PLS_LAYERS),
      .ADDR_W(4),
      .GROUPS(GROUPS)
  ) u_state (
      .clk(clk),
      .wr_en({GROUPS{rst_n}} & d_write_reg),
      .wr_addr(d_layer_reg),
      .wr_data(state_wr),
      .rd_en({GROUPS{rst_n}} & state_rd_en_reg),
      .rd_addr(state_rd_layer_reg),
      .rd_data(state_rd)
  );

  // PHASE 1 DATAPATH
  wire [AW*Z-1:0] q_a;
  wire [AW*Z-1:0] q_b;
  wire [   Z-1:0] hd_read_a;
  wire [   Z-1:0] hd_read_b;

  pls_core_phase1 #(
      .Z(Z)
  ) u_phase1 (
      .clk(clk),
      .llr_table(llr_reg),
      .offset(offset_reg),
      .app_a(app_rd_a),
      .app_b(app_rd_b),
      .bins_a(ch_rd_bins_a),
      .bins_b(ch_rd_bins_b),
      .s2_chan_a(s2_chan_a_reg),
      .s2_chan_b(s2_chan_b_reg),
      .s2_shift_a(s2_shift_a_reg),
      .s2_shift_b(s2_shift_b_reg),
      .sign_a(sign_rd_a),
      .sign_b(sign_rd_b),
      .state(state_rd),
      .s3_pair(s3_pair_reg),
      .s3_use_old(!s3_iter1_reg),
      .s5_valid_a(s5_valid_a_reg),
      .s5_valid_b(s5_valid_b_reg),
      .q_a(q_a),
      .q_b(q_b),
      .hd_a(hd_read_a),
      .hd_b(hd_read_b),
      .s6_valid(s6_valid_reg),
      .s6_first(s6_first_reg),
      .s6_last(s6_last_reg),
      .s6_pair(s6_pair_reg),
      .d_min1(d_min1),
      .d_min2(d_min2),
      .d_index(d_index),
      .d_sign(d_sign),
      .d_parity(d_parity)
  );

  // VARIABLE-TO-CHECK FIFO
  reg  [            GROUPS-1:0] fifo_wr_en_reg;
  reg  [            GROUPS-1:0] fifo_rd_en_reg;
  reg  [GROUPS*FIFO_ADDR_W-1:0] fifo_wr_ptr_reg;
  reg  [GROUPS*FIFO_ADDR_W-1:0] fifo_rd_ptr_reg;
  wire [            FIFO_W-1:0] fifo_rd_data;
  wire                          p2_issue;
  wire                          p2_issue_next;

  pls_ram_1r1w #(
      .WIDTH (FIFO_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W),
      .GROUPS(GROUPS)
  ) u_fifo (
      .clk(clk),
      .wr_en({GROUPS{rst_n}} & fifo_wr_en_reg),
      .wr_addr(fifo_wr_ptr_reg),
      .wr_data({hd_read_b, hd_read_a, q_b, q_a}),
      .rd_en({GROUPS{rst_n}} & fifo_rd_en_reg),
      .rd_addr(fifo_rd_ptr_reg),
      .rd_data(fifo_rd_data)
  );

  // Every group of FIFO tiles has its own enable and pointer registers, kept apart as those of
  // the check state. The read enables load the phase-2 issue of the next cycle.
  integer group;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr_en_reg <= {GROUPS{1'b0}};
      fifo_rd_en_reg <= {GROUPS{1'b0}};
    end else begin
      fifo_wr_en_reg <= {GROUPS{s4_valid_reg && !kill}};
      fifo_rd_en_reg <= {GROUPS{p2_issue_next}};
    end

    if (!rst_n || accept) begin
      fifo_wr_ptr_reg <= {GROUPS * FIFO_ADDR_W{1'b0}};
      fifo_rd_ptr_reg <= {GROUPS * FIFO_ADDR_W{1'b0}};
    end else begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (s5_valid_reg && !kill) begin
          fifo_wr_ptr_reg[group*FIFO_ADDR_W+:FIFO_ADDR_W] <=
              fifo_wr_ptr_reg[group*FIFO_ADDR_W+:FIFO_ADDR_W] + 1'b1;
        end
        if (p2_issue && !kill) begin
          fifo_rd_ptr_reg[group*FIFO_ADDR_W+:FIFO_ADDR_W] <=
              fifo_rd_ptr_reg[group*FIFO_ADDR_W+:FIFO_ADDR_W] + 1'b1;
        end
      end
    end
  end

  // FINISHED LAYERS WAITING FOR PHASE 2
  wire p2_load;
  wire d_valid_next;

  assign d_load       = s6_valid_reg && s6_last_reg;
  assign d_valid_next = !kill && (d_load || (d_valid_reg && !p2_load));

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= d_valid_next;
    end
  end

  // PHASE 2 SEQUENCE
  localparam integer P2_ENTRY_W = 34;
  localparam integer P2_ADDR_B = 0;
  localparam integer P2_ADDR_A = 7;
  localparam integer P2_SHIFT_B = 14;
  localparam integer P2_SHIFT_A = 22;
  localparam integer P2_VALID_B = 30;
  localparam integer P2_VALID_A = 31;
  localparam integer P2_LAST = 32;
  localparam integer P2_LAYER15 = 33;

  localparam integer P2_LOOK_W = P2_ENTRY_W - 2 * BA + 16;  // addresses still as columns

  // The column-to-address table is applied one stage after the schedule table.
  function automatic [P2_LOOK_W-1:0] p2_look;
    input [8:0] index;
    begin
      p2_look = {
        pls_sched_layer(index) == 4'd15,
        pls_sched_last_pair(index),
        pls_sched_valid_a(index),
        pls_sched_valid_b(index),
        pls_sched_shift_a(index, Z64),
        pls_sched_shift_b(index, Z64),
        pls_sched_col_a(index),
        pls_sched_col_b(index)
      };
    end
  endfunction

  function automatic [P2_ENTRY_W-1:0] p2_look_entry;
    input [P2_LOOK_W-1:0] look;
    begin
      p2_look_entry = {look[P2_LOOK_W-1:16], pls_col_addr(look[15:8]), pls_col_addr(look[7:0])};
    end
  endfunction

  function automatic [P2_ENTRY_W-1:0] p2_entry;
    input [8:0] index;
    begin
      p2_entry = p2_look_entry(p2_look(index));
    end
  endfunction

  // The entry of the issuing pair and the next one are held in registers, the columns of the
  // one after them too, and the table is read three entries ahead, so that no table lookup lies
  // on the issue path and the two tables sit in separate stages.
  reg  [           8:0] p2_index_reg;
  reg  [           8:0] p2_fetch_index_reg;  // three entries after p2_index_reg
  reg  [           4:0] p2_pair_reg;
  reg                   p2_in_layer_reg;
  reg  [P2_ENTRY_W-1:0] p2_now_reg;
  reg  [P2_ENTRY_W-1:0] p2_ahead_reg;
  reg  [ P2_LOOK_W-1:0] p2_look_reg;
  reg  [          26:0] p2_fetch_copy_reg;  // for the fields, column A and column B
  /* verilator lint_off UNUSEDSIGNAL */  // each copy reads its own part of the entry
  wire [ P2_LOOK_W-1:0] p2_look_fields;
  wire [ P2_LOOK_W-1:0] p2_look_col_a;
  wire [ P2_LOOK_W-1:0] p2_look_col_b;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [P2_ENTRY_W-1:0] p2_now;
  wire                  p2_in_layer_next;

  assign p2_now = p2_now_reg;
  assign p2_issue = state_reg == ST_RUN && (p2_in_layer_reg || d_valid_reg);
  assign p2_load = p2_issue && !p2_in_layer_reg;
  assign p2_in_layer_next = !accept && !kill && (p2_issue ? !p2_now[P2_LAST] : p2_in_layer_reg);
  assign p2_issue_next = (accept || (state_reg == ST_RUN && !kill))
      && (p2_in_layer_next || d_valid_next);

  always @(posedge clk) begin
    if (!rst_n || accept || kill) begin
      p2_index_reg       <= 9'd0;
      p2_fetch_index_reg <= 9'd3;
      p2_pair_reg        <= 5'd0;
      p2_now_reg         <= p2_entry(9'd0);
      p2_ahead_reg       <= p2_entry(9'd1);
      p2_look_reg        <= p2_look(9'd2);
    end else if (p2_issue) begin
      p2_index_reg <= (p2_index_reg == LAST_INDEX) ? 9'd0 : p2_index_reg + 9'd1;
      p2_fetch_index_reg <= (p2_fetch_index_reg == LAST_INDEX) ? 9'd0 : p2_fetch_index_reg + 9'd1;
      p2_pair_reg <= p2_now[P2_LAST] ? 5'd0 : p2_pair_reg + 5'd1;
      p2_now_reg <= p2_ahead_reg;
      p2_ahead_reg <= p2_look_entry(p2_look_reg);
      p2_look_reg <= {p2_look_fields[P2_LOOK_W-1:16], p2_look_col_a[15:8], p2_look_col_b[7:0]};
    end
  end

  // The table is read through three kept copies of the fetch index, one per group of fields,
  // because the single index register drove the whole table.
  assign p2_look_fields = p2_look(p2_fetch_copy_reg[18+:9]);
  assign p2_look_col_a  = p2_look(p2_fetch_copy_reg[9+:9]);
  assign p2_look_col_b  = p2_look(p2_fetch_copy_reg[0+:9]);

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n || accept || kill) begin
      p2_fetch_copy_reg <= {3{9'd3}};
    end else if (p2_issue) begin
      p2_fetch_copy_reg <= {3{(p2_fetch_index_reg == LAST_INDEX) ? 9'd0 : p2_fetch_index_reg + 9'd1}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_in_layer_reg <= 1'b0;
    end else begin
      p2_in_layer_reg <= p2_in_layer_next;
    end
  end

  // PHASE 2 CONTROL PIPELINE
  reg           p2a_valid_reg;
  reg           p2a_last_reg;
  reg           p2a_iter_end_reg;
  reg           p2a_valid_a_reg;
  reg           p2a_valid_b_reg;
  reg  [   8:0] p2a_index_reg;
  reg  [   7:0] p2a_shift_a_reg;
  reg  [   7:0] p2a_shift_b_reg;
  reg  [BA-1:0] p2a_addr_a_reg;
  reg  [BA-1:0] p2a_addr_b_reg;

  reg           p2b_last_reg;
  reg           p2b_iter_end_reg;
  reg           p2b_parity_zero_reg;
  reg  [   7:0] p2b_shift_a_reg;
  reg  [   7:0] p2b_shift_b_reg;
  reg  [BA-1:0] p2b_addr_a_reg;
  reg  [BA-1:0] p2b_addr_b_reg;

  reg           p2c_valid_reg;
  reg           p2c_last_reg;
  reg           p2c_iter_end_reg;
  reg           p2c_parity_zero_reg;
  reg           p2c_valid_a_reg;
  reg           p2c_valid_b_reg;

  reg           p2d_valid_reg;
  reg           p2d_valid_a_reg;
  reg           p2d_valid_b_reg;

  wire          parity_zero;

  always @(posedge clk) begin
    if (!rst_n) begin
      p2a_valid_reg <= 1'b0;
      p2b_valid_reg <= 1'b0;
      p2c_valid_reg <= 1'b0;
      p2d_valid_reg <= 1'b0;
    end else begin
      // The pair that decided the stop still writes back, and every later pair is dropped.
      p2a_valid_reg <= p2_issue && !kill;
      p2b_valid_reg <= p2a_valid_reg && !kill;
      p2c_valid_reg <= p2b_valid_reg && !kill;
      p2d_valid_reg <= p2c_valid_reg;
    end
  end

  always @(posedge clk) begin
    p2a_last_reg        <= p2_now[P2_LAST];
    p2a_iter_end_reg    <= p2_now[P2_LAYER15] && p2_now[P2_LAST];
    p2a_valid_a_reg     <= p2_now[P2_VALID_A];
    p2a_valid_b_reg     <= p2_now[P2_VALID_B];
    p2a_index_reg       <= p2_index_reg;
    p2a_shift_a_reg     <= p2_now[P2_SHIFT_A+:8];
    p2a_shift_b_reg     <= p2_now[P2_SHIFT_B+:8];
    p2a_addr_a_reg      <= p2_now[P2_ADDR_A+:BA];
    p2a_addr_b_reg      <= p2_now[P2_ADDR_B+:BA];

    p2b_last_reg        <= p2a_last_reg;
    p2b_iter_end_reg    <= p2a_iter_end_reg;
    p2b_parity_zero_reg <= parity_zero;
    p2b_valid_a_reg     <= p2a_valid_a_reg;
    p2b_valid_b_reg     <= p2a_valid_b_reg;
    p2b_index_reg       <= p2a_index_reg;
    p2b_shift_a_reg     <= p2a_shift_a_reg;
    p2b_shift_b_reg     <= p2a_shift_b_reg;
    p2b_addr_a_reg      <= p2a_addr_a_reg;
    p2b_addr_b_reg      <= p2a_addr_b_reg;

    p2c_last_reg        <= p2b_last_reg;
    p2c_iter_end_reg    <= p2b_iter_end_reg;
    p2c_parity_zero_reg <= p2b_parity_zero_reg;
    p2c_valid_a_reg     <= p2b_valid_a_reg;
    p2c_valid_b_reg     <= p2b_valid_b_reg;
    p2c_addr_a_reg      <= p2b_addr_a_reg;
    p2c_addr_b_reg      <= p2b_addr_b_reg;

    p2d_valid_a_reg     <= p2c_valid_a_reg;
    p2d_valid_b_reg     <= p2c_valid_b_reg;
    p2d_addr_a_reg      <= p2c_addr_a_reg;
    p2d_addr_b_reg      <= p2c_addr_b_reg;
  end

  // PHASE 2 DATAPATH
  wire       flip_any;
  wire       weight_valid;
  wire [8:0] weight_count;

  pls_core_phase2 #(
      .Z(Z)
  ) u_phase2 (
      .clk(clk),
      .rst_n(rst_n),
      .load(p2_load),
      .d_min1(d_min1),
      .d_min2(d_min2),
      .d_index(d_index),
      .d_sign(d_sign),
      .d_parity(d_parity),
      .parity_zero(parity_zero),
      .weight_valid(weight_valid),
      .weight_count(weight_count),
      .issue_first(!p2_in_layer_reg),
      .issue_pair(p2_pair_reg),
      .q_a(fifo_rd_data[0+:AW*Z]),
      .q_b(fifo_rd_data[AW*Z+:AW*Z]),
      .hd_a(fifo_rd_data[2*AW*Z+:Z]),
      .hd_b(fifo_rd_data[2*AW*Z+Z+:Z]),
      .a_valid_a(p2a_valid_reg && p2a_valid_a_reg),
      .a_valid_b(p2a_valid_reg && p2a_valid_b_reg),
      .sign_a(sign_wr_a),
      .sign_b(sign_wr_b),
      .b_shift_a(p2b_shift_a_reg),
      .b_shift_b(p2b_shift_b_reg),
      .flip_any(flip_any),
      .app_a(app_wr_a),
      .app_b(app_wr_b)
  );

  // CONVERGENCE MONITOR
  pls_core_monitor u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .max_iter(max_iter_reg),
      .stall_iters(stall_iters_reg),
      .pair_valid(p2c_valid_reg),
      .pair_last(p2c_last_reg),
      .pair_iter_end(p2c_iter_end_reg),
      .pair_flip(flip_any),
      .pair_parity_zero(p2c_parity_zero_reg),
      .weight_valid(weight_valid),
      .weight_count(weight_count),
      .stop(stop),
      .stop_reason(stop_reason),
      .stop_layers(stop_layers)
  );

  // WRITE-BACK
  reg [Z-1:0] hd_wr_a;
  reg [Z-1:0] hd_wr_b;

  assign p2_wr_en_a = rst_n && p2d_valid_reg && p2d_valid_a_reg;
  assign p2_wr_en_b = rst_n && p2d_valid_reg && p2d_valid_b_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      app_wr_en_a_reg <= {APP_COPIES{1'b0}};
      app_wr_en_b_reg <= {APP_COPIES{1'b0}};
    end else begin
      app_wr_en_a_reg <= {APP_COPIES{p2c_valid_reg && p2c_valid_a_reg}};
      app_wr_en_b_reg <= {APP_COPIES{p2c_valid_reg && p2c_valid_b_reg}};
    end
    app_wr_addr_a_reg <= {APP_COPIES{p2c_addr_a_reg}};
    app_wr_addr_b_reg <= {APP_COPIES{p2c_addr_b_reg}};
  end

  // The issue sequencer gets each write-back one cycle early and times it itself.
  assign p2_clear_next_a = p2c_valid_reg && p2c_valid_a_reg;
  assign p2_clear_next_b = p2c_valid_reg && p2c_valid_b_reg;

  always @* begin
    for (lane = 0; lane < Z; lane = lane + 1) begin
      hd_wr_a[lane] = app_wr_a[lane*AW+AW-1];
      hd_wr_b[lane] = app_wr_b[lane*AW+AW-1];
    end
  end

  pls_core_hd_mem #(
      .Z(Z)
  ) u_hd (
      .clk(clk),
      .rst_n(rst_n),
      .wr_half(half_reg),
      .wr_en_a(p2_wr_en_a),
      .wr_addr_a(p2d_addr_a_reg),
      .wr_data_a(hd_wr_a),
      .wr_en_b(p2_wr_en_b),
      .wr_addr_b(p2d_addr_b_reg),
      .wr_data_b(hd_wr_b),
      .chk_rd_en(chk_rd_en),
      .chk_rd_half(chk_rd_half),
      .chk_rd_col(chk_rd_col),
      .chk_rd_data(chk_rd_data),
      .out_rd_en(out_rd_en),
      .out_rd_half(out_rd_half),
      .out_rd_col(out_rd_col),
      .out_rd_data(out_rd_data)
  );

endmodule
