`include "pls_defs.vh"

module tb_bf #(
    parameter integer Z = 256
);

  `include "pls_model_dpi.svh"
  `include "pls_code_table.vh"

  localparam int Cols = `PLS_COLS;
  localparam int InfoCols = `PLS_INFO_COLS;
  localparam int BankCols = `PLS_BANK_COLS;
  localparam int Slots = `PLS_SLOTS;
  localparam int Tags = `PLS_TAGS;
  localparam int Buffers = `PLS_BF_BUFFERS;
  localparam int SlotLatency = `PLS_BUF_RD_LAT;
  localparam int ResultLatency = `PLS_HD_RD_LAT;
  localparam int MaxDecodes = 1024;
  localparam int TimeoutCycles = 1000000;
  localparam int ReadyBound = 8;  // testbench bound on a waiting request with a free buffer
  // Cycles before its result in which a decode may already take the next request, because the
  // next load may start in the cycle after the stop test, and the result follows the test
  localparam int ReadyLead = 1;
  localparam int BudgetCycles = 300;  // mean engine time at raw BER 1e-3, row DR14 of the design review
  // Two engines must keep up with one 2 KiB packet about every 80 cycles of the sense port
  localparam int BudgetCycles2k = 150;
  localparam int Cols2k = `PLS_COLS_2K;
  localparam int InfoCols2k = `PLS_INFO_COLS_2K;
  // Occupancy (request handshake to result pulse) less the model's cycles, and the cycle of the
  // first slot read after the handshake, both from the architecture's Engine schedule
  localparam int StatedOffset = 1;
  localparam int StatedLoadOffset = 1;

  localparam int KindNoisy = 0;
  localparam int KindClean = 1;
  localparam int KindSingle = 2;
  localparam int KindPair = 3;  // columns 135 and 136 wrong on one lane (69 and 70 in 2 KiB)
  localparam int KindStale = 4;  // a bit of column 44 sees a commit that has not landed
  localparam int StaleLane = 100 % Z;
  localparam int KindBoundary = 5;  // an iteration-2 flip in flight when the decode converges

  localparam int DefaultW4 = 24'h6DB6DC;
  localparam int DefaultW3 = 24'h6DB6DB;
  localparam int DefaultW2 = 24'h499493;
  localparam int FlatW2 = 24'h492492;  // 2 in every iteration, the pair never moves

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic                           s_req_valid;
  logic                           s_req_ready;
  logic [         `PLS_TAG_W-1:0] s_req_tag;
  logic [        `PLS_SLOT_W-1:0] s_req_slot;
  logic [     `PLS_BF_ITER_W-1:0] s_req_max_iter;
  logic [`PLS_BF_THRESHOLD_W-1:0] s_req_threshold_w4;
  logic [`PLS_BF_THRESHOLD_W-1:0] s_req_threshold_w3;
  logic [`PLS_BF_THRESHOLD_W-1:0] s_req_threshold_w2;
  logic                           s_req_fmt;
  logic                           m_res_valid;
  logic [         `PLS_TAG_W-1:0] m_res_tag;
  logic                           m_res_converged;
  logic [      `PLS_BF_BUF_W-1:0] m_res_buffer;
  logic [     `PLS_BF_ITER_W-1:0] m_res_iterations;
  logic                           ch_rd_en;
  logic [        `PLS_SLOT_W-1:0] ch_rd_slot;
  logic [   `PLS_BANK_ADDR_W-1:0] ch_rd_addr;
  logic [                  Z-1:0] ch_rd_bits_a;
  logic [                  Z-1:0] ch_rd_bits_b;
  logic                           chk_rd_en;
  logic [      `PLS_BF_BUF_W-1:0] chk_rd_buffer;
  logic [         `PLS_COL_W-1:0] chk_rd_col;
  logic [                  Z-1:0] chk_rd_data;
  logic                           out_rd_en;
  logic [      `PLS_BF_BUF_W-1:0] out_rd_buffer;
  logic [         `PLS_COL_W-1:0] out_rd_col;
  logic [                  Z-1:0] out_rd_data;
  logic                           buf_free_valid;
  logic [      `PLS_BF_BUF_W-1:0] buf_free_buffer;
  logic                           busy;
  logic                           idle_no_buffer;

  pls_bf_engine #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_tag(s_req_tag),
      .s_req_slot(s_req_slot),
      .s_req_max_iter(s_req_max_iter),
      .s_req_threshold_w4(s_req_threshold_w4),
      .s_req_threshold_w3(s_req_threshold_w3),
      .s_req_threshold_w2(s_req_threshold_w2),
      .s_req_fmt(s_req_fmt),
      .m_res_valid(m_res_valid),
      .m_res_tag(m_res_tag),
      .m_res_converged(m_res_converged),
      .m_res_buffer(m_res_buffer),
      .m_res_iterations(m_res_iterations),
      .ch_rd_en(ch_rd_en),
      .ch_rd_slot(ch_rd_slot),
      .ch_rd_addr(ch_rd_addr),
      .ch_rd_bits_a(ch_rd_bits_a),
      .ch_rd_bits_b(ch_rd_bits_b),
      .chk_rd_en(chk_rd_en),
      .chk_rd_buffer(chk_rd_buffer),
      .chk_rd_col(chk_rd_col),
      .chk_rd_data(chk_rd_data),
      .out_rd_en(out_rd_en),
      .out_rd_buffer(out_rd_buffer),
      .out_rd_col(out_rd_col),
      .out_rd_data(out_rd_data),
      .buf_free_valid(buf_free_valid),
      .buf_free_buffer(buf_free_buffer),
      .busy(busy),
      .idle_no_buffer(idle_no_buffer)
  );

  // TEST STATE
  typedef struct {
    string  label;
    bit     fmt;  // 1 for a 2 KiB codeword
    int     tag;
    int     slot;
    int     max_iter;
    int     w4;
    int     w3;
    int     w2;
    int     hard;  // model handle of the read
    int     decided;  // model handle of the model's decisions
    int     iterations;
    bit     converged;
    int     cycles;
    int     commits;
    longint handshake;
    longint first_read;
    longint result;
    int     reads;  // slot reads seen
    int     buffer;
    int     buffer_low;  // lowest free buffer at the handshake, frees of that cycle not counted
    int     buffer_allowed;  // mask of the buffers that some reading of that cycle allows
    int     held_mask;  // buffers held at the handshake
    int     free_mask;  // buffers freed in the handshake cycle
    int     previous;  // decode whose result was still due at the handshake, or -1
    int     check_cols;
    int     output_cols;
    int     release_reads;  // cycles of the decode with both release ports reading
    bit     accepted;
    bit     finished;
    bit     freed;
    bit     mismatch;
  } decode_t;

  decode_t decodes[MaxDecodes];
  int decode_count = 0;
  int request_queue[$];
  int offer_index;  // decode on the request port, set with the port's fields

  logic [Z-1:0] slot_mem[Slots][Cols];
  int bank_column[2][BankCols];
  logic [Z-1:0] buffer_mem[Buffers][Cols];  // model decisions of each held buffer
  int held[Buffers];  // decode held in the buffer, -1 when free
  int held_cols[Buffers];  // columns of the codeword in each held buffer
  int load_reads[2];  // slot addresses of the load, per format
  int outstanding[$];  // decodes between handshake and result, oldest first
  int last_slot = 0;

  string test_name;
  int seed;
  int codewords;
  int ber_e4;  // raw BER in units of 1e-4
  int fmt_percent;  // share of 2 KiB decodes
  int gap_max;  // idle cycles between requests
  int output_cols;  // columns the output port reads of each buffer
  int bubble_percent;  // release-port bubbles
  int hold_max;  // cycles a result waits before the check port starts on it
  int reset_cycles;  // cycles of rst_n low in the reset test
  int errors = 0;
  bit trace_events;  // print every handshake, result and free

  // MEASUREMENTS
  int results = 0;
  int converged_count = 0;
  int nonconverged_count = 0;
  int exact_count = 0;  // converged decodes read back in full through both ports and matched
  int offset_seen = -1000;
  int load_offset_seen = -1000;  // handshake to the first slot read
  longint occupancy_sum = 0;
  longint model_cycles_sum = 0;
  int iteration_sum = 0;
  int ready_wait_max = 0;  // cycles a request waited with a free buffer and the engine idle
  int wait_buffer_cycles = 0;  // cycles with a request waiting and every buffer held
  int full_rounds = 0;
  int self_free_reuse = 0;
  int zero_iteration_cases = 0;
  int exact_max_iter_cases = 0;
  int stopped_cases = 0;
  int max_iter_zero_cases = 0;
  int max_iter_31_cases = 0;
  int pair_cases = 0;
  int single_cases = 0;
  int threshold_cases = 0;
  int stale_cases = 0;
  int boundary_cases = 0;
  int hammered_decodes = 0;
  int resets_mid_decode = 0;
  int resets_at_result = 0;
  int first_cycle_requests = 0;
  int fmt_results[2] = '{0, 0};
  int fmt_switches = 0;  // requests taken in the stop cycle of a decode of the other format
  longint stream_first = -1;
  longint stream_last = -1;
  int stream_count = 0;
  bit measure_stream = 1'b0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("FAIL %s seed %0d: %s (cycle %0d)", test_name, seed, message, cycle);
      $error("%s", message);
    end
  endfunction

  function automatic string name_of(input int index);
    return $sformatf("decode %0d (%s, tag %0d, slot %0d)", index, decodes[index].label,
                     decodes[index].tag, decodes[index].slot);
  endfunction

  function automatic string ber_text(input int value);
    return value % 10 == 0 ? $sformatf("%0de-3", value / 10) : $sformatf("%0de-4", value);
  endfunction

  function automatic int cols_of(input bit fmt);
    return fmt ? Cols2k : Cols;
  endfunction

  // Data out sends the information columns, so a 2 KiB release reads 65 where a 4 KiB one
  // reads 130, and a full read of either reads every column.
  function automatic int output_cols_of(input bit fmt);
    if (!fmt) return output_cols;
    return output_cols >= Cols ? Cols2k : output_cols * InfoCols2k / InfoCols;
  endfunction

  function automatic bit draw_fmt();
    return fmt_percent != 0 && $urandom_range(99) < fmt_percent;
  endfunction

  function automatic int held_count();
    int count = 0;
    for (int buffer = 0; buffer < Buffers; buffer++) if (held[buffer] >= 0) count++;
    return count;
  endfunction

  // CODEWORD BUFFER MODEL
  // Data is valid only in the cycle that the latency names. Other cycles carry the inverted
  // previous word, so an engine that samples late reads wrong bits.
  logic                        slot_pipe_en  [SlotLatency-1];
  int                          slot_pipe_slot[SlotLatency-1];
  logic [`PLS_BANK_ADDR_W-1:0] slot_pipe_addr[SlotLatency-1];

  always @(posedge clk) begin
    slot_pipe_en[0]   <= rst_n && ch_rd_en;
    slot_pipe_slot[0] <= int'(ch_rd_slot);
    slot_pipe_addr[0] <= ch_rd_addr;
    for (int stage = 1; stage < SlotLatency - 1; stage++) begin
      slot_pipe_en[stage]   <= slot_pipe_en[stage-1];
      slot_pipe_slot[stage] <= slot_pipe_slot[stage-1];
      slot_pipe_addr[stage] <= slot_pipe_addr[stage-1];
    end
    if (slot_pipe_en[SlotLatency-2] && int'(slot_pipe_addr[SlotLatency-2]) < BankCols) begin
      ch_rd_bits_a <= slot_mem[slot_pipe_slot[SlotLatency-2]][bank_column[0][slot_pipe_addr[SlotLatency-2]]];
      ch_rd_bits_b <= slot_mem[slot_pipe_slot[SlotLatency-2]][bank_column[1][slot_pipe_addr[SlotLatency-2]]];
    end else begin
      ch_rd_bits_a <= ~ch_rd_bits_a;
      ch_rd_bits_b <= ~ch_rd_bits_b;
    end
  end

  // RELEASE READER
  // The check port reads every column of a converged buffer, then the output port reads
  // output_cols columns, and the buffer is freed once the last data is back. reader_hold keeps
  // new buffers from the check port unless release_allowed names them. A hammer target makes
  // its port read that held buffer in every cycle, column after column.
  typedef struct {
    bit en;
    int buffer;
    int col;
    int index;
    logic [Z-1:0] expected;
  } read_t;

  int check_queue[$];
  int output_queue[$];
  int free_queue[$];
  bit reader_hold = 1'b0;
  bit release_allowed[Buffers];
  int hammer_check = -1;
  int hammer_output = -1;
  int hammer_check_col = 0;
  int hammer_output_col = 0;
  int check_buffer = -1;
  int check_col;
  int check_wait;
  int check_pending;
  int output_buffer = -1;
  int output_col;
  int output_pending;
  int free_wait = 0;
  read_t check_issue;
  read_t output_issue;
  read_t check_pipe[ResultLatency];
  read_t output_pipe[ResultLatency];

  function automatic read_t make_read(input int buffer, input int col);
    read_t read;
    read.en = 1'b1;
    read.buffer = buffer;
    read.col = col;
    read.index = held[buffer];
    read.expected = buffer_mem[buffer][col];
    return read;
  endfunction

  function automatic void compare(input string port, input read_t read, input logic [Z-1:0] data);
    logic [Z-1:0] diff = data ^ read.expected;
    int first = 0;
    if ($isunknown(data)) begin
      fail($sformatf("%s: %s read of buffer %0d column %0d returned unknown bits",
                     name_of(read.index), port, read.buffer, read.col));
      return;
    end
    if (diff == '0) return;
    while (!diff[first]) first++;
    fail($sformatf("%s: %s read of buffer %0d column %0d differs in %0d bits, first bit %0d model %0d engine %0d",
                   name_of(read.index), port, read.buffer, read.col, $countones(diff), first,
                   read.expected[first], data[first]));
    if (!decodes[read.index].mismatch) begin
      decodes[read.index].mismatch = 1'b1;
      show_commits(read.index, read.col, first);
    end
  endfunction

  // The model's commits of one column, to reduce a failing decode
  function automatic void show_commits(input int index, input int col, input int lane);
    int iterations, converged, cycles;
    int scratch = pls_cw_alloc();
    void'(pls_bf_decode(decodes[index].hard, scratch, decodes[index].max_iter, decodes[index].w4,
                        decodes[index].w3, decodes[index].w2, iterations, converged, cycles));
    pls_cw_free(scratch);
    $display("  %s: read bit %0d, model %0d iterations, %0d cycles, %0d commits in all, limit %0d, rows %06h %06h %06h",
             name_of(index), pls_cw_get_bit(decodes[index].hard, col, lane), iterations, cycles,
             pls_bf_trace_count(), decodes[index].max_iter, decodes[index].w4, decodes[index].w3,
             decodes[index].w2);
    for (int event_index = 0; event_index < pls_bf_trace_count(); event_index++) begin
      int iteration, event_col, commit_cycle;
      bit [255:0] bits;
      void'(pls_bf_trace_get(event_index, iteration, event_col, commit_cycle, bits));
      if (event_col == col)
        $display("  model commit of column %0d in iteration %0d, cycle %0d, %0d bits, bit %0d %0s",
                 col, iteration, commit_cycle, $countones(bits), lane, bits[lane] ? "flipped" : "kept");
    end
  endfunction

  function automatic bit bubble();
    return bubble_percent != 0 && $urandom_range(99) < bubble_percent;
  endfunction

  function automatic int take_queued(ref int queue[$]);
    for (int position = 0; position < queue.size(); position++) begin
      if (!reader_hold || release_allowed[queue[position]]) begin
        int buffer = queue[position];
        queue.delete(position);
        release_allowed[buffer] = 1'b0;
        return buffer;
      end
    end
    return -1;
  endfunction

  function automatic void reader_clear();
    check_queue.delete();
    output_queue.delete();
    free_queue.delete();
    check_buffer  = -1;
    output_buffer = -1;
    hammer_check  = -1;
    hammer_output = -1;
    check_issue.en = 1'b0;
    output_issue.en = 1'b0;
    for (int stage = 0; stage < ResultLatency; stage++) begin
      check_pipe[stage].en  = 1'b0;
      output_pipe[stage].en = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    chk_rd_en <= 1'b0;
    out_rd_en <= 1'b0;
    buf_free_valid <= 1'b0;
    if (!rst_n) begin
      reader_clear();
    end else begin
      // COMPARE
      if (check_pipe[ResultLatency-1].en) begin
        compare("check", check_pipe[ResultLatency-1], chk_rd_data);
        check_pending--;
      end
      if (output_pipe[ResultLatency-1].en) begin
        compare("output", output_pipe[ResultLatency-1], out_rd_data);
        output_pending--;
      end
      for (int stage = ResultLatency - 1; stage > 0; stage--) begin
        check_pipe[stage]  = check_pipe[stage-1];
        output_pipe[stage] = output_pipe[stage-1];
      end
      check_pipe[0] = check_issue;
      output_pipe[0] = output_issue;
      check_issue.en = 1'b0;
      output_issue.en = 1'b0;

      // NEW RESULTS
      if (m_res_valid && m_res_converged && int'(m_res_buffer) < Buffers)
        check_queue.push_back(int'(m_res_buffer));

      // CHECK PORT
      if (hammer_check >= 0) begin
        if (held[hammer_check] >= 0) begin
          if (hammer_check_col >= held_cols[hammer_check]) hammer_check_col = 0;
          check_issue = make_read(hammer_check, hammer_check_col);
          decodes[held[hammer_check]].check_cols++;
          hammer_check_col = (hammer_check_col + 1) % held_cols[hammer_check];
        end
      end else if (check_buffer < 0) begin
        check_buffer = take_queued(check_queue);
        check_col = 0;
        check_wait = hold_max > 0 ? $urandom_range(hold_max) : 0;
        check_pending = 0;
      end else if (check_wait > 0) begin
        check_wait--;
      end else if (check_col < held_cols[check_buffer]) begin
        if (!bubble()) begin
          check_issue = make_read(check_buffer, check_col);
          decodes[held[check_buffer]].check_cols++;
          check_col++;
          check_pending++;
        end
      end else if (check_pending == 0) begin
        output_queue.push_back(check_buffer);
        check_buffer = -1;
      end

      // OUTPUT PORT
      if (hammer_output >= 0) begin
        if (held[hammer_output] >= 0) begin
          if (hammer_output_col >= held_cols[hammer_output]) hammer_output_col = 0;
          output_issue = make_read(hammer_output, hammer_output_col);
          decodes[held[hammer_output]].output_cols++;
          hammer_output_col = (hammer_output_col + 1) % held_cols[hammer_output];
        end
      end else if (output_buffer < 0) begin
        if (output_queue.size() != 0) begin
          output_buffer = output_queue.pop_front();
          output_col = 0;
          output_pending = 0;
        end
      end else if (output_col < output_cols_of(decodes[held[output_buffer]].fmt)) begin
        if (!bubble()) begin
          output_issue = make_read(output_buffer, output_col);
          decodes[held[output_buffer]].output_cols++;
          output_col++;
          output_pending++;
        end
      end else if (output_pending == 0) begin
        free_queue.push_back(output_buffer);
        output_buffer = -1;
      end

      // FREE, one per cycle
      if (free_wait > 0) begin
        free_wait--;
      end else if (free_queue.size() != 0) begin
        buf_free_valid  <= 1'b1;
        buf_free_buffer <= `PLS_BF_BUF_W'(free_queue.pop_front());
        free_wait = $urandom_range(3);
      end

      if (check_issue.en) begin
        chk_rd_en <= 1'b1;
        chk_rd_buffer <= `PLS_BF_BUF_W'(check_issue.buffer);
        chk_rd_col <= `PLS_COL_W'(check_issue.col);
      end
      if (output_issue.en) begin
        out_rd_en <= 1'b1;
        out_rd_buffer <= `PLS_BF_BUF_W'(output_issue.buffer);
        out_rd_col <= `PLS_COL_W'(output_issue.col);
      end
    end
  end

  // MONITOR
  // Each edge checks the cycle that ends there against the state of that cycle, then applies
  // its handshake, reads, result and free.
  int ready_wait = 0;
  longint last_result = -1;
  longint last_free = -1;

  function automatic int newest();
    return outstanding.size() != 0 ? outstanding[outstanding.size()-1] : -1;
  endfunction

  function automatic longint due_cycle(input int index);
    return decodes[index].handshake + decodes[index].cycles + StatedOffset;
  endfunction

  // Lowest buffer free at a handshake. A free in the cycle of the handshake may or may not
  // count, and so may the buffer of a decode whose result is still due and that stopped
  // unconverged, because the engine frees it at the stop. Every such reading is accepted.
  function automatic void expect_buffer(input int index);
    int previous = decodes[index].previous;
    decodes[index].buffer_low  = -1;
    decodes[index].buffer_allowed = 0;  // mask of the accepted buffers
    for (int reading = 0; reading < 4; reading++) begin
      int taken = decodes[index].held_mask;
      if (reading[0]) taken &= ~decodes[index].free_mask;
      if (previous >= 0 && (decodes[previous].converged || !reading[1]))
        taken |= 1 << decodes[previous].buffer;
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        if (!taken[buffer]) begin
          if (reading == 0) decodes[index].buffer_low = buffer;
          decodes[index].buffer_allowed |= 1 << buffer;
          break;
        end
      end
    end
    if (decodes[index].buffer_allowed == 0)
      fail($sformatf("%s taken with every buffer held", name_of(index)));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // REQUEST PORT
      if (s_req_ready && outstanding.size() > 1)
        fail($sformatf("request ready while %s is decoding", name_of(newest())));
      if (s_req_ready && outstanding.size() == 1 && cycle < due_cycle(outstanding[0]) - ReadyLead)
        fail($sformatf("request ready %0d cycles before the result of %s",
                       due_cycle(outstanding[0]) - cycle, name_of(outstanding[0])));
      if (s_req_ready && held_count() == Buffers)
        fail("request ready with every result buffer held");
      if (s_req_valid && !s_req_ready && outstanding.size() == 0 && held_count() < Buffers) begin
        ready_wait++;
        if (ready_wait > ready_wait_max) ready_wait_max = ready_wait;
        if (ready_wait == ReadyBound)
          fail($sformatf("request waited %0d cycles with a free buffer and the engine idle",
                         ReadyBound));
      end else begin
        ready_wait = 0;
      end
      if (s_req_valid && !s_req_ready && held_count() == Buffers) wait_buffer_cycles++;

      // OBSERVATION OUTPUTS
      if (idle_no_buffer && held_count() < Buffers && !(last_free >= 0 && last_free + 1 >= cycle)
          && !(m_res_valid && m_res_converged))
        fail($sformatf("idle_no_buffer with %0d buffers held", held_count()));
      if (!idle_no_buffer && held_count() == Buffers && outstanding.size() == 0
          && last_result + 2 < cycle)
        fail("idle_no_buffer low with every buffer held and the engine idle");
      if (busy && outstanding.size() == 0 && last_result + 2 < cycle) fail("busy with no decode");
      if (!busy && newest() >= 0 && decodes[newest()].first_read >= 0
          && cycle < decodes[newest()].first_read + decodes[newest()].cycles)
        fail($sformatf("busy low while %s is decoding", name_of(newest())));

      // SLOT READS
      if (ch_rd_en) begin
        automatic int reader = newest();
        if (reader < 0 || (outstanding.size() == 1 && m_res_valid)) begin
          fail($sformatf("slot read of slot %0d address %0d with no decode loading", ch_rd_slot,
                         ch_rd_addr));
        end else begin
          if (int'(ch_rd_slot) != decodes[reader].slot)
            fail($sformatf("%s reads slot %0d", name_of(reader), ch_rd_slot));
          if (int'(ch_rd_addr) != decodes[reader].reads)
            fail($sformatf("%s load read %0d at address %0d", name_of(reader), decodes[reader].reads,
                           ch_rd_addr));
          if (decodes[reader].reads == 0) begin
            decodes[reader].first_read = cycle;
            load_offset_seen = int'(cycle - decodes[reader].handshake);
            if (load_offset_seen != StatedLoadOffset)
              fail($sformatf("%s first slot read %0d cycles after its handshake", name_of(reader),
                             load_offset_seen));
          end else if (decodes[reader].first_read + decodes[reader].reads != cycle) begin
            fail($sformatf("%s load read %0d not in consecutive cycles", name_of(reader),
                           decodes[reader].reads));
          end
          decodes[reader].reads++;
        end
      end

      // RELEASE READS
      if (chk_rd_en && (int'(chk_rd_buffer) >= Buffers || held[chk_rd_buffer] < 0
                        || int'(chk_rd_col) >= held_cols[chk_rd_buffer]))
        fail($sformatf("check read of buffer %0d column %0d not held", chk_rd_buffer, chk_rd_col));
      if (out_rd_en && (int'(out_rd_buffer) >= Buffers || held[out_rd_buffer] < 0
                        || int'(out_rd_col) >= held_cols[out_rd_buffer]))
        fail($sformatf("output read of buffer %0d column %0d not held", out_rd_buffer, out_rd_col));
      if (chk_rd_en && out_rd_en && chk_rd_buffer == out_rd_buffer)
        fail("testbench read one buffer on both ports");
      if (newest() >= 0 && chk_rd_en && out_rd_en) decodes[newest()].release_reads++;

      // HANDSHAKE
      if (s_req_valid && s_req_ready) begin
        automatic int index = offer_index;
        decodes[index].accepted = 1'b1;
        decodes[index].handshake = cycle;
        decodes[index].held_mask = 0;
        decodes[index].free_mask = 0;
        for (int buffer = 0; buffer < Buffers; buffer++)
          if (held[buffer] >= 0) decodes[index].held_mask |= 1 << buffer;
        if (buf_free_valid) decodes[index].free_mask = 1 << buf_free_buffer;
        decodes[index].previous = outstanding.size() != 0 ? outstanding[0] : -1;
        if (outstanding.size() != 0 && decodes[outstanding[0]].fmt != decodes[index].fmt)
          fmt_switches++;
        if (trace_events)
          $display("cycle %0d: %s taken, held %b, freed now %b, %0d outstanding, result now %b",
                   cycle, name_of(index), 3'(decodes[index].held_mask), 3'(decodes[index].free_mask),
                   outstanding.size(), m_res_valid);
        if (decodes[index].previous >= 0 && m_res_valid) begin
          // the result of this cycle is applied below, with its buffer known
          decodes[index].previous = -2;
        end
        if (measure_stream) begin
          if (stream_first < 0) stream_first = cycle;
          stream_count++;
        end
      end

      // RESULT
      if (m_res_valid) begin
        if (outstanding.size() == 0) begin
          fail("result with no decode");
        end else begin
          automatic int index = outstanding.pop_front();
          automatic int occupancy = int'(cycle - decodes[index].handshake);
          automatic int expected_iterations = decodes[index].iterations > 31 ? 31 : decodes[index].iterations;
          decodes[index].result = cycle;
          decodes[index].buffer = int'(m_res_buffer);
          if (trace_events)
            $display("cycle %0d: %s result, converged %b, buffer %0d, %0d iterations", cycle,
                     name_of(index), m_res_converged, m_res_buffer, m_res_iterations);
          results++;
          if (int'(m_res_buffer) >= Buffers)
            fail($sformatf("%s result names buffer %0d", name_of(index), m_res_buffer));
          if (int'(m_res_tag) != decodes[index].tag)
            fail($sformatf("%s result tag %0d", name_of(index), m_res_tag));
          if (m_res_converged != decodes[index].converged || int'(m_res_iterations) != expected_iterations)
            fail($sformatf("%s converged %0d after %0d iterations, model %0d after %0d",
                           name_of(index), m_res_converged, m_res_iterations,
                           decodes[index].converged, decodes[index].iterations));
          if (decodes[index].previous == -1) expect_buffer(index);
          if (int'(m_res_buffer) >= Buffers || !decodes[index].buffer_allowed[m_res_buffer])
            fail($sformatf("%s in buffer %0d, lowest free %0d", name_of(index), m_res_buffer,
                           decodes[index].buffer_low));
          if (decodes[index].reads != load_reads[decodes[index].fmt])
            fail($sformatf("%s read %0d slot addresses, %0d expected", name_of(index),
                           decodes[index].reads, load_reads[decodes[index].fmt]));
          fmt_results[decodes[index].fmt]++;
          offset_seen = occupancy - decodes[index].cycles;
          if (offset_seen != StatedOffset)
            fail($sformatf("%s occupancy %0d cycles, model %0d plus %0d", name_of(index), occupancy,
                           decodes[index].cycles, StatedOffset));
          occupancy_sum += occupancy;
          model_cycles_sum += decodes[index].cycles;
          iteration_sum += decodes[index].iterations;
          if (measure_stream) stream_last = cycle;
          if (m_res_converged && int'(m_res_buffer) < Buffers) begin
            bit [255:0] column;
            if (held[m_res_buffer] >= 0)
              fail($sformatf("%s converged into buffer %0d, held by %s", name_of(index),
                             m_res_buffer, name_of(held[m_res_buffer])));
            for (int col = 0; col < cols_of(decodes[index].fmt); col++) begin
              void'(pls_cw_get_col(decodes[index].decided, col, column));
              buffer_mem[m_res_buffer][col] = column[Z-1:0];
            end
            held[m_res_buffer] = index;
            held_cols[m_res_buffer] = cols_of(decodes[index].fmt);
            converged_count++;
          end else begin
            decodes[index].finished = 1'b1;
            nonconverged_count++;
          end
          last_result = cycle;

          // a request taken before or in this cycle now knows this decode's buffer
          for (int later = 0; later < outstanding.size(); later++)
            if (decodes[outstanding[later]].previous == index) expect_buffer(outstanding[later]);
          if (s_req_valid && s_req_ready && decodes[offer_index].previous == -2) begin
            decodes[offer_index].previous = index;
            expect_buffer(offer_index);
          end
        end
      end

      if (s_req_valid && s_req_ready) begin
        outstanding.push_back(offer_index);
        if (decodes[offer_index].previous == -1) expect_buffer(offer_index);
      end

      // FREE
      if (buf_free_valid) begin
        automatic int buffer = int'(buf_free_buffer);
        if (buffer >= Buffers || held[buffer] < 0) begin
          fail($sformatf("free of buffer %0d not held", buffer));
        end else begin
          automatic int index = held[buffer];
          if (trace_events) $display("cycle %0d: buffer %0d of %s freed", cycle, buffer, name_of(index));
          if (decodes[index].check_cols < cols_of(decodes[index].fmt)
              || decodes[index].output_cols < output_cols_of(decodes[index].fmt))
            fail($sformatf("%s freed after %0d check and %0d output columns", name_of(index),
                           decodes[index].check_cols, decodes[index].output_cols));
          else if (!decodes[index].mismatch) exact_count++;
          decodes[index].freed = 1'b1;
          decodes[index].finished = 1'b1;
          held[buffer] = -1;
          last_free = cycle;
        end
      end
    end
  end

  // HANDSHAKE ASSERTIONS
  a_result_pulse :
  assert property (@(posedge clk) rst_n && m_res_valid |=> !m_res_valid)
  else fail("result longer than one cycle");

  // The engine's reset is synchronous, so ready must be low in every cycle with rst_n low, and
  // the registered outputs from the cycle after. Nothing is reset before the first edge, so
  // that edge is skipped.
  bit first_edge_done = 1'b0;
  always @(posedge clk) first_edge_done <= 1'b1;

  a_reset_ready :
  assert property (@(posedge clk) first_edge_done && !rst_n |-> !s_req_ready)
  else fail("request ready in reset");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_res_valid && !ch_rd_en && !busy && !idle_no_buffer)
  else
    fail($sformatf(
         "an output is active after a cycle of reset: result %b, slot read %b, busy %b, idle_no_buffer %b",
         $sampled(m_res_valid), $sampled(ch_rd_en), $sampled(busy), $sampled(idle_no_buffer)));

  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {s_req_ready, m_res_valid, ch_rd_en, busy, idle_no_buffer}
  ))
  else fail("unknown control output");

  a_result_known :
  assert property (@(posedge clk) rst_n && m_res_valid |-> !$isunknown(
      {m_res_tag, m_res_converged, m_res_buffer, m_res_iterations}
  ))
  else fail("unknown result field");

  a_read_known :
  assert property (@(posedge clk) rst_n && ch_rd_en |-> !$isunknown({ch_rd_slot, ch_rd_addr}))
  else fail("unknown slot read address");

  a_offer_held :
  assert property (@(posedge clk) rst_n && s_req_valid && !s_req_ready |=> !rst_n || (s_req_valid
      && $stable(
      {s_req_tag, s_req_slot, s_req_max_iter, s_req_threshold_w4, s_req_threshold_w3,
       s_req_threshold_w2, s_req_fmt}
  )))
  else fail("testbench dropped or changed an offer");

  // The testbench changes its inputs at the falling edge, so ready that moves between the
  // rising and the falling edge follows one of them, not registered state.
  logic ready_after_rise;
  logic reset_after_rise;
  always @(posedge clk) begin
    #1;
    ready_after_rise = s_req_ready;
    reset_after_rise = rst_n;
  end
  always @(negedge clk) begin
    #1;
    if (rst_n && reset_after_rise && s_req_ready !== ready_after_rise)
      fail("request ready changed between clock edges");
  end

  // EDGES FROM THE MODEL
  // Check of row `row` that bit `lane` of a column meets, or -1 where the column has no edge in
  // that row, read from the model's syndrome of a single bit.
  function automatic int check_of(input int col, input int row, input int lane);
    int word = pls_cw_alloc();
    bit [255:0] bits;
    int check = -1;
    void'(pls_cw_zero(word));
    void'(pls_cw_flip_bit(word, col, lane));
    void'(pls_cw_get_syndrome_row(word, row, bits));
    for (int index = 0; index < Z; index++) if (bits[index]) check = index;
    pls_cw_free(word);
    return check;
  endfunction

  // Lane of a column whose edge in `row` meets the given check
  function automatic int lane_of(input int col, input int row, input int check);
    int base = check_of(col, row, 0);
    return base < 0 ? -1 : (check - base + Z) % Z;
  endfunction

  function automatic int group_of(input int col);
    return int'(pls_col_addr(8'(col))) / 2;
  endfunction

  // A bit of column 44 (lane 100 at Z = 256) shares its first row with an error of a column one group earlier, and
  // its other rows with errors of later columns. The earlier error's commit lands after the
  // bit issues, so in iteration 1 the bit sees four unsatisfied checks and flips.
  function automatic void make_stale(input int word);
    int rows[$];
    int partner;
    for (int row = 0; row < 16; row++) if (check_of(44, row, 0) >= 0) rows.push_back(row);
    for (int index = 0; index < rows.size(); index++) begin
      partner = -1;
      for (int col = index == 0 ? 0 : 60 + 12 * index; col < InfoCols && partner < 0; col++)
        if (col != 44 && check_of(col, rows[index], 0) >= 0
            && (index > 0 || group_of(col) == group_of(44) - 1))
          partner = col;
      if (partner < 0 && index == 0) begin
        // another row of the bit, so that the earlier group holds it
        int other = rows[0];
        rows.delete(0);
        rows.push_back(other);
        index--;
        continue;
      end
      if (partner >= 0)
        void'(pls_cw_flip_bit(word, partner, lane_of(partner, rows[index],
                                                   check_of(44, rows[index], StaleLane))));
    end
  endfunction

  // Parity errors in columns 138, 141 and 145 on the checks of bit 0 of column 0 in rows 7, 10
  // and 14 flip in iteration 1 at weight-2 threshold 2, in groups 34 to 36. Group 0 of
  // iteration 2 issues before they land and flips bit 0 of column 0, and the stop discards it.
  function automatic void make_boundary(input int word);
    int cols[3] = '{138, 141, 145};
    int rows[3] = '{7, 10, 14};
    for (int index = 0; index < 3; index++)
      void'(pls_cw_flip_bit(word, cols[index], lane_of(cols[index], rows[index],
                                                       check_of(0, rows[index], 0))));
  endfunction

  // CODEWORDS
  // The stale-syndrome and boundary reads are built on the 4 KiB code, so they are always 4 KiB.
  // Other reads take the format given, or draw it when fmt_given is negative.
  function automatic int new_decode(input string label, input int kind, input int ber_e4_value,
                                    input int column, input int max_iter, input int w4,
                                    input int w3, input int w2, input int fmt_given = -1);
    int index = decode_count;
    int hard = pls_cw_alloc();
    int decided = pls_cw_alloc();
    int iterations, converged, cycles;
    bit fmt;
    int pair_col;
    if (index >= MaxDecodes || hard < 0 || decided < 0) begin
      fail("out of decode records or model handles");
      return -1;
    end
    decode_count++;
    if (kind == KindStale || kind == KindBoundary) fmt = 1'b0;
    else if (fmt_given >= 0) fmt = fmt_given[0];
    else fmt = draw_fmt();
    if (fmt) label = {label, ", 2 KiB"};
    void'(pls_cw_set_format(hard, fmt ? PLS_FMT_2K : PLS_FMT_4K));
    void'(pls_cw_set_format(decided, fmt ? PLS_FMT_2K : PLS_FMT_4K));
    void'(pls_cw_random(hard, 1));
    case (kind)
      KindNoisy: void'(pls_cw_flip_ber(hard, real'(ber_e4_value) * 1.0e-4));
      KindSingle: begin
        if (column < 0 || column >= cols_of(fmt)) column = $urandom_range(cols_of(fmt) - 1);
        void'(pls_cw_flip_bit(hard, column, $urandom_range(Z - 1)));
        label = $sformatf("%s column %0d", label, column);
      end
      KindPair: begin
        pair_col = fmt ? InfoCols2k + 4 : 135;
        void'(pls_cw_flip_bit(hard, pair_col, 5));
        void'(pls_cw_flip_bit(hard, pair_col + 1, 5));
      end
      KindStale: make_stale(hard);
      KindBoundary: make_boundary(hard);
      default: ;
    endcase
    void'(pls_bf_decode(hard, decided, max_iter, w4, w3, w2, iterations, converged, cycles));
    if (kind == KindStale) begin
      for (int event_index = 0; event_index < pls_bf_trace_count(); event_index++) begin
        int iteration, col, commit_cycle;
        bit [255:0] bits;
        void'(pls_bf_trace_get(event_index, iteration, col, commit_cycle, bits));
        if (iteration == 1 && col == 44 && bits[StaleLane]) stale_cases++;
      end
    end
    if (kind == KindBoundary && converged != 0 && iterations == 1 && pls_bf_trace_count() == 3)
      boundary_cases++;
    decodes[index] = '{
        label: label,
        fmt: fmt,
        tag: $urandom_range(Tags - 1),
        slot: 0,
        max_iter: max_iter,
        w4: w4,
        w3: w3,
        w2: w2,
        hard: hard,
        decided: decided,
        iterations: iterations,
        converged: converged != 0,
        cycles: cycles,
        commits: pls_bf_trace_count(),
        handshake: -1,
        first_read: -1,
        result: -1,
        reads: 0,
        buffer: -1,
        buffer_low: -1,
        buffer_allowed: 0,
        held_mask: 0,
        free_mask: 0,
        previous: -1,
        check_cols: 0,
        output_cols: 0,
        release_reads: 0,
        accepted: 0,
        finished: 0,
        freed: 0,
        mismatch: 0
    };
    if (iterations == 0) zero_iteration_cases++;
    if (converged != 0 && iterations == (max_iter == 0 ? 1 : max_iter)) exact_max_iter_cases++;
    if (converged == 0) stopped_cases++;
    if (max_iter == 0) max_iter_zero_cases++;
    if (max_iter == 31 && converged == 0 && iterations == 31) max_iter_31_cases++;
    if (kind == KindPair) pair_cases++;
    if (kind == KindSingle) single_cases++;
    if (w4 != DefaultW4 || w3 != DefaultW3 || w2 != DefaultW2) threshold_cases++;
    return index;
  endfunction

  task automatic send(input int index);
    if (index >= 0) request_queue.push_back(index);
  endtask

  task automatic send_new(input string label, input int kind, input int ber_e4_value,
                          input int column, input int max_iter, input int w4 = DefaultW4,
                          input int w3 = DefaultW3, input int w2 = DefaultW2,
                          input int fmt_given = -1);
    send(new_decode(label, kind, ber_e4_value, column, max_iter, w4, w3, w2, fmt_given));
  endtask

  // REQUEST DRIVER
  // A request is offered at a falling edge, and its read is written to the next slot then.
  // Slots rotate, so a slot is rewritten only long after its last load.
  int  offer_current = -1;
  int  gap_left = 0;
  bit  drive_enable = 1'b1;

  // A 2 KiB read fills the first 73 columns of its slot, and the rest of the slot gets random
  // bits, so an engine that reads or counts a column past 72 goes wrong.
  task automatic present(input int index);
    bit [255:0] bits;
    decodes[index].slot = last_slot;
    last_slot = (last_slot + 1) % Slots;
    for (int col = 0; col < Cols; col++) begin
      if (col < cols_of(decodes[index].fmt)) begin
        void'(pls_cw_get_col(decodes[index].hard, col, bits));
      end else begin
        for (int word = 0; word < 8; word++) bits[word*32+:32] = $urandom;
      end
      slot_mem[decodes[index].slot][col] = bits[Z-1:0];
    end
    s_req_valid <= 1'b1;
    s_req_tag <= `PLS_TAG_W'(decodes[index].tag);
    s_req_slot <= `PLS_SLOT_W'(decodes[index].slot);
    s_req_max_iter <= `PLS_BF_ITER_W'(decodes[index].max_iter);
    s_req_threshold_w4 <= `PLS_BF_THRESHOLD_W'(decodes[index].w4);
    s_req_threshold_w3 <= `PLS_BF_THRESHOLD_W'(decodes[index].w3);
    s_req_threshold_w2 <= `PLS_BF_THRESHOLD_W'(decodes[index].w2);
    s_req_fmt <= decodes[index].fmt;
    offer_index <= index;
    offer_current = index;
  endtask

  always @(negedge clk) begin
    if (!drive_enable) begin
      s_req_valid <= 1'b0;
      offer_current = -1;
    end else begin
      if (offer_current >= 0 && decodes[offer_current].accepted) begin
        void'(request_queue.pop_front());
        offer_current = -1;
        gap_left = gap_max > 0 ? $urandom_range(gap_max) : 0;
      end
      if (offer_current < 0) begin
        if (request_queue.size() != 0 && gap_left == 0) present(request_queue[0]);
        else s_req_valid <= 1'b0;
        if (gap_left > 0) gap_left--;
      end
    end
  end

  function automatic bit all_done();
    for (int index = 0; index < decode_count; index++)
      if (!decodes[index].finished) return 0;
    return request_queue.size() == 0 && outstanding.size() == 0 && held_count() == 0;
  endfunction

  task automatic wait_drained(input int limit = 200000);
    int waited = 0;
    while (!all_done() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!all_done()) fail("decodes or held buffers left at the end");
  endtask

  task automatic wait_result(input int index);
    while (decodes[index].result < 0) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic wait_held(input int count);
    while (held_count() != count || outstanding.size() != 0 || request_queue.size() != 0)
      @(posedge clk);
    @(negedge clk);
  endtask

  function automatic void release_held(input int buffer);
    release_allowed[buffer] = 1'b1;
  endfunction

  function automatic void clear_state();
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      held[buffer] = -1;
      release_allowed[buffer] = 1'b0;
    end
    outstanding.delete();
    request_queue.delete();
    reader_hold = 1'b0;
    offer_current = -1;
  endfunction

  // TEST SEQUENCES
  // A stream of noisy reads at one raw BER. With no gap and the output columns of a real
  // release, the engine time per codeword is measured.
  task automatic run_random();
    measure_stream = gap_max == 0;
    for (int count = 0; count < codewords; count++)
      send_new({"raw BER ", ber_text(ber_e4)}, KindNoisy, ber_e4, -1, 8);
    wait_drained();
    if (ber_e4 <= 30 && converged_count == 0) fail("no decode converged");
    if (ber_e4 >= 50 && nonconverged_count == 0) fail("no decode stopped unconverged");
  endtask

  // Every kind of read at random gaps, with bubbles on the release ports.
  task automatic run_mixed();
    send_new("pair, limit 2", KindPair, 0, -1, 2, DefaultW4, DefaultW3, FlatW2);
    for (int count = 1; count < codewords; count++) begin
      case ($urandom_range(6))
        0: send_new("clean", KindClean, 0, -1, 8);
        1: send_new("single", KindSingle, 0, -1, 8);
        2: send_new("pair", KindPair, 0, -1, 8);
        3: send_new("raw BER 1e-3", KindNoisy, 10, -1, 8);
        4: send_new("raw BER 3e-3", KindNoisy, 30, -1, 8);
        5: send_new("raw BER 5e-3", KindNoisy, 50, -1, 8);
        default: send_new("raw BER 2e-3", KindNoisy, 20, -1, $urandom_range(31));
      endcase
      if ($urandom_range(3) == 0) wait_drained();
    end
    wait_drained();
    if (converged_count == 0 || nonconverged_count == 0)
      fail("the decodes did not both converge and stop");
  endtask

  // Iteration limits and the stop rule on directed reads.
  task automatic run_stop();
    int first;
    int stop_a;
    int stop_b;
    send_new("clean", KindClean, 0, -1, 8);
    send_new("single", KindSingle, 0, 37, 8);
    send_new("single", KindSingle, 0, 130, 8);
    send_new("single", KindSingle, 0, 140, 8);
    send_new("pair", KindPair, 0, -1, 8);
    send_new("pair at the limit", KindPair, 0, -1, 6);
    send_new("single at the limit", KindSingle, 0, 20, 1);
    send_new("single, limit 0", KindSingle, 0, 21, 0);
    send_new("pair, limit 3", KindPair, 0, -1, 3, DefaultW4, DefaultW3, FlatW2);
    send_new("pair, limit 0", KindPair, 0, -1, 0, DefaultW4, DefaultW3, FlatW2);
    send_new("pair, limit 31", KindPair, 0, -1, 31, DefaultW4, DefaultW3, FlatW2);
    send_new("stale syndrome", KindStale, 0, -1, 8);
    send_new("flip in flight at the stop", KindBoundary, 0, -1, 8, DefaultW4, DefaultW3, FlatW2);
    wait_drained();

    // A stopped decode frees its own buffer, so with the other two held it takes the same one
    // again, and a converged decode then fills it.
    for (int round = 0; round < 2; round++) begin
      reader_hold = 1'b1;
      send_new("single", KindSingle, 0, -1, 8);
      send_new("clean", KindClean, 0, -1, 8);
      wait_held(2);
      stop_a = new_decode("pair, limit 2", KindPair, 0, -1, 2, DefaultW4, DefaultW3, FlatW2);
      stop_b = new_decode("pair, limit 1", KindPair, 0, -1, 1, DefaultW4, DefaultW3, FlatW2);
      send(stop_a);
      send(stop_b);
      first = new_decode("single", KindSingle, 0, -1, 8, DefaultW4, DefaultW3, DefaultW2);
      send(first);
      wait_held(3);
      if (decodes[stop_a].buffer >= 0 && decodes[stop_a].buffer == decodes[stop_b].buffer
          && decodes[stop_b].buffer == decodes[first].buffer && !decodes[stop_a].converged
          && !decodes[stop_b].converged)
        self_free_reuse++;
      else fail("a stopped decode's buffer was not taken again with the others held");
      repeat (20) @(negedge clk);
      reader_hold = 1'b0;
      wait_drained();
    end

    if (zero_iteration_cases == 0 || exact_max_iter_cases < 2 || stopped_cases < 3
        || max_iter_zero_cases < 2 || max_iter_31_cases == 0 || pair_cases < 3 || self_free_reuse != 2
        || stale_cases == 0 || boundary_cases == 0)
      fail($sformatf(
           "cases not reached: %0d clean, %0d at the limit, %0d stopped, %0d limit 0, %0d limit 31, %0d pairs, %0d reuses, %0d stale, %0d discarded in flight",
           zero_iteration_cases, exact_max_iter_cases, stopped_cases, max_iter_zero_cases,
           max_iter_31_cases, pair_cases, self_free_reuse, stale_cases, boundary_cases));
  endtask

  // Threshold rows near the reset values, with entries moved by at most one and now and then
  // set to 0 or 7, and limits from 0 to 12.
  function automatic int random_row(input int base);
    int row = 0;
    int moved = $urandom_range(3);  // percent of entries moved, in tens
    for (int iteration = 0; iteration < 8; iteration++) begin
      int value = (base >> (3 * iteration)) & 7;
      if ($urandom_range(99) >= moved * 10) value = value;
      else if ($urandom_range(99) < 10) value = $urandom_range(1) ? 0 : 7;
      else value = value + $urandom_range(2) - 1;
      if (value < 0) value = 0;
      if (value > 7) value = 7;
      row |= value << (3 * iteration);
    end
    return row;
  endfunction

  task automatic run_thresholds();
    for (int count = 0; count < codewords; count++) begin
      int ber = $urandom_range(3) * 10;
      send_new("thresholds", ber == 0 ? KindClean : KindNoisy, ber, -1, $urandom_range(12),
               random_row(DefaultW4), random_row(DefaultW3), random_row(DefaultW2));
    end
    wait_drained();
    if (threshold_cases < codewords / 2 || converged_count == 0 || nonconverged_count == 0)
      fail($sformatf("threshold cases not reached: %0d rows changed, %0d converged, %0d stopped",
                     threshold_cases, converged_count, nonconverged_count));
  endtask

  // Back-to-back requests with every buffer held: ready must stay low until one is freed, and
  // the waiting requests then take the lowest free buffers.
  task automatic run_full();
    reader_hold = 1'b1;
    for (int round = 0; round < 6; round++) begin
      int picked;
      int released = round % 2 == 0 ? 1 : 2;
      for (int count = 0; count < (round == 0 ? Buffers : 0) + released; count++)
        send_new("single", KindSingle, 0, -1, 8);
      while (!(held_count() == Buffers && s_req_valid && outstanding.size() == 0)) @(posedge clk);
      repeat ($urandom_range(200, 20)) @(posedge clk);
      if (held_count() == Buffers && s_req_valid && !s_req_ready && outstanding.size() == 0)
        full_rounds++;
      @(negedge clk);
      for (int count = 0; count < released; count++) begin
        picked = $urandom_range(Buffers - 1);
        while (release_allowed[picked]) picked = (picked + 1) % Buffers;
        release_held(picked);
      end
      wait_held(Buffers);
    end
    reader_hold = 1'b0;
    wait_drained();
    if (full_rounds != 6) fail($sformatf("%0d of 6 rounds waited with every buffer held", full_rounds));
  endtask

  // Both release ports read held buffers in every cycle while the engine decodes the next
  // codeword. The result and the occupancy must be those of an idle release.
  task automatic run_release_reads();
    reader_hold = 1'b1;
    for (int round = 0; round < codewords; round++) begin
      int index;
      int buffers[2];
      int taken = 0;
      send_new("single", KindSingle, 0, -1, 8);
      send_new("clean", KindClean, 0, -1, 8);
      wait_held(2);
      for (int buffer = 0; buffer < Buffers; buffer++) if (held[buffer] >= 0) buffers[taken++] = buffer;
      hammer_check  = buffers[round % 2];
      hammer_output = buffers[1-round%2];
      repeat (2) @(negedge clk);
      case (round % 3)
        0: index = new_decode("raw BER 1e-3", KindNoisy, 10, -1, 8, DefaultW4, DefaultW3, DefaultW2);
        1: index = new_decode("raw BER 3e-3", KindNoisy, 30, -1, 8, DefaultW4, DefaultW3, DefaultW2);
        default: index = new_decode("pair", KindPair, 0, -1, 8, DefaultW4, DefaultW3, DefaultW2);
      endcase
      send(index);
      wait_result(index);
      if (decodes[index].release_reads == int'(decodes[index].result - decodes[index].handshake))
        hammered_decodes++;
      else
        fail($sformatf("%s: both release ports read in %0d of %0d cycles", name_of(index),
                       decodes[index].release_reads, decodes[index].result - decodes[index].handshake));
      hammer_check  = -1;
      hammer_output = -1;
      repeat (4) @(negedge clk);
      reader_hold = 1'b0;
      wait_drained();
      reader_hold = 1'b1;
    end
    reader_hold = 1'b0;
    if (hammered_decodes != codewords)
      fail($sformatf("%0d of %0d decodes ran under release reads", hammered_decodes, codewords));
  endtask

  // Reset with two buffers held and read by both release ports, in the load, in the iterations
  // and in the cycle of the result, then a request offered in the first cycle after reset.
  task automatic run_reset();
    for (int round = 0; round < 3; round++) begin
      int index;
      int after;
      int taken = 0;
      int buffers[2];
      int delay;
      reader_hold = 1'b1;
      send_new("single", KindSingle, 0, -1, 8);
      send_new("single", KindSingle, 0, -1, 8);
      wait_held(2);
      for (int buffer = 0; buffer < Buffers; buffer++) if (held[buffer] >= 0) buffers[taken++] = buffer;
      hammer_check  = buffers[0];
      hammer_output = buffers[1];
      if (round == 0)
        index = new_decode("raw BER 3e-3", KindNoisy, 30, -1, 8, DefaultW4, DefaultW3, DefaultW2);
      else index = new_decode("pair", KindPair, 0, -1, 8, DefaultW4, DefaultW3, DefaultW2);
      send(index);
      while (!decodes[index].accepted) @(posedge clk);
      case (round)
        0: delay = $urandom_range(70, 5);
        1: delay = $urandom_range(decodes[index].cycles + StatedOffset - 3, 80);
        default: delay = decodes[index].cycles + StatedOffset - 1;
      endcase
      while (cycle < decodes[index].handshake + delay) @(posedge clk);
      if (newest() == index && held_count() == 2) resets_mid_decode++;
      // rst_n is low from the next cycle, which is the result's when the decode is still open
      if (newest() == index && cycle + 1 == due_cycle(index)) resets_at_result++;
      rst_n <= 1'b0;
      drive_enable = 1'b0;
      repeat (reset_cycles) @(posedge clk);
      for (int stale = 0; stale < decode_count; stale++) decodes[stale].finished = 1'b1;
      clear_state();
      reader_clear();
      after = new_decode("raw BER 1e-3 after reset", KindNoisy, 10, -1, 8, DefaultW4, DefaultW3,
                         DefaultW2);
      send(after);
      present(after);
      drive_enable = 1'b1;
      rst_n <= 1'b1;
      first_cycle_requests++;
      wait_drained();
      if (decodes[after].buffer != 0)
        fail($sformatf("first decode after reset in buffer %0d", decodes[after].buffer));
    end
    if (resets_mid_decode != 3 || resets_at_result != 1)
      fail($sformatf("%0d of 3 resets hit a decode, %0d its result cycle", resets_mid_decode,
                     resets_at_result));
  endtask

  initial begin
    seed = int'($urandom_range(32767));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("codewords=%d", codewords)) codewords = 16;
    if (!$value$plusargs("ber_e4=%d", ber_e4)) ber_e4 = 10;
    if (!$value$plusargs("gap=%d", gap_max)) gap_max = 0;
    if (!$value$plusargs("output_cols=%d", output_cols)) output_cols = Cols;
    if (!$value$plusargs("fmt_percent=%d", fmt_percent)) fmt_percent = 0;
    if (!$value$plusargs("bubble=%d", bubble_percent)) bubble_percent = 0;
    if (!$value$plusargs("hold=%d", hold_max)) hold_max = 0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 4;
    trace_events = $test$plusargs("trace");
    void'(pls_model_init(Z, seed));
    for (int col = 0; col < Cols; col++) bank_column[pls_col_bank(8'(col))][pls_col_addr(8'(col))] = col;
    // The load reads every slot address up to the highest that a column of the format uses.
    load_reads = '{0, 0};
    for (int col = 0; col < Cols; col++) begin
      automatic int reads = int'(pls_col_addr(8'(col))) + 1;
      if (reads > load_reads[0]) load_reads[0] = reads;
      if (col < Cols2k && reads > load_reads[1]) load_reads[1] = reads;
    end
    clear_state();
    reader_clear();
    s_req_valid = 1'b0;
    s_req_tag = '0;
    s_req_slot = '0;
    s_req_max_iter = '0;
    s_req_threshold_w4 = '0;
    s_req_threshold_w3 = '0;
    s_req_threshold_w2 = '0;
    s_req_fmt = 1'b0;
    offer_index = 0;
    chk_rd_en = 1'b0;
    chk_rd_buffer = '0;
    chk_rd_col = '0;
    out_rd_en = 1'b0;
    out_rd_buffer = '0;
    out_rd_col = '0;
    buf_free_valid = 1'b0;
    buf_free_buffer = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        case (test_name)
          "mixed": run_mixed();
          "stop": run_stop();
          "thresholds": run_thresholds();
          "full": run_full();
          "release_reads": run_release_reads();
          "reset": run_reset();
          default: run_random();
        endcase
        wait_drained();
      end
      begin
        repeat (TimeoutCycles) @(posedge clk);
        fail("time-out");
      end
    join_any
    disable fork;

    if (results == 0) fail("no result");
    if (fmt_percent > 0 && fmt_results[1] == 0) fail("no 2 KiB decode");
    if (fmt_percent > 0 && fmt_percent < 100 && test_name != "reset" && fmt_switches == 0)
      fail("no request taken in the stop cycle of a decode of the other format");
    if (test_name != "reset" && exact_count != converged_count)
      fail($sformatf("%0d of %0d converged decodes read back exact", exact_count, converged_count));
    $display("last decode: occupancy the model's cycles plus %0d, first slot read %0d cycles after the handshake",
             offset_seen, load_offset_seen);
    if (measure_stream && stream_count > 0) begin
      automatic real per_codeword = real'(stream_last - stream_first + 1) / real'(stream_count);
      $display("METRIC bf_engine_cycles_per_codeword%s_z%0d_%s %0.1f",
               fmt_percent == 100 ? "_2k" : fmt_percent == 0 ? "" : "_mixed", Z, ber_text(ber_e4),
               per_codeword);
      $display("engine time %0.1f cycles per codeword over %0d codewords, mean occupancy %0.1f, model %0.1f, %0d cycles waiting for a buffer",
               per_codeword, stream_count, real'(occupancy_sum) / real'(results),
               real'(model_cycles_sum) / real'(results), wait_buffer_cycles);
      if (ber_e4 == 10 && fmt_percent == 0 && per_codeword > real'(BudgetCycles))
        fail($sformatf("engine time %0.1f cycles per codeword, budget %0d", per_codeword, BudgetCycles));
      if (ber_e4 == 10 && fmt_percent == 100 && per_codeword > real'(BudgetCycles2k))
        fail($sformatf("2 KiB engine time %0.1f cycles per codeword, budget %0d", per_codeword,
                       BudgetCycles2k));
    end
    if (errors == 0) begin
      $display(
          "PASS bf %s Z %0d seed %0d: %0d decodes (%0d of 2 KiB, %0d requests taken at a stop of the other format, %0d converged, %0d stopped), %0d read back exact, mean %0.2f iterations, restart wait worst %0d cycles, %0d full-buffer rounds, %0d stopped-buffer reuses, %0d decodes under release reads, %0d resets in a decode, %0d requests in the first cycle after reset, %0d stale-syndrome and %0d in-flight cases",
          test_name, Z, seed, results, fmt_results[1], fmt_switches, converged_count,
          nonconverged_count, exact_count,
          results > 0 ? real'(iteration_sum) / real'(results) : 0.0, ready_wait_max, full_rounds,
          self_free_reuse, hammered_decodes, resets_mid_decode, first_cycle_requests, stale_cases,
          boundary_cases);
    end else begin
      $display("FAIL bf %s Z %0d seed %0d: %0d errors", test_name, Z, seed, errors);
    end
    $finish;
  end

endmodule
