// WRITE-PATH SOURCE
// The buffer manager's write stream: beats queued by a test, valid held until taken.
localparam int WRITE_RANDOM = 0;
localparam int WRITE_ZEROS = 1;
localparam int WRITE_ONES = 2;

typedef struct {
  bit [255:0]         data;
  bit                 last;
  bit [`PLS_NS_W-1:0] ns;
} write_beat_t;

bit [`PLS_NS_W-1:0] write_ns;  // namespace of the beats that write_queue adds

write_beat_t write_source[$];

always @(posedge clk) begin
  if (neighbors_quiet) begin
    // reset with the block, so the stream restarts at a packet boundary
    wr_in_tvalid <= 1'b0;
    wr_in_tlast <= 1'b0;
    wr_in_tuser <= '0;
    write_source.delete();
  end else begin
    if (!wr_in_tvalid || wr_in_tready) begin
      if (write_source.size() > 0 && $urandom_range(99, 0) < wr_valid_pct) begin
        write_beat_t beat;
        beat = write_source.pop_front();
        wr_in_tvalid <= 1'b1;
        wr_in_tdata <= beat.data[Z-1:0];
        wr_in_tlast <= beat.last;
        wr_in_tuser <= beat.ns;
      end else begin
        wr_in_tvalid <= 1'b0;
        wr_in_tlast <= 1'b0;
      end
    end
  end
end

// WRITE-PATH SINK
always @(posedge clk) begin
  if (neighbors_quiet) wr_out_tready <= 1'b0;
  else wr_out_tready <= ($urandom_range(99, 0) < wr_ready_pct);
end

// EXPECTED OUTPUT
// The input monitor applies the framing rules of the specification to the beats taken and
// builds each expected output packet from the model's encoder. CRC_INSERT is mirrored from
// the register writes seen at the port and sampled at beat 0 of each codeword.
localparam int WRITE_GOOD = 0;
localparam int WRITE_SHORT = 1;  // TLAST before the last information beat
localparam int WRITE_UNENDED = 2;  // no TLAST on the last information beat

typedef struct {
  int handle;
  int length;
  int kind;
  bit crc_insert;
  int fmt;
  int number;
} write_expect_t;

write_expect_t write_expected[$];
int            write_in_handle;
int            write_in_beat;
bit            write_in_dropping;
bit            write_in_crc;
int            write_in_fmt;
longint        write_in_first_cycle;  // handshake of the latest first beat
int            write_in_ns_writes;  // NS_FORMAT writes seen when the codeword started
int            write_in_number;
bit            control_crc_insert;
bit            control_aw_seen;
bit            control_w_seen;
bit [`PLS_AXIL_ADDR_W-1:0] control_aw_address;
bit [31:0]     control_w_data;
int            write_framing_errors;
int            write_dropped_beats;
int            write_crc_sampled[2];  // good codewords by CRC_INSERT
int            write_by_fmt_kind[2][3];  // codewords by sampled format and framing
bit [255:0]    write_column;

initial begin
  write_in_handle = -1;
  control_crc_insert = 1'b1;
end

function automatic void write_monitor_clear();
  foreach (write_expected[index]) pls_cw_free(write_expected[index].handle);
  write_expected.delete();
  if (write_in_handle >= 0) pls_cw_free(write_in_handle);
  write_in_handle = -1;
  write_in_beat = 0;
  write_in_dropping = 0;
endfunction

function automatic void write_close_packet(int length, int kind);
  write_expect_t packet;
  packet.handle = write_in_handle;
  packet.length = length;
  packet.kind = kind;
  packet.crc_insert = write_in_crc;
  packet.fmt = write_in_fmt;
  packet.number = write_in_number++;
  write_by_fmt_kind[write_in_fmt][kind]++;
  if (ns_format_write_count != write_in_ns_writes) fmt_cases[FMT_CASE_NS_WRITE_WRITE_PATH]++;
  if (kind == WRITE_GOOD) begin
    void'(pls_cw_encode(packet.handle, int'(write_in_crc)));
    write_crc_sampled[write_in_crc]++;
  end else begin
    write_framing_errors++;
  end
  write_expected.push_back(packet);
  write_in_handle = -1;
  write_in_beat = 0;
endfunction

always @(posedge clk) begin
  if (block_reset) begin
    write_monitor_clear();
    control_crc_insert = 1'b1;
    control_aw_seen = 0;
    control_w_seen = 0;
  end else begin
    if (wr_in_tvalid && wr_in_tready) begin
      if (write_in_dropping) begin
        write_dropped_beats++;
        if (wr_in_tlast) write_in_dropping = 0;
      end else begin
        // the namespace's format is sampled at the first beat, after writes of earlier cycles
        if (write_in_beat == 0) begin
          write_in_fmt = ns_format_at(int'(wr_in_tuser), cycle);
          write_in_first_cycle = cycle;
          write_in_ns_writes = ns_format_write_count;
          write_in_handle = cw_alloc_fmt(write_in_fmt);
          void'(pls_cw_zero(write_in_handle));
          write_in_crc = control_crc_insert;
        end
        write_column = '0;
        write_column[Z-1:0] = wr_in_tdata;
        void'(pls_cw_set_col(write_in_handle, write_in_beat, write_column));
        if (wr_in_tlast && write_in_beat == fmt_info_cols(write_in_fmt) - 1) begin
          write_close_packet(fmt_cols(write_in_fmt), WRITE_GOOD);
        end else if (wr_in_tlast) begin
          write_close_packet(write_in_beat + 1, WRITE_SHORT);
        end else if (write_in_beat == fmt_info_cols(write_in_fmt) - 1) begin
          write_close_packet(fmt_info_cols(write_in_fmt), WRITE_UNENDED);
          write_in_dropping = 1;
        end else begin
          write_in_beat++;
        end
      end
    end

    // a CONTROL write takes effect in the cycle after its later handshake
    if (axil_awvalid && axil_awready) begin
      control_aw_seen = 1;
      control_aw_address = axil_awaddr;
    end
    if (axil_wvalid && axil_wready) begin
      control_w_seen = 1;
      control_w_data = axil_wdata;
    end
    if (control_aw_seen && control_w_seen) begin
      if ((control_aw_address & 12'hFFC) == `PLS_REG_CONTROL && axil_wstrb[0])
        control_crc_insert = control_w_data[`PLS_CTRL_CRC_INSERT];
      control_aw_seen = 0;
      control_w_seen = 0;
    end
  end
end

// OUTPUT CHECK
// Beats are gathered per packet and compared at TLAST, so a packet is judged against the
// input framing even when its output starts before its input ends.
int         write_out_handle;
int         write_out_beat;
int         write_out_fmt;  // TUSER format of the packet's first beat
bit         write_out_fmt_changed;
bit         write_out_framing;  // TUSER framing flag of the TLAST beat
int         write_packets_checked;
int         write_packets_bad;
int         write_outputs[$];  // good codewords as sent, kept for the round trip
bit         write_keep_outputs;
bit [255:0] write_got_column;
bit [255:0] write_want_column;
longint     write_out_beats;

initial write_out_handle = -1;

function automatic int first_set_bit(bit [255:0] value);
  for (int index = 0; index < 256; index++) if (value[index]) return index;
  return -1;
endfunction

function automatic bit [31:0] write_stored_crc(int handle, int fmt);
  bit [255:0] column;
  void'(pls_cw_get_col(handle, fmt_info_cols(fmt) - 1, column));
  return column[Z-1-:32];
endfunction

function automatic void write_check_packet();
  write_expect_t want;
  bit [255:0] mask;
  string where;
  if (write_expected.size() == 0) begin
    error($sformatf("write path: %0d-beat output packet with no input codeword", write_out_beat));
    return;
  end
  want = write_expected.pop_front();
  where = $sformatf("write path codeword %0d (%s, %s, CRC_INSERT %0b)", want.number,
                    fmt_name(want.fmt), (want.kind == WRITE_GOOD) ? "framed" :
                    (want.kind == WRITE_SHORT) ? "early TLAST" : "no TLAST on the last beat",
                    want.crc_insert);
  write_packets_checked++;
  // TUSER: the sampled format on every beat, the framing flag on TLAST
  if (write_out_fmt != want.fmt || write_out_fmt_changed)
    error($sformatf("%s: output TUSER format %0d%s", where, write_out_fmt,
                    write_out_fmt_changed ? " and changing within the packet" : ""));
`ifndef PLS_TB_FRAMING_FLAG_PENDING
  if (write_out_framing != (want.kind != WRITE_GOOD))
    error($sformatf("%s: framing flag %0b on the TLAST beat", where, write_out_framing));
`endif
  if (write_out_beat != want.length) begin
    error($sformatf("%s: output TLAST on column %0d, expected on column %0d", where,
                    write_out_beat - 1, want.length - 1));
    write_packets_bad++;
  end else begin
    for (int col = 0; col < want.length; col++) begin
      mask = '0;
      mask[Z-1:0] = '1;
      // the specification does not say whether an unended codeword gets the CRC field
      if (want.kind == WRITE_UNENDED && want.crc_insert && col == fmt_info_cols(want.fmt) - 1)
        mask[Z-1-:32] = '0;
      void'(pls_cw_get_col(write_out_handle, col, write_got_column));
      void'(pls_cw_get_col(want.handle, col, write_want_column));
      if (((write_got_column ^ write_want_column) & mask) != '0) begin
        error($sformatf("%s: column %0d differs from the model in %0d bits (first at bit %0d)",
                        where, col, $countones((write_got_column ^ write_want_column) & mask),
                        first_set_bit((write_got_column ^ write_want_column) & mask)));
        write_packets_bad++;
        break;
      end
    end
    // checks that do not use the model's encoder
    if (want.kind == WRITE_GOOD && pls_cw_syndrome_weight(write_out_handle) != 0)
      error($sformatf("%s: output has syndrome weight %0d", where,
                      pls_cw_syndrome_weight(write_out_handle)));
    if (want.kind == WRITE_GOOD && want.crc_insert && pls_cw_crc_pass(write_out_handle) == 0)
      error($sformatf("%s: output CRC field 0x%08h, CRC-32C of the data 0x%08h", where,
                      write_stored_crc(write_out_handle, want.fmt),
                      pls_cw_crc_value(write_out_handle)));
  end
  if (want.kind == WRITE_GOOD && write_keep_outputs) begin
    int copy;
    copy = pls_cw_alloc();
    void'(pls_cw_copy(copy, write_out_handle));
    write_outputs.push_back(copy);
  end
  pls_cw_free(want.handle);
endfunction

always @(posedge clk) begin
  if (block_reset) begin
    if (write_out_handle >= 0) pls_cw_free(write_out_handle);
    write_out_handle = -1;
    write_out_beat = 0;
  end else if (wr_out_tvalid && wr_out_tready) begin
    write_out_beats++;
    // the packet is gathered in the format that its first beat's TUSER gives
    if (write_out_beat == 0) begin
      write_out_fmt = int'(wr_out_tuser[`PLS_WR_USER_FMT]);
      write_out_fmt_changed = 0;
      write_out_handle = cw_alloc_fmt(write_out_fmt);
      void'(pls_cw_zero(write_out_handle));
    end
    if (int'(wr_out_tuser[`PLS_WR_USER_FMT]) != write_out_fmt) write_out_fmt_changed = 1;
    if (!wr_out_tlast && wr_out_tuser[`PLS_WR_USER_FRAMING])
      error($sformatf("write path: framing flag on output beat %0d without TLAST", write_out_beat));
    write_out_framing = wr_out_tuser[`PLS_WR_USER_FRAMING];
    if (write_out_beat < fmt_cols(write_out_fmt)) begin
      write_got_column = '0;
      write_got_column[Z-1:0] = wr_out_tdata;
      void'(pls_cw_set_col(write_out_handle, write_out_beat, write_got_column));
    end
    write_out_beat++;
    if (wr_out_tlast || write_out_beat == `PLS_COLS) begin
      if (!wr_out_tlast)
        error($sformatf("write path: no output TLAST on column %0d", `PLS_COLS - 1));
      write_check_packet();
      pls_cw_free(write_out_handle);
      write_out_handle = -1;
      write_out_beat = 0;
    end
  end
end

// No write-path transfer while the block is in reset.
always @(posedge clk) begin
  if (clocked && block_reset && ((wr_in_tvalid && wr_in_tready) || (wr_out_tvalid && wr_out_tready)))
    error("a write-path port completed a handshake while the block was in reset");
end

// TEST HELPERS
task automatic write_queue(input int payload, input int beats, input bit last);
  write_beat_t beat;
  for (int index = 0; index < beats; index++) begin
    for (int word = 0; word < 8; word++) begin
      beat.data[32*word+:32] = (payload == WRITE_ZEROS) ? 32'h0 :
                               (payload == WRITE_ONES) ? 32'hFFFF_FFFF : $urandom();
    end
    beat.last = last && (index == beats - 1);
    beat.ns = write_ns;
    write_source.push_back(beat);
  end
endtask

task automatic write_queue_codeword(input int payload);
  write_queue(payload, `PLS_INFO_COLS, 1);
endtask

// A codeword of the given format in namespace `ns`, whatever NS_FORMAT holds when it starts
task automatic write_queue_codeword_ns(input int payload, input int ns, input int fmt);
  write_ns = `PLS_NS_W'(ns);
  write_queue(payload, fmt_info_cols(fmt), 1);
endtask

task automatic write_wait_done(input int limit, input string what);
  int waited;
  waited = 0;
  while ((write_source.size() > 0 || wr_in_tvalid || write_expected.size() > 0 ||
          write_in_beat != 0 || write_in_dropping) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit)
    error($sformatf({"%s: write path not drained after %0d cycles (%0d input beats queued, ",
                     "%0d codewords expected out)"}, what, limit, write_source.size(),
                    write_expected.size()));
endtask

task automatic write_set_crc_insert(input bit value);
  axil_write(`PLS_REG_CONTROL, (32'd1 << `PLS_CTRL_ENABLE) | (32'(value) << `PLS_CTRL_CRC_INSERT));
endtask

task automatic write_check_framing_bit(input bit want, input string what);
  bit [31:0] value;
  axil_read(`PLS_REG_ERROR, value);
  if (value[`PLS_ERR_WRITE_FRAMING] != want)
    error($sformatf("%s: ERROR.WRITE_FRAMING reads %0b, expected %0b", what,
                    value[`PLS_ERR_WRITE_FRAMING], want));
  if (want) begin
    axil_write(`PLS_REG_ERROR, 32'd1 << `PLS_ERR_WRITE_FRAMING);
    axil_read(`PLS_REG_ERROR, value);
    if (value[`PLS_ERR_WRITE_FRAMING])
      error($sformatf("%s: ERROR.WRITE_FRAMING still set after the clearing write", what));
  end
endtask

// TESTS
// Random, all-zero and all-one payloads under random back-pressure on both sides, with
// CRC_INSERT changed by firmware while codewords stream.
task automatic test_write_random();
  int count;
  bit stop;
  count = job_count;
  wr_valid_pct = 60;
  wr_ready_pct = 55;
  write_set_crc_insert(1'b1);
  for (int index = 0; index < count; index++) begin
    int payload;
    payload = (index % 8 == 1) ? WRITE_ZEROS : (index % 8 == 4) ? WRITE_ONES : WRITE_RANDOM;
    write_queue_codeword(payload);
  end
  stop = 0;
  fork
    write_wait_done(count * 1000 + 10000, "random payloads");
    begin
      while (!stop && write_source.size() > 0) begin
        wait_cycles($urandom_range(400, 50));
        if (write_source.size() > 0) write_set_crc_insert($urandom_range(1, 0));
      end
    end
  join_any
  stop = 1;
  wait fork;
  write_wait_done(20000, "random payloads");
  $display("INFO write path: %0d codewords checked, %0d with CRC_INSERT 0 and %0d with 1",
           write_packets_checked, write_crc_sampled[0], write_crc_sampled[1]);
  if (write_packets_checked != count)
    error($sformatf("write path: %0d codewords out of %0d in", write_packets_checked, count));
  if (write_crc_sampled[0] == 0 || write_crc_sampled[1] == 0)
    error("write path: codewords did not run with both CRC_INSERT values");
  $display("INFO write path stalled: %0d cycles in, %0d cycles out", u_port_checker.wr_in_stalls,
           u_port_checker.wr_out_stalls);
  if (u_port_checker.wr_in_stalls == 0 || u_port_checker.wr_out_stalls == 0)
    error("write path: a write port was never stalled");
  write_check_framing_bit(1'b0, "random payloads");
endtask

// Back-to-back codewords with the input always valid and the output always ready.
task automatic test_write_full_rate();
  int count;
  longint start_cycle[$];
  longint first_out;
  longint last_out;
  longint out_beats;
  longint window_ready;
  longint window_taken;
  longint window_cycles;
  int gaps;
  bit out_started;
  count = 12;
  wr_valid_pct = 100;
  wr_ready_pct = 100;
  write_set_crc_insert(1'b1);
  wait_cycles(4);
  for (int index = 0; index < count; index++) write_queue_codeword(WRITE_RANDOM);
  out_beats = 0;
  gaps = 0;
  out_started = 0;
  window_ready = 0;
  window_taken = 0;
  window_cycles = 0;
  first_out = -1;
  last_out = -1;
  for (int waited = 0; waited < count * 400 && out_beats < count * `PLS_COLS; waited++) begin
    @(negedge clk);
    if (wr_in_tvalid && wr_in_tready && write_in_beat == 0 && !write_in_dropping)
      start_cycle.push_back(cycle);
    // steady state: from the start of codeword 2 to the start of the fourth last
    if (start_cycle.size() >= 3 && start_cycle.size() <= count - 3) begin
      window_cycles++;
      if (wr_in_tready) window_ready++;
      if (wr_in_tvalid && wr_in_tready) window_taken++;
    end
    if (wr_out_tvalid && wr_out_tready) begin
      if (!out_started) first_out = cycle;
      out_started = 1;
      out_beats++;
      last_out = cycle;
    end else if (out_started) begin
      gaps++;
    end
  end
  write_wait_done(20000, "full rate");
  $display("INFO write path full rate: %0d output beats in %0d cycles, %0d idle output cycles",
           out_beats, last_out - first_out + 1, gaps);
  $display("INFO write path full rate: input ready %0d and taken %0d of %0d steady-state cycles",
           window_ready, window_taken, window_cycles);
  $display("METRIC write_output_beats_per_146_cycles %0.2f",
           146.0 * real'(out_beats) / real'(last_out - first_out + 1));
  $display("METRIC write_input_ready_per_146_cycles %0.2f",
           146.0 * real'(window_ready) / real'((window_cycles > 0) ? window_cycles : 1));
  if (out_beats != count * `PLS_COLS || gaps != 0)
    error($sformatf("write path: %0d output beats with %0d idle cycles, expected %0d with none",
                    out_beats, gaps, count * `PLS_COLS));
  if (window_cycles != (count - 5) * `PLS_COLS)
    error($sformatf("write path: %0d codewords took %0d input cycles, expected %0d", count - 5,
                    window_cycles, (count - 5) * `PLS_COLS));
  if (window_ready * `PLS_COLS != window_cycles * `PLS_INFO_COLS)
    error($sformatf("write path: input ready %0d of %0d cycles, expected 130 of every 146",
                    window_ready, window_cycles));
endtask

// CRC_INSERT writes walked across the first beats of back-to-back codewords, one cycle later
// against the codeword each time. A write handshaken in the cycle before beat 0 reaches that
// codeword, and one handshaken in the cycle of beat 0 does not.
task automatic test_write_crc_phase();
  int count;
  int writes;
  int hits[int];
  longint starts[$];
  longint handshakes[$];
  longint first_start;
  longint target;
  bit address_done;
  bit data_done;
  count = 16;
  writes = count - 2;
  wr_valid_pct = 100;
  wr_ready_pct = 100;
  write_set_crc_insert(1'b1);
  wait_cycles(4);
  for (int index = 0; index < count; index++) write_queue_codeword(WRITE_RANDOM);

  // Handshakes are counted at the falling edge before the rising edge that takes them. Write k
  // aims its handshakes at 6 - k cycles before beat 0 of codeword k + 1, and sets CRC_INSERT to
  // bit 0 of k, so every write changes the value.
  first_start = -1;
  target = -1;
  address_done = 1;
  data_done = 1;
  for (longint now = 0; now < count * `PLS_COLS * 2 && starts.size() < count; now++) begin
    @(negedge clk);
    if (wr_in_tvalid && wr_in_tready && write_in_beat == 0 && !write_in_dropping) begin
      if (first_start < 0) first_start = now;
      starts.push_back(now);
    end
    if (!address_done && axil_awvalid && axil_awready) address_done = 1;
    if (!data_done && axil_wvalid && axil_wready) data_done = 1;
    if (address_done && data_done && target >= 0) begin
      handshakes.push_back(now);
      target = -1;
    end
    @(posedge clk);
    if (address_done) axil_awvalid <= 1'b0;
    if (data_done) axil_wvalid <= 1'b0;
    if (first_start >= 0 && target < 0 && handshakes.size() < writes &&
        now + 1 == first_start + `PLS_COLS * (handshakes.size() + 1) - 6 + handshakes.size()) begin
      target = now + 1;
      axil_awvalid <= 1'b1;
      axil_awaddr <= `PLS_REG_CONTROL;
      axil_wvalid <= 1'b1;
      axil_wdata <= (32'd1 << `PLS_CTRL_ENABLE) |
                    (32'(handshakes.size() % 2) << `PLS_CTRL_CRC_INSERT);
      axil_wstrb <= 4'hF;
      axil_bready <= 1'b1;
      address_done = 0;
      data_done = 0;
    end
  end
  axil_awvalid <= 1'b0;
  axil_wvalid <= 1'b0;
  write_wait_done(20000, "CRC_INSERT phase");
  axil_bready <= 1'b0;

  foreach (handshakes[index]) begin
    foreach (starts[other]) begin
      if (starts[other] - handshakes[index] >= -3 && starts[other] - handshakes[index] <= 3)
        hits[int'(starts[other] - handshakes[index])]++;
    end
  end
  foreach (hits[offset])
    $display("INFO CRC_INSERT phase: beat 0 %0d cycles after the write handshake %0d times",
             offset, hits[offset]);
  if (handshakes.size() != writes)
    error($sformatf("CRC_INSERT phase: %0d of %0d writes handshaken", handshakes.size(), writes));
  for (int offset = 0; offset <= 2; offset++)
    if (!hits.exists(offset))
      error($sformatf("CRC_INSERT phase: no beat 0 %0d cycles after a write handshake", offset));
  if (write_packets_checked != count)
    error($sformatf("CRC_INSERT phase: %0d codewords out of %0d in", write_packets_checked, count));
  write_check_framing_bit(1'b0, "CRC_INSERT phase");
endtask

// Encoder output written to pages, read back at raw BER 1e-3 through jobs and released.
task automatic test_write_round_trip();
  int count;
  int ok;
  bit idle;
  count = job_count;
  wr_valid_pct = 80;
  wr_ready_pct = 80;
  write_set_crc_insert(1'b1);
  write_keep_outputs = 1;
  for (int index = 0; index < count; index++) write_queue_codeword(WRITE_RANDOM);
  write_wait_done(count * 1000 + 10000, "round trip");
  write_keep_outputs = 0;
  write_set_crc_insert(1'b0);
  if (write_outputs.size() != count)
    error($sformatf("round trip: %0d codewords out of %0d", write_outputs.size(), count));
  ok = 0;
  foreach (write_outputs[index]) begin
    int tag;
    int die;
    int block;
    int page;
    longint key;
    int handle;
    wait_free_tag(tag);
    die = $urandom_range(`PLS_DIES - 1, 0);
    block = next_block++;
    page = $urandom_range(4095, 0);
    key = location_key(die, block, page, 0);
    handle = pls_cw_alloc();
    void'(pls_cw_copy(handle, write_outputs[index]));
    void'(pls_cw_flip_ber(handle, 1.0e-3));
    page_handle[key] = handle;
    submit_on(tag, die, block, page, 0, FAULT_NONE, 0, 0);
    if (job_queue[$].expected.status == PLS_STATUS_OK) begin
      ok++;
      if (pls_cw_diff(job_queue[$].expected.data_handle, write_outputs[index]) != 0)
        error($sformatf("round trip codeword %0d: the model releases other data than was written",
                        index));
    end
  end
  wait_idle(count * 20000, idle);
  foreach (write_outputs[index]) pls_cw_free(write_outputs[index]);
  write_outputs.delete();
  $display("INFO round trip: %0d of %0d codewords decode OK in the model", ok, count);
  if (ok < count * 9 / 10) error($sformatf("round trip: only %0d of %0d decode OK", ok, count));
endtask

// Early TLAST at beats 0, 64 and 128, and no TLAST on beat 129, each followed by a framed
// codeword under back-pressure.
task automatic test_write_framing();
  int early[3] = '{0, 64, 128};
  bit [31:0] value;
  wr_valid_pct = 70;
  wr_ready_pct = 70;
  axil_write(`PLS_REG_IRQ_ENABLE, 32'd1 << `PLS_ERR_WRITE_FRAMING);
  write_set_crc_insert(1'b0);
  foreach (early[index]) begin
    write_queue(WRITE_RANDOM, early[index] + 1, 1);
    write_wait_done(5000, $sformatf("TLAST on beat %0d", early[index]));
    @(negedge clk);
    if (irq !== 1'b1) error($sformatf("TLAST on beat %0d: no interrupt", early[index]));
    write_check_framing_bit(1'b1, $sformatf("TLAST on beat %0d", early[index]));
    write_queue_codeword(WRITE_RANDOM);
    write_wait_done(5000, $sformatf("codeword after TLAST on beat %0d", early[index]));
    write_check_framing_bit(1'b0, $sformatf("codeword after TLAST on beat %0d", early[index]));
  end

  // no TLAST on beat 129: six more beats are dropped up to the next TLAST
  for (int crc = 0; crc < 2; crc++) begin
    int dropped;
    write_set_crc_insert(crc[0]);
    dropped = write_dropped_beats;
    write_queue(WRITE_RANDOM, `PLS_INFO_COLS, 0);
    write_queue(WRITE_RANDOM, 6, 1);
    write_queue_codeword(WRITE_RANDOM);
    write_wait_done(8000, "no TLAST on beat 129");
    if (write_dropped_beats - dropped != 6)
      error($sformatf("no TLAST on beat 129: the monitor dropped %0d beats, expected 6",
                      write_dropped_beats - dropped));
    write_check_framing_bit(1'b1, $sformatf("no TLAST on beat 129, CRC_INSERT %0d", crc));
  end

  // two early packets back to back, then three framed codewords at full rate
  wr_valid_pct = 100;
  wr_ready_pct = 100;
  write_queue(WRITE_ONES, 1, 1);
  write_queue(WRITE_ZEROS, 129, 1);
  for (int index = 0; index < 3; index++) write_queue_codeword(WRITE_RANDOM);
  write_wait_done(8000, "early packets back to back");
  write_check_framing_bit(1'b1, "early packets back to back");
  axil_write(`PLS_REG_IRQ_ENABLE, 32'd0);
  axil_read(`PLS_REG_ERROR, value);
  $display("INFO write framing: %0d framing cases, %0d codewords checked", write_framing_errors,
           write_packets_checked);
  if (write_framing_errors != 7) error("write framing: the cases did not all run");
endtask

// Reset in the middle of a codeword on both streams, then a codeword offered from the reset
// release and a register read in the first normal cycle.
task automatic test_write_reset();
  bit [31:0] capability;
  bit [31:0] want_control;
  int waited;
  int offers_before;
  bit [31:0] read_value;
  axil_read(`PLS_REG_CAPABILITY, capability);
  want_control = PLS_CONTROL_CRC_INSERT_MASK | ((capability & PLS_CAPABILITY_SOFT_MASK) << 1) |
                 ((capability & PLS_CAPABILITY_REBUILD_MASK) << 1);
  wr_valid_pct = 80;
  wr_ready_pct = 60;
  write_set_crc_insert(1'b0);
  for (int round = 0; round < 3; round++) begin
    for (int index = 0; index < 6; index++) write_queue_codeword(WRITE_RANDOM);
    waited = 0;
    while (!(write_in_beat > 20 + 30 * round && write_out_beat > 10) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    $display("INFO write reset %0d: input at beat %0d, output at beat %0d, %0d codewords out",
             round, write_in_beat, write_out_beat, write_packets_checked);
    if (waited >= 100000) error("write reset: no codeword in the middle of both streams");
    hold_reset(4 + round);

    // the codeword waits at the source from the reset release, where the input is not ready
    wr_valid_pct = 100;
    write_queue_codeword((round == 1) ? WRITE_ONES : WRITE_RANDOM);
    offers_before = release_offers;
    read_after_reset("write reset", `PLS_REG_CONTROL, read_value);
    if (release_offers != offers_before + 1 || !first_normal_write)
      error("write reset: codeword not offered from the first cycle with rst_n high");
    if (read_value != want_control)
      error($sformatf("write reset: CONTROL read in the first normal cycle gave 0x%08h, reset value 0x%08h",
                      read_value, want_control));
    // CONTROL is back at its reset value, so this codeword carries the CRC
    write_wait_done(5000, "codeword offered at the reset release");
    if (write_crc_sampled[1] != round + 1)
      error("write reset: the first codeword after reset did not run with CRC_INSERT 1");
    configure();
    write_check_framing_bit(1'b0, "after reset");
    wr_valid_pct = 80;
  end
  for (int index = 0; index < 4; index++) write_queue_codeword(WRITE_RANDOM);
  write_wait_done(10000, "after the resets");
endtask
