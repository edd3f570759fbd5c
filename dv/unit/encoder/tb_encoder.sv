`include "pls_defs.vh"

module tb_encoder #(
    parameter int Z = 256
);

  `include "pls_model_dpi.svh"
  /* verilator lint_off UNUSEDPARAM */
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int Cols = `PLS_COLS;
  localparam int InfoCols = `PLS_INFO_COLS;
  localparam int Cols2k = `PLS_COLS_2K;
  localparam int InfoCols2k = `PLS_INFO_COLS_2K;
  localparam int Rows = `PLS_LAYERS;
  localparam int CrcW = 32;
  localparam bit Z64 = Z == 64;
  localparam int TimeoutCycles = 2000000;
  localparam int ErrorLimit = 20;
  localparam int StallCycles = 2000;  // beats pending with no handshake on either port

  localparam int KindGood = 0;
  localparam int KindEarly = 1;  // TLAST before beat 129
  localparam int KindMissing = 2;  // no TLAST on beat 129

  localparam int FormatOnly4k = 0;
  localparam int FormatOnly2k = 1;
  localparam int FormatMixed = 2;  // per codeword, NS_FORMAT and TUSER changing every cycle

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
  logic                        cfg_crc_insert;
  logic [`PLS_NAMESPACES-1:0] cfg_ns_format;
  logic                        s_wr_tvalid;
  logic                        s_wr_tready;
  logic [               Z-1:0] s_wr_tdata;
  logic                        s_wr_tlast;
  logic [      `PLS_NS_W-1:0] s_wr_tuser;
  logic                        m_wr_tvalid;
  logic                        m_wr_tready;
  logic [               Z-1:0] m_wr_tdata;
  logic                        m_wr_tlast;
  logic [ `PLS_WR_USER_W-1:0] m_wr_tuser;
  logic                        err_write_framing;

  pls_encoder #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_crc_insert(cfg_crc_insert),
      .cfg_ns_format(cfg_ns_format),
      .s_wr_tvalid(s_wr_tvalid),
      .s_wr_tready(s_wr_tready),
      .s_wr_tdata(s_wr_tdata),
      .s_wr_tlast(s_wr_tlast),
      .s_wr_tuser(s_wr_tuser),
      .m_wr_tvalid(m_wr_tvalid),
      .m_wr_tready(m_wr_tready),
      .m_wr_tdata(m_wr_tdata),
      .m_wr_tlast(m_wr_tlast),
      .m_wr_tuser(m_wr_tuser),
      .err_write_framing(err_write_framing)
  );

  // TEST STATE
  typedef struct {
    bit [Z-1:0] data;
    bit last;
    bit fmt;
    bit framing;
  } beat_t;

  string test_name;
  int codewords;
  int in_valid_percent;
  int out_ready_percent;
  int crc_mode;  // 0 off, 1 on, 2 random every cycle
  bit crc_hold = 0;  // keep CRC_INSERT for the cycle after beat 0
  int format_mode;
  int reset_cycles;  // cycles of rst_n low in the reset test
  bit reset_at_framing;  // reset right after an input beat with a framing error
  bit packet_fmt = 1'b0;  // format of the packet being sent
  bit first_pending = 1'b0;  // the next beat sent is beat 0 of packet_fmt
  int errors = 0;
  int packets_2k = 0;
  int good_2k = 0;
  int framing_2k = 0;
  int format_changes = 0;  // NS_FORMAT of the packet's namespace changed at its first beat
  int model_cross_checks = 0;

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

  // INDEPENDENT ENCODER
  // Written from the code's definition and the constant table: the CRC-32C bit by bit, the row
  // sums, the weight-3 column as their sum and the dual-diagonal chain. It must agree with the
  // model's encoder on every codeword, and a 2 KiB codeword is also checked against the table
  // for a zero syndrome.
  function automatic bit [Z-1:0] align(bit [Z-1:0] column, int shift);
    bit [Z-1:0] aligned;
    for (int lane = 0; lane < Z; lane++) aligned[lane] = column[(lane+shift)%Z];
    return aligned;
  endfunction

  function automatic int table_weight(bit fmt, int col);
    return fmt ? int'(pls_col_weight_2k(col[7:0])) : int'(pls_col_weight(col[7:0]));
  endfunction

  function automatic int table_row(bit fmt, int col, int k);
    return fmt ? int'(pls_col_row_2k(col[7:0], k[1:0])) : int'(pls_col_row(col[7:0], k[1:0]));
  endfunction

  function automatic int table_shift(bit fmt, int col, int k);
    return fmt ? int'(pls_col_shift_2k(col[7:0], k[1:0], Z64))
        : int'(pls_col_shift(col[7:0], k[1:0], Z64));
  endfunction

  function automatic bit [31:0] crc32c_columns(bit [Z-1:0] columns[Cols], int info_cols);
    bit [31:0] crc;
    int bits;
    crc  = 32'hFFFF_FFFF;
    bits = info_cols * Z - CrcW;
    for (int index = 0; index < bits; index++) begin
      crc = crc ^ {31'd0, columns[index/Z][index%Z]};
      crc = crc[0] ? (crc >> 1) ^ 32'h82F6_3B78 : crc >> 1;
    end
    return ~crc;
  endfunction

  task automatic reference_encode(input bit fmt, input bit [Z-1:0] info[InfoCols],
                                  input bit crc, output bit [Z-1:0] codeword[Cols]);
    bit [Z-1:0] rows[Rows];
    bit [Z-1:0] sum;
    int info_cols;
    int parity_rows;
    int first_parity;
    int weight;
    info_cols = fmt ? InfoCols2k : InfoCols;
    parity_rows = fmt ? `PLS_LAYERS_2K : Rows;
    first_parity = info_cols;
    for (int col = 0; col < Cols; col++) codeword[col] = '0;
    for (int col = 0; col < info_cols; col++) codeword[col] = info[col];
    if (crc) codeword[info_cols-1][Z-1-:CrcW] = crc32c_columns(codeword, info_cols);

    for (int row = 0; row < Rows; row++) rows[row] = '0;
    for (int col = 0; col < info_cols; col++) begin
      weight = table_weight(fmt, col);
      for (int k = 0; k < weight; k++)
        rows[table_row(fmt, col, k)] ^= align(codeword[col], table_shift(fmt, col, k));
    end

    // The weight-3 column meets two rows with equal shifts, which cancel in the sum of all
    // rows, and its third with shift 0.
    if (table_weight(fmt, first_parity) != 3 || table_shift(fmt, first_parity, 1) != 0 ||
        table_shift(fmt, first_parity, 0) != table_shift(fmt, first_parity, 2))
      fail("weight-3 parity column of an unexpected form");
    sum = '0;
    for (int row = 0; row < parity_rows; row++) sum ^= rows[row];
    codeword[first_parity] = sum;
    for (int row = 0; row < parity_rows - 1; row++) begin
      bit [Z-1:0] value;
      value = rows[row];
      if (row > 0) value ^= codeword[first_parity+row];
      for (int k = 0; k < 3; k++)
        if (table_row(fmt, first_parity, k) == row)
          value ^= align(codeword[first_parity], table_shift(fmt, first_parity, k));
      codeword[first_parity+1+row] = value;
    end
  endtask

  function automatic int table_syndrome_weight(bit fmt, bit [Z-1:0] codeword[Cols]);
    bit [Z-1:0] rows[Rows];
    int cols;
    int weight;
    cols = fmt ? Cols2k : Cols;
    for (int row = 0; row < Rows; row++) rows[row] = '0;
    for (int col = 0; col < cols; col++)
      for (int k = 0; k < table_weight(fmt, col); k++)
        rows[table_row(fmt, col, k)] ^= align(codeword[col], table_shift(fmt, col, k));
    weight = 0;
    for (int row = 0; row < Rows; row++) weight += $countones(rows[row]);
    return weight;
  endfunction

  // Model encoding of the information columns with CRC_INSERT as sampled at beat 0
  task automatic model_encode(input bit fmt, input bit [Z-1:0] info[InfoCols], input bit crc,
                              output bit [Z-1:0] codeword[Cols]);
    int handle;
    bit [255:0] bits;
    int cols;
    int info_cols;
    cols = fmt ? Cols2k : Cols;
    info_cols = fmt ? InfoCols2k : InfoCols;
    handle = pls_cw_alloc();
    if (handle < 0) begin
      fail("model handle pool empty");
      return;
    end
    void'(pls_cw_set_format(handle, int'(fmt)));
    for (int col = 0; col < Cols; col++) codeword[col] = '0;
    for (int col = 0; col < info_cols; col++) begin
      bits = '0;
      bits[Z-1:0] = info[col];
      void'(pls_cw_set_col(handle, col, bits));
    end
    void'(pls_cw_encode(handle, int'(crc)));
    if (pls_cw_syndrome_weight(handle) != 0) fail("model codeword has a nonzero syndrome");
    if (crc && pls_cw_crc_pass(handle) != 1) fail("model codeword fails its own CRC");
    for (int col = 0; col < cols; col++) begin
      void'(pls_cw_get_col(handle, col, bits));
      codeword[col] = bits[Z-1:0];
    end
    pls_cw_free(handle);
    begin
      bit [Z-1:0] reference[Cols];
      reference_encode(fmt, info, crc, reference);
      if (reference != codeword) fail("independent encoder differs from the model");
      model_cross_checks++;
    end
  endtask

  // Expected codeword of either format
  task automatic expected_encode(input bit fmt, input bit [Z-1:0] info[InfoCols], input bit crc,
                                 output bit [Z-1:0] codeword[Cols]);
    model_encode(fmt, info, crc, codeword);
    if (fmt && table_syndrome_weight(fmt, codeword) != 0)
      fail("2 KiB model codeword has a nonzero syndrome in the table");
  endtask

  // INPUT DRIVER
  // Inputs change at the falling edge. s_wr_tready depends only on registers, so its value
  // at the falling edge is the one sampled at the next rising edge.
  // Settings that may change in any cycle, CRC_INSERT but in the one after a first beat
  task automatic change_settings();
    if (crc_mode == 2 && !crc_hold) cfg_crc_insert = $urandom_range(1);
    if (format_mode == FormatMixed) cfg_ns_format = cfg_ns_format ^ (1 << $urandom_range(31));
  endtask

  task automatic drive_idle();
    s_wr_tvalid = 1'b0;
    s_wr_tdata  = random_column();
    s_wr_tlast  = $urandom_range(1);
    s_wr_tuser  = $urandom_range(`PLS_NAMESPACES - 1);
    change_settings();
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

  task automatic send_beat(input bit [Z-1:0] data, input bit last,
                           input bit [`PLS_NS_W-1:0] user, output bit crc_used);
    bit accepted;
    accepted = 1'b0;
    while (!accepted) begin
      s_wr_tvalid = 1'b1;
      s_wr_tdata  = data;
      s_wr_tlast  = last;
      s_wr_tuser  = user;
      change_settings();
      crc_hold = 0;
      probe_ready();
      accepted = s_wr_tready;
      crc_used = cfg_crc_insert;
      // The namespace format is read with beat 0, so it is set only for the cycle that takes it.
      if (accepted && first_pending) begin
        hold_format(user);
        first_pending = 1'b0;
      end
      @(negedge clk);
    end
  endtask

  // Sets the format that the packet's namespace has in the cycle of beat 0
  task automatic hold_format(input bit [`PLS_NS_W-1:0] namespace_index);
    bit previous_fmt;
    previous_fmt = cfg_ns_format[namespace_index];
    case (format_mode)
      FormatOnly4k: cfg_ns_format = '0;
      FormatOnly2k: cfg_ns_format = '1;
      default: begin
        cfg_ns_format = cfg_ns_format ^ (1 << $urandom_range(31));
        cfg_ns_format[namespace_index] = packet_fmt;
      end
    endcase
    if (previous_fmt != cfg_ns_format[namespace_index]) format_changes++;
  endtask

  function automatic void push_beat(bit [Z-1:0] data, bit last, bit framing);
    beat_t entry;
    entry.data = data;
    entry.last = last;
    entry.fmt = packet_fmt;
    entry.framing = framing;
    expected.push_back(entry);
  endfunction

  // One input packet in the format packet_fmt. Early TLAST ends on beat early_beat; a missing
  // TLAST sends extra beats after the last information beat and puts TLAST on the last of them.
  task automatic send_packet(int kind, int fill, int early_beat, int extra_beats);
    bit [Z-1:0] info[InfoCols];
    bit [Z-1:0] codeword[Cols];
    int beats;
    int info_cols;
    int cols;
    bit crc_used;
    bit [`PLS_NS_W-1:0] namespace_index;

    info_cols = packet_fmt ? InfoCols2k : InfoCols;
    cols = packet_fmt ? Cols2k : Cols;
    namespace_index = $urandom_range(`PLS_NAMESPACES - 1);
    for (int col = 0; col < InfoCols; col++) info[col] = fill_column(fill);
    beats = (kind == KindEarly) ? early_beat + 1 : info_cols;

    for (int beat = 0; beat < beats; beat++) begin
      while ($urandom_range(99) >= in_valid_percent) drive_idle();
      first_pending = beat == 0;
      send_beat(info[beat],
                kind == KindEarly ? beat == early_beat : kind == KindGood && beat == info_cols - 1,
                beat == 0 ? namespace_index : `PLS_NS_W'($urandom_range(`PLS_NAMESPACES - 1)),
                crc_used);
      if (beat == 0) begin
        // The encoder takes CRC_INSERT in the cycle after beat 0, which the register file needs
        // to show a CONTROL write handshaken just before beat 0. The value for that cycle is
        // drawn here and held.
        if (crc_mode == 2) cfg_crc_insert = $urandom_range(1);
        crc_hold = 1;
        crc_used = cfg_crc_insert;
        expected_encode(packet_fmt, info, crc_used, codeword);
        if (crc_used) crc_on_count++;
        if (packet_fmt) packets_2k++;
        if (kind == KindGood) begin
          for (int col = 0; col < cols; col++) push_beat(codeword[col], col == cols - 1, 1'b0);
        end else if (kind == KindEarly) begin
          for (int col = 0; col < beats; col++) push_beat(info[col], col == beats - 1, 1'b1);
        end else begin
          for (int col = 0; col < info_cols; col++)
            push_beat(codeword[col], col == info_cols - 1, 1'b1);
        end
        if (kind != KindGood) begin
          framing_expected++;
          if (packet_fmt) framing_2k++;
        end
      end
    end

    if (kind == KindMissing) begin
      for (int beat = 0; beat < extra_beats; beat++) begin
        while ($urandom_range(99) >= in_valid_percent) drive_idle();
        send_beat(random_column(), beat == extra_beats - 1,
                  `PLS_NS_W'($urandom_range(`PLS_NAMESPACES - 1)), crc_used);
      end
    end
    s_wr_tvalid = 1'b0;
    packets_sent++;
  endtask

  // Format of the next packet
  function automatic void pick_format();
    case (format_mode)
      FormatOnly4k: packet_fmt = `PLS_FMT_4K;
      FormatOnly2k: packet_fmt = `PLS_FMT_2K;
      default: packet_fmt = $urandom_range(1);
    endcase
  endfunction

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
          if (m_wr_tuser[`PLS_WR_USER_FMT] !== entry.fmt)
            fail($sformatf(
                 "output format %0b on beat %0d, %0b expected",
                 m_wr_tuser[`PLS_WR_USER_FMT],
                 beats_in_packet,
                 entry.fmt
                 ));
          if (m_wr_tuser[`PLS_WR_USER_FRAMING] !== (entry.last && entry.framing))
            fail($sformatf(
                 "output framing flag %0b on beat %0d, %0b expected",
                 m_wr_tuser[`PLS_WR_USER_FRAMING],
                 beats_in_packet,
                 entry.last && entry.framing
                 ));
          beats_checked++;
          if (entry.last) begin
            packets_checked++;
            if (!entry.framing) good_checked++;
            if (!entry.framing && entry.fmt) good_2k++;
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
      pick_format();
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
          pick_format();
          send_packet(KindGood, fill, 0, 0);
        end
      end
      cfg_crc_insert = $urandom_range(1);
      pick_format();
      send_packet(KindGood, FillRandom, 0, 0);
    end
  endtask

  // Back-to-back codewords with the input always valid and the output always ready. The
  // ready duty is counted from beat 0 of the second codeword to beat 0 of the last one.
  task automatic run_rate();
    int period_ready;
    longint period_cycles;
    longint out_cycles;
    int cols;
    int info_cols;
    in_valid_percent  = 100;
    out_ready_percent = 100;
    pick_format();
    cols = packet_fmt ? Cols2k : Cols;
    info_cols = packet_fmt ? InfoCols2k : InfoCols;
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
    if (out_window_beats != out_cycles || out_window_beats != longint'(codewords) * cols)
      fail($sformatf(
           "output carried %0d beats in %0d cycles, %0d expected in as many",
           out_window_beats,
           out_cycles,
           codewords * cols
           ));
    if (period_cycles != longint'(codewords - 2) * cols ||
        period_ready != (codewords - 2) * info_cols)
      fail($sformatf(
           "input ready in %0d of %0d cycles, %0d of %0d expected",
           period_ready,
           period_cycles,
           (codewords - 2) * info_cols,
           (codewords - 2) * cols
           ));
  endtask

  // Framing errors between good codewords: TLAST on beats 0, 1, 64 and 128 (0, 1, 32 and 63
  // in 2 KiB), and no TLAST on the last information beat followed by 1, 2 or 40 beats that
  // must be dropped. In mixed formats each round also sends the two packets whose lengths are
  // those of the other format: a 4 KiB write cut after beat 72 and a 2 KiB write of 130 beats.
  task automatic run_framing();
    int early_beats[4] = '{0, 1, 64, 128};
    int early_beats_2k[4] = '{0, 1, 32, 63};
    int extras[3] = '{1, 2, 40};
    for (int round = 0; round < codewords; round++) begin
      pick_format();
      send_packet(KindGood, FillRandom, 0, 0);
      pick_format();
      send_packet(KindEarly, FillRandom,
                  packet_fmt ? early_beats_2k[round%4] : early_beats[round%4], 0);
      pick_format();
      send_packet(KindGood, FillRandom, 0, 0);
      pick_format();
      send_packet(KindMissing, FillRandom, 0, extras[round%3]);
      pick_format();
      send_packet(KindEarly, FillRandom,
                  packet_fmt ? early_beats_2k[(round+1)%4] : early_beats[(round+1)%4], 0);
      pick_format();
      send_packet(KindMissing, FillRandom, 0, extras[(round+1)%3]);
      if (format_mode == FormatMixed) begin
        packet_fmt = `PLS_FMT_4K;
        send_packet(KindEarly, FillRandom, Cols2k - 1, 0);
        packet_fmt = `PLS_FMT_2K;
        send_packet(KindMissing, FillRandom, 0, InfoCols - InfoCols2k);
      end
    end
    pick_format();
    send_packet(KindGood, FillRandom, 0, 0);
  endtask

  // Reset with input and output in flight. Every output is checked while reset is held, and
  // beat 0 of a new codeword waits at the port in the first cycle after reset.
  task automatic run_reset();
    for (int round = 0; round < 4; round++) begin
      fork
        begin
          for (int index = 0; index < codewords; index++) begin
            pick_format();
            send_packet($urandom_range(9) == 0 ? KindEarly : KindGood, FillRandom, $urandom_range(
                        (packet_fmt ? InfoCols2k : InfoCols) - 2), 0);
          end
        end
        begin
          if (reset_at_framing) begin
            do @(posedge clk); while (!dut.framing_error);
            @(negedge clk);
          end else begin
            repeat (50 + $urandom_range(400)) @(negedge clk);
          end
        end
      join_any
      disable fork;
      if (expected.size() > 0 || s_wr_tvalid) resets_in_codeword++;
      rst_n = 1'b0;
      s_wr_tvalid = 1'b0;
      for (int hold = 0; hold < reset_cycles; hold++) begin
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
    bit [`PLS_NS_W-1:0] namespace_index;
    int info_cols;
    int cols;
    pick_format();
    info_cols = packet_fmt ? InfoCols2k : InfoCols;
    cols = packet_fmt ? Cols2k : Cols;
    namespace_index = $urandom_range(`PLS_NAMESPACES - 1);
    for (int col = 0; col < InfoCols; col++) info[col] = random_column();
    s_wr_tvalid = 1'b1;
    s_wr_tdata  = info[0];
    s_wr_tlast  = 1'b0;
    s_wr_tuser  = namespace_index;
    #1;
    if (!s_wr_tready) fail("beat 0 not taken in the first cycle after reset");
    hold_format(namespace_index);
    @(negedge clk);
    crc_used = cfg_crc_insert;
    crc_hold = 1;
    expected_encode(packet_fmt, info, crc_used, codeword);
    if (packet_fmt) packets_2k++;
    for (int col = 0; col < cols; col++) push_beat(codeword[col], col == cols - 1, 1'b0);
    for (int beat = 1; beat < info_cols; beat++) begin
      send_beat(info[beat], beat == info_cols - 1,
                `PLS_NS_W'($urandom_range(`PLS_NAMESPACES - 1)), crc_used);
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
    if (!$value$plusargs("format=%d", format_mode)) format_mode = FormatOnly4k;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    reset_at_framing = $test$plusargs("reset_at_framing");
    void'(pls_model_init(Z, seed));
    cfg_crc_insert = crc_mode != 0;
    cfg_ns_format = format_mode == FormatOnly2k ? '1 : format_mode == FormatMixed ? $urandom() : '0;
    s_wr_tvalid = 1'b0;
    s_wr_tdata = '0;
    s_wr_tlast = 1'b0;
    s_wr_tuser = '0;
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
    if (format_mode != FormatOnly4k && good_2k == 0) fail("no whole 2 KiB codeword checked");
    if (format_mode == FormatMixed && format_changes == 0)
      fail("no namespace format changed at a first beat");
    if (format_mode != FormatOnly4k && test_name == "framing" && framing_2k == 0)
      fail("no 2 KiB framing error sent");
    if (errors == 0) begin
      $display(
          "PASS encoder %s Z %0d: %0d packets sent, %0d checked (%0d whole codewords, %0d with CRC inserted), %0d beats, %0d framing errors, %0d ready probes",
          test_name, Z, packets_sent, packets_checked, good_checked, crc_on_count, beats_checked,
          framing_seen, ready_probes);
      $display(
          "PASS encoder %s Z %0d formats: %0d packets of 2 KiB (%0d whole, %0d framing errors), %0d format changes at a first beat, %0d model cross-checks of the reference encoder",
          test_name, Z, packets_2k, good_2k, framing_2k, format_changes, model_cross_checks);
    end else begin
      $display("FAIL encoder %s Z %0d: %0d errors", test_name, Z, errors);
    end
    $finish;
  end

endmodule

module tb_encoder_z64;
  tb_encoder #(.Z(64)) tb ();
endmodule
