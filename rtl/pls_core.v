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
    input  wire                         s_req_fmt,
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

  localparam integer AW = `PLS_APP_W;
  localparam integer BA = `PLS_BANK_ADDR_W;
  localparam integer FIFO_W = (2 * AW + 2) * Z;  // q and phase-1 hard decision of both sides
  localparam integer LANE_COPIES = Z / 16;  // lane select copies, one per 16 lanes
  localparam integer APP_COPIES = 4;  // write-back copies per APP array
  localparam integer MW = `PLS_MAG_W;
  localparam integer IW = 6;  // edge position in a layer
  localparam integer STATE_W = (IW + 2 * MW) * Z;  // index, min2 and min1 per lane

  // REQUEST AND RESULT
  wire                                    accept;
  wire                                    kill;
  wire                                    running;
  wire                                    half;
  wire                                    fmt;
  wire [                 `PLS_ITER_W-1:0] max_iter;
  wire [                `PLS_STALL_W-1:0] stall_iters;
  wire [           `PLS_DEC_OFFSET_W-1:0] offset;
  wire [`PLS_LLR_TABLE_W*LANE_COPIES-1:0] llr_table;
  wire                                    stop;
  wire [               `PLS_REASON_W-1:0] stop_reason;
  wire [           `PLS_LAYERS_RUN_W-1:0] stop_layers;

  pls_core_request #(
      .Z(Z)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_tag(s_req_tag),
      .s_req_slot(s_req_slot),
      .s_req_soft(s_req_soft),
      .s_req_set(s_req_set),
      .s_req_llr(s_req_llr),
      .s_req_max_iter(s_req_max_iter),
      .s_req_stall_iters(s_req_stall_iters),
      .s_req_offset(s_req_offset),
      .s_req_fmt(s_req_fmt),
      .m_done_valid(m_done_valid),
      .m_done_ready(m_done_ready),
      .m_done_tag(m_done_tag),
      .m_done_half(m_done_half),
      .m_done_reason(m_done_reason),
      .m_done_layers(m_done_layers),
      .hd_free(hd_free),
      .stop(stop),
      .stop_reason(stop_reason),
      .stop_layers(stop_layers),
      .accept(accept),
      .kill(kill),
      .running(running),
      .half(half),
      .fmt(fmt),
      .ch_rd_slot(ch_rd_slot),
      .ch_rd_soft(ch_rd_soft),
      .ch_rd_set(ch_rd_set),
      .max_iter(max_iter),
      .stall_iters(stall_iters),
      .offset(offset),
      .llr_table(llr_table)
  );

  // PHASE 1 ISSUE
  wire                     p2_clear_next_a;
  wire                     p2_clear_next_b;
  wire [           BA-1:0] p2c_addr_a;
  wire [           BA-1:0] p2c_addr_b;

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

  pls_core_issue #(
      .Z(Z),
      .APP_COPIES(APP_COPIES)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .start_fmt(s_req_fmt),
      .kill(kill),
      .max_iter(max_iter),
      .clear_next_en_a(p2_clear_next_a),
      .clear_next_addr_a(p2c_addr_a),
      .clear_next_en_b(p2_clear_next_b),
      .clear_next_addr_b(p2c_addr_b),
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

  // PHASE 1 CONTROL PIPELINE
  wire [LANE_COPIES-1:0] s2_chan_a;
  wire [LANE_COPIES-1:0] s2_chan_b;
  wire [            7:0] s2_shift_a;
  wire [            7:0] s2_shift_b;
  wire                   s3_sign_rd_en_a;
  wire                   s3_sign_rd_en_b;
  wire [            8:0] s3_index;
  wire [            4:0] s3_pair;
  wire                   s3_iter1;
  wire                   s4_valid;
  wire                   s5_valid;
  wire                   s5_valid_a;
  wire                   s5_valid_b;
  wire                   s6_valid;
  wire [LANE_COPIES-1:0] s6_first;
  wire                   s6_last;
  wire [            4:0] s6_pair;
  wire [            3:0] s6_layer;
  wire                   d_load;

  pls_core_phase1_ctrl #(
      .Z(Z)
  ) u_phase1_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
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
      .s2_chan_a(s2_chan_a),
      .s2_chan_b(s2_chan_b),
      .s2_shift_a(s2_shift_a),
      .s2_shift_b(s2_shift_b),
      .s3_sign_rd_en_a(s3_sign_rd_en_a),
      .s3_sign_rd_en_b(s3_sign_rd_en_b),
      .s3_index(s3_index),
      .s3_pair(s3_pair),
      .s3_iter1(s3_iter1),
      .s4_valid(s4_valid),
      .s5_valid(s5_valid),
      .s5_valid_a(s5_valid_a),
      .s5_valid_b(s5_valid_b),
      .s6_valid(s6_valid),
      .s6_first(s6_first),
      .s6_last(s6_last),
      .s6_pair(s6_pair),
      .s6_layer(s6_layer),
      .d_load(d_load)
  );

  // ARRAYS
  wire [   AW*Z-1:0] app_rd_a;
  wire [   AW*Z-1:0] app_rd_b;
  wire [   AW*Z-1:0] app_wr_a;
  wire [   AW*Z-1:0] app_wr_b;
  wire [      Z-1:0] sign_rd_a;
  wire [      Z-1:0] sign_rd_b;
  wire [      Z-1:0] sign_wr_a;
  wire [      Z-1:0] sign_wr_b;
  wire               sign_wr_en_a;
  wire               sign_wr_en_b;
  wire [        8:0] sign_wr_index;
  wire [STATE_W-1:0] state_rd;
  wire [   MW*Z-1:0] d_min1;
  wire [   MW*Z-1:0] d_min2;
  wire [   IW*Z-1:0] d_index;
  wire [      Z-1:0] d_sign;
  wire [      Z-1:0] d_parity;
  wire [   AW*Z-1:0] q_a;
  wire [   AW*Z-1:0] q_b;
  wire [      Z-1:0] hd_read_a;
  wire [      Z-1:0] hd_read_b;
  wire [ FIFO_W-1:0] fifo_rd_data;
  wire               p2_issue;
  wire               p2_issue_next;

  pls_core_mem #(
      .Z(Z),
      .APP_COPIES(APP_COPIES)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .accept(accept),
      .kill(kill),
      .app_rd_en_a(s1_app_rd_en_a),
      .app_rd_en_b(s1_app_rd_en_b),
      .app_rd_addr_a(s1_app_rd_addr_a),
      .app_rd_addr_b(s1_app_rd_addr_b),
      .app_rd_a(app_rd_a),
      .app_rd_b(app_rd_b),
      .app_wr_next_a(p2_clear_next_a),
      .app_wr_next_b(p2_clear_next_b),
      .app_wr_next_addr_a(p2c_addr_a),
      .app_wr_next_addr_b(p2c_addr_b),
      .app_wr_a(app_wr_a),
      .app_wr_b(app_wr_b),
      .sign_rd_en_a(s3_sign_rd_en_a),
      .sign_rd_en_b(s3_sign_rd_en_b),
      .sign_rd_index(s3_index),
      .sign_rd_a(sign_rd_a),
      .sign_rd_b(sign_rd_b),
      .sign_wr_en_a(sign_wr_en_a),
      .sign_wr_en_b(sign_wr_en_b),
      .sign_wr_index(sign_wr_index),
      .sign_wr_a(sign_wr_a),
      .sign_wr_b(sign_wr_b),
      .state_rd_next(s1_valid && s1_first && !s1_iter1),
      .state_rd_layer_next(s1_layer),
      .state_rd(state_rd),
      .d_load(d_load),
      .d_layer(s6_layer),
      .d_min1(d_min1),
      .d_min2(d_min2),
      .d_index(d_index),
      .fifo_wr_next(s4_valid),
      .fifo_wr(s5_valid),
      .fifo_wr_data({hd_read_b, hd_read_a, q_b, q_a}),
      .fifo_rd_next(p2_issue_next),
      .fifo_rd(p2_issue),
      .fifo_rd_data(fifo_rd_data)
  );

  // PHASE 1 DATAPATH
  pls_core_phase1 #(
      .Z(Z)
  ) u_phase1 (
      .clk(clk),
      .llr_table(llr_table),
      .offset(offset),
      .app_a(app_rd_a),
      .app_b(app_rd_b),
      .bins_a(ch_rd_bins_a),
      .bins_b(ch_rd_bins_b),
      .s2_chan_a(s2_chan_a),
      .s2_chan_b(s2_chan_b),
      .s2_shift_a(s2_shift_a),
      .s2_shift_b(s2_shift_b),
      .sign_a(sign_rd_a),
      .sign_b(sign_rd_b),
      .state(state_rd),
      .s3_pair(s3_pair),
      .s3_use_old(!s3_iter1),
      .s5_valid_a(s5_valid_a),
      .s5_valid_b(s5_valid_b),
      .q_a(q_a),
      .q_b(q_b),
      .hd_a(hd_read_a),
      .hd_b(hd_read_b),
      .s6_valid(s6_valid),
      .s6_first(s6_first),
      .s6_last(s6_last),
      .s6_pair(s6_pair),
      .d_min1(d_min1),
      .d_min2(d_min2),
      .d_index(d_index),
      .d_sign(d_sign),
      .d_parity(d_parity)
  );

  // PHASE 2 SCHEDULE AND CONTROL PIPELINE
  wire          p2_load;
  wire          p2_first;
  wire [   4:0] p2_pair;
  wire          p2a_valid_a;
  wire          p2a_valid_b;
  wire [   7:0] p2b_shift_a;
  wire [   7:0] p2b_shift_b;
  wire          p2c_valid;
  wire          p2c_last;
  wire          p2c_iter_end;
  wire          p2c_parity_zero;
  wire          p2_wr_en_a;
  wire          p2_wr_en_b;
  wire [BA-1:0] p2d_addr_a;
  wire [BA-1:0] p2d_addr_b;
  wire          parity_zero;

  pls_core_phase2_ctrl #(
      .Z(Z)
  ) u_phase2_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .accept(accept),
      .accept_fmt(s_req_fmt),
      .kill(kill),
      .running(running),
      .d_load(d_load),
      .issue(p2_issue),
      .issue_next(p2_issue_next),
      .load(p2_load),
      .issue_first(p2_first),
      .issue_pair(p2_pair),
      .a_valid_a(p2a_valid_a),
      .a_valid_b(p2a_valid_b),
      .parity_zero(parity_zero),
      .sign_wr_en_a(sign_wr_en_a),
      .sign_wr_en_b(sign_wr_en_b),
      .sign_wr_index(sign_wr_index),
      .b_shift_a(p2b_shift_a),
      .b_shift_b(p2b_shift_b),
      .pair_valid(p2c_valid),
      .pair_last(p2c_last),
      .pair_iter_end(p2c_iter_end),
      .pair_parity_zero(p2c_parity_zero),
      .wr_next_a(p2_clear_next_a),
      .wr_next_b(p2_clear_next_b),
      .wr_next_addr_a(p2c_addr_a),
      .wr_next_addr_b(p2c_addr_b),
      .wr_en_a(p2_wr_en_a),
      .wr_en_b(p2_wr_en_b),
      .wr_addr_a(p2d_addr_a),
      .wr_addr_b(p2d_addr_b)
  );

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
      .issue_first(p2_first),
      .issue_pair(p2_pair),
      .q_a(fifo_rd_data[0+:AW*Z]),
      .q_b(fifo_rd_data[AW*Z+:AW*Z]),
      .hd_a(fifo_rd_data[2*AW*Z+:Z]),
      .hd_b(fifo_rd_data[2*AW*Z+Z+:Z]),
      .a_valid_a(p2a_valid_a),
      .a_valid_b(p2a_valid_b),
      .sign_a(sign_wr_a),
      .sign_b(sign_wr_b),
      .b_shift_a(p2b_shift_a),
      .b_shift_b(p2b_shift_b),
      .flip_any(flip_any),
      .app_a(app_wr_a),
      .app_b(app_wr_b)
  );

  // CONVERGENCE MONITOR
  pls_core_monitor u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .fmt(fmt),
      .max_iter(max_iter),
      .stall_iters(stall_iters),
      .pair_valid(p2c_valid),
      .pair_last(p2c_last),
      .pair_iter_end(p2c_iter_end),
      .pair_flip(flip_any),
      .pair_parity_zero(p2c_parity_zero),
      .weight_valid(weight_valid),
      .weight_count(weight_count),
      .stop(stop),
      .stop_reason(stop_reason),
      .stop_layers(stop_layers)
  );

  // HARD DECISIONS
  // The new hard decision of a column is the sign of its written APP value.
  reg     [Z-1:0] hd_wr_a;
  reg     [Z-1:0] hd_wr_b;
  integer         lane;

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
      .wr_half(half),
      .wr_en_a(p2_wr_en_a),
      .wr_addr_a(p2d_addr_a),
      .wr_data_a(hd_wr_a),
      .wr_en_b(p2_wr_en_b),
      .wr_addr_b(p2d_addr_b),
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
