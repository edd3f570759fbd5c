// STATISTICS REFERENCE FEED
// A codeword released as read or decoded is counted at the handshake of its last data beat,
// with the model's corrected-bit count as its weight. A rebuilt codeword is not counted, and
// stripe members are fed by the test that runs the rebuild job alone.
localparam int STATS_FIELDS = 4 + PLS_STATS_BINS;  // COUNT, MIN, MAX, SUM, then the bins

typedef struct {
  int number;
  bit [31:0] value[STATS_FIELDS];
  string what;
} stats_snapshot_t;

stats_snapshot_t stats_history[int];  // reference snapshots by sequence number
stats_snapshot_t stats_seen[$];  // snapshots read at the port, checked at each checkpoint
int              stats_counted;
int              stats_tlasts;
longint          stats_tlast_cycle;
int              stats_snapshots_checked;
bit              stats_poll_on;
bit              stats_poll_busy;
bit              stats_feed_on;  // set by the statistics tests
bit              stats_derived_on;  // STATS_MEAN and STATS_RAW_BER in the register checks

import "DPI-C" function int unsigned pls_tb_header_id();

function automatic int stats_field_address(int field);
  case (field)
    0: return PLS_STATS_COUNT;
    1: return PLS_STATS_MIN;
    2: return PLS_STATS_MAX;
    3: return PLS_STATS_SUM;
    default: return PLS_STATS_HIST_BASE + 4 * (field - 4);
  endcase
endfunction

function automatic string stats_field_name(int field);
  case (field)
    0: return "STATS_COUNT";
    1: return "STATS_MIN";
    2: return "STATS_MAX";
    3: return "STATS_SUM";
    default: return $sformatf("STATS_HIST[%0d]", field - 4);
  endcase
endfunction

function automatic stats_snapshot_t stats_reference_snapshot();
  stats_snapshot_t snapshot;
  snapshot.number = pls_stats_read(PLS_STATS_SEQUENCE);
  for (int field = 0; field < STATS_FIELDS; field++)
    snapshot.value[field] = 32'(pls_stats_read(stats_field_address(field)));
  return snapshot;
endfunction

function automatic void stats_count(int weight, string what, int fmt = 0);
  stats_counted++;
  if (((fmt != 0) ? pls_stats_count_format(weight, fmt) : pls_stats_count(weight)) != 0) begin
    stats_snapshot_t snapshot;
    snapshot = stats_reference_snapshot();
    snapshot.what = what;
    stats_history[snapshot.number] = snapshot;
  end
endfunction

function automatic void stats_history_reset();
  stats_snapshot_t snapshot;
  stats_history.delete();
  stats_seen.delete();
  snapshot = stats_reference_snapshot();
  snapshot.what = "reset";
  stats_history[0] = snapshot;
endfunction

always @(posedge clk) begin
  if (stats_feed_on && !block_reset && data_tvalid && data_tready && data_tlast) begin
    int tag;
    tag = int'(data_tid);
    stats_tlasts++;
    stats_tlast_cycle = cycle;
    if (expected.exists(tag) && expected[tag].data_handle >= 0 &&
        !(expected[tag].status == PLS_STATUS_OK && expected[tag].step == PLS_STEP_REBUILD))
      stats_count(expected[tag].bypass ? 0 : expected[tag].flips,
                  $sformatf("tag %0d %s", tag, expected[tag].bypass ? "released as read" :
                            "decoded"),
                  job_fmt.exists(tag) ? job_fmt[tag] : 0);
  end
end

function automatic bit stats_same(stats_snapshot_t a, stats_snapshot_t b);
  if (a.number != b.number) return 0;
  for (int field = 0; field < STATS_FIELDS; field++) if (a.value[field] != b.value[field]) return 0;
  return 1;
endfunction

