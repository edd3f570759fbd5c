// WRITE PATH, INTERRUPT AND READ-ID SETTINGS ACROSS THEIR SAMPLING CYCLE
// The background traffic and the aiming are those of the other sweeps.

localparam int IO_PUSH_CODEWORDS = 0;
localparam int IO_PUSH_FRAMING = 1;  // one beat with TLAST, beat 0 of a codeword
localparam int IO_PUSH_JOB = 2;
localparam int IO_FRAMING_MASK = 32'd1 << `PLS_ERR_WRITE_FRAMING;
localparam int RETIRE_TAG = 45;
localparam int IO_ATTEMPTS = 40;  // probes per group of points at most

// PORT MONITOR
// ERROR, IRQ_ENABLE and irq are modelled from the port alone. A write handshaken in H takes
// effect in H+1, an offending write-path beat taken in X sets WRITE_FRAMING as a write
// handshaken in X+1 would, a read returns the registers of its AR cycle and irq in cycle c
// follows the registers of cycle c-1. A set and a clear in one cycle leave the bit set.
bit        io_model_on;
bit [3:0]  io_error;  // registers as held in the cycle just ended
bit [3:0]  io_enable;
bit        io_write_pending;  // a write handshaken in the cycle before
bit [`PLS_AXIL_ADDR_W-1:0] io_write_address;
bit [31:0] io_write_data;
bit [3:0]  io_write_strobe;
bit        io_aw_done;
bit        io_w_done;
bit [`PLS_AXIL_ADDR_W-1:0] io_aw_address;
bit [31:0] io_w_data;
bit [3:0]  io_w_strobe;
bit        io_framing_pending[2];  // offending beats one and two cycles back
bit        io_read_due;
bit [`PLS_AXIL_ADDR_W-1:0] io_read_address;
bit [3:0]  io_read_want;
longint    io_write_handshake;  // H of the latest write
longint    io_b_handshake;  // cycle of the latest B handshake
longint    io_ar_handshake;  // cycle of the latest AR handshake
bit        io_bvalid_before;
bit        io_irq_before;
longint    io_irq_rises[$];
longint    io_irq_falls[$];
int        io_irq_mismatches;
int        io_read_mismatches;
int        io_bvalid_mismatches;

// write path
int        io_in_beat;
bit        io_in_dropping;
int        io_out_beat;
longint    io_framing_cycle;  // latest offending input beat
longint    io_first_beats[$];  // handshake of beat 0 of each codeword
bit        io_watch_crc;
bit [31:0] io_in_fields[$];  // CRC field of each input codeword as it came in
bit        io_crc_taken[$];  // output field differs from the input one

// read IDs of the retire sweep
int        io_reserved_tag = -1;  // kept from the background
int        retire_generations[$];  // generation of each read request of RETIRE_TAG
int        retire_packets_done;  // TLAST handshakes of its sense packets
bit        io_sense_open;
int        io_sense_tag;

always @(posedge clk) begin
  if (block_reset) begin
    io_write_pending = 0;
    io_aw_done = 0;
    io_w_done = 0;
    io_framing_pending = '{0, 0};
    io_read_due = 0;
    io_bvalid_before = 0;
    io_irq_before = 0;
    io_in_beat = 0;
    io_in_dropping = 0;
    io_out_beat = 0;
    io_sense_open = 0;
    io_error = '0;
    io_enable = '0;
  end else begin
    bit framing_now;

    // irq from the registers of the cycle before
    if (io_model_on && irq !== |(io_error & io_enable)) begin
      io_irq_mismatches++;
      if (io_irq_mismatches <= 8)
        error($sformatf("irq %0b, where ERROR 0x%0h and IRQ_ENABLE 0x%0h of the cycle before give %0b",
                        irq, io_error, io_enable, |(io_error & io_enable)));
    end
    if (irq && !io_irq_before) io_irq_rises.push_back(cycle);
    if (!irq && io_irq_before) io_irq_falls.push_back(cycle);
    io_irq_before = irq;

    // the registers of this cycle: a clear, then a set of the same cycle
    if (io_write_pending) begin
      if (io_write_address == `PLS_REG_ERROR && io_write_strobe[0])
        io_error = io_error & ~io_write_data[3:0];
      if (io_write_address == `PLS_REG_IRQ_ENABLE && io_write_strobe[0])
        io_enable = io_write_data[3:0];
      io_write_pending = 0;
    end
    if (io_framing_pending[1]) io_error[`PLS_ERR_WRITE_FRAMING] = 1'b1;
    io_framing_pending[1] = io_framing_pending[0];
    io_framing_pending[0] = 0;

    // reads
    if (axil_rvalid && axil_rready && io_read_due) begin
      if (io_model_on && axil_rdata[3:0] != io_read_want) begin
        io_read_mismatches++;
        error($sformatf("register 0x%03h reads 0x%0h, 0x%0h held in the cycle of its AR handshake",
                        io_read_address, axil_rdata[3:0], io_read_want));
      end
      io_read_due = 0;
    end
    if (axil_arvalid && axil_arready) begin
      io_ar_handshake = cycle;
      io_read_address = axil_araddr & 12'hFFC;
      io_read_due = io_read_address == `PLS_REG_ERROR || io_read_address == `PLS_REG_IRQ_ENABLE;
      io_read_want = (io_read_address == `PLS_REG_ERROR) ? io_error : io_enable;
    end

    // writes, and BVALID two cycles after the later handshake
    if (io_model_on && axil_bvalid && !io_bvalid_before && cycle != io_write_handshake + 2) begin
      io_bvalid_mismatches++;
      error($sformatf("BVALID rose %0d cycles after the write's later handshake, expected 2",
                      cycle - io_write_handshake));
    end
    io_bvalid_before = axil_bvalid;
    if (axil_bvalid && axil_bready) io_b_handshake = cycle;
    if (axil_awvalid && axil_awready) begin
      io_aw_done = 1;
      io_aw_address = axil_awaddr & 12'hFFC;
    end
    if (axil_wvalid && axil_wready) begin
      io_w_done = 1;
      io_w_data = axil_wdata;
      io_w_strobe = axil_wstrb;
    end
    if (io_aw_done && io_w_done) begin
      io_write_pending = 1;
      io_write_address = io_aw_address;
      io_write_data = io_w_data;
      io_write_strobe = io_w_strobe;
      io_write_handshake = cycle;
      io_aw_done = 0;
      io_w_done = 0;
    end

    // write-path input framing
    framing_now = 0;
    if (wr_in_tvalid && wr_in_tready) begin
      if (io_in_dropping) begin
        if (wr_in_tlast) io_in_dropping = 0;
      end else begin
        if (io_in_beat == 0) io_first_beats.push_back(cycle);
        if (io_in_beat == `PLS_INFO_COLS - 1 && io_watch_crc) io_in_fields.push_back(wr_in_tdata[Z-1-:32]);
        if (wr_in_tlast && io_in_beat != `PLS_INFO_COLS - 1) framing_now = 1;
        if (!wr_in_tlast && io_in_beat == `PLS_INFO_COLS - 1) begin
          framing_now = 1;
          io_in_dropping = 1;
        end
        io_in_beat = (wr_in_tlast || io_in_beat == `PLS_INFO_COLS - 1) ? 0 : io_in_beat + 1;
      end
    end
    if (framing_now) begin
      io_framing_pending[0] = 1;
      io_framing_cycle = cycle;
    end

    // the CRC field as sent
    if (wr_out_tvalid && wr_out_tready) begin
      if (io_out_beat == `PLS_INFO_COLS - 1 && io_watch_crc) begin
        if (io_in_fields.size() == 0) error("CRC_INSERT sweep: column 129 out before it came in");
        else io_crc_taken.push_back(wr_out_tdata[Z-1-:32] != io_in_fields.pop_front());
      end
      io_out_beat = wr_out_tlast ? 0 : io_out_beat + 1;
    end

    // read IDs and packets of the retire sweep's tag
    if (rd_valid && rd_ready && int'(rd_id[`PLS_TAG_W-1:0]) == RETIRE_TAG)
      retire_generations.push_back(int'(rd_id[`PLS_RID_W-1:`PLS_TAG_W]));
    if (sense_tvalid && sense_tready) begin
      if (!io_sense_open) begin
        io_sense_open = 1;
        io_sense_tag = int'(sense_tuser[`PLS_TAG_W-1:0]);
      end
      if (sense_tlast) begin
        if (io_sense_tag == RETIRE_TAG) retire_packets_done++;
        io_sense_open = 0;
      end
    end
  end
end

// The model takes the registers as they are, with nothing in flight on the port.
task automatic io_model_start();
  axil_write(`PLS_REG_IRQ_ENABLE, 32'd0);
  axil_write(`PLS_REG_ERROR, PLS_ERR_ALL_MASK);
  wait_cycles(4);
  io_error = '0;
  io_enable = '0;
  io_model_on = 1;
endtask

// BACKGROUND TRAFFIC
// As the other sweeps, but with the reserved tag kept out.
task automatic io_background();
  while (sweep_running) begin
    int active;
    active = 0;
    foreach (expected[tag]) if (tag != probe_tag && tag != io_reserved_tag) active++;
    if (!sweep_background_hold && job_queue.size() == 0 && active < 8) begin
      int tag;
      int die;
      int block;
      int page;
      int cw;
      forever begin
        wait_free_tag(tag);
        if (tag != io_reserved_tag) break;
        @(posedge clk);
      end
      die = $urandom_range(BACKGROUND_DIES - 1, 0);
      block = next_block++;
      page = middle_page();
      cw = $urandom_range(3, 0);
      void'(make_page(die, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
      submit_on(tag, die, block, page, cw, FAULT_NONE, 0, 0);
      sweep_background_jobs++;
    end
    wait_cycles($urandom_range(20, 1));
  end
endtask

// TIMED ACCESS AND EVENT
// The swept write (or read) starts now, and the event's traffic is queued `delay` cycles after
// it, or -delay cycles before it. Each point moves by one cycle per cycle of delay, so the next delay
// is the last one plus the miss.
job_t io_job;
int   io_codewords;

task automatic io_push(input int what);
  case (what)
    IO_PUSH_CODEWORDS: for (int index = 0; index < io_codewords; index++) write_queue_codeword(WRITE_RANDOM);
    IO_PUSH_FRAMING: write_queue(WRITE_RANDOM, 1, 1);
    default: job_queue.push_back(io_job);
  endcase
endtask

bit [31:0] io_read_value;

// A read gives the cycle of its AR handshake, a write that of its later handshake.
task automatic io_timed_access(input bit [`PLS_AXIL_ADDR_W-1:0] address, input bit [31:0] value,
                               input bit read, output longint handshake);
  if (read) begin
    axil_read(address, io_read_value);
    handshake = io_ar_handshake;
  end else begin
    axil_write(address, value);
    handshake = write_effect_cycle - 1;
  end
  count_traffic();
endtask

task automatic io_fire(input bit [`PLS_AXIL_ADDR_W-1:0] address, input bit [31:0] value,
                       input bit read, input int delay, input int what, output longint handshake);
  if (delay >= 0) begin
    fork
      io_timed_access(address, value, read, handshake);
      begin
        wait_cycles(delay);
        io_push(what);
      end
    join
  end else begin
    fork
      begin
        wait_cycles(-delay);
        io_timed_access(address, value, read, handshake);
      end
      io_push(what);
    join
  end
endtask

function automatic int io_next_delay(input bit known, input int last_delay, input int last_at,
                                     input int target, input int repeats);
  int delay;
  delay = known ? last_delay + last_at - target : 0;
  // a point missed twice in a row is aimed at with some spread
  if (repeats > 1) delay += $urandom_range(2, 0) - 1;
  return delay;
endfunction

function automatic string io_bins(input int hits[SWEEP_BINS]);
  string line;
  line = "";
  for (int bin = 0; bin < SWEEP_BINS; bin++) line = {line, $sformatf(" %0d", hits[bin])};
  return line;
endfunction

function automatic bit io_full(input int hits[SWEEP_BINS]);
  for (int bin = 0; bin < SWEEP_BINS; bin++) if (hits[bin] == 0) return 0;
  return 1;
endfunction

function automatic int io_first_empty(input int hits[SWEEP_BINS]);
  for (int bin = 0; bin < SWEEP_BINS; bin++) if (hits[bin] == 0) return bin - SWEEP_SPAN;
  return 0;
endfunction

function automatic string io_signed(input int value);
  return $sformatf("%s%0d", (value < 0) ? "" : "+", value);
endfunction

task automatic io_check_traffic();
  $display("INFO %0d background jobs, %0d of %0d swept writes with background jobs active, %0d RREADY and %0d BREADY stalls",
           sweep_background_jobs, swept_writes_in_traffic, swept_writes,
           u_port_checker.axil_read_stalls, u_port_checker.axil_write_stalls);
  if (u_port_checker.axil_read_stalls == 0) error("RVALID never met RREADY low");
  if (swept_writes_in_traffic * 2 < swept_writes) error("fewer than half the swept writes met background jobs");
endtask

// CRC_INSERT
// Beat 0 of a codeword is taken in F, so B = F-1 is the last handshake whose write it sees.
// The probe codeword comes alone or right behind another one, whose parity is then going out.
// Which value each codeword took is read from its column 129 against the column as it came
// in, and the write-path monitor checks the whole codeword against the model's encoder with
// the value that the rule gives.
int crc_hits[2][2][SWEEP_BINS];  // by new value, alone or behind, k = H - B

function automatic bit [31:0] io_control(input bit crc_insert);
  return (32'd1 << `PLS_CTRL_ENABLE) | (32'(crc_insert) << `PLS_CTRL_CRC_INSERT);
endfunction

task automatic crc_insert_once(input bit new_value, input bit behind, input int delay,
                               output bit done, output int at);
  longint handshake;
  bit [31:0] value;
  done = 0;
  at = 1 << 20;
  axil_write(`PLS_REG_CONTROL, io_control(!new_value));
  write_wait_done(5000, "CRC_INSERT sweep, before the probe");
  wait_cycles($urandom_range(3, 0));
  io_first_beats.delete();
  io_crc_taken.delete();
  io_codewords = behind ? 2 : 1;
  io_fire(`PLS_REG_CONTROL, io_control(new_value), 1'b0, delay, IO_PUSH_CODEWORDS, handshake);
  write_wait_done(5000, "CRC_INSERT sweep");
  if (io_first_beats.size() != io_codewords || io_crc_taken.size() != io_codewords) begin
    error($sformatf("CRC_INSERT sweep: %0d codewords started and %0d sent, %0d queued",
                    io_first_beats.size(), io_crc_taken.size(), io_codewords));
    return;
  end
  for (int index = 0; index < io_codewords; index++) begin
    int k;
    bit seen;
    k = int'(handshake - (io_first_beats[index] - 1));
    seen = io_crc_taken[index] == new_value;
    if (index == io_codewords - 1) at = k;
    if (index == io_codewords - 1 && k >= -SWEEP_SPAN && k <= SWEEP_SPAN)
      crc_hits[new_value][behind][k + SWEEP_SPAN]++;
    $display("INFO CRC_INSERT %0b to %0b: codeword %0d%s, write handshaken at H = B%s, codeword took the %s value",
             !new_value, new_value, index, behind ? " of a back-to-back pair" : "", io_signed(k),
             seen ? "new" : "old");
    if (seen != (k <= 0))
      error($sformatf("CRC_INSERT %0b to %0b: write handshaken at H = B%s (B = %0d, beat 0 taken at %0d), codeword took the %s value, expected the %s one",
                      !new_value, new_value, io_signed(k), io_first_beats[index] - 1,
                      io_first_beats[index], seen ? "new" : "old", (k <= 0) ? "new" : "old"));
  end
  axil_read(`PLS_REG_CONTROL, value);
  if (value != io_control(new_value))
    error($sformatf("CRC_INSERT: CONTROL reads 0x%08h after the probe, written 0x%08h", value,
                    io_control(new_value)));
  done = 1;
endtask

task automatic crc_insert_sweep(input bit new_value, input bit behind);
  bit known;
  int last_delay;
  int last_at;
  int last_target;
  int repeats;
  known = 0;
  last_delay = 0;
  last_at = 0;
  last_target = 1 << 20;
  repeats = 0;
  for (int attempt = 0; attempt < IO_ATTEMPTS && !io_full(crc_hits[new_value][behind]); attempt++) begin
    int target;
    int delay;
    int at;
    bit done;
    target = io_first_empty(crc_hits[new_value][behind]);
    repeats = (target == last_target) ? repeats + 1 : 0;
    last_target = target;
    delay = io_next_delay(known, last_delay, last_at, target, repeats);
    crc_insert_once(new_value, behind, delay, done, at);
    if (!done) continue;
    known = 1;
    last_delay = delay;
    last_at = at;
  end
endtask

task automatic test_settings_edge_crc_insert();
  bit idle;
  sweep_prepare();
  sweep_running = 1;
  wr_valid_pct = 100;
  wr_ready_pct = 100;
  io_watch_crc = 1;
  fork
    sweep_background();
    begin
      for (int new_value = 0; new_value < 2; new_value++)
        for (int behind = 0; behind < 2; behind++) crc_insert_sweep(new_value != 0, behind != 0);
      sweep_running = 0;
    end
  join
  wait_idle(200000, idle);
  for (int new_value = 0; new_value < 2; new_value++) begin
    for (int behind = 0; behind < 2; behind++) begin
      $display("INFO CRC_INSERT %0d to %0d, codeword %s, H - B from -3 to +3:%s", !new_value,
               new_value, behind ? "behind another" : "alone", io_bins(crc_hits[new_value][behind]));
      if (!io_full(crc_hits[new_value][behind]))
        error($sformatf("CRC_INSERT %0d to %0d, codeword %s: not every point from -3 to +3 was reached",
                        !new_value, new_value, behind ? "behind another" : "alone"));
    end
  end
  $display("INFO write path: %0d codewords checked against the encoder, %0d with CRC_INSERT 0 and %0d with 1",
           write_packets_checked, write_crc_sampled[0], write_crc_sampled[1]);
  io_check_traffic();
  write_check_framing_bit(1'b0, "CRC_INSERT sweep");
endtask

// IRQ_ENABLE AND THE ERROR CLEAR
// A one-beat codeword with TLAST is taken in X and sets WRITE_FRAMING as a write handshaken in
// X+1 would, so k = H - (X+1) places the swept write against the set. The port monitor checks
// irq in every cycle and every read of ERROR and IRQ_ENABLE, and each probe also checks the
// edges of irq that the rule gives:
// * IRQ_ENABLE set: irq rises in X+3 at the earliest and in H+2 at the latest, so in
//   X+3+max(k, 0),
// * IRQ_ENABLE cleared: irq rises in X+3 and falls in H+2 for k >= 1, and stays low for k <= 0,
// * ERROR cleared: irq rises in X+3 and falls in H+2 for k >= 1. For k <= 0 the clear comes
//   before the set or in its cycle, so the bit stays set,
// * ERROR read, with its AR handshake in H: the bit reads as 1 for k >= 1, from X+2 on.
localparam int IRQ_SET = 0;
localparam int IRQ_CLEARED = 1;
localparam int ERROR_CLEARED = 2;
localparam int ERROR_READ = 3;
int irq_hits[4][SWEEP_BINS];
string irq_names[4] = '{"IRQ_ENABLE set", "IRQ_ENABLE cleared", "ERROR cleared", "ERROR read"};

task automatic irq_once(input int kind, input int delay, output bit done, output int at);
  longint handshake;
  longint start;
  longint rise;
  longint fall;
  bit [31:0] value;
  bit [31:0] written;
  int k;
  bit stays;
  done = 0;
  at = 1 << 20;
  axil_write(`PLS_REG_IRQ_ENABLE, (kind == IRQ_SET) ? 32'd0 : IO_FRAMING_MASK);
  axil_write(`PLS_REG_ERROR, IO_FRAMING_MASK);
  write_wait_done(5000, {irq_names[kind], " sweep, before the probe"});
  wait_cycles($urandom_range(3, 1));
  start = cycle;
  io_irq_rises.delete();
  io_irq_falls.delete();
  written = (kind == IRQ_CLEARED) ? 32'd0 : IO_FRAMING_MASK;
  fork
    io_fire((kind == ERROR_CLEARED || kind == ERROR_READ) ? `PLS_REG_ERROR : `PLS_REG_IRQ_ENABLE,
            written, kind == ERROR_READ, delay, IO_PUSH_FRAMING, handshake);
    // a read of ERROR close to the set, checked by the port monitor
    if (kind == ERROR_CLEARED) begin
      bit [31:0] early;
      wait_cycles($urandom_range(8, 0));
      axil_read(`PLS_REG_ERROR, early);
    end
  join
  write_wait_done(5000, {irq_names[kind], " sweep"});
  wait_cycles(6);
  if (io_framing_cycle < start) begin
    error($sformatf("%s: the one-beat codeword did not set off a framing error", irq_names[kind]));
    return;
  end
  k = int'(handshake - (io_framing_cycle + 1));
  at = k;
  if (k >= -SWEEP_SPAN && k <= SWEEP_SPAN) irq_hits[kind][k + SWEEP_SPAN]++;
  if (kind == ERROR_READ) begin
    $display("INFO ERROR read: AR handshake at X+1%s, WRITE_FRAMING read as %0b", io_signed(k),
             io_read_value[`PLS_ERR_WRITE_FRAMING]);
    if (io_read_value[`PLS_ERR_WRITE_FRAMING] != (k >= 1))
      error($sformatf("ERROR read: AR handshake at X+1%s (offending beat X = %0d), WRITE_FRAMING read as %0b, expected %0b",
                      io_signed(k), io_framing_cycle, io_read_value[`PLS_ERR_WRITE_FRAMING], k >= 1));
  end

  // the edges of irq that the rule gives
  rise = -1;
  fall = -1;
  case (kind)
    IRQ_SET: rise = io_framing_cycle + 3 + ((k > 0) ? k : 0);
    IRQ_CLEARED: if (k >= 1) begin
      rise = io_framing_cycle + 3;
      fall = handshake + 2;
    end
    ERROR_CLEARED: begin
      rise = io_framing_cycle + 3;
      if (k >= 1) fall = handshake + 2;
    end
    default: rise = io_framing_cycle + 3;
  endcase
  $display("INFO %s: access handshaken at H = X+1%s, irq rose at %s and fell at %s", irq_names[kind],
           io_signed(k), (io_irq_rises.size() > 0) ? {"X", io_signed(int'(io_irq_rises[0] - io_framing_cycle))} : "none",
           (io_irq_falls.size() > 0) ? {"X", io_signed(int'(io_irq_falls[0] - io_framing_cycle))} : "none");
  if (io_irq_rises.size() != (rise >= 0) || rise >= 0 && io_irq_rises[0] != rise ||
      io_irq_falls.size() != (fall >= 0) || fall >= 0 && io_irq_falls[0] != fall)
    error($sformatf("%s: access handshaken at H = X+1%s (offending beat X = %0d), irq rose at %s and fell at %s, expected to rise at %s and fall at %s",
                    irq_names[kind], io_signed(k), io_framing_cycle,
                    (io_irq_rises.size() > 0) ? {"X", io_signed(int'(io_irq_rises[0] - io_framing_cycle))} : "none",
                    (io_irq_falls.size() > 0) ? {"X", io_signed(int'(io_irq_falls[0] - io_framing_cycle))} : "none",
                    (rise >= 0) ? {"X", io_signed(int'(rise - io_framing_cycle))} : "none",
                    (fall >= 0) ? {"X", io_signed(int'(fall - io_framing_cycle))} : "none"));

  // ERROR and IRQ_ENABLE afterwards
  stays = kind != ERROR_CLEARED || k <= 0;
  axil_read(`PLS_REG_ERROR, value);
  if (value[`PLS_ERR_WRITE_FRAMING] != stays || (value & PLS_ERR_ALL_MASK & ~IO_FRAMING_MASK) != 0)
    error($sformatf("%s: access handshaken at H = X+1%s, ERROR reads 0x%0h afterwards, expected WRITE_FRAMING %0b alone",
                    irq_names[kind], io_signed(k), value, stays));
  axil_read(`PLS_REG_IRQ_ENABLE, value);
  if ((value & PLS_ERR_ALL_MASK) != ((kind == IRQ_CLEARED) ? 0 : IO_FRAMING_MASK))
    error($sformatf("%s: IRQ_ENABLE reads 0x%0h after the probe", irq_names[kind], value));
  done = 1;
endtask

task automatic irq_sweep(input int kind);
  bit known;
  int last_delay;
  int last_at;
  int last_target;
  int repeats;
  known = 0;
  last_delay = 0;
  last_at = 0;
  last_target = 1 << 20;
  repeats = 0;
  for (int attempt = 0; attempt < IO_ATTEMPTS && !io_full(irq_hits[kind]); attempt++) begin
    int target;
    int delay;
    int at;
    bit done;
    target = io_first_empty(irq_hits[kind]);
    repeats = (target == last_target) ? repeats + 1 : 0;
    last_target = target;
    delay = io_next_delay(known, last_delay, last_at, target, repeats);
    irq_once(kind, delay, done, at);
    if (!done) continue;
    known = 1;
    last_delay = delay;
    last_at = at;
  end
  $display("INFO %s, H - (X+1) from -3 to +3:%s", irq_names[kind], io_bins(irq_hits[kind]));
  if (!io_full(irq_hits[kind])) error($sformatf("%s: not every point from -3 to +3 was reached", irq_names[kind]));
endtask

task automatic irq_run(input int kinds[$]);
  bit idle;
  sweep_prepare();
  sweep_running = 1;
  wr_valid_pct = 100;
  wr_ready_pct = 100;
  io_model_start();
  fork
    sweep_background();
    begin
      foreach (kinds[index]) irq_sweep(kinds[index]);
      sweep_running = 0;
    end
  join
  wait_idle(200000, idle);
  axil_write(`PLS_REG_IRQ_ENABLE, 32'd0);
  axil_write(`PLS_REG_ERROR, PLS_ERR_ALL_MASK);
  wait_cycles(4);
  $display("INFO irq checked in every cycle: %0d mismatches, %0d ERROR or IRQ_ENABLE reads against the model, %0d BVALID timing faults",
           io_irq_mismatches, io_read_mismatches, io_bvalid_mismatches);
  io_model_on = 0;
  io_check_traffic();
endtask

task automatic test_settings_edge_irq_enable();
  int kinds[$];
  kinds.push_back(IRQ_SET);
  kinds.push_back(IRQ_CLEARED);
  irq_run(kinds);
endtask

task automatic test_settings_edge_error_clear();
  int kinds[$];
  kinds.push_back(ERROR_CLEARED);
  kinds.push_back(ERROR_READ);
  irq_run(kinds);
endtask

// ID_RETIRE
// Four reads of RETIRE_TAG fail by their sense index with no real packet to follow, so every
// generation of the tag is held. The next job of the tag then finds a read ID only if the
// retire reaches it: with the retire it reads at the generation after the last one used and
// completes OK, without it ends READ_ERROR with ERROR.NO_READ_ID and no request. A retire whose
// B handshake comes by D-1, where D is the job's descriptor handshake, must reach the job, and
// one handshaken at or after P-2, where P is the first cycle in which the job's read request or
// completion is presented, must not, because the read was issued by P.
int retire_start_hits[SWEEP_BINS];  // by B - (D-1)
int retire_end_hits[SWEEP_BINS];  // by H - (P-2)
int retire_inside[2];  // writes inside the window that did not and did reach the job
int retire_last;  // generation of the tag's last read
bit retire_held[4];  // generations held by abandoned reads

function automatic int retire_next();
  for (int step = 1; step <= 4; step++) if (!retire_held[(retire_last + step) % 4]) return (retire_last + step) % 4;
  return -1;
endfunction

task automatic retire_wait_job(input string what, output bit completed);
  longint start;
  start = cycle;
  while (tag_in_use[RETIRE_TAG] && cycle - start < 100000) @(posedge clk);
  completed = !tag_in_use[RETIRE_TAG];
  if (!completed) error($sformatf("ID_RETIRE: %s of tag %0d did not complete", what, RETIRE_TAG));
endtask

// One read of the tag that fails by its sense index, so that its generation is held.
task automatic retire_hold_one(output bit done);
  int block;
  int page;
  int cw;
  int want;
  int first_read;
  bit completed;
  done = 0;
  block = next_block++;
  page = middle_page();
  cw = $urandom_range(3, 0);
  void'(make_page(PROBE_DIE, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
  want = retire_next();
  first_read = retire_generations.size();
  submit_on(RETIRE_TAG, PROBE_DIE, block, page, cw, FAULT_SENSE, 0, 0);
  retire_wait_job("a read that fails by its sense index", completed);
  if (!completed) return;
  if (retire_generations.size() != first_read + 1) begin
    error($sformatf("ID_RETIRE: %0d read requests for a job of tag %0d, expected 1",
                    retire_generations.size() - first_read, RETIRE_TAG));
    return;
  end
  if (retire_generations[first_read] != want)
    error($sformatf("ID_RETIRE: tag %0d read at generation %0d, the generation after %0d not held is %0d",
                    RETIRE_TAG, retire_generations[first_read], retire_last, want));
  retire_last = retire_generations[first_read];
  retire_held[retire_last] = 1;
  done = 1;
endtask

task automatic retire_once(input int delay, output bit done, output int at_start, output int at_end);
  job_t job;
  expect_t want_new;
  expect_t want_old;
  int block;
  int page;
  int cw;
  int first_read;
  int reads;
  longint handshake;
  longint started;
  longint window_start;
  longint window_end;
  longint shown;
  longint retire_b;
  bit held_done;
  bit completed;
  bit seen;
  bit [31:0] value;
  done = 0;
  at_start = 1 << 20;
  at_end = 1 << 20;

  // every generation held, and every packet of those reads through its TLAST handshake
  for (int index = 0; index < 4; index++) begin
    retire_hold_one(held_done);
    if (!held_done) return;
  end
  started = cycle;
  while (retire_packets_done < retire_generations.size() && cycle - started < 20000) @(posedge clk);
  if (retire_packets_done < retire_generations.size()) begin
    error("ID_RETIRE: a sense packet of the held reads did not reach its TLAST");
    return;
  end
  if (retire_next() >= 0) error("ID_RETIRE: a generation is left after four held reads");
  axil_read(`PLS_REG_ERROR, value);
  if ((value & PLS_ERR_ALL_MASK) != 0)
    error($sformatf("ID_RETIRE: ERROR reads 0x%0h after the held reads, expected 0", value));

  // the probe job: OK with a read at the generation after the last, or READ_ERROR without one
  block = next_block++;
  page = middle_page();
  cw = $urandom_range(3, 0);
  void'(make_page(PROBE_DIE, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
  want_new = expect_policy(RETIRE_TAG, PROBE_DIE, block, page, cw, 0);
  want_new.check_step = 1;
  want_new.location = location_key(PROBE_DIE, block, page, cw);
  want_new.page_key = -1;
  want_old = want_new;
  want_old.status = PLS_STATUS_READ_ERROR;
  want_old.step = PLS_STEP_STICKY;
  want_old.reads = 0;
  want_old.flips = 0;
  want_old.data_handle = -1;
  want_old.owned = 0;
  want_old.bypass = 0;
  want_old.check_details = 0;
  want_old.check_bf = 0;
  if (want_new.status != PLS_STATUS_OK || want_new.reads != 1) begin
    error($sformatf("ID_RETIRE: the model gives %s after %0d reads for a clean page",
                    status_name(want_new.status), want_new.reads));
    return;
  end
  job.tag = `PLS_TAG_W'(RETIRE_TAG);
  job.die = `PLS_DIE_W'(PROBE_DIE);
  job.block = `PLS_BLOCK_W'(block);
  job.page = `PLS_PAGE_W'(page);
  job.cw = `PLS_CW_W'(cw);
  job.block_class = 0;
  job.duplicate = 0;
  job.expected = want_new;
  expected_alt[RETIRE_TAG] = want_old;
  io_job = job;
  tag_in_use[RETIRE_TAG] = 1;
  first_read = retire_generations.size();
  probe_clear(RETIRE_TAG);
  io_fire(`PLS_REG_ID_RETIRE, RETIRE_TAG, 1'b0, delay, IO_PUSH_JOB, handshake);
  retire_wait_job("the probe job", completed);
  probe_tag = -1;
  if (!completed) return;
  // The job can end before the retire's B handshake, and then the monitor records that
  // handshake at the same edge at which the write returns, so read it half a cycle later.
  @(negedge clk);
  retire_b = io_b_handshake;

  // what the job took, at the read-request port and at its completion
  seen = outcome_alt[RETIRE_TAG] == 0;
  reads = retire_generations.size() - first_read;
  if (seen && (reads != 1 || retire_generations[first_read] != (retire_last + 1) % 4))
    error($sformatf("ID_RETIRE: the probe completed OK with %0d read requests%s, expected one at generation %0d",
                    reads, (reads > 0) ? $sformatf(", the first at generation %0d", retire_generations[first_read]) : "",
                    (retire_last + 1) % 4));
  if (!seen && reads != 0)
    error($sformatf("ID_RETIRE: the probe ended READ_ERROR after %0d read requests", reads));
  axil_read(`PLS_REG_ERROR, value);
  if ((value & PLS_ERR_ALL_MASK) != (seen ? 0 : (32'd1 << `PLS_ERR_NO_READ_ID)))
    error($sformatf("ID_RETIRE: ERROR reads 0x%0h after a probe that %s a read ID", value,
                    seen ? "found" : "did not find"));
  if ((value & PLS_ERR_ALL_MASK) != 0) axil_write(`PLS_REG_ERROR, value);
  // the retire freed every generation, whether or not the job saw it
  for (int generation = 0; generation < 4; generation++) retire_held[generation] = 0;
  if (seen && reads > 0) retire_last = retire_generations[first_read];

  // the rule
  shown = probe_shown_after(probe_accept, 0);
  window_start = probe_accept - 1;
  window_end = shown - 2;
  if (probe_accept < 0 || shown < 0) begin
    error("ID_RETIRE: the probe's descriptor handshake or outcome was not seen");
    return;
  end
  at_start = int'(retire_b - window_start);
  at_end = int'(handshake - window_end);
  if (at_start >= -SWEEP_SPAN && at_start <= SWEEP_SPAN) retire_start_hits[at_start + SWEEP_SPAN]++;
  if (at_end >= -SWEEP_SPAN && at_end <= SWEEP_SPAN) retire_end_hits[at_end + SWEEP_SPAN]++;
  if (at_start > 0 && at_end < 0) retire_inside[seen]++;
  $display("INFO ID_RETIRE: B handshake at D-1%s, write handshaken at P-2%s (window of %0d cycles), the job %s the retire",
           io_signed(at_start), io_signed(at_end), int'(window_end + 2 - probe_accept),
           seen ? "saw" : "did not see");
  if (at_start <= 0 && !seen || at_end >= 0 && seen)
    error($sformatf("ID_RETIRE: B handshake at D-1%s and write handshaken at P-2%s (D = %0d, P = %0d), the job %s the retire, expected it %s",
                    io_signed(at_start), io_signed(at_end), probe_accept, window_end + 2,
                    seen ? "saw" : "did not see", (at_start <= 0) ? "to see it" : "not to see it"));
  done = 1;
endtask

task automatic retire_sweep();
  int last_delay[2];
  int last_at[2];
  bit known[2];
  int last_target;
  int last_aim;
  int repeats;
  known = '{0, 0};
  last_target = 1 << 20;
  last_aim = -1;
  repeats = 0;
  for (int attempt = 0; attempt < 2 * IO_ATTEMPTS &&
       !(io_full(retire_start_hits) && io_full(retire_end_hits)); attempt++) begin
    int aim;
    int target;
    int delay;
    int at[2];
    bit done;
    aim = io_full(retire_start_hits) ? 1 : 0;
    target = aim ? io_first_empty(retire_end_hits) : io_first_empty(retire_start_hits);
    repeats = (target == last_target && aim == last_aim) ? repeats + 1 : 0;
    last_target = target;
    last_aim = aim;
    // the window's end is aimed at first from its start, with a window of about eight cycles
    if (aim == 1 && !known[1] && known[0]) delay = last_delay[0] + last_at[0] - (target + 10);
    else delay = io_next_delay(known[aim], last_delay[aim], last_at[aim], target, repeats);
    retire_once(delay, done, at[0], at[1]);
    if (!done) continue;
    for (int side = 0; side < 2; side++) begin
      known[side] = 1;
      last_delay[side] = delay;
      last_at[side] = at[side];
    end
  end
endtask

task automatic test_settings_edge_id_retire();
  bit idle;
  bit [31:0] value;
  sweep_prepare();
  sweep_running = 1;
  io_reserved_tag = RETIRE_TAG;
  // after reset the tag's first read takes generation 0
  retire_last = 3;
  fork
    io_background();
    begin
      retire_sweep();
      sweep_running = 0;
    end
  join
  wait_idle(200000, idle);
  $display("INFO ID_RETIRE window start, B - (D-1) from -3 to +3:%s", io_bins(retire_start_hits));
  $display("INFO ID_RETIRE window end, H - (P-2) from -3 to +3:%s", io_bins(retire_end_hits));
  $display("INFO ID_RETIRE inside the window: %0d probes saw the retire, %0d did not",
           retire_inside[1], retire_inside[0]);
  if (!io_full(retire_start_hits) || !io_full(retire_end_hits))
    error("ID_RETIRE: not every point from -3 to +3 was reached");
  // no packet of the held reads was taken as stray
  check_stray_count(0, "ID_RETIRE sweep");
  io_check_traffic();
endtask
