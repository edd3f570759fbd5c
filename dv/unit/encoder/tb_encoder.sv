`include "pls_defs.vh"

module tb_encoder #(
    parameter int Z = 256
);

  `include "pls_model_dpi.svh"

  localparam int Cols = `PLS_COLS;
  localparam int InfoCols = `PLS_INFO_COLS;
  localparam int TimeoutCycles = 2000000;
  localparam int ErrorLimit = 20;
  localparam int StallCycles = 2000;  // beats pending with no handshake on either port

  localparam int KindGood = 0;
  localparam int KindEarly = 1;  // TLAST before beat 129
  localparam int KindMissing = 2;  // no TLAST on beat 129

  localparam int FillRandom = 0;
  localparam int FillZeros = 1;
  localparam int FillOnes = 2;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic         cfg_crc_insert;
  logic         s_wr_tvalid;
  logic         s_wr_tready;
  logic [Z-1:0] s_wr_tdata;
  logic         s_wr_tlast;
  logic         m_wr_tvalid;
  logic         m_wr_tready;
  logic [Z-1:0] m_wr_tdata;
  logic         m_wr_tlast;
  logic         err_write_framing;

  pls_encoder #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_crc_insert(cfg_crc_insert),
      .s_wr_tvalid(s_wr_tvalid),
      .s_wr_tready(s_wr_tready),
      .s_wr_tdata(s_wr_tdata),
      .s_wr_tlast(s_wr_tlast),
      .m_wr_tvalid(m_wr_tvalid),
      .m_wr_tready(m_wr_tready),
      .m_wr_tdata(m_wr_tdata),
      .m_wr_tlast(m_wr_tlast),
      .err_write_framing(err_write_framing)
  );

  // TEST STATE
  typedef struct {
    bit [Z-1:0] data;
    bit last;
  } beat_t;

  string test_name;
  int codewords;
  int in_valid_percent;
  int out_ready_percent;
  int crc_mode;  // 0 off, 1 on, 2 random every cycle
  bit crc_hold = 0;  // keep CRC_INSERT for the cycle after beat 0
  int errors = 0;

  beat_t expected[$];
  int framing_expected = 0;
  int framing_seen = 0;
  int packets_sent = 0;
  int packets_checked = 0;
  int good_checked = 0;
  int beats_checked = 0;
  int beats_in_packet = 0;
  int crc_on_count = 0;
  int ready_probes = 0;
  int resets_in_codeword = 0;
  longint first_out_cycle = -1;
  longint last_out_cycle = -1;
  longint out_window_beats = 0;
  bit measuring = 1'b0;
  longint ready_window_cycles = 0;
  longint ready_window_ready = 0;

  function automatic void fail(string message);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", test_name, message, cycle);
    if (errors == ErrorLimit) begin
      $display("FAIL encoder %s Z %0d: stopped at %0d errors", test_name, Z, errors);
      $finish;
    end
  endfunction

  // PROGRESS WATCHDOG
  // A hung encoder can fail its bound assertions in every cycle, so the test ends as soon as
  // nothing moves rather than at the time-out.
  longint last_move_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n || (s_wr_tvalid && s_wr_tready) || (m_wr_tvalid && m_wr_tready) ||
        (!s_wr_tvalid && expected.size() == 0)) begin
      last_move_cycle = cycle;
    end else if (cycle - last_move_cycle == StallCycles) begin
      fail($sformatf("no beat taken at either port for %0d cycles", StallCycles));
      $display("FAIL encoder %s Z %0d: stopped on a stall with %0d errors", test_name, Z, errors);
      $finish;
    end
  end

  // PAYLOADS
  function automatic bit [Z-1:0] random_column();
    bit [Z-1:0] value;
    for (int word = 0; word < Z / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  function automatic bit [Z-1:0] fill_column(int fill);
    case (fill)
      FillZeros: return '0;
      FillOnes:  return '1;
      default:   return random_column();
    endcase
  endfunction

  // Model encoding of the 130 information columns with CRC_INSERT as sampled at beat 0
  task automatic model_encode(input bit [Z-1:0] info[InfoCols], input bit crc,
                              output bit [Z-1:0] codeword[Cols]);
    int handle;
    bit [255:0] bits;
    handle = pls_cw_alloc();
    if (handle < 0) begin
      fail("model handle pool empty");
      return;
    end
    for (int col = 0; col < InfoCols; col++) begin
      bits = '0;
      bits[Z-1:0] = info[col];
      void'(pls_cw_set_col(handle, col, bits));
    end
    void'(pls_cw_encode(handle, int'(crc)));
    if (pls_cw_syndrome_weight(handle) != 0) fail("model codeword has a nonzero syndrome");
    if (crc && pls_cw_crc_pass(handle) != 1) fail("model codeword fails its own CRC");
    for (int col = 0; col < Cols; col++) begin
      void'(pls_cw_get_col(handle, col, bits));
      codeword[col] = bits[Z-1:0];
    end
    pls_cw_free(handle);
  endtask

  // INPUT DRIVER
  // Inputs change at the falling edge. s_wr_tready depends only on registers, so its value
  // at the falling edge is the one sampled at the next rising edge.
  task automatic drive_idle();
    s_wr_tvalid = 1'b0;
    s_wr_tdata  = random_column();
    s_wr_tlast  = $urandom_range(1);
    if (crc_mode == 2 && !crc_hold) cfg_crc_insert = $urandom_range(1);
    crc_hold = 0;
    probe_ready();
    @(negedge clk);
  endtask

  // Flip TVALID for a moment between edges and check that TREADY does not follow it.
  task automatic probe_ready();
    logic ready_first;
    logic ready_second;
    logic held;
    held = s_wr_tvalid;
    #1;
    ready_first = s_wr_tready;
    s_wr_tvalid = ~held;
    #1;
    ready_second = s_wr_tready;
    s_wr_tvalid  = held;
    #1;
    ready_probes++;
    if (ready_first !== ready_second) fail("s_wr_tready follows s_wr_tvalid");
  endtask

  task automatic send_beat(input bit [Z-1:0] data, input bit last, output bit crc_used);
    bit accepted;
    accepted = 1'b0;
    while (!accepted) begin
      s_wr_tvalid = 1'b1;
      s_wr_tdata  = data;
      s_wr_tlast  = last;
      if (crc_mode == 2 && !crc_hold) cfg_crc_insert = $urandom_range(1);
      crc_hold = 0;
      probe_ready();
      accepted = s_wr_tready;
      crc_used = cfg_crc_insert;
      @(negedge clk);
    end
  endtask

  // One input packet. Early TLAST ends on beat early_beat; a missing TLAST sends extra beats
  // after beat 129 and puts TLAST on the last of them.
  task automatic send_packet(int kind, int fill, int early_beat, int extra_beats);
    bit [Z-1:0] info[InfoCols];
    bit [Z-1:0] codeword[Cols];
    int beats;
    bit crc_used;
    beat_t entry;

    for (int col = 0; col < InfoCols; col++) info[col] = fill_column(fill);
    beats = (kind == KindEarly) ? early_beat + 1 : InfoCols;

    for (int beat = 0; beat < beats; beat++) begin
      while ($urandom_range(99) >= in_valid_percent) drive_idle();
      send_beat(info[beat],
                kind == KindEarly ? beat == early_beat : kind == KindGood && beat == InfoCols - 1,
                crc_used);
      if (beat == 0) begin
        // The encoder takes CRC_INSERT in the cycle after beat 0, which the register file
        // needs to show a CONTROL write handshaken just before beat 0. The value for that cycle
        // is drawn here and held.
        if (crc_mode == 2) cfg_crc_insert = $urandom_range(1);
        crc_hold = 1;
        crc_used = cfg_crc_insert;
        model_encode(info, crc_used, codeword);
        if (crc_used) crc_on_count++;
        if (kind == KindGood) begin
          for (int col = 0; col < Cols; col++) begin
            entry.data = codeword[col];
            entry.last = col == Cols - 1;
            expected.push_back(entry);
          end
        end else if (kind == KindEarly) begin
          for (int col = 0; col < beats; col++) begin
            entry.data = info[col];
            entry.last = col == beats - 1;
            expected.push_back(entry);
          end
        end else begin
          for (int col = 0; col < InfoCols; col++) begin
            entry.data = codeword[col];
            entry.last = col == InfoCols - 1;
            expected.push_back(entry);
          end
        end
        if (kind != KindGood) framing_expected++;
      end
    end

    if (kind == KindMissing) begin
      for (int beat = 0; beat < extra_beats; beat++) begin
        while ($urandom_range(99) >= in_valid_percent) drive_idle();
        send_beat(random_column(), beat == extra_beats - 1, crc_used);
      end
    end
    s_wr_tvalid = 1'b0;
    packets_sent++;
  endtask

  // OUTPUT MONITOR
  always @(negedge clk) begin
    if (!rst_n) begin
      m_wr_tready = 1'b0;
    end else begin
      m_wr_tready = $urandom_range(99) < out_ready_percent;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_write_framing) framing_seen++;
      if (measuring) begin
        ready_window_cycles++;
        if (s_wr_tready) ready_window_ready++;
      end
      if (m_wr_tvalid && m_wr_tready) begin
        if (first_out_cycle < 0) first_out_cycle = cycle;
        last_out_cycle = cycle;
        out_window_beats++;
        if (expected.size() == 0) begin
          fail("output beat with nothing expected");
        end else begin
          beat_t entry;
          entry = expected.pop_front();
          if (m_wr_tdata !== entry.data)
            fail($sformatf(
                 "output beat %0d of packet %0d differs from the model",
                 beats_in_packet,
                 packets_checked
                 ));
          if (m_wr_tlast !== entry.last)
            fail($sformatf("output TLAST %0b, model %0b", m_wr_tlast, entry.last));
          beats_checked++;
          if (entry.last) begin
            packets_checked++;
            if (beats_in_packet == Cols - 1) good_checked++;
            beats_in_packet = 0;
          end else begin
            beats_in_packet++;
          end
        end
      end
    end
  end

  task automatic wait_drained();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      quiet = (expected.size() == 0 && !m_wr_tvalid) ? quiet + 1 : 0;
    end
  endtask

  task automatic clear_state();
    expected.delete();
    beats_in_packet = 0;
  endtask

  // TESTS
  task automatic run_random();
    for (int index = 0; index < codewords; index++) begin
      int pick;
      int fill;
      pick = $urandom_range(99);
      fill = (pick < 5) ? FillZeros : (pick < 10) ? FillOnes : FillRandom;
      send_packet(KindGood, fill, 0, 0);
    end
  endtask

  // All-zero and all-one payloads with CRC_INSERT off and on, then random ones between them
  task automatic run_patterns();
    crc_mode = 0;
    for (int round = 0; round < codewords; round++) begin
      for (int fill = FillZeros; fill <= FillOnes; fill++) begin
        for (int crc = 0; crc < 2; crc++) begin
          cfg_crc_insert = crc[0];
          send_packet(KindGood, fill, 0, 0);
        end
      end
      cfg_crc_insert = $urandom_range(1);
      send_packet(KindGood, FillRandom, 0, 0);
    end
  endtask

  // Back-to-back codewords with the input always valid and the output always ready. The
  // ready duty is counted from beat 0 of the second codeword to beat 0 of the last one.
  task automatic run_rate();
    int period_ready;
    longint period_cycles;
    longint out_cycles;
    in_valid_percent  = 100;
    out_ready_percent = 100;
    for (int index = 0; index < codewords; index++) begin
      fork
        send_packet(KindGood, FillRandom, 0, 0);
        begin
          if (index == 1) begin
            measuring = 1'b1;
          end else if (index == codewords - 1) begin
            measuring = 1'b0;
          end
        end
      join
    end
    wait_drained();
    out_cycles = last_out_cycle - first_out_cycle + 1;
    period_cycles = ready_window_cycles;
    period_ready = int'(ready_window_ready);
    $display("METRIC encoder_output_beats_per_cycle %0d/%0d", out_window_beats, out_cycles);
    $display("METRIC encoder_input_ready_duty %0d/%0d", period_ready, period_cycles);
    if (out_window_beats != out_cycles || out_window_beats != longint'(codewords) * Cols)
      fail($sformatf(
           "output carried %0d beats in %0d cycles, %0d expected in as many",
           out_window_beats,
           out_cycles,
           codewords * Cols
           ));
    if (period_cycles != longint'(codewords - 2) * Cols ||
        period_ready != (codewords - 2) * InfoCols)
      fail($sformatf(
           "input ready in %0d of %0d cycles, %0d of %0d expected",
           period_ready,
           period_cycles,
           (codewords - 2) * InfoCols,
           (codewords - 2) * Cols
           ));
  endtask

  // Framing errors between good codewords: TLAST on beats 0, 1, 64 and 128, and no TLAST on
  // beat 129 followed by 1, 2 or 40 beats that must be dropped.
  task automatic run_framing();
    int early_beats[4] = '{0, 1, 64, 128};
    int extras[3] = '{1, 2, 40};
    for (int round = 0; round < codewords; round++) begin
      send_packet(KindGood, FillRandom, 0, 0);
      send_packet(KindEarly, FillRandom, early_beats[round%4], 0);
      send_packet(KindGood, FillRandom, 0, 0);
      send_packet(KindMissing, FillRandom, 0, extras[round%3]);
      send_packet(KindEarly, FillRandom, early_beats[(round+1)%4], 0);
      send_packet(KindMissing, FillRandom, 0, extras[(round+1)%3]);
    end
    send_packet(KindGood, FillRandom, 0, 0);
  endtask

  // Reset with input and output in flight. Every output is checked while reset is held, and
  // beat 0 of a new codeword waits at the port in the first cycle after reset.
  task automatic run_reset();
    for (int round = 0; round < 4; round++) begin
      fork
        begin
          for (int index = 0; index < codewords; index++) begin
            send_packet($urandom_range(9) == 0 ? KindEarly : KindGood, FillRandom, $urandom_range(
                        InfoCols - 2), 0);
          end
        end
        begin
          repeat (50 + $urandom_range(400)) @(negedge clk);
        end
      join_any
      disable fork;
      if (expected.size() > 0 || s_wr_tvalid) resets_in_codeword++;
      rst_n = 1'b0;
      s_wr_tvalid = 1'b0;
      for (int hold = 0; hold < 3; hold++) begin
        @(posedge clk);
        if (s_wr_tready || m_wr_tvalid || err_write_framing) fail("an output is active in reset");
        @(negedge clk);
      end
      clear_state();
      framing_expected = framing_seen;
      rst_n = 1'b1;
      first_beat_after_reset();
      wait_drained();
    end
    if (resets_in_codeword == 0) fail("no reset came with a codeword in flight");
    $display("METRIC encoder_resets_in_codeword %0d", resets_in_codeword);
  endtask

  task automatic first_beat_after_reset();
    bit [Z-1:0] info[InfoCols];
    bit [Z-1:0] codeword[Cols];
    bit crc_used;
    beat_t entry;
    for (int col = 0; col < InfoCols; col++) info[col] = random_column();
    s_wr_tvalid = 1'b1;
    s_wr_tdata  = info[0];
    s_wr_tlast  = 1'b0;
    #1;
    if (!s_wr_tready) fail("beat 0 not taken in the first cycle after reset");
    crc_used = cfg_crc_insert;
    crc_hold = 1;
    model_encode(info, crc_used, codeword);
    for (int col = 0; col < Cols; col++) begin
      entry.data = codeword[col];
      entry.last = col == Cols - 1;
      expected.push_back(entry);
    end
    @(negedge clk);
    for (int beat = 1; beat < InfoCols; beat++) begin
      send_beat(info[beat], beat == InfoCols - 1, crc_used);
    end
    s_wr_tvalid = 1'b0;
    packets_sent++;
  endtask

  initial begin
    int seed;
    seed = int'($urandom_range(32767));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("codewords=%d", codewords)) codewords = 20;
    if (!$value$plusargs("in_valid=%d", in_valid_percent)) in_valid_percent = 100;
    if (!$value$plusargs("out_ready=%d", out_ready_percent)) out_ready_percent = 100;
    if (!$value$plusargs("crc=%d", crc_mode)) crc_mode = 2;
    void'(pls_model_init(Z, seed));
    cfg_crc_insert = crc_mode != 0;
    s_wr_tvalid = 1'b0;
    s_wr_tdata = '0;
    s_wr_tlast = 1'b0;
    m_wr_tready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    fork
      begin
        case (test_name)
          "rate": run_rate();
          "patterns": run_patterns();
          "framing": run_framing();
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

    if (framing_seen != framing_expected)
      fail($sformatf("%0d framing errors flagged, %0d expected", framing_seen, framing_expected));
    if (expected.size() != 0) fail($sformatf("%0d expected beats never came", expected.size()));
    if (good_checked == 0) fail("no whole codeword checked");
    if (errors == 0) begin
      $display(
          "PASS encoder %s Z %0d: %0d packets sent, %0d checked (%0d whole codewords, %0d with CRC inserted), %0d beats, %0d framing errors, %0d ready probes",
          test_name, Z, packets_sent, packets_checked, good_checked, crc_on_count, beats_checked,
          framing_seen, ready_probes);
    end else begin
      $display("FAIL encoder %s Z %0d: %0d errors", test_name, Z, errors);
    end
    $finish;
  end

endmodule

module tb_encoder_z64;
  tb_encoder #(.Z(64)) tb ();
endmodule