// REGISTER ACCESS
task automatic stats_read(input int address, output bit [31:0] value);
  axil_read(`PLS_AXIL_ADDR_W'(address), value);
endtask

task automatic stats_control_write(input bit [31:0] value);
  axil_write(`PLS_AXIL_ADDR_W'(PLS_STATS_CONTROL), value);
  pls_stats_control(int'(value));
endtask

// Every statistics register and a few unlisted addresses of the space against the reference.
task automatic stats_check_registers(input string what);
  bit [31:0] value;
  int addresses[$];
  addresses = '{PLS_STATS_CONTROL, PLS_STATS_SEQUENCE, 'h820, 'h83C, 'h880, 'hFFC};
  for (int field = 0; field < STATS_FIELDS; field++) addresses.push_back(stats_field_address(field));
  if (stats_derived_on) begin
    addresses.push_back(PLS_STATS_MEAN);
    addresses.push_back(PLS_STATS_RAW_BER);
  end
  foreach (addresses[index]) begin
    stats_read(addresses[index], value);
    if (value != 32'(pls_stats_read(addresses[index])))
      error($sformatf("%s: statistics register 0x%03h reads 0x%08h, reference 0x%08h", what,
                      addresses[index], value, pls_stats_read(addresses[index])));
  end
endtask

// Snapshots read at the port against the reference snapshot of the same sequence number.
task automatic stats_check_seen(input string what);
  foreach (stats_seen[index]) begin
    stats_snapshot_t got;
    stats_snapshot_t want;
    got = stats_seen[index];
    if (!stats_history.exists(got.number)) begin
      error($sformatf("%s: snapshot %0d read at the port, the reference has %0d snapshots", what,
                      got.number, pls_stats_read(PLS_STATS_SEQUENCE)));
      continue;
    end
    want = stats_history[got.number];
    stats_snapshots_checked++;
    for (int field = 0; field < STATS_FIELDS; field++) begin
      if (got.value[field] != want.value[field])
        error($sformatf("%s: snapshot %0d (closed by %s) %s reads %0d, reference %0d", what,
                        got.number, want.what, stats_field_name(field), got.value[field],
                        want.value[field]));
    end
  end
  stats_seen.delete();
endtask

// POLLER
// Firmware's consistent read: STATS_SEQUENCE, the fields, STATS_SEQUENCE again, kept only
// when the two sequence numbers agree.
task automatic stats_read_snapshot(output stats_snapshot_t snapshot, output bit consistent);
  bit [31:0] first;
  bit [31:0] last;
  stats_read(PLS_STATS_SEQUENCE, first);
  for (int field = 0; field < STATS_FIELDS; field++)
    stats_read(stats_field_address(field), snapshot.value[field]);
  stats_read(PLS_STATS_SEQUENCE, last);
  snapshot.number = int'(first);
  consistent = (first == last);
endtask

initial begin
  int last_sequence;
  last_sequence = -1;
  forever begin
    wait (stats_poll_on);
    stats_poll_busy = 1;
    while (stats_poll_on) begin
      stats_snapshot_t snapshot;
      bit consistent;
      stats_read_snapshot(snapshot, consistent);
      if (consistent && snapshot.number != last_sequence) begin
        stats_seen.push_back(snapshot);
        last_sequence = snapshot.number;
      end
    end
    stats_poll_busy = 0;
  end
end

task automatic stats_poll_stop();
  stats_poll_on = 0;
  while (stats_poll_busy) @(posedge clk);
endtask

// PAGES WITH A KNOWN WEIGHT
localparam int STATS_PAGE_RELEASE_FAIL = 100;  // a codeword without CRC plus a few flips

// One job on a fresh page. The weight the block must count is returned, -1 for none.
task automatic stats_submit(input int kind, input real noise, input int count,
                            output int weight);
  int tag;
  int die;
  int block;
  int page;
  longint key;
  wait_free_tag(tag);
  die = $urandom_range(`PLS_DIES - 1, 0);
  block = next_block++;
  page = $urandom_range(4095, 0);
  key = location_key(die, block, page, 0);
  if (kind == STATS_PAGE_RELEASE_FAIL) begin
    void'(make_page(die, block, page, 0, PAGE_NO_CRC, 0.0, 0, 0, 0));
    void'(pls_cw_flip_n(page_handle[key], count, 0, `PLS_COLS - 1));
  end else begin
    void'(make_page(die, block, page, 0, kind, noise, count, 0, `PLS_COLS - 1));
  end
  submit_on(tag, die, block, page, 0, FAULT_NONE, 0, 0);
  weight = (job_queue[$].expected.status != PLS_STATUS_OK) ? -1 :
           job_queue[$].expected.bypass ? 0 : job_queue[$].expected.flips;
endtask

// A job run alone, so that its count is the only one in flight.
task automatic stats_run_alone(input int kind, input int count, output int weight);
  bit idle;
  stats_submit(kind, 0.0, count, weight);
  wait_idle(50000, idle);
endtask

// A page of flips that the model corrects with exactly `count` corrected bits.
task automatic stats_run_weight(input int count);
  int weight;
  for (int attempt = 0; attempt < 4; attempt++) begin
    stats_run_alone((count == 0) ? PAGE_CLEAN : PAGE_FLIPS, count, weight);
    if (weight == count) return;
  end
  error($sformatf("no page with %0d corrected bits in four tries", count));
endtask

// Mixed traffic: clean, noisy, erased, unencodable, uncorrectable and release-check failures.
task automatic stats_traffic(input int count);
  int weight;
  for (int index = 0; index < count; index++) begin
    int pick;
    pick = $urandom_range(99, 0);
    if (pick < 35) stats_submit(PAGE_BER, 1.0e-3 * $urandom_range(4, 1), 0, weight);
    else if (pick < 65) stats_submit(PAGE_CLEAN, 0.0, 0, weight);
    else if (pick < 75) stats_submit(PAGE_FLIPS, 0.0, $urandom_range(60, 1), weight);
    else if (pick < 81)
      stats_submit(PAGE_ERASED, 0.0, $urandom_range(cfg_erased_threshold, 0), weight);
    else if (pick < 87) stats_submit(PAGE_NO_CRC, 0.0, 0, weight);
    else if (pick < 93) stats_submit(STATS_PAGE_RELEASE_FAIL, 0.0, $urandom_range(6, 2), weight);
    else stats_submit(PAGE_FLIPS, 0.0, 400, weight);
  end
endtask

// REBUILD JOB
// A stripe over the job's die and `members` other dies. The last member holds the parity,
// the XOR of the other codewords, with the rebuild start codeword added when their number is
// even, and the job's own page is written with 400 flips so that its read fails.
task automatic stats_rebuild_job(input int members);
  int dies[$];
  int handles[$];
  int block;
  int page;
  int mask;
  int parity;
  int own;
  int tag;
  int member_weights[$];
  bit idle;
  job_t job;
  while (dies.size() < members + 1) begin
    int die;
    die = $urandom_range(`PLS_DIES - 1, 0);
    if (!(die inside {dies})) dies.push_back(die);
  end
  block = next_block++;
  page = $urandom_range(4095, 0);
  mask = 0;
  foreach (dies[index]) mask |= 1 << dies[index];

  for (int index = 0; index < members; index++) begin
    handles.push_back(pls_cw_alloc());
    void'(pls_cw_random(handles[index], 1));
  end
  parity = pls_cw_alloc();
  if (members % 2 == 0) void'(pls_cw_rebuild_init(parity));
  else void'(pls_cw_zero(parity));
  foreach (handles[index]) void'(pls_cw_xor(parity, handles[index]));
  handles.push_back(parity);
  own = pls_cw_alloc();
  void'(pls_cw_copy(own, handles[0]));
  void'(pls_cw_flip_n(own, 400, 0, `PLS_COLS - 1));
  void'(pls_nand_program(dies[0], block, page, 0, own));
  for (int index = 1; index <= members; index++)
    void'(pls_nand_program(dies[index], block, page, 0, handles[index]));

  stats_poll_stop();
  enable_ladder(1'b0, 1'b1, mask);
  use_nand = 1;

  wait_free_tag(tag);
  job.tag = `PLS_TAG_W'(tag);
  job.die = `PLS_DIE_W'(dies[0]);
  job.block = `PLS_BLOCK_W'(block);
  job.page = `PLS_PAGE_W'(page);
  job.cw = 0;
  job.block_class = 0;
  job.duplicate = 0;
  job.expected = expect_policy(tag, dies[0], block, page, 0, 0);
  job.expected.location = location_key(dies[0], block, page, 0);
  job.expected.page_key = -1;
  for (int index = 0; index < pls_policy_read_count(); index++) begin
    int read_die, entry, kind, weight, outcome;
    void'(pls_policy_get_read(index, read_die, entry, kind, weight, outcome));
    if (read_die != dies[0] && pls_policy_get_read_flips(index) >= 0)
      member_weights.push_back(pls_policy_get_read_flips(index));
  end
  if (job.expected.status != PLS_STATUS_OK || job.expected.step != PLS_STEP_REBUILD)
    error($sformatf("stripe of %0d members: the model gives %s at step %0d, the test needs a rebuild",
                    members, status_name(job.expected.status), job.expected.step));
  else if (pls_cw_diff(job.expected.data_handle, handles[0]) != 0)
    error("stripe: the model rebuilt other data than the job's codeword");
  $display("INFO rebuild job tag %0d die %0d mask 0x%08h: member weights %p", tag, dies[0], mask,
           member_weights);
  tag_in_use[tag] = 1;
  job_queue.push_back(job);
  wait_idle(400000, idle);

  // members are counted in die order, each when it has been added to the accumulator
  foreach (member_weights[index])
    stats_count(member_weights[index], $sformatf("rebuild member %0d of tag %0d", index, tag));
  use_nand = 0;
  enable_ladder(1'b0, 1'b0, mask);
  foreach (handles[index]) pls_cw_free(handles[index]);
  pls_cw_free(own);
endtask

// TESTS
// Mixed traffic over several intervals, every snapshot that the poller reads against the
// reference, and every register at each quiet point. The default build adds rebuild jobs.
task automatic test_stats_mixed();
  bit [31:0] capability;
  bit with_rebuild;
  bit idle;
  axil_read(`PLS_REG_CAPABILITY, capability);
  with_rebuild = $test$plusargs("rebuild") && (capability & PLS_CAPABILITY_REBUILD_MASK) != 0;
  stats_feed_on = 1;
  if ($test$plusargs("rebuild") && !with_rebuild) error("+rebuild on a build without rebuild");
  data_ready_pct = 80;
  cpl_ready_pct = 80;
  pls_stats_reset();
  stats_history_reset();
  stats_check_registers("after reset");
  stats_control_write(32'h0000_0301);
  stats_check_registers("after the STATS_CONTROL write");

  for (int phase = 0; phase < 6; phase++) begin
    stats_poll_on = 1;
    stats_traffic(job_count);
    wait_idle(job_count * 20000, idle);
    stats_poll_stop();
    stats_check_registers($sformatf("after traffic phase %0d", phase));
    stats_check_seen($sformatf("traffic phase %0d", phase));
    if (with_rebuild && phase % 2 == 1) begin
      stats_rebuild_job(2 + phase / 2);
      stats_check_registers($sformatf("after the rebuild of phase %0d", phase));
    end
    if (phase == 3) begin
      // a new setting mid-run empties the running interval
      stats_control_write(32'h0000_0200);
      stats_check_registers("after the second STATS_CONTROL write");
    end
  end
  $display("INFO statistics: %0d codewords counted, %0d snapshots, %0d read at the port checked",
           stats_counted, pls_stats_read(PLS_STATS_SEQUENCE), stats_snapshots_checked);
  if (pls_stats_read(PLS_STATS_SEQUENCE) < 3)
    error("statistics: fewer than two interval boundaries were crossed");
  if (stats_snapshots_checked < 3) error("statistics: fewer than three snapshots read while running");
endtask

// Register space, INTERVAL_SHIFT 0 with BIN_SHIFT 0, a large BIN_SHIFT, reads swept across a
// snapshot update, a STATS_CONTROL write swept across a counted codeword, and reset.
task automatic test_stats_races();
  int each_bin_weights[9] = '{0, 1, 2, 3, 7, 14, 15, 16, 23};
  int wide_bin_weights[4] = '{0, 9, 31, 57};
  bit [31:0] value;
  bit idle;
  stats_feed_on = 1;
  pls_stats_reset();
  stats_history_reset();
  data_ready_pct = 100;
  cpl_ready_pct = 100;

  // register space
  stats_check_registers("after reset");
  axil_write(`PLS_AXIL_ADDR_W'(PLS_STATS_SEQUENCE), 32'h1234_5678);
  axil_write(`PLS_AXIL_ADDR_W'(PLS_STATS_COUNT), 32'h1);
  axil_write(12'h880, 32'hFFFF_FFFF);
  stats_check_registers("after writes to read-only and unlisted addresses");
  stats_control_write(32'hFFFF_FFFF);
  stats_read(PLS_STATS_CONTROL, value);
  if (value != 32'h0000_1F0F) error($sformatf("STATS_CONTROL written with ones reads 0x%08h", value));

  // INTERVAL_SHIFT 0 and BIN_SHIFT 0: one snapshot per codeword
  stats_control_write(32'h0000_0000);
  foreach (each_bin_weights[index]) begin
    stats_run_weight(each_bin_weights[index]);
    stats_check_registers($sformatf("INTERVAL_SHIFT 0, weight %0d", each_bin_weights[index]));
  end

  // BIN_SHIFT 15: every weight in bin 0
  stats_control_write(32'h0000_020F);
  foreach (wide_bin_weights[index]) stats_run_weight(wide_bin_weights[index]);
  stats_check_registers("BIN_SHIFT 15");

  stats_sweep_snapshot_read();
  stats_sweep_control_write(32'h0000_0202);

  // reset clears the snapshot, the running interval and the sequence number
  stats_control_write(32'h0000_0100);
  stats_run_weight(5);
  stats_run_weight(6);
  stats_run_weight(4);
  stats_check_registers("before reset");
  hold_reset(4);
  pls_stats_reset();
  stats_history_reset();
  read_after_reset("statistics reset", `PLS_REG_STATS_SEQUENCE, value);
  if (value != 0) error($sformatf("STATS_SEQUENCE reads %0d in the first normal cycle after reset", value));
  configure();
  stats_check_registers("after reset");
  stats_control_write(32'h0000_0100);
  stats_run_weight(3);
  stats_run_weight(8);
  stats_check_registers("after reset and two codewords");
  wait_idle(10000, idle);
endtask

// A read of STATS_SEQUENCE started 0 to 24 cycles after the last data beat of a codeword
// that closes an interval returns the old or the new snapshot, and flips from old to new
// once as the read moves later. Fields read under the sequence-number rule are consistent.
task automatic stats_sweep_snapshot_read();
  int boundary;
  bit seen_old;
  bit seen_new;
  stats_control_write(32'h0000_0002);
  boundary = -1;
  seen_old = 0;
  seen_new = 0;
  for (int delay = 0; delay <= 24; delay++) begin
    int tlasts;
    int weight;
    int old_sequence;
    bit [31:0] value;
    stats_snapshot_t snapshot;
    bit consistent;
    bit idle;
    old_sequence = pls_stats_read(PLS_STATS_SEQUENCE);
    tlasts = stats_tlasts;
    stats_submit(PAGE_FLIPS, 0.0, 1 + delay % 20, weight);
    if (weight < 0) begin
      wait_idle(20000, idle);
      continue;
    end
    while (stats_tlasts == tlasts) @(posedge clk);
    wait_cycles(delay);
    stats_read(PLS_STATS_SEQUENCE, value);
    if (int'(value) == old_sequence) begin
      seen_old = 1;
      if (seen_new)
        error($sformatf("snapshot read %0d cycles after the last beat returned the old sequence %0d after a shorter delay returned the new one",
                        delay, value));
    end else if (int'(value) == old_sequence + 1) begin
      if (!seen_new) boundary = delay;
      seen_new = 1;
    end else begin
      error($sformatf("STATS_SEQUENCE read %0d cycles after the last beat gave %0d, expected %0d or %0d",
                      delay, value, old_sequence, old_sequence + 1));
    end
    stats_read_snapshot(snapshot, consistent);
    if (consistent) stats_seen.push_back(snapshot);
    else error("two sequence reads differ with no traffic");
    wait_idle(20000, idle);
    stats_check_seen($sformatf("snapshot read %0d cycles after the last beat", delay));
  end
  $display("INFO snapshot read: the new snapshot is seen from %0d cycles after the last data beat",
           boundary);
  if (!seen_old || !seen_new)
    error("the read sweep did not meet a snapshot update, so the race was not exercised");
endtask

// STATS_CONTROL written while codeword B is counted. B lands in the new interval when the write
// takes effect before or in the cycle of its count, and in the emptied one after. The snapshot
// closed later tells which, and the outcome may change only once as the write moves later.
task automatic stats_sweep_control_write(input bit [31:0] setting);
  int weights[6] = '{5, 2, 11, 3, 6, 9};  // A, B, C, D, E, F
  int in_new_offsets[$];  // write offsets from B's last beat with B in the new interval
  int dropped_offsets[$];  // the same with B dropped
  int last_outcome;
  int in_new_count;
  int dropped_count;
  last_outcome = -1;
  in_new_count = 0;
  dropped_count = 0;
  for (int early = 6; early >= -18; early--) begin
    int weight;
    int tlasts;
    longint first_beat;
    longint effect;
    int offset;
    stats_snapshot_t in_new;
    stats_snapshot_t dropped;
    stats_snapshot_t got;
    bit consistent;
    bit idle;
    pls_stats_save();
    stats_control_write(setting);
    stats_run_weight(weights[0]);

    // B streams out at full rate, so its last beat is due 129 cycles after its first
    tlasts = stats_tlasts;
    stats_submit(PAGE_FLIPS, 0.0, weights[1], weight);
    if (weight != weights[1]) begin
      wait_idle(20000, idle);
      continue;
    end
    do @(posedge clk); while (!(data_tvalid && data_tready));
    first_beat = cycle;
    while (cycle < first_beat + 129 - early - 2) @(posedge clk);
    stats_write_timed(setting, effect);
    while (stats_tlasts == tlasts) @(posedge clk);
    offset = int'(effect - stats_tlast_cycle);
    wait_idle(20000, idle);
    for (int index = 2; index < 6; index++) stats_run_weight(weights[index]);
    stats_read_snapshot(got, consistent);

    // the two orders in the reference
    pls_stats_restore();
    pls_stats_control(int'(setting));
    void'(pls_stats_count(weights[0]));
    pls_stats_control(int'(setting));
    for (int index = 1; index < 6; index++) void'(pls_stats_count(weights[index]));
    in_new = stats_reference_snapshot();
    pls_stats_restore();
    pls_stats_control(int'(setting));
    void'(pls_stats_count(weights[0]));
    void'(pls_stats_count(weights[1]));
    pls_stats_control(int'(setting));
    for (int index = 2; index < 6; index++) void'(pls_stats_count(weights[index]));
    dropped = stats_reference_snapshot();

    if (stats_same(got, in_new)) begin
      in_new_count++;
      pls_stats_restore();
      pls_stats_control(int'(setting));
      void'(pls_stats_count(weights[0]));
      pls_stats_control(int'(setting));
      for (int index = 1; index < 6; index++) void'(pls_stats_count(weights[index]));
      in_new_offsets.push_back(offset);
      last_outcome = 0;
    end else if (stats_same(got, dropped)) begin
      dropped_count++;
      dropped_offsets.push_back(offset);
      last_outcome = 1;
    end else begin
      error($sformatf({"STATS_CONTROL write %0d cycles after the last beat of B: snapshot %0d ",
                       "has COUNT %0d SUM %0d MIN %0d MAX %0d, neither order gives it ",
                       "(B in the new interval: SUM %0d, B dropped: SUM %0d)"}, offset,
                      got.number, got.value[0], got.value[3], got.value[1], got.value[2],
                      in_new.value[3], dropped.value[3]));
      pls_stats_restore();
      pls_stats_control(int'(setting));
      void'(pls_stats_count(weights[0]));
      pls_stats_control(int'(setting));
      for (int index = 1; index < 6; index++) void'(pls_stats_count(weights[index]));
    end
    stats_history[pls_stats_read(PLS_STATS_SEQUENCE)] = stats_reference_snapshot();
    if (stats_derived_on) stats_check_registers($sformatf("STATS_CONTROL write %0d cycles after B", offset));
    if (trace)
      $display("TRACE write %0d cycles after the last beat of B: %s", offset,
               (last_outcome == 0) ? "B in the new interval" : "B dropped");
  end
  $display("INFO STATS_CONTROL sweep: B in the new interval %0d times, dropped %0d times",
           in_new_count, dropped_count);
  if (in_new_count == 0 || dropped_count == 0)
    error("the STATS_CONTROL sweep did not meet the count of B, so the race was not exercised");
  foreach (in_new_offsets[index]) begin
    foreach (dropped_offsets[later]) begin
      if (in_new_offsets[index] > dropped_offsets[later])
        error($sformatf({"STATS_CONTROL write %0d cycles after the last beat of B put B in the new ",
                         "interval, but a write %0d cycles after it dropped B"},
                        in_new_offsets[index], dropped_offsets[later]));
    end
  end
  if (in_new_offsets.size() > 0 && dropped_offsets.size() > 0) begin
    int latest;
    int earliest;
    latest = in_new_offsets[0];
    earliest = dropped_offsets[0];
    foreach (in_new_offsets[index])
      if (in_new_offsets[index] > latest) latest = in_new_offsets[index];
    foreach (dropped_offsets[index])
      if (dropped_offsets[index] < earliest) earliest = dropped_offsets[index];
    $display("INFO STATS_CONTROL sweep: B in the new interval up to %0d cycles, dropped from %0d",
             latest, earliest);
  end
endtask

// One STATS_CONTROL write with AW and W together. Returns the cycle in which it takes effect.
task automatic stats_write_timed(input bit [31:0] value, output longint effect);
  bit address_done;
  bit data_done;
  bit response_done;
  longint later;
  axil_awvalid <= 1'b1;
  axil_awaddr <= `PLS_AXIL_ADDR_W'(PLS_STATS_CONTROL);
  axil_wvalid <= 1'b1;
  axil_wdata <= value;
  axil_wstrb <= 4'hF;
  axil_bready <= 1'b1;
  address_done = 0;
  data_done = 0;
  response_done = 0;
  later = 0;
  for (int waited = 0; waited < 200 && !response_done; waited++) begin
    bit address_now;
    bit data_now;
    bit response_now;
    @(negedge clk);
    address_now = axil_awvalid && axil_awready;
    data_now = axil_wvalid && axil_wready;
    response_now = axil_bvalid && axil_bready;
    @(posedge clk);
    if (address_now || data_now) later = cycle;
    if (address_now) begin
      address_done = 1;
      axil_awvalid <= 1'b0;
    end
    if (data_now) begin
      data_done = 1;
      axil_wvalid <= 1'b0;
    end
    if (response_now) begin
      response_done = 1;
      axil_bready <= 1'b0;
    end
  end
  if (!response_done) error("timed STATS_CONTROL write not answered");
  effect = later + 1;
endtask

// FIRST-CYCLE READ
// AR is raised in the cycle in which the completion of the job is first presented, which is
// the first cycle in which the interface note lets the snapshot that its codeword closed be
// read. The task wakes on the completion port itself, so AR follows within that cycle.
// One register read whose AR is presented with the completion of `tag`. `late` counts the
// cycles that the AR handshake came after that first cycle.
task automatic stats_read_at_completion(input int tag, input int address,
                                        output bit [31:0] value, output int late);
  bit address_now;
  bit data_now;
  bit [1:0] response;
  int waited;
  value = '0;
  late = -1;
  forever begin
    @(cpl_valid or cpl_tag);
    if (!block_reset && cpl_valid && int'(cpl_tag) == tag) break;
  end
  if (trace)
    $display("TRACE %0d completion of tag %0d presented at %0t, AR of 0x%03h raised", cycle, tag,
             $time, address);
  axil_araddr <= `PLS_AXIL_ADDR_W'(address);
  axil_arvalid <= 1'b1;
  axil_rready <= 1'b1;
  @(negedge clk);

  // this falling edge lies in the first cycle of the completion
  late = 0;
  forever begin
    address_now = axil_arvalid && axil_arready;
    if (address_now || late > 1000) break;
    late++;
    @(negedge clk);
  end
  if (trace && address_now)
    $display("TRACE %0d AR handshake at the rising edge after %0t, cpl_valid %0b tag %0d", cycle,
             $time, cpl_valid, cpl_tag);
  @(posedge clk);
  axil_arvalid <= 1'b0;
  if (!address_now) begin
    error($sformatf("first-cycle read of 0x%03h not accepted", address));
    axil_rready <= 1'b0;
    return;
  end
  waited = 0;
  do begin
    @(negedge clk);
    data_now = axil_rvalid && axil_rready;
    value = axil_rdata;
    response = axil_rresp;
    @(posedge clk);
  end while (!data_now && ++waited < 1000);
  axil_rready <= 1'b0;
  if (!data_now) error($sformatf("no read data for the first-cycle read of 0x%03h", address));
  else if (response != 2'b00)
    error($sformatf("first-cycle read of 0x%03h response %0d", address, response));
endtask

function automatic string stats_register_name(input int address);
  case (address)
    PLS_STATS_SEQUENCE: return "STATS_SEQUENCE";
    PLS_STATS_COUNT: return "STATS_COUNT";
    PLS_STATS_SUM: return "STATS_SUM";
    PLS_STATS_MEAN: return "STATS_MEAN";
    PLS_STATS_RAW_BER: return "STATS_RAW_BER";
    default: return $sformatf("0x%03h", address);
  endcase
endfunction

// DERIVED FIGURES
// Fills the running interval to one codeword short of its end, then runs the closing
// codeword alone and reads one register in the first cycle of its completion. Returns 0
// when no closing codeword could be run.
task automatic stats_close_interval(input int address, input string what, output bit closed);
  int length;
  int tag;
  int weight;
  int late;
  bit idle;
  bit [31:0] value;
  int old_number;
  length = 1 << ((pls_stats_read(PLS_STATS_CONTROL) >> 8) & 'h1F);
  closed = 0;
  for (int round = 0; round < 8 && pls_stats_running_count() != length - 1; round++) begin
    int need;
    need = length - 1 - pls_stats_running_count();
    for (int index = 0; index < need; index++)
      stats_submit((index % 3 == 0) ? PAGE_CLEAN : PAGE_FLIPS, 0.0, $urandom_range(60, 1), weight);
    wait_idle(need * 20000 + 20000, idle);
  end
  if (pls_stats_running_count() != length - 1) begin
    error($sformatf("%s: running interval holds %0d codewords, %0d wanted", what,
                    pls_stats_running_count(), length - 1));
    return;
  end

  for (int attempt = 0; attempt < 4 && !closed; attempt++) begin
    old_number = pls_stats_read(PLS_STATS_SEQUENCE);
    stats_submit(PAGE_FLIPS, 0.0, $urandom_range(60, 1), weight);
    tag = int'(job_queue[$].tag);
    if (weight < 0) begin
      wait_idle(20000, idle);
      continue;
    end
    stats_read_at_completion(tag, address, value, late);
    wait_idle(20000, idle);
    if (pls_stats_read(PLS_STATS_SEQUENCE) != old_number + 1) begin
      error($sformatf("%s: tag %0d did not close an interval in the reference", what, tag));
      return;
    end
    closed = 1;
    if (late != 0)
      error($sformatf("%s: the read of %s was accepted %0d cycles after the completion of tag %0d was first presented",
                      what, stats_register_name(address), late, tag));
    if (value != 32'(pls_stats_read(address)))
      error($sformatf("%s: %s read with the completion of tag %0d gave 0x%08h, reference 0x%08h (sum %0d over %0d codewords)",
                      what, stats_register_name(address), tag, value, pls_stats_read(address),
                      pls_stats_read(PLS_STATS_SUM), pls_stats_read(PLS_STATS_COUNT)));
    $display("INFO %s: snapshot %0d, sum %0d over %0d, %s 0x%08h in the first cycle of tag %0d",
             what, pls_stats_read(PLS_STATS_SEQUENCE), pls_stats_read(PLS_STATS_SUM),
             pls_stats_read(PLS_STATS_COUNT), stats_register_name(address), value, tag);
  end
  if (!closed) error($sformatf("%s: no closing codeword was counted in four tries", what));
endtask

// STATS_MEAN and STATS_RAW_BER of every snapshot against the reference, with mixed traffic
// between snapshots and the register read in the first cycle in which each closing
// codeword's snapshot is readable. Also the ID register against the software header.
task automatic test_stats_derived();
  int reads[7] = '{PLS_STATS_MEAN, PLS_STATS_RAW_BER, PLS_STATS_SEQUENCE, PLS_STATS_MEAN,
                   PLS_STATS_RAW_BER, PLS_STATS_SUM, PLS_STATS_COUNT};
  bit [31:0] settings[3] = '{32'h0000_0302, 32'h0000_0000, 32'h0000_0401};
  int snapshots_per_setting[3] = '{3, 3, 2};
  bit [31:0] capability;
  bit [31:0] value;
  bit with_rebuild;
  bit closed;
  bit idle;
  int closes;
  axil_read(`PLS_REG_ID, value);
  if (value != pls_tb_header_id())
    error($sformatf("ID register reads 0x%08h, the register header gives 0x%08h", value,
                    pls_tb_header_id()));
  axil_read(`PLS_REG_CAPABILITY, capability);
  with_rebuild = $test$plusargs("rebuild") && (capability & PLS_CAPABILITY_REBUILD_MASK) != 0;
  if ($test$plusargs("rebuild") && !with_rebuild) error("+rebuild on a build without rebuild");

  stats_feed_on = 1;
  stats_derived_on = 1;
  data_ready_pct = 80;
  cpl_ready_pct = 80;
  pls_stats_set_z(Z);
  pls_stats_reset();
  stats_history_reset();
  stats_check_registers("after reset");

  closes = 0;
  foreach (settings[index]) begin
    stats_control_write(settings[index]);
    stats_check_registers($sformatf("after STATS_CONTROL 0x%08h", settings[index]));
    for (int snapshot = 0; snapshot < snapshots_per_setting[index]; snapshot++) begin
      string what;
      what = $sformatf("STATS_CONTROL 0x%08h, snapshot %0d", settings[index], snapshot);
      stats_poll_on = 1;
      stats_traffic(job_count);
      wait_idle(job_count * 20000, idle);
      stats_poll_stop();
      stats_check_seen(what);
      stats_check_registers($sformatf("%s, after traffic", what));
      stats_close_interval(reads[closes % 7], what, closed);
      closes += closed;
      stats_check_registers($sformatf("%s, closed", what));
    end
    if (with_rebuild && index == 0) begin
      stats_rebuild_job(2);
      stats_check_registers("after a rebuild of two members");
    end
  end
  $display("INFO statistics: %0d codewords counted, %0d snapshots, %0d closed with a first-cycle read",
           stats_counted, pls_stats_read(PLS_STATS_SEQUENCE), closes);
  if (closes < 8) error($sformatf("only %0d snapshots were closed with a first-cycle read", closes));
endtask

// A STATS_CONTROL write swept across the count of the codeword that closes an interval of
// two. The interface note puts a codeword counted in the cycle of the write into the interval
// that the write starts, so that interval does not close there.
task automatic test_stats_control_close();
  bit idle;
  stats_feed_on = 1;
  stats_derived_on = 1;
  data_ready_pct = 100;
  cpl_ready_pct = 100;
  pls_stats_set_z(Z);
  pls_stats_reset();
  stats_history_reset();
  stats_sweep_control_write(32'h0000_0102);
  stats_check_registers("after the sweep");
  wait_idle(10000, idle);
endtask
