`include "pls_defs.vh"

module tb_core #(
    parameter int Z = 256
);

  import pls_core_tb_pkg::*;

  localparam int BudgetCycles = 1229;  // per core at four cores, the architecture's Budgets
  localparam int BudgetCycles2K = 614;  // the same for 2 KiB codewords
  localparam int BudgetCodewords = 256;
  localparam longint DoneTimeout = 60000;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  // The first rising edge comes at time 3, after the start state is shown
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // CORE PORTS
  logic                         s_req_valid;
  logic                         s_req_ready;
  logic [       `PLS_TAG_W-1:0] s_req_tag;
  logic [      `PLS_SLOT_W-1:0] s_req_slot;
  logic                         s_req_soft;
  logic                         s_req_set;
  logic [ `PLS_LLR_TABLE_W-1:0] s_req_llr;
  logic [      `PLS_ITER_W-1:0] s_req_max_iter;
  logic [     `PLS_STALL_W-1:0] s_req_stall_iters;
  logic [`PLS_DEC_OFFSET_W-1:0] s_req_offset;
  logic                         s_req_fmt;
  logic                         m_done_valid;
  logic                         m_done_ready;
  logic [       `PLS_TAG_W-1:0] m_done_tag;
  logic                         m_done_half;
  logic [    `PLS_REASON_W-1:0] m_done_reason;
  logic [`PLS_LAYERS_RUN_W-1:0] m_done_layers;
  logic                         ch_rd_en;
  logic [      `PLS_SLOT_W-1:0] ch_rd_slot;
  logic                         ch_rd_soft;
  logic                         ch_rd_set;
  logic [ `PLS_BANK_ADDR_W-1:0] ch_rd_addr_a;
  logic [ `PLS_BANK_ADDR_W-1:0] ch_rd_addr_b;
  logic [     `PLS_BIN_W*Z-1:0] ch_rd_bins_a;
  logic [     `PLS_BIN_W*Z-1:0] ch_rd_bins_b;
  logic                         chk_rd_en;
  logic                         chk_rd_half;
  logic [       `PLS_COL_W-1:0] chk_rd_col;
  logic [                Z-1:0] chk_rd_data;
  logic                         out_rd_en;
  logic                         out_rd_half;
  logic [       `PLS_COL_W-1:0] out_rd_col;
  logic [                Z-1:0] out_rd_data;
  logic [                  1:0] hd_free;
  logic                         hazard_stall;

  pls_core #(
      .Z(Z)
  ) dut (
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
      .ch_rd_en(ch_rd_en),
      .ch_rd_slot(ch_rd_slot),
      .ch_rd_soft(ch_rd_soft),
      .ch_rd_set(ch_rd_set),
      .ch_rd_addr_a(ch_rd_addr_a),
      .ch_rd_addr_b(ch_rd_addr_b),
      .ch_rd_bins_a(ch_rd_bins_a),
      .ch_rd_bins_b(ch_rd_bins_b),
      .chk_rd_en(chk_rd_en),
      .chk_rd_half(chk_rd_half),
      .chk_rd_col(chk_rd_col),
      .chk_rd_data(chk_rd_data),
      .out_rd_en(out_rd_en),
      .out_rd_half(out_rd_half),
      .out_rd_col(out_rd_col),
      .out_rd_data(out_rd_data),
      .hd_free(hd_free),
      .hazard_stall(hazard_stall)
  );

  // CODEWORD BUFFER SLOTS
  pls_core_slot_model #(
      .Z(Z)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .ch_rd_en(ch_rd_en),
      .ch_rd_slot(ch_rd_slot),
      .ch_rd_soft(ch_rd_soft),
      .ch_rd_set(ch_rd_set),
      .ch_rd_addr_a(ch_rd_addr_a),
      .ch_rd_addr_b(ch_rd_addr_b),
      .ch_rd_bins_a(ch_rd_bins_a),
      .ch_rd_bins_b(ch_rd_bins_b)
  );

  // RELEASE-SIDE READER
  pls_core_hd_reader #(
      .Z(Z)
  ) u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .done_valid(m_done_valid),
      .done_ready(m_done_ready),
      .done_tag(m_done_tag),
      .done_half(m_done_half),
      .done_reason(m_done_reason),
      .chk_rd_en(chk_rd_en),
      .chk_rd_half(chk_rd_half),
      .chk_rd_col(chk_rd_col),
      .chk_rd_data(chk_rd_data),
      .out_rd_en(out_rd_en),
      .out_rd_half(out_rd_half),
      .out_rd_col(out_rd_col),
      .out_rd_data(out_rd_data),
      .hd_free(hd_free)
  );

  // PORT ASSERTIONS
  pls_core_port_checker u_checker (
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
      .ch_rd_en(ch_rd_en),
      .ch_rd_slot(ch_rd_slot),
      .ch_rd_soft(ch_rd_soft),
      .ch_rd_set(ch_rd_set),
      .chk_rd_en(chk_rd_en),
      .chk_rd_half(chk_rd_half),
      .out_rd_en(out_rd_en),
      .out_rd_half(out_rd_half),
      .hd_free(hd_free),
      .hazard_stall(hazard_stall)
  );

  // REQUEST DRIVER
  logic   [1:0] held_mask;  // halves holding a result, as seen at the ports
  int           active_tag;
  int           gap_cycles;
  longint       first_accept_cycle;
  longint       last_done_cycle;
  bit           first_accept_seen;
  bit           channel_read_seen;
  bit           channel_read_late;
  longint       first_read_cycle;
  int           channel_reads;
  int           limit_layers;  // phase-1 results holding a check at the message limit
  int           case_limit_layers;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_req_valid <= 1'b0;
      gap_cycles = 0;
      held_mask <= 2'b00;
    end else begin
      held_mask <= (held_mask & ~hd_free) | ((m_done_valid && m_done_ready) ? (2'b01 << m_done_half) : 2'b00);

      if (s_req_valid && s_req_ready) begin
        int tag;
        tag = int'(s_req_tag);
        accept_cycle[tag] = cycle;
        stall_cycles[tag] = 0;
        case_state[tag] = CASE_ISSUED;
        active_tag = tag;
        active_fmt = s_req_fmt;
        foreach (column_read[col]) column_read[col] = 1'b0;
        channel_read_seen = 1'b0;
        channel_reads = 0;
        case_limit_layers = 0;
        if (held_mask != 2'b00) overlap_starts++;
        if (!first_accept_seen) begin
          first_accept_seen  = 1'b1;
          first_accept_cycle = cycle;
        end
        s_req_valid <= 1'b0;
        gap_cycles = request_gap_max == 0 ? 0 : $urandom_range(request_gap_max);
      end

      if (gap_cycles > 0) begin
        gap_cycles--;
      end else if ((!s_req_valid || s_req_ready) && request_queue.size() != 0) begin
        request_t request;
        request = request_queue.pop_front();
        s_req_valid <= 1'b1;
        s_req_tag <= `PLS_TAG_W'(request.tag);
        s_req_slot <= `PLS_SLOT_W'(request.slot);
        s_req_soft <= request.soft_read;
        s_req_set <= request.set[0];
        s_req_llr <= request.llr;
        s_req_max_iter <= `PLS_ITER_W'(request.max_iter);
        s_req_stall_iters <= `PLS_STALL_W'(request.stall_iters);
        s_req_offset <= `PLS_DEC_OFFSET_W'(request.offset);
        s_req_fmt <= request.fmt;
      end
    end
  end

  // DONE MONITOR
  bit done_seen;

  // The control checker's cover condition, counted here so that a test can fail without it
  function automatic bit any_min_at_limit(logic [`PLS_MAG_W*Z-1:0] min1);
    for (int lane = 0; lane < Z; lane++) begin
      if (min1[lane*`PLS_MAG_W+:`PLS_MAG_W] === {`PLS_MAG_W{1'b1}}) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_done_ready <= 1'b0;
      done_seen = 1'b0;
    end else begin
      m_done_ready <= done_ready_percent >= 100 || $urandom_range(99) < done_ready_percent;
      if (hazard_stall) begin
        hazard_total++;
        hazard_by_format[active_fmt]++;
        stall_cycles[active_tag]++;
      end
      if (dut.d_load === 1'b1 && any_min_at_limit(dut.d_min1)) begin
        limit_layers++;
        case_limit_layers++;
      end

      // Channel values are read in the first iteration only
      if (ch_rd_en === 1'b1) begin
        channel_reads++;
        if (!channel_read_seen) begin
          channel_read_seen = 1'b1;
          channel_read_late = 1'b0;
          first_read_cycle  = cycle;
        end else if (cycle - first_read_cycle >= longint'(format_sched_len(
                active_fmt
            ) + stall_cycles[active_tag]) &&
                     !channel_read_late) begin
          channel_read_late = 1'b1;
          report_error($sformatf(
                       "%s: channel read %0d cycles after the first one, past the first iteration",
                       case_name(
                           active_tag
                       ),
                       cycle - first_read_cycle
                       ));
        end
      end
      if (m_done_valid && !done_seen) begin
        done_seen = 1'b1;
        done_cycle[int'(m_done_tag)] = cycle;
      end
      if (m_done_valid && m_done_ready) begin
        done_seen = 1'b0;
        last_done_cycle = cycle;
        check_done(int'(m_done_tag), int'(m_done_reason), int'(m_done_layers));
      end
    end
  end

  function automatic void check_done(int tag, int reason, int layers);
    int missing = 0;
    if (case_state[tag] != CASE_ISSUED) begin
      report_error($sformatf(
                   "test %s seed %0d: done for tag %0d, which has no decode running",
                   test_name,
                   sim_seed,
                   tag
                   ));
      return;
    end
    case_state[tag] = CASE_DONE;
    decodes_compared++;
    if (reason != expected_reason[tag] || layers != expected_layers[tag]) begin
      report_error($sformatf(
                   "%s: stop reason %0d after %0d layers, model %0d after %0d layers",
                   case_name(
                       tag
                   ),
                   reason,
                   layers,
                   expected_reason[tag],
                   expected_layers[tag]
                   ));
      case_mismatch[tag] = 1'b1;
    end
    for (int col = 0; col < format_cols(case_fmt[tag]); col++) if (!column_read[col]) missing++;
    if (missing != 0) begin
      report_error($sformatf("%s: %0d columns never read from the slot", case_name(tag), missing));
      case_mismatch[tag] = 1'b1;
    end
    $display(
        "INFO case %0d (%s%s): reason %0d, %0d layers, %0d cycles, %0d stall cycles, %0d channel reads, %0d layers at the message limit",
        case_index[tag], case_label[tag], case_fmt[tag] ? ", 2K" : "", reason, layers,
        done_cycle[tag] - accept_cycle[tag], stall_cycles[tag], channel_reads, case_limit_layers);
    timing_fmt.push_back(case_fmt[tag]);
    timing_layers.push_back(layers);
    timing_cycles.push_back(done_cycle[tag] - accept_cycle[tag]);
    timing_stalls.push_back(stall_cycles[tag]);
    timing_case.push_back(tag);
    source_owner[case_source[tag]] = -1;
  endfunction

  // CASE BUILDING
  int case_counter;
  int next_tag;
  int next_slot;
  int next_set;
  int model_failures;

  function automatic bit [`PLS_LLR_TABLE_W-1:0] pack_llr(int llr[8]);
    bit [`PLS_LLR_TABLE_W-1:0] packed_llr;
    for (int bin = 0; bin < 8; bin++)
    packed_llr[bin*`PLS_LLR_W+:`PLS_LLR_W] = `PLS_LLR_W'(llr[bin]);
    return packed_llr;
  endfunction

  function automatic void default_llr(output int llr[8]);
    for (int bin = 0; bin < 8; bin++) llr[bin] = pls_model_default_llr(0, bin);
  endfunction

  function automatic void symmetric_llr(int magnitude, output int llr[8]);
    for (int bin = 0; bin < 8; bin++) llr[bin] = bin < 4 ? magnitude : -magnitude;
  endfunction

  // Quantized true LLR of each soft bin, scaled so the largest is 15
  function automatic void soft_llr(real raw_ber, int soft_delta, output int llr[8]);
    real value[8];
    real largest = 0.0;
    for (int bin = 0; bin < 8; bin++) begin
      value[bin] = pls_soft_bin_llr(raw_ber, soft_delta, bin);
      if (value[bin] > largest) largest = value[bin];
      if (-value[bin] > largest) largest = -value[bin];
    end
    for (int bin = 0; bin < 8; bin++) begin
      int level;
      level = largest > 0.0 ?
          int'($rtoi(value[bin] * 15.0 / largest + (value[bin] >= 0.0 ? 0.5 : -0.5))) : 0;
      if (level > 15) level = 15;
      if (level < -15) level = -15;
      llr[bin] = level;
    end
  endfunction

  function automatic int check_model(int result, string call);
    if (result < 0) begin
      model_failures++;
      report_error($sformatf(
                   "test %s seed %0d: model call %s returned %0d", test_name, sim_seed, call, result
                   ));
    end
    return result;
  endfunction

  // The format of the next codeword, by the test's mix
  function automatic bit draw_format();
    case (format_mix)
      MIX_2K:   return 1'b1;
      MIX_BOTH: return 1'($urandom_range(1));
      default:  return 1'b0;
    endcase
  endfunction

  // A codeword handle in the format of the test's mix
  function automatic int new_word();
    int word;
    word = check_model(pls_cw_alloc(), "pls_cw_alloc");
    void'(check_model(pls_cw_set_format(word, int'(draw_format())), "pls_cw_set_format"));
    return word;
  endfunction

  function automatic int hard_bins(real raw_ber, int parity_flips);
    int word;
    int bin_set;
    bit fmt;
    word = new_word();
    fmt = 1'(pls_cw_get_format(word));
    bin_set = check_model(pls_bins_alloc(), "pls_bins_alloc");
    void'(check_model(pls_cw_random(word, 1), "pls_cw_random"));
    if (parity_flips > 0) begin
      void'(check_model(pls_cw_flip_n(word, parity_flips, format_info_cols(fmt), format_cols(fmt) - 1),
                        "pls_cw_flip_n"));
    end else begin
      void'(check_model(pls_cw_flip_ber(word, raw_ber), "pls_cw_flip_ber"));
    end
    void'(check_model(pls_bins_from_hard(bin_set, word), "pls_bins_from_hard"));
    pls_cw_free(word);
    return bin_set;
  endfunction

  function automatic int cluster_bins(int wrong_bits, int col_first, int col_last);
    int word;
    int bin_set;
    word = new_word();
    bin_set = check_model(pls_bins_alloc(), "pls_bins_alloc");
    void'(check_model(pls_cw_random(word, 1), "pls_cw_random"));
    void'(check_model(pls_cw_flip_n(word, wrong_bits, col_first, col_last), "pls_cw_flip_n"));
    void'(check_model(pls_bins_from_hard(bin_set, word), "pls_bins_from_hard"));
    pls_cw_free(word);
    return bin_set;
  endfunction

  function automatic int soft_bins(real raw_ber, int soft_delta);
    int word;
    int bin_set;
    word = new_word();
    bin_set = check_model(pls_bins_alloc(), "pls_bins_alloc");
    void'(check_model(pls_cw_random(word, 1), "pls_cw_random"));
    void'(check_model(
        pls_bins_from_soft(bin_set, word, raw_ber, soft_delta), "pls_bins_from_soft"
    ));
    pls_cw_free(word);
    return bin_set;
  endfunction

  function automatic int model_decode(int bin_set, int word, int llr[8], int max_iter,
                                      int stall_iters, int offset, output int layers,
                                      output int reason);
    int flipped;
    return check_model(
        pls_decode(
            bin_set,
            word,
            llr[0],
            llr[1],
            llr[2],
            llr[3],
            llr[4],
            llr[5],
            llr[6],
            llr[7],
            max_iter,
            stall_iters,
            offset,
            layers,
            reason,
            flipped
        ),
        "pls_decode"
    );
  endfunction

  function automatic bit tag_free(int tag);
    return case_state[tag] == CASE_IDLE || case_state[tag] == CASE_FREED || case_state[tag] == CASE_ABANDONED;
  endfunction

  task automatic wait_queue_room(int depth);
    while (request_queue.size() >= depth) @(posedge clk);
  endtask

  // Loads the slot or soft set, runs the model and queues the request
  task automatic submit(int bin_set, bit soft_read, int llr[8], int max_iter, int stall_iters,
                        int offset, string label);
    int tag;
    int source;
    int word;
    int layers;
    int reason;
    request_t request;
    bit [255:0] hd_bits;
    bit [767:0] bin_bits;
    bit fmt;

    wait_queue_room(2);
    while (!tag_free(next_tag)) @(posedge clk);
    tag = next_tag;
    next_tag = (next_tag + 1) % Tags;

    source = -1;
    while (source < 0) begin
      for (int step = 0; step < (soft_read ? `PLS_SOFT_SETS : Slots) && source < 0; step++) begin
        int candidate;
        candidate = soft_read ? Slots + (next_set + step) % `PLS_SOFT_SETS : (next_slot + step) % Slots;
        if (source_owner[candidate] < 0) source = candidate;
      end
      if (source < 0) @(posedge clk);
    end
    if (soft_read) next_set = (source - Slots + 1) % `PLS_SOFT_SETS;
    else next_slot = (source + 1) % Slots;
    source_owner[source] = tag;

    fmt  = 1'(pls_bins_get_format(bin_set));
    word = check_model(pls_cw_alloc(), "pls_cw_alloc");
    void'(model_decode(bin_set, word, llr, max_iter, stall_iters, offset, layers, reason));
    for (int col = 0; col < format_cols(fmt); col++) begin
      void'(check_model(pls_cw_get_col(word, col, hd_bits), "pls_cw_get_col"));
      void'(check_model(pls_bins_get_col(bin_set, col, bin_bits), "pls_bins_get_col"));
      expected_hd[tag][col] = hd_bits;
      channel_bins[source][col] = bin_bits;
    end
    pls_cw_free(word);

    expected_layers[tag] = layers;
    expected_reason[tag] = reason;
    case_index[tag] = case_counter++;
    case_label[tag] = label;
    case_source[tag] = source;
    case_fmt[tag] = fmt;
    case_mismatch[tag] = 1'b0;
    hd_columns_checked[tag] = 0;
    case_state[tag] = CASE_QUEUED;

    request.tag = tag;
    request.slot = soft_read ? $urandom_range(Slots - 1) : source;
    request.soft_read = soft_read;
    request.set = soft_read ? source - Slots : 0;
    request.llr = pack_llr(llr);
    request.max_iter = max_iter;
    request.stall_iters = stall_iters;
    request.offset = offset;
    request.fmt = fmt;
    request_queue.push_back(request);
  endtask

  task automatic submit_hard(real raw_ber, int parity_flips, string label);
    int bin_set;
    int llr[8];
    default_llr(llr);
    bin_set = hard_bins(raw_ber, parity_flips);
    submit(bin_set, 1'b0, llr, pls_model_default(PLS_CFG_MAX_ITER), pls_model_default(
           PLS_CFG_STALL_ITERS), pls_model_default(PLS_CFG_OFFSET), label);
    pls_bins_free(bin_set);
  endtask

  // Waits until every queued decode has finished and its half is free
  task automatic wait_all_done();
    longint start;
    bit busy;
    start = cycle;
    busy  = 1'b1;
    while (busy) begin
      busy = request_queue.size() != 0;
      foreach (case_state[tag]) begin
        if (case_state[tag] == CASE_QUEUED || case_state[tag] == CASE_ISSUED || case_state[tag] == CASE_DONE)
          busy = 1'b1;
      end
      if (busy) begin
        if (cycle - start > DoneTimeout * 8) begin
          report_error($sformatf(
                       "test %s seed %0d: decodes still open after %0d cycles",
                       test_name,
                       sim_seed,
                       cycle - start
                       ));
          finish_test();
        end
        @(posedge clk);
      end
    end
  endtask

  // Drops everything queued or in flight and holds reset for `length` cycles.
  // Requests queued meanwhile are presented in the first cycle after reset.
  // A RESET_CYCLES plusarg sets the cycles of rst_n low for every reset of the test.
  int reset_cycles = 0;

  task automatic apply_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    request_queue.delete();
    foreach (case_state[tag]) begin
      if (case_state[tag] == CASE_DONE) abandoned_after_done++;
      if (case_state[tag] == CASE_QUEUED || case_state[tag] == CASE_ISSUED || case_state[tag] == CASE_DONE) begin
        case_state[tag] = CASE_ABANDONED;
        if (source_owner[case_source[tag]] == tag) source_owner[case_source[tag]] = -1;
      end
    end
    repeat (reset_cycles > 0 ? reset_cycles - 1 : length) @(negedge clk);
  endtask

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // WATCHDOG
  longint last_progress_cycle;

  always @(posedge clk) begin
    if ((s_req_valid && s_req_ready) || (m_done_valid && m_done_ready) || (!s_req_valid && request_queue.size() == 0)) begin
      last_progress_cycle = cycle;
    end
    if (rst_n && cycle - last_progress_cycle > DoneTimeout) begin
      report_error($sformatf(
                   "test %s seed %0d: no request taken and no done for %0d cycles at cycle %0d",
                   test_name,
                   sim_seed,
                   DoneTimeout,
                   cycle
                   ));
      finish_test();
    end
    if (rst_n && m_done_valid === 1'b0) begin
      foreach (case_state[tag]) begin
        if (case_state[tag] == CASE_ISSUED && cycle - accept_cycle[tag] > DoneTimeout) begin
          report_error($sformatf("%s: no done within %0d cycles", case_name(tag), DoneTimeout));
          finish_test();
        end
      end
    end
  end

  // TESTS
  task automatic test_hard();
    int llr[8];
    int bin_set;
    request_gap_max = 3;
    done_ready_percent = 70;
    hold_max = 700;
    read_gap_percent = 10;

    for (int index = 0; index < 6; index++) submit_hard(1.0e-3, 0, "hard, raw BER 1e-3");
    for (int index = 0; index < 6; index++) submit_hard(4.0e-3, 0, "hard, raw BER 4e-3");
    submit_hard(0.0, 6, "6 errors in parity columns");
    submit_hard(0.0, 30, "30 errors in parity columns");
    submit_hard(0.0, 90, "90 errors in parity columns");
    submit_hard(0.0, 200, "200 errors in parity columns");

    // A decode left with large check state, then one right behind it
    wait_all_done();
    request_gap_max = 0;
    hold_max = 0;
    for (int index = 0; index < 3; index++) begin
      default_llr(llr);
      bin_set = hard_bins(2.5e-2, 0);
      submit(bin_set, 1'b0, llr, 6, 0, 1, "heavy decode ahead of back-to-back");
      pls_bins_free(bin_set);
      submit_hard(2.0e-3, 0, "back-to-back behind a heavy decode");
    end

    // Saturating tables and every offset
    wait_all_done();
    request_gap_max = 3;
    hold_max = 700;
    for (int offset = 0; offset < 4; offset++) begin
      symmetric_llr(offset == 3 ? 3 : 15, llr);
      bin_set = hard_bins(5.0e-3, 0);
      submit(bin_set, 1'b0, llr, 20, 4, offset, $sformatf(
             "hard, LLR %0d, offset %0d", llr[0], offset));
      pls_bins_free(bin_set);
    end
  endtask

  task automatic test_soft();
    real ber_list[3] = '{4.0e-3, 8.0e-3, 1.2e-2};
    int llr[8];
    int bin_set;
    request_gap_max = 2;
    done_ready_percent = 80;
    hold_max = 900;
    read_gap_percent = 5;

    for (int index = 0; index < 12; index++) begin
      real raw_ber;
      int  soft_delta;
      raw_ber = ber_list[index%3];
      soft_delta = (index / 3) % 2 == 0 ? pls_model_default(PLS_CFG_SOFT_DELTA) : 8;
      if (index % 2 == 0) default_llr(llr);
      else soft_llr(raw_ber, soft_delta, llr);
      bin_set = soft_bins(raw_ber, soft_delta);
      submit(bin_set, 1'b1, llr, 20, 4, 1, $sformatf(
             "soft, raw BER %0.1e, delta %0d, %s table",
             raw_ber,
             soft_delta,
             index % 2 == 0 ? "default" : "fitted"
             ));
      pls_bins_free(bin_set);
      if (index % 4 == 3) submit_hard(4.0e-3, 0, "hard between soft decodes");
    end
  endtask

  task automatic test_stop();
    int llr[8];
    int bin_set;
    int stalls_found;
    request_gap_max = 0;
    done_ready_percent = 100;
    hold_max = 200;
    read_gap_percent = 0;

    // One codeword at growing MAX_ITER, MAX_ITER 0 acting as 1
    default_llr(llr);
    bin_set = hard_bins(3.0e-2, 0);
    for (int max_iter = 0; max_iter <= 4; max_iter++) begin
      submit(bin_set, 1'b0, llr, max_iter, 0, 1, $sformatf("MAX_ITER %0d", max_iter));
    end
    begin
      int word;
      int layers;
      int reason;
      word = pls_cw_alloc();
      void'(model_decode(bin_set, word, llr, 0, 0, 1, layers, reason));
      pls_cw_free(word);
      if (reason != PLS_STOP_MAX_ITER || layers != format_layers(1'(pls_bins_get_format(bin_set))))
        report_error($sformatf(
                     "test %s seed %0d: MAX_ITER 0 ends with reason %0d after %0d layers, not at the limit after one iteration",
                     test_name, sim_seed, reason, layers));
    end
    pls_bins_free(bin_set);

    // Messages held at zero, so the syndrome weight never moves
    symmetric_llr(1, llr);
    bin_set = hard_bins(1.0e-2, 0);
    for (int stall_iters = 1; stall_iters <= 3; stall_iters++) begin
      submit(bin_set, 1'b0, llr, 20, stall_iters, 3, $sformatf(
             "forced stall, STALL_ITERS %0d", stall_iters));
    end
    pls_bins_free(bin_set);

    // Stalls the model finds in ordinary decoding
    default_llr(llr);
    stalls_found = 0;
    for (int attempt = 0; attempt < 60 && stalls_found < 3; attempt++) begin
      int word;
      int layers;
      int reason;
      bin_set = hard_bins(1.2e-2, 0);
      word = pls_cw_alloc();
      void'(model_decode(bin_set, word, llr, 20, 1, 1, layers, reason));
      pls_cw_free(word);
      if (reason == PLS_STOP_STALL) begin
        submit(bin_set, 1'b0, llr, 20, 1, 1, "natural stall, STALL_ITERS 1");
        stalls_found++;
      end
      pls_bins_free(bin_set);
    end
    if (stalls_found == 0)
      $display("NOTE no natural stall found in 60 codewords at raw BER 1.2e-2");

    // Converged decodes that end on many different layers
    for (int index = 0; index < 8; index++) submit_hard(6.0e-3, 0, "hard, raw BER 6e-3");
  endtask

  task automatic submit_heavy(string label);
    int llr[8];
    int bin_set;
    default_llr(llr);
    bin_set = hard_bins(2.5e-2, 0);
    submit(bin_set, 1'b0, llr, 20, 0, 1, label);
    pls_bins_free(bin_set);
  endtask

  task automatic wait_issued(int tag);
    longint start;
    start = cycle;
    while (case_state[tag] != CASE_ISSUED && cycle - start < DoneTimeout) @(posedge clk);
  endtask

  // Decodes around resets in mid-decode and with results held
  task automatic test_reset();
    request_gap_max = 0;
    done_ready_percent = 100;
    hold_min = 0;
    hold_max = 0;
    read_gap_percent = 0;

    // Reset early in the first iteration and later on
    for (int round = 0; round < 3; round++) begin
      submit_heavy("cut by reset");
      wait_issued(case_tag_last());
      repeat (round == 0 ? $urandom_range(40, 3) : $urandom_range(3000, 300)) @(posedge clk);
      apply_reset($urandom_range(4, 1));
      submit_hard(4.0e-3, 0, "first request after reset");
      release_reset();
      wait_all_done();
    end

    // Both halves held and a request waiting at the port
    hold_min = 3000;
    hold_max = 3000;
    submit_hard(2.0e-3, 0, "held at reset");
    submit_hard(2.0e-3, 0, "held at reset");
    submit_heavy("waiting at reset");
    while (held_mask != 2'b11) @(posedge clk);
    repeat ($urandom_range(200, 20)) @(posedge clk);
    apply_reset(2);
    submit_hard(4.0e-3, 0, "after reset, first half");
    submit_hard(4.0e-3, 0, "after reset, second half");
    release_reset();
    wait_all_done();

    // One half held and a decode running
    submit_hard(2.0e-3, 0, "held at reset");
    submit_heavy("running at reset");
    wait_issued(case_tag_last());
    repeat ($urandom_range(1500, 100)) @(posedge clk);
    apply_reset(3);
    submit_hard(4.0e-3, 0, "after reset, first half");
    submit_hard(4.0e-3, 0, "after reset, second half");
    release_reset();
    wait_all_done();

    // The done handshake held off when reset comes
    hold_min = 0;
    hold_max = 0;
    done_ready_percent = 0;
    submit_hard(2.0e-3, 0, "done held at reset");
    while (!(m_done_valid === 1'b1)) @(posedge clk);
    repeat (5) @(posedge clk);
    apply_reset(1);
    done_ready_percent = 100;
    submit_hard(2.0e-3, 0, "after reset with done pending");
    release_reset();
    wait_all_done();
  endtask

  // Idle after a reset of one cycle from the start state, then decodes
  task automatic test_one_cycle_reset();
    int llr[8];
    int bin_set;
    int idle_cycles;
    int busy_cycles;
    request_gap_max = 2;
    done_ready_percent = 80;
    hold_min = 0;
    hold_max = 300;
    read_gap_percent = 10;

    // An idle core is ready and reads, stalls and finishes nothing
    idle_cycles = $urandom_range(4000, 2000);
    busy_cycles = 0;
    repeat (idle_cycles) begin
      @(posedge clk);
      if (s_req_ready !== 1'b1 || m_done_valid !== 1'b0 || ch_rd_en !== 1'b0 || hazard_stall !== 1'b0)
        busy_cycles++;
    end
    if (busy_cycles != 0) begin
      report_error($sformatf(
                   "test %s seed %0d: %0d of %0d idle cycles after reset not idle at the ports",
                   test_name,
                   sim_seed,
                   busy_cycles,
                   idle_cycles
                   ));
    end

    for (int index = 0; index < 4; index++) submit_hard(4.0e-3, 0, "after a one-cycle reset");
    submit_heavy("heavy, after a one-cycle reset");
    default_llr(llr);
    bin_set = soft_bins(8.0e-3, pls_model_default(PLS_CFG_SOFT_DELTA));
    submit(bin_set, 1'b1, llr, 20, 4, 1, "soft, after a one-cycle reset");
    pls_bins_free(bin_set);
  endtask

  function automatic void random_llr(output int llr[8]);
    for (int bin = 0; bin < 8; bin++) llr[bin] = $urandom_range(30) - 15;
  endfunction

  task automatic test_corner();
    int llr[8];
    int bin_set;
    int word;
    request_gap_max = 2;
    done_ready_percent = 20;
    hold_min = 0;
    hold_max = 400;
    read_gap_percent = 20;

    // Clean, all-zero and erased pages
    submit_hard(0.0, 0, "no errors");
    default_llr(llr);
    word = new_word();
    bin_set = pls_bins_alloc();
    void'(check_model(pls_cw_zero(word), "pls_cw_zero"));
    void'(check_model(pls_bins_from_hard(bin_set, word), "pls_bins_from_hard"));
    submit(bin_set, 1'b0, llr, 20, 4, 1, "all-zero page");
    void'(check_model(pls_cw_all_ones(word), "pls_cw_all_ones"));
    void'(check_model(pls_bins_from_hard(bin_set, word), "pls_bins_from_hard"));
    submit(bin_set, 1'b0, llr, 20, 4, 1, "erased page");
    pls_bins_free(bin_set);
    pls_cw_free(word);

    // Check messages at the limit
    // With magnitude 15 and no offset, the last layer of a clean page's first iteration reads
    // every message at 31 on every lane, whatever the codeword. Wrong bits packed into four
    // columns keep a decode iterating while the checks away from them saturate.
    symmetric_llr(15, llr);
    bin_set = hard_bins(0.0, 0);
    submit(bin_set, 1'b0, llr, 20, 0, 0, "no errors, LLR 15, offset 0");
    pls_bins_free(bin_set);
    bin_set = cluster_bins(32, 0, 3);
    submit(bin_set, 1'b0, llr, 20, 0, 0, "32 wrong bits in columns 0 to 3, LLR 15, offset 0");
    pls_bins_free(bin_set);
    default_llr(llr);

    // Largest iteration and stall limits
    bin_set = hard_bins(3.0e-2, 0);
    submit(bin_set, 1'b0, llr, 63, 0, 1, "MAX_ITER 63");
    submit(bin_set, 1'b0, llr, 63, 15, 0, "STALL_ITERS 15, offset 0");
    pls_bins_free(bin_set);

    // Random tables on hard and soft bins
    for (int index = 0; index < 6; index++) begin
      random_llr(llr);
      bin_set = hard_bins(4.0e-3, 0);
      submit(bin_set, 1'b0, llr, 12, $urandom_range(15), $urandom_range(3),
             "hard, random LLR table");
      pls_bins_free(bin_set);
      random_llr(llr);
      bin_set = soft_bins(8.0e-3, pls_model_default(PLS_CFG_SOFT_DELTA));
      submit(bin_set, 1'b1, llr, 12, $urandom_range(15), $urandom_range(3),
             "soft, random LLR table");
      pls_bins_free(bin_set);
    end

    // Full-scale tables at the largest offset
    symmetric_llr(15, llr);
    bin_set = hard_bins(8.0e-3, 0);
    submit(bin_set, 1'b0, llr, 20, 4, 3, "hard, LLR 15, offset 3");
    pls_bins_free(bin_set);
  endtask

  function automatic int case_tag_last();
    return (next_tag + Tags - 1) % Tags;
  endfunction

  task automatic test_budget();
    request_gap_max = 0;
    done_ready_percent = 100;
    hold_max = 0;
    read_gap_percent = 0;
    for (int index = 0; index < BudgetCodewords; index++)
      submit_hard(1.0e-3, 0, "throughput, raw BER 1e-3");
  endtask

  // REPORT
  // An iteration without stalls must take exactly the schedule's pairs, so the
  // cycles beyond them may depend on the stop layer but on nothing else.
  function automatic void report_format_timing(bit fmt);
    longint residual_by_layer[Layers];
    int seen_by_layer[Layers];
    longint iteration_cycles;
    int stalled_decodes = 0;
    int decodes = 0;
    longint total_cycles = 0;
    longint total_stalls = 0;
    longint total_layers = 0;
    string suffix;
    suffix = fmt ? "_2k" : "";
    foreach (seen_by_layer[layer]) seen_by_layer[layer] = 0;
    iteration_cycles = -1;

    for (int row = 0; row < timing_layers.size(); row++) begin
      int stop_layer;
      longint residual;
      if (timing_fmt[row] != fmt) continue;
      decodes++;
      if (timing_layers[row] < 1) continue;
      stop_layer = (timing_layers[row] - 1) % format_layers(fmt);
      residual = timing_cycles[row] - timing_stalls[row] - schedule_pairs(fmt, timing_layers[row]);
      total_cycles += timing_cycles[row];
      total_stalls += timing_stalls[row];
      total_layers += timing_layers[row];
      if (timing_stalls[row] != 0) stalled_decodes++;
      if (seen_by_layer[stop_layer] == 0) begin
        residual_by_layer[stop_layer] = residual;
      end else if (residual != residual_by_layer[stop_layer]) begin
        report_error($sformatf(
                     "%s: %0d cycles for %0d layers with %0d stall cycles, %0d more than another decode stopping on layer %0d",
                     case_name(
                         timing_case[row]
                     ),
                     timing_cycles[row],
                     timing_layers[row],
                     timing_stalls[row],
                     residual - residual_by_layer[stop_layer],
                     stop_layer
                     ));
      end
      seen_by_layer[stop_layer]++;
    end
    if (decodes == 0) return;

    // Per-iteration cycles from decodes that stop on the same layer
    for (int row = 0; row < timing_layers.size() && iteration_cycles < 0; row++) begin
      if (timing_fmt[row] != fmt) continue;
      for (int other = row + 1; other < timing_layers.size(); other++) begin
        longint iterations;
        longint layer_step;
        if (timing_fmt[other] != fmt) continue;
        layer_step = longint'(timing_layers[other] - timing_layers[row]);
        iterations = layer_step / format_layers(fmt);
        if (timing_layers[row] > 0 && iterations > 0 && layer_step % format_layers(fmt) == 0) begin
          iteration_cycles = ((timing_cycles[other] - timing_stalls[other]) - (timing_cycles[row] - timing_stalls[row]))
              / iterations;
          $display("INFO per-iteration cycles%s %0d from %0d and %0d layers (schedule %0d pairs)",
                   fmt ? " of 2K decodes" : "", iteration_cycles, timing_layers[row],
                   timing_layers[other], format_sched_len(fmt));
          break;
        end
      end
    end
    if (iteration_cycles >= 0) $display("METRIC core_iteration_cycles%s %0d", suffix, iteration_cycles);
    else if (test_name == "stop")
      report_error($sformatf(
                   "test %s seed %0d: no two %s decodes to measure an iteration",
                   test_name,
                   sim_seed,
                   format_name(
                       fmt
                   )
                   ));
    for (int layer = 0; layer < format_layers(fmt); layer++) begin
      if (seen_by_layer[layer] != 0) begin
        $display("INFO stop on layer %0d%s: %0d decodes, %0d cycles beyond the schedule's pairs",
                 layer, fmt ? " of 2K decodes" : "", seen_by_layer[layer],
                 residual_by_layer[layer]);
      end
    end
    if (fmt) begin
      real iterations;
      iterations = real'(total_layers) / real'(format_layers(fmt));
      $display("INFO hazard stall cycles of 2K decodes %0d in %0d of %0d decodes, %0.1f iterations",
               total_stalls, stalled_decodes, decodes, iterations);
      $display("METRIC core_hazard_stall_cycles_2k %0d", total_stalls);
      if (iterations > 0.0) begin
        $display("METRIC core_stall_cycles_per_iteration_2k %0.2f", real'(total_stalls) / iterations);
        if (iteration_cycles >= 0) begin
          $display("METRIC core_iteration_cycles_with_stalls_2k %0.2f",
                   real'(iteration_cycles) + real'(total_stalls) / iterations);
        end
      end
      $display("INFO mean decode latency of 2K decodes %0.1f cycles, %0.2f iterations",
               real'(total_cycles) / real'(decodes), iterations / real'(decodes));
    end else begin
      stalls_4k = stalled_decodes;
      latency_4k = real'(total_cycles) / real'(decodes);
    end
  endfunction

  int  stalls_4k;
  real latency_4k;

  function automatic void report_timing();
    stalls_4k  = 0;
    latency_4k = -1.0;
    report_format_timing(1'b0);
    report_format_timing(1'b1);
    $display("INFO %0d layers left a check with every message at the limit", limit_layers);
    if (test_name == "corner" && limit_layers == 0) begin
      report_error($sformatf(
                   "test %s seed %0d: no layer left a check with every message at the limit",
                   test_name,
                   sim_seed
                   ));
    end
    $display("INFO hazard stall cycles %0d in %0d of %0d decodes", hazard_by_format[0], stalls_4k,
             timing_layers.size() - count_format(1'b1));
    if (latency_4k >= 0.0) begin
      $display("INFO mean decode latency %0.1f cycles", latency_4k);
    end
  endfunction

  function automatic int count_format(bit fmt);
    int count = 0;
    foreach (timing_fmt[row]) if (timing_fmt[row] == fmt) count++;
    return count;
  endfunction

  function automatic void finish_test();
    report_timing();
    $display(
        "INFO %0d decodes finished, %0d hard-decision columns read, %0d decodes started with the other half held",
        decodes_compared, reader_columns, overlap_starts);
    $display(
        "INFO %0d of %0d decodes bit-exact with the model (Z = %0d), %0d dropped by reset after done",
        decodes_exact, decodes_compared, Z, abandoned_after_done);
    if (test_name != "reset" && test_name != "one_cycle_reset" && test_name != "budget"
        && overlap_starts == 0) begin
      report_error(
          $sformatf(
          "test %s seed %0d: no decode started while the other half was held", test_name, sim_seed
          ));
    end
    if (test_name == "budget") begin
      real per_codeword;
      int budget;
      string metric;
      budget = format_mix == MIX_2K ? BudgetCycles2K : BudgetCycles;
      metric = format_mix == MIX_2K ? "core_cycles_per_codeword_2k" : "core_cycles_per_codeword";
      per_codeword = real'(last_done_cycle - first_accept_cycle) / real'(BudgetCodewords);
      $display("METRIC %s %0.1f", metric, per_codeword);
      if (format_mix == MIX_BOTH) begin
        report_error($sformatf("test %s seed %0d: the budget is for one format", test_name,
                               sim_seed));
      end else if (per_codeword <= real'(budget)) begin
        $display("PASS budget %s %0.1f within %0d", metric, per_codeword, budget);
      end else begin
        $display("FAIL budget %s %0.1f above %0d", metric, per_codeword, budget);
      end
    end
    if (error_count == 0 && decodes_compared != 0 && decodes_exact == decodes_compared - abandoned_after_done) begin
      $display("PASS core %s seed %0d Z %0d: %0d decodes bit-exact", test_name, sim_seed, Z,
               decodes_exact);
    end else begin
      $display("FAIL core %s seed %0d Z %0d: %0d errors, %0d of %0d decodes bit-exact", test_name,
               sim_seed, Z, error_count, decodes_exact, decodes_compared);
      $error("core testbench found %0d errors", error_count);
    end
    $finish;
  endfunction

  initial begin
    int model_seed;
    rst_n = 1'b0;
    cycle = 0;
    last_progress_cycle = 0;
    first_accept_seen = 1'b0;
    limit_layers = 0;
    case_limit_layers = 0;
    clear_state();
    case_counter = 0;
    next_tag = 0;
    next_slot = 0;
    next_set = 0;
    model_failures = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hard";
    if (!$value$plusargs("SEED=%d", sim_seed)) sim_seed = 0;
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    begin
      string mix_name;
      if (!$value$plusargs("FMT=%s", mix_name)) mix_name = "4k";
      case (mix_name)
        "4k":    format_mix = MIX_4K;
        "2k":    format_mix = MIX_2K;
        "mixed": format_mix = MIX_BOTH;
        default: report_error($sformatf("unknown format mix %s", mix_name));
      endcase
    end
    if (sim_seed != 0) process::self().srandom(sim_seed);
    model_seed = $urandom();
    build_tables();
    if (pls_model_init(Z, model_seed) < 0) begin
      report_error($sformatf("model refuses Z = %0d", Z));
      finish_test();
    end
    if (pls_model_sched_len() != PLS_SCHED_LEN) begin
      report_error(
          $sformatf(
          "model schedule has %0d pairs, the code table %0d", pls_model_sched_len(), PLS_SCHED_LEN
          ));
    end
    if (pls_model_sched_len_format(1) != PLS_SCHED_LEN_2K) begin
      report_error($sformatf(
                   "model 2K schedule has %0d pairs, the code table %0d",
                   pls_model_sched_len_format(
                       1
                   ),
                   PLS_SCHED_LEN_2K
                   ));
    end
    $display("INFO test %s seed %0d Z %0d model seed %0d", test_name, sim_seed, Z, model_seed);
    if (format_mix != MIX_4K) $display("INFO codeword formats %s", format_mix.name());

    // Shows whether the core's registers start unknown or at a random value
    #1;
    $display(
        "INFO before reset: s_req_ready %b, m_done_valid %b, ch_rd_en %b, ch_rd_addr_a %h, m_done_layers %h, m_done_tag %h",
        s_req_ready, m_done_valid, ch_rd_en, ch_rd_addr_a, m_done_layers, m_done_tag);

    repeat (test_name == "one_cycle_reset" ? 1 : 5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "hard":   test_hard();
      "soft":   test_soft();
      "stop":   test_stop();
      "reset":  test_reset();
      "one_cycle_reset": test_one_cycle_reset();
      "budget": test_budget();
      "corner": test_corner();
      default:  report_error($sformatf("unknown test %s", test_name));
    endcase
    wait_all_done();
    repeat (20) @(posedge clk);
    finish_test();
  end

endmodule
