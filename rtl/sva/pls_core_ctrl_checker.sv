// Handshake, memory-ownership and sequencing rules of the min-sum core.

`include "pls_defs.vh"

module pls_core_ctrl_checker (
    input wire       clk,
    input wire       rst_n,
    input wire       s_req_ready,
    input wire       s_req_fmt,
    input wire       m_done_valid,
    input wire       m_done_ready,
    input wire [5:0] m_done_tag,
    input wire       m_done_half,
    input wire [1:0] m_done_reason,
    input wire [9:0] m_done_layers,
    input wire       chk_rd_en,
    input wire       chk_rd_half,
    input wire       out_rd_en,
    input wire       out_rd_half,
    input wire [1:0] hd_free,
    input wire [1:0] state_reg,
    input wire       fmt_reg,
    input wire [5:0] max_iter_reg,
    input wire [1:0] hd_busy_reg,
    input wire       half_reg,
    input wire       accept,
    input wire       kill,
    input wire       s5_valid_reg,
    input wire       p2_issue,
    input wire       p2_load,
    input wire       d_load,
    input wire       d_valid_reg,
    input wire       p2_wr_en_a,
    input wire       p2_wr_en_b,
    input wire       p2_clear_next_a,
    input wire       p2_clear_next_b,
    input wire       p2c_valid_reg,
    input wire       p2c_last_reg,
    input wire       p2c_iter_end_reg,
    input wire       weight_valid,
    input wire       fifo_wr_en_copy,
    input wire       fifo_rd_en_copy,
    input wire       state_rd_en,
    input wire       state_rd_en_copy,
    input wire [1:0] app_wr_en_copy,
    input wire [1:0] app_rd_en,
    input wire [1:0] app_rd_en_copy,
    input wire       app_rd_addr_copy_equal,
    input wire       p2_entry_current,
    input wire       p2_index_end_current,
    input wire       p2_fmt_current
);

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // RESET HISTORY
  // Bit k is rst_n as sampled k + 1 edges back. The disable condition reads rst_n as it is
  // after the edge, so at the edge that samples a one-cycle reset the reset has already ended,
  // and bit 0 keeps that edge disabled.
  logic [1:0] rst_n_past;
  always @(posedge clk) rst_n_past <= {rst_n_past[0], rst_n};

  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;
  localparam integer FIFO_DEPTH = 32;
  localparam [9:0] ONE_ITERATION_4K = `PLS_LAYERS;
  localparam [9:0] ONE_ITERATION_2K = `PLS_LAYERS_2K;

  // Layers of one iteration in the format of the decode
  wire [9:0] one_iteration_layers = fmt_reg ? ONE_ITERATION_2K : ONE_ITERATION_4K;

  // FIXED LATENCIES
  // The pipeline issues the APP read one cycle after the channel read, and the hard-decision
  // store has one request stage before its arrays.
  initial begin
    if (`PLS_BUF_RD_LAT != 2) $error("core pipeline is built for a channel read latency of 2");
    if (`PLS_HD_RD_LAT != 2) $error("hard-decision read path is built for a latency of 2");
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_req_ready && !m_done_valid);

  // ARRAY CONTROL COPIES
  // The first copy stands for every group, whose equality the RAM wrapper checker asserts.
  a_fifo_wr_en_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) fifo_wr_en_copy == s5_valid_reg);

  a_fifo_rd_en_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) fifo_rd_en_copy == p2_issue);

  // The prefetched phase-2 entry is that of the phase-2 index.
  a_p2_entry_current :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) p2_entry_current);

  // The wrap of the phase-2 index is taken from the entry that ends the last layer.
  a_p2_index_end :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) p2_index_end_current);

  // Phase 2 reads the table in the format of the decode.
  a_p2_fmt :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      state_reg == ST_RUN |-> p2_fmt_current);

  a_app_wr_en_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) app_wr_en_copy == {p2_wr_en_b, p2_wr_en_a});

  a_state_rd_en_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) state_rd_en_copy == state_rd_en);

  a_app_rd_en_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) app_rd_en_copy == app_rd_en);

  a_app_rd_addr_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) app_rd_addr_copy_equal);

  // The format selects the schedule for the whole decode.
  a_fmt_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) accept |-> !$isunknown(
      s_req_fmt
  ));

  // RESULT HANDSHAKE
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      m_done_tag
  ) && $stable(
      m_done_half
  ) && $stable(
      m_done_reason
  ) && $stable(
      m_done_layers
  ));

  a_done_layers_min :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_done_valid |-> m_done_layers >= one_iteration_layers);

  // MAX_ITER of zero runs one iteration.
  a_max_iter_zero_one_iteration :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      m_done_valid && max_iter_reg == 6'd0 |-> m_done_layers <= one_iteration_layers);

  a_done_reason_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) m_done_valid |-> m_done_reason != 2'd3);

  // HARD-DECISION HALVES
  a_accept_free_half :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) accept |-> hd_busy_reg != 2'b11);

  a_free_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) (hd_free & ~hd_busy_reg) == 2'b00);

  a_free_not_decoding :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) state_reg == ST_RUN |-> !hd_free[half_reg]);

  a_readers_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      chk_rd_en && out_rd_en |-> chk_rd_half != out_rd_half);

  a_chk_not_decoding :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      chk_rd_en && state_reg == ST_RUN |-> chk_rd_half != half_reg);

  a_out_not_decoding :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      out_rd_en && state_reg == ST_RUN |-> out_rd_half != half_reg);

  // The pair that decided the stop is the last one written.
  a_write_only_running :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n_past[0] && (p2_wr_en_a || p2_wr_en_b) |-> state_reg == ST_RUN || (state_reg == ST_DONE && $past(
      kill
  )));

  // The issue sequencer times its pending-column clear from this notice.
  a_write_back_announced :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n_past[0] |-> p2_wr_en_a == $past(
      p2_clear_next_a
  ) && p2_wr_en_b == $past(
      p2_clear_next_b
  ));

  // VARIABLE-TO-CHECK FIFO
  integer fifo_count;

  always @(posedge clk) begin
    if (!rst_n || accept) begin
      fifo_count <= 0;
    end else if (kill) begin
      fifo_count <= 0;
    end else begin
      fifo_count <= fifo_count + (s5_valid_reg ? 1 : 0) - (p2_issue ? 1 : 0);
    end
  end

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) fifo_count <= FIFO_DEPTH);

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) p2_issue && !kill |-> fifo_count > 0);

  // FINISHED-LAYER HOLDING REGISTER
  a_layer_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) d_load && d_valid_reg |-> p2_load);

  // SYNDROME WEIGHT COMPLETE AT THE ITERATION DECISION
  integer weights_due;

  always @(posedge clk) begin
    if (!rst_n || accept) begin
      weights_due <= 0;
    end else begin
      weights_due <= weights_due + (p2_load ? 1 : 0) - (weight_valid ? 1 : 0);
    end
  end

  // Only the layer that phase 2 took up in the last three cycles may still be counting.
  a_weight_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      &rst_n_past[1:0] && p2c_valid_reg && p2c_last_reg && p2c_iter_end_reg
      |-> !weight_valid && weights_due <= ((p2_load || $past(
      p2_load
  ) || $past(
      p2_load, 2
  )) ? 1 : 0));

  // COVER POINTS
  wire done_take = m_done_valid && m_done_ready;

  c_stop_converged :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      done_take && m_done_reason == `PLS_STOP_CONVERGED);
  c_stop_max_iter :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      done_take && m_done_reason == `PLS_STOP_MAX_ITER);
  c_stop_stall :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) done_take && m_done_reason == `PLS_STOP_STALL);

  // A 2 KiB decode converges on its eight-layer pass.
  c_stop_converged_2k :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      done_take && fmt_reg && m_done_reason == `PLS_STOP_CONVERGED);

  // A limit of zero stops at the end of the first iteration.
  wire one_iteration = m_done_layers == one_iteration_layers;
  wire limit_zero_stop = max_iter_reg == 6'd0 && m_done_reason == `PLS_STOP_MAX_ITER;

  c_max_iter_zero :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) done_take && limit_zero_stop && one_iteration);

  // A check whose smallest magnitude is at the limit sends every message at the limit. Lanes
  // above Z read as zero, so 256 lanes serve every size.
  function automatic bit any_min_at_limit(input logic [`PLS_MAG_W*256-1:0] min1);
    any_min_at_limit = 1'b0;
    for (int lane = 0; lane < 256; lane++) begin
      if (min1[lane*`PLS_MAG_W+:`PLS_MAG_W] == {`PLS_MAG_W{1'b1}}) begin
        any_min_at_limit = 1'b1;
      end
    end
  endfunction

  c_check_message_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) d_load && any_min_at_limit(
      pls_core.d_min1
  ));

endmodule

bind pls_core pls_core_ctrl_checker u_ctrl_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_ready(s_req_ready),
    .s_req_fmt(s_req_fmt),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .m_done_tag(m_done_tag),
    .m_done_half(m_done_half),
    .m_done_reason(m_done_reason),
    .m_done_layers(m_done_layers),
    .chk_rd_en(chk_rd_en),
    .chk_rd_half(chk_rd_half),
    .out_rd_en(out_rd_en),
    .out_rd_half(out_rd_half),
    .hd_free(hd_free),
    .state_reg(u_request.state_reg),
    .fmt_reg(u_request.fmt_reg),
    .max_iter_reg(u_request.max_iter_reg),
    .hd_busy_reg(u_request.hd_busy_reg),
    .half_reg(u_request.half_reg),
    .accept(accept),
    .kill(kill),
    .s5_valid_reg(u_phase1_ctrl.s5_valid_reg),
    .p2_issue(p2_issue),
    .p2_load(p2_load),
    .d_load(d_load),
    .d_valid_reg(u_phase2_ctrl.d_valid_reg),
    .p2_wr_en_a(p2_wr_en_a),
    .p2_wr_en_b(p2_wr_en_b),
    .p2_clear_next_a(p2_clear_next_a),
    .p2_clear_next_b(p2_clear_next_b),
    .p2c_valid_reg(u_phase2_ctrl.p2c_valid_reg),
    .p2c_last_reg(u_phase2_ctrl.p2c_last_reg),
    .p2c_iter_end_reg(u_phase2_ctrl.p2c_iter_end_reg),
    .weight_valid(weight_valid),
    .fifo_wr_en_copy(u_mem.fifo_wr_en_reg[0]),
    .fifo_rd_en_copy(u_mem.fifo_rd_en_reg[0]),
    .state_rd_en(u_phase1_ctrl.s2_valid_reg && u_phase1_ctrl.s2_first_reg && !u_phase1_ctrl.s2_iter1_reg),
    .state_rd_en_copy(u_mem.state_rd_en_reg[0]),
    .app_wr_en_copy({u_mem.app_wr_en_b_reg[0], u_mem.app_wr_en_a_reg[0]}),
    .app_rd_en({
      s1_valid && s1_valid_b && !(s1_iter1 && s1_init_b),
      s1_valid && s1_valid_a && !(s1_iter1 && s1_init_a)
    }),
    .app_rd_en_copy({s1_app_rd_en_b[0], s1_app_rd_en_a[0]}),
    .app_rd_addr_copy_equal(!s1_valid || (s1_app_rd_addr_a[BA-1:0] == s1_addr_a
                            && s1_app_rd_addr_b[BA-1:0] == s1_addr_b)),
    .p2_entry_current(u_phase2_ctrl.p2_now_reg == u_phase2_ctrl.p2_entry(
        u_phase2_ctrl.fmt_reg, u_phase2_ctrl.p2_index_reg
    )),
    .p2_index_end_current(u_phase2_ctrl.p2_now_end == (u_phase2_ctrl.p2_index_reg == (u_phase2_ctrl.fmt_reg ?
        9'(u_phase2_ctrl.PLS_SCHED_LEN_2K - 1) : 9'(u_phase2_ctrl.PLS_SCHED_LEN - 1)))),
    .p2_fmt_current(u_phase2_ctrl.fmt_reg == u_request.fmt_reg && u_issue.fmt_reg == u_request.fmt_reg)
);
