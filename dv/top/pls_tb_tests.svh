// TEST SETTINGS
string test_name;
int    seed;
int    job_count;
real   ber;

task automatic default_settings();
  config_defaults();
  use_nand = 0;
  tr_min = 40;
  tr_max = 200;
  gap_max = 8;
  rd_ready_pct = 80;
  data_ready_pct = 100;
  cpl_ready_pct = 100;
  data_hold = 0;
  job_valid_pct = 70;
  measure_latency = 0;
endtask

// RESET
// The channel sequencer and buffer manager are reset with the block. rst_n is low for `cycles`
// cycles, and the task returns in the last of them.
task automatic hold_reset(input int cycles);
  @(negedge clk);
  hold_reset_now(cycles);
endtask

// The same from a falling edge, so that rst_n falls at the next rising edge.
task automatic hold_reset_now(input int cycles);
  reset_request = 1;
  repeat (cycles) @(negedge clk);
  begin
    bit sizes[2];
    sizes[0] = 0;
    sizes[1] = 0;
    foreach (job_fmt[tag]) sizes[job_fmt[tag]] = 1;
    if (sizes[0] && sizes[1]) fmt_cases[FMT_CASE_RESET_MIXED]++;
  end
  job_fmt.delete();
  jobs_by_fmt[0] = 0;
  jobs_by_fmt[1] = 0;
  foreach (expected[tag]) begin
    if (expected[tag].owned && expected[tag].data_handle >= 0)
      pls_cw_free(expected[tag].data_handle);
  end
  expected.delete();
  job_queue.delete();
  fault_plan.delete();
  fault_delay.delete();
  last_in_cycle.delete();
  reads_by_tag.delete();
  job_mode.delete();
  walk_entries.delete();
  ladder_reads.delete();
  bf_trail_seen.delete();
  fault_sense.delete();
  fault_sense_value.delete();
  fault_die.delete();
  fault_soft.delete();
  for (int tag = 0; tag < `PLS_TAGS; tag++) tag_in_use[tag] = 0;
  for (int die = 0; die < `PLS_DIES; die++) die_active[die] = 0;
  for (int index = 0; index < 2 * `PLS_DIES; index++) die_mode_active[index] = 0;
  reset_request = 0;
endtask

// RESET RELEASE
// The block is still in reset in the first cycle with rst_n high, so no port may take or offer
// a transfer there, whatever the neighbors present. The cycle after it is the first normal one.
int release_checks;  // first cycles with rst_n high checked from the tests
int release_offers;  // of them, with an input offered
int first_normal_accesses;  // register accesses presented in the first normal cycle
int normal_before;  // normal cycles before the current one, 0 in the first normal cycle

always @(posedge clk) normal_before <= block_reset ? 0 : normal_before + 1;

// Inputs offered in the latest first cycle with rst_n high and first normal cycle, sampled at
// the end of each.
bit release_register;
bit release_sense;
bit release_job;
bit release_write;
bit first_normal_sense;
bit first_normal_job;
bit first_normal_write;

always @(posedge clk) begin
  if (rst_n && block_reset) begin
    release_register = axil_arvalid && axil_awvalid && axil_wvalid;
    release_sense = sense_tvalid;
    release_job = job_valid;
    release_write = wr_in_tvalid;
  end
  if (!block_reset && normal_before == 0) begin
    first_normal_sense = sense_tvalid;
    first_normal_job = job_valid;
    first_normal_write = wr_in_tvalid;
  end
end

// Called at a falling edge of the first cycle with rst_n high.
task automatic check_release_cycle(input string what);
  string high;
  if (!(rst_n && block_reset)) begin
    error($sformatf("%s: not the first cycle with rst_n high (rst_n %0b, in reset %0b)", what,
                    rst_n, block_reset));
    return;
  end
  high = "";
  if (axil_awready) high = {high, " awready"};
  if (axil_wready) high = {high, " wready"};
  if (axil_arready) high = {high, " arready"};
  if (job_ready) high = {high, " job_ready"};
  if (sense_tready) high = {high, " sense_tready"};
  if (wr_in_tready) high = {high, " wr_tready"};
  if (axil_bvalid) high = {high, " bvalid"};
  if (axil_rvalid) high = {high, " rvalid"};
  if (cpl_valid) high = {high, " cpl_valid"};
  if (rd_valid) high = {high, " rd_valid"};
  if (data_tvalid) high = {high, " data_tvalid"};
  if (wr_out_tvalid) high = {high, " wr_out_tvalid"};
  if (irq) high = {high, " irq"};
  if (high != "") error($sformatf("%s: high in the first cycle with rst_n high:%s", what, high));
  release_checks++;
  if (axil_awvalid || axil_wvalid || axil_arvalid || job_valid || sense_tvalid || wr_in_tvalid)
    release_offers++;
endtask

// Called right after hold_reset. Returns at the start of the first normal cycle, so that what
// the caller drives next is presented there.
task automatic enter_first_normal_cycle(input string what);
  @(posedge clk);
  @(negedge clk);
  check_release_cycle(what);
  @(posedge clk);
endtask

// A register read, and a write when `write` is set, presented from the current cycle.
task automatic register_offer(input bit [`PLS_AXIL_ADDR_W-1:0] read_address, input bit write,
                              input bit [`PLS_AXIL_ADDR_W-1:0] write_address,
                              input bit [31:0] write_value);
  axil_arvalid <= 1'b1;
  axil_araddr <= read_address;
  axil_rready <= 1'b1;
  if (write) begin
    axil_awvalid <= 1'b1;
    axil_awaddr <= write_address;
    axil_wvalid <= 1'b1;
    axil_wdata <= write_value;
    axil_wstrb <= 4'hF;
    axil_bready <= 1'b1;
  end
endtask

// Runs the offered accesses to their OKAY responses, from the current cycle, which is the first
// normal cycle after a reset or, with `from_release`, the first cycle with rst_n high before it.
// That cycle is checked, and the access must still be presented in the first normal cycle,
// where it is counted.
task automatic register_finish(input string what, input bit write, input bit from_release,
                               output bit [31:0] read_value);
  bit read_done;
  bit write_done;
  int normal_at;
  read_done = 0;
  write_done = !write;
  read_value = '0;
  normal_at = from_release ? 1 : 0;
  for (int count = 0; count < 200 && !(read_done && write_done); count++) begin
    bit read_address_now;
    bit address_now;
    bit data_now;
    bit read_data_now;
    bit response_now;
    bit [31:0] value;
    bit [1:0] read_response;
    bit [1:0] write_response;
    @(negedge clk);
    if (count == 0 && from_release) check_release_cycle(what);
    if (count == normal_at) begin
      if (!(rst_n && !block_reset && normal_before == 0 && axil_arvalid &&
            (!write || (axil_awvalid && axil_wvalid))))
        error($sformatf({"%s: register access not presented in the first normal cycle ",
                         "(in reset %0b, normal cycles before %0d, arvalid %0b awvalid %0b ",
                         "wvalid %0b)"}, what, block_reset, normal_before, axil_arvalid,
                        axil_awvalid, axil_wvalid));
      else first_normal_accesses++;
    end
    read_address_now = axil_arvalid && axil_arready;
    address_now = axil_awvalid && axil_awready;
    data_now = axil_wvalid && axil_wready;
    read_data_now = axil_rvalid && axil_rready;
    response_now = axil_bvalid && axil_bready;
    value = axil_rdata;
    read_response = axil_rresp;
    write_response = axil_bresp;
    @(posedge clk);
    if (read_address_now) axil_arvalid <= 1'b0;
    if (address_now) axil_awvalid <= 1'b0;
    if (data_now) axil_wvalid <= 1'b0;
    if (read_data_now) begin
      read_done = 1;
      read_value = value;
      axil_rready <= 1'b0;
      if (read_response != 2'b00) error($sformatf("%s: read answered %0d", what, read_response));
    end
    if (response_now) begin
      write_done = 1;
      axil_bready <= 1'b0;
      if (write_response != 2'b00) error($sformatf("%s: write answered %0d", what, write_response));
    end
  end
  if (!(read_done && write_done)) error($sformatf("%s: register access lost", what));
endtask

// One register read presented in the first normal cycle after the reset that hold_reset ends.
task automatic read_after_reset(input string what, input bit [`PLS_AXIL_ADDR_W-1:0] address,
                                output bit [31:0] value);
  enter_first_normal_cycle(what);
  register_offer(address, 1'b0, '0, '0);
  register_finish(what, 1'b0, 1'b0, value);
endtask

// COMMON CHECKS
task automatic check_error_bits(input bit [31:0] want, input string what);
  bit [31:0] value;
  axil_read(`PLS_REG_ERROR, value);
  if ((value & PLS_ERR_ALL_MASK) != want)
    error($sformatf("%s: ERROR reads 0x%0h, expected 0x%0h", what, value, want));
  axil_write(`PLS_REG_ERROR, value);
endtask

task automatic check_stray_count(input int want, input string what);
  bit [31:0] value;
  axil_read(`PLS_REG_STRAY_COUNT, value);
  if (value != want) error($sformatf("%s: STRAY_COUNT reads %0d, expected %0d", what, value, want));
endtask

task automatic finish_test();
  bit [31:0] value;
  axil_read(`PLS_REG_ERROR, value);
  $display("INFO ERROR register 0x%0h at the end", value);
  $display("INFO completions: %0d OK, %0d ERASED, %0d UNCORRECTABLE, %0d READ_ERROR",
           status_count[0], status_count[1], status_count[2], status_count[3]);
  $display("INFO test %s seed %0d: %0d jobs accepted, %0d completed, %0d reads, %0d packets",
           test_name, seed, jobs_accepted, jobs_completed, reads_issued, packets_sent);
  $display("INFO BF: %0d engine requests, %0d fallbacks, %0d job results checked against the model",
           bf_requests_seen, bf_fallbacks_seen, bf_trail_checked);
  $display("INFO reads by format: %0d 4K, %0d 2K", reads_by_fmt[0], reads_by_fmt[1]);
  if (errors == 0) $display("PASS %s", test_name);
  else $display("FAIL %s: %0d errors", test_name, errors);
  $finish;
endtask

// TRAFFIC
// A mix of clean, noisy, erased and unencodable pages.
task automatic random_traffic(input int count, input real noise);
  int tag;
  for (int index = 0; index < count; index++) begin
    int pick;
    pick = $urandom_range(99, 0);
    if (pick < 40) submit_new(PAGE_BER, noise, 0, 0, 0, FAULT_NONE, tag);
    else if (pick < 80) submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
    else if (pick < 87) submit_new(PAGE_ERASED, 0.0, $urandom_range(cfg_erased_threshold, 0), 0,
                                   0, FAULT_NONE, tag);
    else if (pick < 94) submit_new(PAGE_NO_CRC, 0.0, 0, 0, 0, FAULT_NONE, tag);
    else submit_new(PAGE_FLIPS, 0.0, 400, 0, `PLS_COLS - 1, FAULT_NONE, tag);
  end
endtask

// TESTS
// Error-free latency, idle and with decoded packets streaming out.
task automatic test_bypass_latency();
  int tag;
  bit idle;
  int idle_max;
  measure_latency = 1;
  gap_max = 0;
  for (int index = 0; index < 16; index++) begin
    submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
    wait_idle(20000, idle);
  end
  idle_max = latency_max;
  $display("INFO bypass latency idle: %0d codewords, max %0d cycles", latency_count, idle_max);

  // Whether a bypass packet meets an open decoded packet depends on the random timing, so the
  // mix runs again, up to four times, until it does.
  latency_count = 0;
  bypass_preemptions = 0;
  for (int round = 0; round < 4 && bypass_preemptions == 0; round++) begin
    for (int index = 0; index < job_count; index++) begin
      if (index % 3 == 0) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
      else submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
    end
    wait_idle(400000, idle);
  end
  $display("INFO bypass latency streaming: %0d codewords, %0d started while a decoded packet was open",
           latency_count, bypass_preemptions);
  $display("METRIC bypass_latency_cycles %0d", latency_max);
  if (latency_max > 24) error($sformatf("error-free latency %0d cycles, limit 24", latency_max));
  if (bypass_preemptions == 0)
    error("no bypass packet met an open decoded packet, so the streaming case was not exercised");
endtask

// Bit-exact decode of a subset against the model.
task automatic test_decode();
  int tag;
  bit idle;
  for (int index = 0; index < job_count; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  wait_idle(job_count * 20000, idle);
endtask

// Erased pages around the threshold.
task automatic test_erased();
  int tag;
  bit idle;
  submit_new(PAGE_ERASED, 0.0, 0, 0, 0, FAULT_NONE, tag);
  submit_new(PAGE_ERASED, 0.0, cfg_erased_threshold, 0, 0, FAULT_NONE, tag);
  submit_new(PAGE_ERASED, 0.0, cfg_erased_threshold + 1, 0, 0, FAULT_NONE, tag);
  submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
  wait_idle(50000, idle);
endtask

// Zero syndrome with a failing CRC is not released.
task automatic test_crc_fail();
  int tag;
  bit idle;
  for (int index = 0; index < 4; index++) begin
    submit_new(PAGE_NO_CRC, 0.0, 0, 0, 0, FAULT_NONE, tag);
    submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
  end
  wait_idle(50000, idle);
endtask

// All errors in parity columns.
task automatic test_parity_errors();
  int tag;
  bit idle;
  int decoded;
  decoded = status_count[PLS_STATUS_OK];
  for (int count = 1; count <= 12; count++)
    submit_new(PAGE_FLIPS, 0.0, count * 3, `PLS_INFO_COLS, `PLS_COLS - 1, FAULT_NONE, tag);
  wait_idle(200000, idle);
  decoded = status_count[PLS_STATUS_OK] - decoded;
  $display("INFO %0d of 12 codewords with parity errors only decoded OK", decoded);
  if (decoded == 0) error("no codeword with errors in parity columns only was decoded");
endtask

// Syndrome weight exactly at the ceiling is decoded, one above is not.
task automatic test_ceiling();
  int tag;
  bit idle;
  int handle;
  int weight;
  handle = make_page(3, 700, 10, 1, PAGE_FLIPS, 0.0, 5, 0, `PLS_COLS - 1);
  weight = pls_cw_syndrome_weight(handle);
  $display("INFO ceiling page weight %0d", weight);

  set_syn_ceiling(weight);
  tag = 12;
  tag_in_use[tag] = 1;
  submit_on(tag, 3, 700, 10, 1, FAULT_NONE, 0, 1);
  wait_idle(50000, idle);
  if (last_status[12] != PLS_STATUS_OK) error("weight at the ceiling was not decoded");

  set_syn_ceiling(weight - 1);
  tag = 13;
  tag_in_use[tag] = 1;
  submit_on(tag, 3, 700, 10, 1, FAULT_NONE, 0, 0);
  wait_idle(50000, idle);
  if (last_status[13] != PLS_STATUS_UNCORRECTABLE) error("weight above the ceiling was decoded");
  set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
endtask

// A descriptor whose tag is active is consumed, flagged and not completed.
task automatic test_duplicate_tag();
  int tag;
  bit idle;
  bit [31:0] value;
  int completions;
  tr_min = 3000;
  tr_max = 3000;
  axil_write(`PLS_REG_IRQ_ENABLE, 32'd1 << `PLS_ERR_DUP_TAG);
  submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
  submit_duplicate(tag);
  wait_cycles(200);
  @(negedge clk);
  if (irq !== 1'b1) error("no interrupt for the duplicate tag");
  if (duplicates_sent != 1) error("duplicate descriptor not consumed");
  axil_read(`PLS_REG_DUP_TAG, value);
  if ((value & PLS_DUP_TAG_MASK) != tag) error($sformatf("DUP_TAG reads %0d, expected %0d", value, tag));
  check_error_bits(32'd1 << `PLS_ERR_DUP_TAG, "duplicate tag");
  completions = jobs_completed;
  wait_idle(50000, idle);
  if (jobs_completed != completions + 1) error("duplicate tag changed the number of completions");
  wait_cycles(2000);
  if (jobs_completed != completions + 1) error("a completion for the duplicate descriptor");
  check_error_bits(0, "after clearing");
  @(negedge clk);
  if (irq !== 1'b0) error("interrupt still raised after ERROR was cleared");
endtask

// Stray, short, long, misnumbered and duplicated packets.
task automatic test_malformed();
  int tag;
  bit idle;
  int strays;
  strays = 0;
  for (int round = 0; round < 3; round++) begin
    submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_SHORT, tag);
    submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
    submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_LONG, tag);
    submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
    submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_SENSE, tag);
    submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_DUPLICATE, tag);
    strays++;
    wait_idle(100000, idle);
    // a packet for a tag with no active job
    stray_queue.push_back({3'd0, 2'd1, 6'(round + 40)});
    stray_length.push_back(`PLS_COLS);
    stray_queue.push_back({3'd0, 2'd0, 6'(round + 50)});
    stray_length.push_back(7);
    strays += 2;
    wait_cycles(600);
  end
  while (!channel_idle) @(posedge clk);
  wait_cycles(100);
  check_stray_count(strays, "malformed packets");
  check_error_bits(32'd1 << `PLS_ERR_STRAY, "malformed packets");
endtask

// A timeout, tag reuse and a late packet of the abandoned read, then the time bound.
task automatic test_timeout();
  int tag;
  bit idle;
  longint issued;
  int timeout;
  timeout = 4000;
  set_read_timeout(timeout);
  tr_min = 100;
  tr_max = 100;

  // late packet of the first job arrives while the second job's read is outstanding
  tag = 9;
  void'(make_page(4, 900, 1, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  void'(make_page(4, 901, 1, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  tag_in_use[tag] = 1;
  submit_on(tag, 4, 900, 1, 0, FAULT_LATE, 5000, 1);
  wait_idle(20000, idle);
  tag_in_use[tag] = 1;
  submit_on(tag, 4, 901, 1, 0, FAULT_SLOW, 2500, 0);
  wait_idle(20000, idle);
  wait_cycles(3000);
  check_stray_count(1, "late packet of an abandoned read");
  check_error_bits(32'd1 << `PLS_ERR_STRAY, "late packet");

  // a lost packet ends the job within the bound
  tag = 10;
  void'(make_page(5, 902, 1, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  tag_in_use[tag] = 1;
  issued = cycle;
  submit_on(tag, 5, 902, 1, 0, FAULT_LOST, 0, 0);
  wait_idle(20000, idle);
  begin
    longint took;
    took = last_cpl_cycle[10] - read_log[read_log.size() - 1].issued;
    $display("INFO lost packet completed %0d cycles after its read request, READ_TIMEOUT %0d",
             took, timeout);
    if (took < longint'(timeout) || took > longint'(timeout) + 64)
      error($sformatf("lost packet completed after %0d cycles, READ_TIMEOUT %0d", took, timeout));
  end

  // the freed tag runs normally
  for (int index = 0; index < 8; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  wait_idle(100000, idle);
endtask

// A late packet of an abandoned read arrives after the tag's generations have wrapped.
task automatic test_late_wrap();
  int tag;
  bit idle;
  set_read_timeout(2000);
  tr_min = 100;
  tr_max = 100;
  tag = 17;
  void'(make_page(8, 1100, 5, 2, PAGE_CLEAN, 0.0, 0, 0, 0));
  tag_in_use[tag] = 1;
  submit_on(tag, 8, 1100, 5, 2, FAULT_LATE, 12000, 1);
  wait_idle(20000, idle);
  for (int index = 0; index < 8; index++) begin
    void'(make_page(8, 1101 + index, 5, 2, (index % 2 == 1) ? PAGE_BER : PAGE_CLEAN, ber, 0, 0, 0));
    tag_in_use[tag] = 1;
    submit_on(tag, 8, 1101 + index, 5, 2, FAULT_SLOW, 1500, 0);
    wait_idle(20000, idle);
  end
  wait_cycles(2000);
  if (due_by_rid.exists(int'(read_log[0].rid)) && due_by_rid[int'(read_log[0].rid)] != 0)
    error("the late packet was never sent");
  check_stray_count(1, "late packet after the generations wrapped");
endtask

// A repeated packet of a read that completed normally arrives while the tag's read
// with the same generation is outstanding. Only abandoned reads hold their ID back, so
// this checks that the block still does not release the repeated data as the new page.
task automatic test_duplicate_wrap();
  int tag;
  bit idle;
  tr_min = 100;
  tr_max = 100;
  tag = 21;
  void'(make_page(12, 1300, 7, 1, PAGE_CLEAN, 0.0, 0, 0, 0));
  tag_in_use[tag] = 1;
  submit_on(tag, 12, 1300, 7, 1, FAULT_DUPLICATE, 6500, 1);
  wait_idle(20000, idle);
  for (int index = 0; index < 5; index++) begin
    void'(make_page(12, 1301 + index, 7, 1, PAGE_CLEAN, 0.0, 0, 0, 0));
    tag_in_use[tag] = 1;
    submit_on(tag, 12, 1301 + index, 7, 1, FAULT_SLOW, 1500, 0);
    wait_idle(20000, idle);
  end
  wait_cycles(2000);
endtask

// Back-pressure from data-out longer than the timeout must not time a read out. The
// timeout is set above the time that every packet needs on a free port, since a read
// waiting behind other packets is counted while they flow.
task automatic test_timeout_backpressure();
  int tag;
  bit idle;
  longint stalled;
  set_read_timeout(8000);
  tr_min = 20;
  tr_max = 60;
  gap_max = 2;
  data_hold = 1;
  for (int index = 0; index < 40; index++) begin
    if (index % 4 == 0) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
    else submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
  end
  stalled = 0;
  for (int wait_index = 0; wait_index < 30000; wait_index++) begin
    @(posedge clk);
    if (sense_tvalid && !sense_tready) stalled++;
  end
  $display("INFO sense port held not ready for %0d cycles with data-out stopped", stalled);
  if (stalled < 2 * cfg_read_timeout) error("the block never held the sense port for longer than READ_TIMEOUT");
  data_hold = 0;
  wait_idle(200000, idle);
  foreach (last_status[tag_index])
    if (last_status[tag_index] == PLS_STATUS_READ_ERROR)
      error($sformatf("tag %0d timed out under the block's own back-pressure", tag_index));
endtask

// READ_TIMEOUT = 0 must not end a read at once. The bound itself (2^32 - 1 counted
// cycles) is too long to reach in simulation.
task automatic test_timeout_zero();
  bit [31:0] value;
  int tag;
  bit idle;
  int active;
  set_read_timeout(0);
  axil_read(`PLS_REG_READ_TIMEOUT, value);
  if (value != 0) error($sformatf("READ_TIMEOUT written as 0 reads 0x%0h", value));
  tag = 20;
  void'(make_page(6, 950, 2, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  tag_in_use[tag] = 1;
  submit_on(tag, 6, 950, 2, 0, FAULT_LOST, 0, 0);
  for (int index = 0; index < 20; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  wait_cycles(60000);
  if (expected.size() != 1 || !expected.exists(20))
    error($sformatf("%0d jobs active after 60000 cycles, expected only the lost read", expected.size()));
  read_active_jobs(active);
  if (active != 1) error($sformatf("STATUS shows %0d active jobs, expected 1", active));
  $display("INFO READ_TIMEOUT 0: lost read still waiting after 60000 cycles, completion at the bound not checked");
  // The job is ended by reset so that the test can close.
  hold_reset(4);
  read_after_reset("reset of the waiting job", `PLS_REG_STATUS, value);
  if ((value & PLS_STATUS_ACTIVE_JOBS_MASK) != 0)
    error($sformatf("STATUS reads %0d active jobs after reset", value & PLS_STATUS_ACTIVE_JOBS_MASK));
  configure();
endtask

// Read IDs run out after four abandoned reads on one tag, and ID_RETIRE frees them.
task automatic test_id_exhaustion();
  int tag;
  bit idle;
  int reads_before;
  set_read_timeout(800);
  tag = 3;
  for (int attempt = 0; attempt < 5; attempt++) begin
    void'(make_page(7, 1000 + attempt, 0, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
    tag_in_use[tag] = 1;
    reads_before = reads_issued;
    submit_on(tag, 7, 1000 + attempt, 0, 0, FAULT_LOST, 0, 0);
    // no read ID is left for the fifth job, so it reads nothing
    if (attempt == 4) job_queue[job_queue.size() - 1].expected.check_reads = 0;
    wait_idle(20000, idle);
    $display("INFO attempt %0d on tag %0d: %0d reads issued, status %s", attempt, tag,
             reads_issued - reads_before, status_name(last_status[tag]));
    if (attempt < 4 && reads_issued != reads_before + 1)
      error($sformatf("attempt %0d issued %0d reads", attempt, reads_issued - reads_before));
    if (attempt == 4 && reads_issued != reads_before)
      error("a read was issued with every read ID of the tag abandoned");
  end
  fault_plan.delete(tag);
  check_error_bits(32'd1 << `PLS_ERR_NO_READ_ID, "read IDs exhausted");

  // firmware has confirmed that no packet of the lost reads remains
  for (int generation = 0; generation < 4; generation++) due_by_rid.delete(generation * 64 + tag);
  axil_write(`PLS_REG_ID_RETIRE, tag);
  void'(make_page(7, 1010, 0, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  tag_in_use[tag] = 1;
  reads_before = reads_issued;
  submit_on(tag, 7, 1010, 0, 0, FAULT_NONE, 0, 0);
  wait_idle(20000, idle);
  if (reads_issued != reads_before + 1) error("no read after ID_RETIRE");
endtask

// Eight channels contend with every slot taken.
task automatic test_slots_contend();
  int tag;
  bit idle;
  tr_min = 10;
  tr_max = 40;
  gap_max = 0;
  job_valid_pct = 100;
  for (int index = 0; index < job_count; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  for (int wait_index = 0; wait_index < 3000; wait_index++) begin
    @(posedge clk);
    if (sense_tvalid && !sense_tready) slot_full_cycles++;
  end
  wait_idle(job_count * 20000, idle);
  $display("INFO sense port held not ready %0d of the first 3000 cycles", slot_full_cycles);
  if (slot_full_cycles == 0) error("the codeword buffer never filled");
endtask

// 64 active jobs.
task automatic test_job_table_full();
  int tag;
  bit idle;
  int active;
  int most;
  tr_min = 4000;
  tr_max = 6000;
  job_valid_pct = 100;
  for (int index = 0; index < `PLS_TAGS; index++) submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
  most = 0;
  for (int poll = 0; poll < 40 && most < `PLS_TAGS; poll++) begin
    read_active_jobs(active);
    if (active > most) most = active;
    wait_cycles(20);
  end
  $display("INFO at most %0d active jobs seen in STATUS", most);
  if (most != `PLS_TAGS) error($sformatf("job table reached %0d, expected 64", most));
  tr_min = 40;
  tr_max = 200;
  wait_idle(200000, idle);
  for (int index = 0; index < job_count; index++) submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
  wait_idle(200000, idle);
endtask

// Random traffic with back-pressure on data-out and completions.
task automatic test_backpressure();
  bit idle;
  data_ready_pct = 30;
  cpl_ready_pct = 20;
  rd_ready_pct = 40;
  random_traffic(job_count, ber);
  wait_idle(job_count * 20000, idle);
  $display("INFO cycles stalled: sense in %0d, data out %0d, completions %0d",
           u_port_checker.sense_stalls, u_port_checker.data_stalls, u_port_checker.cpl_stalls);
  if (u_port_checker.sense_stalls == 0 || u_port_checker.data_stalls == 0 ||
      u_port_checker.cpl_stalls == 0)
    error("a stream port was never stalled");
endtask

// Bypass packets preempt decoded ones, which still finish under back-pressure.
task automatic test_output_packets();
  int tag;
  bit idle;
  data_ready_pct = 50;
  tr_min = 10;
  tr_max = 30;
  gap_max = 0;
  job_valid_pct = 100;
  // Whether a bypass packet meets an open decoded packet depends on the random timing, so the
  // mix runs again, up to four times, until it does.
  for (int round = 0; round < 4 && bypass_preemptions == 0; round++) begin
    for (int index = 0; index < job_count; index++) begin
      if (index % 4 == 0) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
      else submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
    end
    wait_idle(job_count * 20000, idle);
  end
  $display("INFO %0d bypass packets started inside a decoded packet, at most %0d packets open",
           bypass_preemptions, most_open_packets);
  $display("INFO longest decoded packet took %0d cycles", decoded_packet_longest);
  if (bypass_preemptions == 0) error("no bypass packet preempted a decoded packet");
  if (decoded_packet_longest > 4000)
    error($sformatf("a decoded packet stayed open for %0d cycles", decoded_packet_longest));
endtask

// Reset with cores busy, then an access on every port in the first normal cycle after it. The
// stray packet and the descriptor are offered from the first cycle with rst_n high, where the
// block is still in reset, and the descriptor waits for the enable that firmware writes later.
task automatic test_reset();
  int tag;
  bit idle;
  bit [31:0] value;
  int completed;
  int accepted_before_reset;
  int offers_before;
  job_valid_pct = 100;
  tr_min = 10;
  tr_max = 40;
  for (int index = 0; index < 40; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  completed = jobs_completed;
  while (jobs_completed < completed + 6) @(posedge clk);
  $display("INFO reset with %0d jobs active", expected.size());

  hold_reset(8);
  accepted_before_reset = jobs_accepted;
  offers_before = release_offers;
  stray_queue.push_back({3'd0, 2'd0, 6'd33});
  stray_length.push_back(`PLS_COLS);
  void'(make_page(9, 1200, 0, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  tag_in_use[33] = 1;
  submit_on(33, 9, 1200, 0, 0, FAULT_NONE, 0, 0);
  rd_ready_pct = 100;
  data_ready_pct = 100;
  cpl_ready_pct = 100;
  enter_first_normal_cycle("reset");
  if (release_offers != offers_before + 1)
    error("no descriptor or sense packet offered in the first cycle with rst_n high");
  register_offer(`PLS_REG_ID, 1'b1, `PLS_REG_IRQ_ENABLE, 32'h5);
  register_finish("access after reset", 1'b1, 1'b0, value);
  if (value != `PLS_ID_VALUE) error($sformatf("first read after reset gave 0x%08h", value));
  axil_read(`PLS_REG_IRQ_ENABLE, value);
  if (value != 32'h5) error($sformatf("IRQ_ENABLE written in the first normal cycle reads 0x%0h", value));
  axil_write(`PLS_REG_IRQ_ENABLE, 32'h0);
  wait_cycles(400);
  check_stray_count(1, "packet offered at the reset release");
  if (jobs_accepted != accepted_before_reset)
    error("a descriptor was accepted before firmware set CONTROL.ENABLE");
  configure();
  wait_idle(50000, idle);
  for (int index = 0; index < 30; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  random_traffic(20, ber);
  wait_idle(400000, idle);
endtask

// Four cores on hard reads at raw BER 1e-3, output not back-pressured.
task automatic test_throughput();
  longint started;
  int tag;
  bit idle;
  real seconds;
  real gbps;
  tr_min = 20;
  tr_max = 60;
  gap_max = 0;
  rd_ready_pct = 100;
  job_valid_pct = 100;
  first_in_cycle = -1;
  started = cycle;
  for (int index = 0; index < job_count; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  wait_idle(job_count * 5000, idle);
  $display("INFO %0d cycles from the first descriptor to the last completion", cycle - started);
  seconds = real'(last_out_cycle - first_in_cycle) / 450.0e6;
  gbps = real'(packets_out) * 4096.0 / seconds / 1.0e9;
  $display("INFO %0d codewords out in %0d cycles, first sense beat to last data beat", packets_out,
           last_out_cycle - first_in_cycle);
  $display("METRIC throughput_gbps %0.3f", gbps);
  if (gbps >= 6.0) $display("PASS throughput %0.3f GB/s, target 6", gbps);
  else $display("FAIL throughput %0.3f GB/s, target 6", gbps);
endtask

// The model's own TLC channel and escalation ladder give the expected values.
task automatic test_nand();
  int tag;
  bit idle;
  use_nand = 1;
  for (int index = 0; index < job_count; index++) begin
    int die;
    int block;
    int page;
    wait_free_tag(tag);
    die = $urandom_range(`PLS_DIES - 1, 0);
    block = next_block++;
    page = $urandom_range(4095, 0);
    void'(make_page(die, block, page, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
    if (index % 2 == 1) void'(pls_nand_set_retention(die, block, $urandom_range(12, 0)));
    submit_on(tag, die, block, page, 0, FAULT_NONE, 0, 0);
  end
  wait_idle(job_count * 20000, idle);
endtask

// READ-ID HELPERS
// Generation of the read most recently issued for a tag, -1 when none since `from`.
function automatic int last_generation(input int tag, input int from);
  int generation;
  generation = -1;
  for (int index = from; index < read_log.size(); index++)
    if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) == tag)
      generation = int'(read_log[index].rid[`PLS_RID_W-1:`PLS_TAG_W]);
  return generation;
endfunction

// One job on a new page of a given tag, waited for, and its read's generation checked.
task automatic run_on_tag(input int tag, input int die, input int kind, input int fault,
                          input int delay, input int want_generation, input string what);
  bit idle;
  int reads_before;
  int generation;
  void'(make_page(die, next_block, 1, 0, kind, ber, 4, 0, `PLS_COLS - 1));
  tag_in_use[tag] = 1;
  reads_before = read_log.size();
  submit_on(tag, die, next_block, 1, 0, fault, delay, 0);
  next_block++;
  wait_idle(40000, idle);
  generation = last_generation(tag, reads_before);
  $display("INFO %s: tag %0d read generation %0d, status %s", what, tag, generation,
           status_name(last_status[tag]));
  if (want_generation >= 0 && generation != want_generation)
    error($sformatf("%s: tag %0d read generation %0d, expected %0d", what, tag, generation,
                    want_generation));
endtask

// HANDSHAKES IN RESET
// No port may take or offer a transfer while the block is in reset. The first cycle of rst_n
// low is still a normal cycle, and its handshakes are counted.
int reset_first_cycle_handshakes;

always @(posedge clk) begin
  bit any_handshake;
  any_handshake = (axil_awvalid && axil_awready) || (axil_wvalid && axil_wready) ||
                  (axil_bvalid && axil_bready) || (axil_arvalid && axil_arready) ||
                  (axil_rvalid && axil_rready) || (job_valid && job_ready) ||
                  (cpl_valid && cpl_ready) || (rd_valid && rd_ready) ||
                  (sense_tvalid && sense_tready) || (data_tvalid && data_tready);
  if (clocked && block_reset && any_handshake)
    error("a port completed a handshake while the block was in reset");
  if (!rst_n && !block_reset && any_handshake) reset_first_cycle_handshakes++;
end

// READ TIMER WATCH
// The timer of the watched tag's read is counted at the ports: it starts at the request
// handshake and counts cycles with the sense port ready or idle. A first beat presented from
// TIMER_MARGIN counts before READ_TIMEOUT to TIMER_WINDOW counts after it may go either way.
// The margin before covers the cycle on which the two ends start counting.
localparam int TIMER_MARGIN = 4;
localparam int TIMER_WINDOW = 16;  // the specification's detection window
bit     timer_watch;
int     timer_tag;
bit     timer_running;
int     timer_count;
int     timer_present;  // count when the read's first beat was presented, -1 before
bit [`PLS_RID_W-1:0] timer_rid;
bit     sense_in_packet;

always @(posedge clk) begin
  if (block_reset) begin
    timer_running = 0;
    sense_in_packet = 0;
  end else begin
    if (timer_watch && rd_valid && rd_ready && int'(rd_id[`PLS_TAG_W-1:0]) == timer_tag) begin
      timer_running = 1;
      timer_count = 0;
      timer_present = -1;
      timer_rid = rd_id;
    end else if (timer_running && cpl_valid && cpl_ready && int'(cpl_tag) == timer_tag) begin
      // the watched job has ended, so a later job of the tag is not touched
      timer_running = 0;
    end else if (timer_running) begin
      if (sense_tvalid && !sense_in_packet && sense_tuser[`PLS_RID_W-1:0] == timer_rid &&
          timer_present < 0)
        timer_present = timer_count;
      if (sense_tvalid && sense_tready && !sense_in_packet &&
          sense_tuser[`PLS_RID_W-1:0] == timer_rid) begin
        timer_running = 0;
      end else if (timer_present < 0) begin
        if (sense_tready || !sense_tvalid) timer_count++;
        if (expected.exists(timer_tag) && timer_count == cfg_read_timeout - TIMER_MARGIN)
          expected[timer_tag].alt_read_error = 1;
        if (expected.exists(timer_tag) && timer_count == cfg_read_timeout + TIMER_WINDOW) begin
          expected[timer_tag].status = PLS_STATUS_READ_ERROR;
          expected[timer_tag].check_bf = 0;
          expected[timer_tag].data_handle = -1;
          expected[timer_tag].bypass = 0;
          expected[timer_tag].check_details = 0;
        end
      end
    end
    if (sense_tvalid && sense_tready) sense_in_packet = !sense_tlast;
  end
end

// MODEL-CHECKING COUNTEREXAMPLES
// A late packet of an abandoned read waits while the sense port is held, and firmware
// writes ID_RETIRE only once the channel sequencer has seen that packet's TLAST
// handshake. The specification forbids the retire while the packet still waits, so the
// test runs the permitted order and checks that no later read takes the late data.
task automatic test_id_retire_presented();
  int tag;
  int die;
  int other;
  bit idle;
  bit [`PLS_RID_W-1:0] lost_rid;
  bit [`PLS_RID_W-1:0] late_rid;
  int held;
  int first_beat_waits;
  longint tlast_cycle;
  longint retire_cycle;
  tag = 26;
  die = 10;
  set_read_timeout(1500);
  tr_min = 100;
  tr_max = 100;
  gap_max = 0;
  rd_ready_pct = 100;

  // generation 0 lost, generation 1 late
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_LOST, 0, 0, "lost packet");
  lost_rid = read_log[read_log.size() - 1].rid;
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_LATE, 1000000, 1, "late packet held back");
  late_rid = read_log[read_log.size() - 1].rid;
  // reads queued behind the held port count while the queue drains
  set_read_timeout(100000);

  // hold the sense port: data out stopped fills every slot, and a hard packet waits
  data_hold = 1;
  job_valid_pct = 100;
  for (int index = 0; index < 10; index++) begin
    do wait_free_tag(other); while (other == tag);
    void'(make_page(index % 8, 1500 + index, 2, 1, PAGE_CLEAN, 0.0, 0, 0, 0));
    tag_in_use[other] = 1;
    submit_on(other, index % 8, 1500 + index, 2, 1, FAULT_NONE, 0, 0);
  end
  held = 0;
  for (int waited = 0; waited < 30000 && held < 100; waited++) begin
    @(posedge clk);
    held = (sense_tvalid && !sense_tready) ? held + 1 : 0;
  end
  if (held < 100) error("the sense port was never held not ready");
  u_channel.bring_forward(late_rid);
  wait_cycles(300);
  $display("INFO sense port held for %0d cycles with the late packet of read ID %0d waiting", held,
           late_rid);
  if (!due_by_rid.exists(int'(late_rid)) || due_by_rid[int'(late_rid)] != 1)
    error("the late packet was sent while the sense port was held");

  // firmware retires only after the late packet's TLAST handshake
  data_hold = 0;
  first_beat_waits = 0;
  tlast_cycle = -1;
  while (tlast_cycle < 0) begin
    @(negedge clk);
    if (sense_tvalid && !sense_tready && sense_tuser[`PLS_RID_W-1:0] == late_rid)
      first_beat_waits++;
    if (sense_tvalid && sense_tready && sense_tlast && sense_tuser[`PLS_RID_W-1:0] == late_rid)
      tlast_cycle = cycle;
    if (cycle > 2000000) break;
  end
  $display("INFO late packet first beat waited %0d cycles with TREADY low, TLAST at %0d",
           first_beat_waits, tlast_cycle);
  if (first_beat_waits == 0) error("the late packet's first beat never waited with TREADY low");
  // the sequencer confirms no packet of the lost read remains either
  due_by_rid.delete(int'(lost_rid));
  axil_write(`PLS_REG_ID_RETIRE, tag);
  retire_cycle = cycle;
  $display("INFO ID_RETIRE written %0d cycles after the late TLAST", retire_cycle - tlast_cycle);
  wait_idle(100000, idle);
  check_stray_count(1, "late packet of an abandoned read");
  check_error_bits(32'd1 << `PLS_ERR_STRAY, "late packet");

  // generations after the retire: 2 and 3, then 0 freed by the retire, then 1 freed by
  // the late packet; a retire with a read outstanding leaves that read alone
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_NONE, 0, 2, "after retire");
  run_on_tag(tag, die, PAGE_FLIPS, FAULT_NONE, 0, 3, "after retire");
  fork
    run_on_tag(tag, die, PAGE_CLEAN, FAULT_SLOW, 600, 0, "retire with the read outstanding");
    begin
      wait (reads_by_tag.exists(tag) && reads_by_tag[tag] == 1);
      wait_cycles(50);
      axil_write(`PLS_REG_ID_RETIRE, tag);
    end
  join
  run_on_tag(tag, die, PAGE_FLIPS, FAULT_NONE, 0, 1, "after retire");
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_NONE, 0, 2, "after retire");
  // STRAY_COUNT clears only on a write, so the late packet is still the only one
  wait_cycles(500);
  check_stray_count(1, "after the late packet");
  check_error_bits(0, "after the late packet");
endtask

// A packet with the wrong sense index fails its hard read and is not one of its packets
// due, so the read's generation is held until its real packet arrives or ID_RETIRE.
task automatic test_sense_index_fail();
  int tag;
  int die;
  bit idle;
  set_read_timeout(30000);
  tr_min = 100;
  tr_max = 100;
  rd_ready_pct = 100;

  // no real packet follows: generation 0 is held until ID_RETIRE
  tag = 29;
  die = 11;
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_SENSE, 0, 0, "wrong sense index");
  if (last_status[tag] != PLS_STATUS_READ_ERROR) error("wrong sense index did not end READ_ERROR");
  check_stray_count(0, "wrong sense index");
  check_error_bits(0, "wrong sense index");
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_NONE, 0, 1, "after the failed read");
  run_on_tag(tag, die, PAGE_FLIPS, FAULT_NONE, 0, 2, "after the failed read");
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_NONE, 0, 3, "after the failed read");
  run_on_tag(tag, die, PAGE_FLIPS, FAULT_NONE, 0, 1, "generation 0 still held");
  axil_write(`PLS_REG_ID_RETIRE, tag);
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_NONE, 0, 2, "after ID_RETIRE");
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_NONE, 0, 3, "after ID_RETIRE");
  run_on_tag(tag, die, PAGE_FLIPS, FAULT_NONE, 0, 0, "after ID_RETIRE");

  // the real packet arrives late while later reads of the tag are outstanding
  tag = 30;
  die = 12;
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_SENSE_LATE, 2500, 0,
             "wrong sense index, real packet late");
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_SLOW, 1200, 1, "while the real packet is due");
  run_on_tag(tag, die, PAGE_FLIPS, FAULT_SLOW, 1200, 2, "while the real packet is due");
  if (due_by_rid.exists(int'(read_log[read_log.size() - 3].rid)) &&
      due_by_rid[int'(read_log[read_log.size() - 3].rid)] != 0)
    error("the late packet was not sent during the later reads");
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_NONE, 0, 3, "after the late packet");
  run_on_tag(tag, die, PAGE_CLEAN, FAULT_NONE, 0, 0, "generation 0 freed by the late packet");
  while (!channel_idle) @(posedge clk);
  wait_cycles(100);
  check_stray_count(1, "real packet of the failed read");
  check_error_bits(32'd1 << `PLS_ERR_STRAY, "real packet of the failed read");

  // the same with back-to-back traffic on other tags
  random_traffic(24, ber);
  wait_idle(200000, idle);
endtask

// Events of one tag close together: the packet lookup within a few cycles of the read
// timeout, release right after decode, and the tag's next job right after completion.
task automatic test_same_tag_events();
  int tag;
  int die;
  bit idle;
  int timeout;
  int strays;
  int taken;
  int timed_out;
  taken = 0;
  timed_out = 0;
  timeout = 600;
  set_read_timeout(timeout);
  tr_min = 100;
  tr_max = 100;
  gap_max = 0;
  rd_ready_pct = 100;
  job_valid_pct = 100;
  tag = 44;
  die = 13;
  timer_watch = 1;
  timer_tag = tag;

  // packet lookup swept across the timeout
  for (int step = -24; step <= 24; step++) begin
    for (int kind = 0; kind < 2; kind++) begin
      run_on_tag(tag, die, (kind == 0) ? PAGE_CLEAN : PAGE_FLIPS, FAULT_SLOW, timeout - 100 + step,
                 -1, "lookup against timeout");
      $display("INFO first beat presented at timer count %0d of %0d, status %s", timer_present,
               timeout, status_name(last_status[tag]));
      if (last_status[tag] == PLS_STATUS_READ_ERROR) timed_out++;
      else if (last_status[tag] == PLS_STATUS_OK) taken++;
      if (last_status[tag] == PLS_STATUS_READ_ERROR) begin
        // the tag's next read goes out while the abandoned read's packet is due
        run_on_tag(tag, die, PAGE_CLEAN, FAULT_NONE, 0, -1, "next job beside the late packet");
        if (last_status[tag] != PLS_STATUS_OK) error("job after a timed-out read did not end OK");
      end
    end
  end

  // timer expiry with the packet open: the scan meets the expiry a few cycles after the
  // count, at a phase that the ports cannot set, so lookups just past the timeout are
  // repeated until one is accepted before its timer event is taken
  for (int attempt = 0; attempt < 200 && u_port_checker.timeout_mid_hard_hits == 0; attempt++) begin
    run_on_tag(tag, die, (attempt % 2 == 0) ? PAGE_CLEAN : PAGE_FLIPS, FAULT_SLOW,
               timeout - 100 + 1 + attempt % 8, -1, "lookup just past the timeout");
    if (last_status[tag] == PLS_STATUS_READ_ERROR) begin
      timed_out++;
      run_on_tag(tag, die, PAGE_CLEAN, FAULT_NONE, 0, -1, "next job beside the late packet");
      if (last_status[tag] != PLS_STATUS_OK) error("job after a timed-out read did not end OK");
    end else if (last_status[tag] == PLS_STATUS_OK) begin
      taken++;
    end
  end
  timer_watch = 0;
  while (!channel_idle) @(posedge clk);
  wait_cycles(100);
  strays = status_count[PLS_STATUS_READ_ERROR];
  $display("INFO lookup against timeout: %0d taken, %0d timed out, %0d timer events with the packet open",
           taken, timed_out, u_port_checker.timeout_mid_hard_hits);
  if (taken == 0 || timed_out == 0) error("the sweep did not reach both sides of the timeout");
  if (u_port_checker.timeout_mid_hard_hits == 0)
    error("no read's timer expired while its packet was open");
  check_stray_count(strays, "packets of timed-out reads");

  // next job of the tag queued at the completion of the last one
  set_read_timeout(PLS_READ_TIMEOUT_RESET);
  tr_min = 10;
  tr_max = 20;
  for (int index = 0; index < 16; index++) begin
    void'(make_page(die, next_block, 2, 0, (index % 2 == 0) ? PAGE_FLIPS : PAGE_CLEAN, 0.0,
                    1 + index, 0, `PLS_COLS - 1));
    tag_in_use[tag] = 1;
    submit_on(tag, die, next_block, 2, 0, FAULT_NONE, 0, 0);
    next_block++;
    wait (!tag_in_use[tag]);
  end
  wait_idle(40000, idle);

  // several tags at once, each with its next job right after its completion
  for (int round = 0; round < 6; round++) begin
    for (int other = 48; other < 56; other++) begin
      void'(make_page(other % 32, next_block, 3, 1, (round % 2 == 0) ? PAGE_BER : PAGE_CLEAN,
                      3.0e-3, 0, 0, 0));
      tag_in_use[other] = 1;
      submit_on(other, other % 32, next_block, 3, 1, FAULT_NONE, 0, 0);
      next_block++;
    end
    for (int other = 48; other < 56; other++) wait (!tag_in_use[other]);
  end
  wait_idle(100000, idle);
endtask

// Reset while four cores decode. The ports show a decode in progress as a codeword
// whose packet was taken and whose model decode needs more layers than the time since.
task automatic test_reset_4core_busy();
  int tag;
  bit idle;
  int decoding;
  longint waited;
  bit [31:0] value;
  job_valid_pct = 100;
  tr_min = 10;
  tr_max = 30;
  gap_max = 0;
  rd_ready_pct = 100;
  for (int index = 0; index < 40; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  decoding = 0;
  waited = 0;
  while (decoding < NUM_CORES + 1 && waited < 100000) begin
    @(posedge clk);
    waited++;
    decoding = 0;
    foreach (expected[active]) begin
      // a layer takes at least 8 cycles, and results reach the sequencer in 8
      if (last_in_cycle.exists(active) && expected[active].layers > 0 &&
          cycle - last_in_cycle[active] > 24 &&
          cycle - last_in_cycle[active] < longint'(8 * expected[active].layers))
        decoding++;
    end
  end
  $display("INFO reset with %0d decodes in progress and %0d jobs active", decoding,
           expected.size());
  if (decoding < NUM_CORES + 1) error("four cores were never seen busy at once");
  hold_reset(10);
  read_after_reset("reset with the cores busy", `PLS_REG_STATUS, value);
  if ((value & PLS_STATUS_ACTIVE_JOBS_MASK) != 0)
    error($sformatf("STATUS reads %0d active jobs after reset", value & PLS_STATUS_ACTIVE_JOBS_MASK));
  configure();
  wait_cycles(200);
  if (data_tvalid || cpl_valid) error("output after reset with no job");
  for (int index = 0; index < 40; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  random_traffic(30, ber);
  wait_idle(400000, idle);
  if (jobs_completed < 70) error($sformatf("only %0d jobs completed after reset", jobs_completed));
endtask

// Z = 256 CORNERS
// Every error in the parity columns, bit-exact against the model.
task automatic test_parity_only();
  int tag;
  bit idle;
  int counts[6] = '{1, 3, 8, 24, 48, 96};
  foreach (counts[index])
    submit_new(PAGE_FLIPS, 0.0, counts[index], `PLS_INFO_COLS, `PLS_COLS - 1, FAULT_NONE, tag);
  // one column alone: the weight-3 column, a middle one and the last
  submit_new(PAGE_FLIPS, 0.0, 6, `PLS_INFO_COLS, `PLS_INFO_COLS, FAULT_NONE, tag);
  submit_new(PAGE_FLIPS, 0.0, 6, `PLS_INFO_COLS + 7, `PLS_INFO_COLS + 7, FAULT_NONE, tag);
  submit_new(PAGE_FLIPS, 0.0, 6, `PLS_COLS - 1, `PLS_COLS - 1, FAULT_NONE, tag);
  submit_new(PAGE_FLIPS, 0.0, 40, `PLS_COLS - 2, `PLS_COLS - 1, FAULT_NONE, tag);
  wait_idle(400000, idle);
  if (status_count[PLS_STATUS_OK] < 8)
    error($sformatf("only %0d parity-only codewords released", status_count[PLS_STATUS_OK]));
endtask

// Weight exactly SYN_CEILING is decoded, one above is not, with RETRY_LIMIT 0. The weight
// is odd only with an odd number of flips in the weight-3 column, so pages one apart are
// drawn from two pools, one of them with a flip there.
function automatic int weight_three_column();
  int handle;
  int found;
  found = -1;
  handle = pls_cw_alloc();
  for (int col = `PLS_INFO_COLS; col < `PLS_COLS && found < 0; col++) begin
    void'(pls_cw_random(handle, 1));
    void'(pls_cw_flip_bit(handle, col, 0));
    if (pls_cw_syndrome_weight(handle) == 3) found = col;
  end
  pls_cw_free(handle);
  return found;
endfunction

function automatic bit correctable(int handle);
  expect_t probe;
  int saved;
  saved = cfg_syn_ceiling;
  cfg_syn_ceiling = 16 * z;
  probe = expect_hard_step(handle, 0);
  cfg_syn_ceiling = saved;
  if (probe.owned && probe.data_handle >= 0) pls_cw_free(probe.data_handle);
  return probe.status == PLS_STATUS_OK && !probe.bypass;
endfunction

task automatic test_ceiling_exact();
  bit idle;
  int column;
  int pairs;
  column = weight_three_column();
  $display("INFO weight-3 column %0d", column);
  if (column < 0) begin
    error("no parity column of weight 3");
    return;
  end
  pairs = 0;
  for (int attempt = 0; attempt < 60 && pairs < 3; attempt++) begin
    int even_handle;
    int odd_handle;
    int even_weight;
    int odd_weight;
    int block;
    int tag;
    block = 1700 + 2 * attempt;
    even_handle = make_page(15, block, 4, 0, PAGE_FLIPS, 0.0, $urandom_range(10, 3), 0,
                            `PLS_COLS - 1);
    odd_handle = make_page(15, block + 1, 4, 0, PAGE_FLIPS, 0.0, $urandom_range(10, 3), 0,
                           `PLS_COLS - 1);
    void'(pls_cw_flip_n(odd_handle, 1, column, column));
    even_weight = pls_cw_syndrome_weight(even_handle);
    odd_weight = pls_cw_syndrome_weight(odd_handle);
    // either page may be the one at the ceiling
    if (odd_weight != even_weight + 1 && even_weight != odd_weight + 1) continue;
    if (!correctable(even_handle) || !correctable(odd_handle)) continue;
    pairs++;
    tag = 2 * pairs;
    set_syn_ceiling((odd_weight < even_weight) ? odd_weight : even_weight);
    $display("INFO SYN_CEILING %0d: pages at %0d and %0d", cfg_syn_ceiling, even_weight,
             odd_weight);
    tag_in_use[tag] = 1;
    submit_on(tag, 15, block, 4, 0, FAULT_NONE, 0, 0);
    tag_in_use[tag + 1] = 1;
    submit_on(tag + 1, 15, block + 1, 4, 0, FAULT_NONE, 0, 0);
    wait_idle(100000, idle);
    if (last_status[(even_weight == cfg_syn_ceiling) ? tag : tag + 1] != PLS_STATUS_OK)
      error("weight exactly at SYN_CEILING was not decoded");
    if (last_status[(even_weight == cfg_syn_ceiling) ? tag + 1 : tag] != PLS_STATUS_UNCORRECTABLE)
      error("weight one above SYN_CEILING did not end UNCORRECTABLE");
  end
  if (pairs < 3) error($sformatf("only %0d page pairs one weight apart found", pairs));
  set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
endtask

// RETRY WALK
// Entry e of block class c is set for a retention shift of 3 x ((e + rotation) mod 32) DAC
// steps. The rotation puts the low-shift entries of each class at a different place in its
// table, and class 3 has them just past the wrap.
localparam int RETRY_SHIFT_STEP = 3;
localparam int RETRY_ROTATION[4] = '{0, 8, 16, 30};
localparam int WALK_DECODABLE_SHIFT = 45;

// One LLR table per retry class, each with its own hard magnitude. Table 3 has magnitude 1,
// which OFFSET 1 cancels, so a decode at a class-3 entry never converges and a wrong table
// choice shows at the ports.
localparam int WALK_LLR[4][8] = '{
    '{8, 5, 3, 1, -1, -3, -5, -8},
    '{6, 4, 2, 1, -1, -2, -4, -6},
    '{11, 7, 4, 1, -1, -4, -7, -11},
    '{1, 1, 1, 1, -1, -1, -1, -1}
};

int walk_sticky_ok;
int walk_retry_ok;
int walk_exhausted;
int walk_other;

function automatic int retry_target_shift(input int block_class, input int entry);
  return RETRY_SHIFT_STEP * ((entry + RETRY_ROTATION[block_class]) % `PLS_ENTRIES);
endfunction

// Level k sits between states k-1 and k, so it moves down by about shift x (2k - 1) / 14.
function automatic bit [`PLS_OFFSETS_W-1:0] retry_offsets_for(input int block_class,
                                                             input int entry);
  bit [`PLS_OFFSETS_W-1:0] offsets;
  int shift;
  shift = retry_target_shift(block_class, entry);
  offsets = '0;
  for (int level = 1; level <= `PLS_TLC_LEVELS; level++) begin
    int offset;
    offset = -((shift * (2 * level - 1) * 2 + 14) / 28);
    offsets[8*(level-1)+:8] = 8'(offset);
  end
  return offsets;
endfunction

// Full retry tables, LLR tables per retry class, sticky presets and RETRY_LIMIT, written
// over the register port, read back and mirrored into the model.
task automatic program_retry_walk(input int limit);
  bit [31:0] value;
  bit [`PLS_OFFSETS_W-1:0] offsets;
  for (int block_class = 0; block_class < 4; block_class++) begin
    for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
      cfg_retry_offsets[block_class][entry] = retry_offsets_for(block_class, entry);
      cfg_retry_class[block_class][entry] = (entry + block_class) % 4;
      for (int earlier = 0; earlier < entry; earlier++)
        if (cfg_retry_offsets[block_class][earlier] == cfg_retry_offsets[block_class][entry])
          error($sformatf("class %0d entries %0d and %0d share offsets", block_class, earlier,
                          entry));
    end
  end

  for (int block_class = 0; block_class < 4; block_class++) begin
    for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
      bit [`PLS_AXIL_ADDR_W-1:0] address;
      address = `PLS_AXIL_ADDR_W'(`PLS_REG_RETRY_BASE + 8 * (`PLS_ENTRIES * block_class + entry));
      offsets = cfg_retry_offsets[block_class][entry];
      axil_write(address, offsets[31:0]);
      axil_write(address + 12'd4, {6'd0, 2'(cfg_retry_class[block_class][entry]), offsets[55:32]});
    end
  end

  for (int block_class = 0; block_class < 4; block_class++) begin
    for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
      bit [`PLS_AXIL_ADDR_W-1:0] address;
      address = `PLS_AXIL_ADDR_W'(`PLS_REG_RETRY_BASE + 8 * (`PLS_ENTRIES * block_class + entry));
      offsets = cfg_retry_offsets[block_class][entry];
      axil_read(address, value);
      if (value != offsets[31:0])
        error($sformatf("retry class %0d entry %0d word 0 reads 0x%08h, written 0x%08h",
                        block_class, entry, value, offsets[31:0]));
      axil_read(address + 12'd4, value);
      if (value != {6'd0, 2'(cfg_retry_class[block_class][entry]), offsets[55:32]})
        error($sformatf("retry class %0d entry %0d word 1 reads 0x%08h", block_class, entry,
                        value));
    end
  end

  for (int table_index = 0; table_index < 4; table_index++) begin
    for (int bin = 0; bin < 8; bin++) begin
      cfg_llr[table_index][bin] = WALK_LLR[table_index][bin];
      axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_LLR_BASE + 4 * (8 * table_index + bin)),
                 cfg_llr[table_index][bin] & PLS_LLR_VALUE_MASK);
    end
  end

  for (int die = 0; die < `PLS_DIES; die++)
    axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_STICKY_BASE + 4 * die), cfg_sticky[die]);

  cfg_retry_limit = limit;
  axil_write(`PLS_REG_RETRY, (cfg_retry_limit << PLS_RETRY_LIMIT_SHIFT) |
                                 (cfg_soft_delta << PLS_RETRY_SOFT_DELTA_SHIFT));
  mirror_config();
endtask

// The sticky table read back over the register port against the model's copy.
task automatic check_sticky_table(input string what);
  bit [31:0] value;
  for (int die = 0; die < `PLS_DIES; die++) begin
    axil_read(`PLS_AXIL_ADDR_W'(`PLS_REG_STICKY_BASE + 4 * die), value);
    if (value != 32'(pls_cfg_get_sticky(die)))
      error($sformatf("%s: STICKY[%0d] reads %0d, model %0d", what, die, value,
                      pls_cfg_get_sticky(die)));
  end
endtask

task automatic set_sticky(input int die, input int entry);
  cfg_sticky[die] = entry;
  axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_STICKY_BASE + 4 * die), entry);
  void'(pls_cfg_set_sticky(die, entry));
endtask

// One job on a fresh page of a die with no job in flight. The model walks the ladder now,
// so its sticky copy moves on here, and the entries it read are kept for the read check.
task automatic submit_walk(input int die, input int block_class, input int shift,
                           output int tag, output int status, output int reads);
  job_t job;
  int block;
  int page;
  int cw;
  int start;
  longint key;
  if (die_active[die] != 0) error($sformatf("die %0d already has a job in flight", die));
  wait_free_tag(tag);
  block = next_block++;
  page = $urandom_range(4095, 0);
  cw = $urandom_range(3, 0);
  key = location_key(die, block, page, cw);
  void'(make_page(die, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
  void'(pls_nand_set_retention(die, block, shift));
  start = pls_cfg_get_sticky_mode(die, int'(cfg_class_mode[block_class]));

  job.tag = `PLS_TAG_W'(tag);
  job.die = `PLS_DIE_W'(die);
  job.block = `PLS_BLOCK_W'(block);
  job.page = `PLS_PAGE_W'(page);
  job.cw = `PLS_CW_W'(cw);
  job.block_class = `PLS_CLASS_W'(block_class);
  job.duplicate = 0;
  job.expected = expect_policy(tag, die, block, page, cw, block_class);
  job.expected.check_details = 1;
  job.expected.location = key;
  job.expected.page_key = key;
  status = job.expected.status;
  reads = job.expected.reads;

  // the walk order itself does not come from the model
  walk_entries[tag] = {};
  walk_class[tag] = block_class;
  for (int index = 0; index < pls_policy_read_count(); index++) begin
    int read_die, entry, kind, weight, outcome;
    void'(pls_policy_get_read(index, read_die, entry, kind, weight, outcome));
    if (read_die != die || kind != PLS_READ_HARD ||
        entry != (start + index) % `PLS_ENTRIES)
      error($sformatf("model read %0d of die %0d is die %0d kind %0d entry %0d, walk from %0d",
                      index, die, read_die, kind, entry, start));
    walk_entries[tag].push_back(entry);
  end
  if (reads != pls_policy_read_count() || reads > cfg_retry_limit + 1)
    error($sformatf("model reports %0d reads, logs %0d, RETRY_LIMIT %0d", reads,
                    pls_policy_read_count(), cfg_retry_limit));

  if (status == PLS_STATUS_OK && reads == 1) walk_sticky_ok++;
  else if (status == PLS_STATUS_OK) walk_retry_ok++;
  else if (status == PLS_STATUS_UNCORRECTABLE && reads == cfg_retry_limit + 1) walk_exhausted++;
  else walk_other++;
  if (trace)
    $display("TRACE %0d job tag %0d die %0d class %0d shift %0d sticky %0d: model %s after %0d reads",
             cycle, tag, die, block_class, shift, start, status_name(status), reads);

  die_active[die]++;
  tag_in_use[tag] = 1;
  job_queue.push_back(job);
endtask

// Retention shifts picked against the die's sticky entry: about a quarter of the jobs suit
// the sticky entry, half suit a later entry of the walk and the rest suit none.
task automatic test_retry_walk();
  int dies[$];
  int limit;
  bit idle;
  use_nand = 1;
  data_ready_pct = 85;
  cpl_ready_pct = 85;
  limit = $urandom_range(12, 3);
  while (dies.size() < 8) begin
    int die;
    die = $urandom_range(`PLS_DIES - 1, 0);
    if (!(die inside {dies})) dies.push_back(die);
  end
  for (int die = 0; die < `PLS_DIES; die++) cfg_sticky[die] = $urandom_range(31, 0);
  foreach (dies[index]) cfg_sticky[dies[index]] = $urandom_range(12, 0);
  $display("INFO RETRY_LIMIT %0d, dies %p", limit, dies);
  program_retry_walk(limit);

  for (int index = 0; index < job_count; index++) begin
    int free_dies[$];
    int die;
    int block_class;
    int start;
    int shift;
    int pick;
    int tag;
    int status;
    int reads;
    forever begin
      free_dies = dies.find(d) with (die_active[d] == 0);
      if (free_dies.size() > 0) break;
      @(posedge clk);
    end
    die = free_dies[$urandom_range(free_dies.size() - 1, 0)];
    block_class = $urandom_range(3, 0);
    start = pls_cfg_get_sticky(die);
    pick = $urandom_range(99, 0);
    shift = 70 + $urandom_range(20, 0);
    if (pick < 75) begin
      int choices[$];
      for (int candidate = 0; candidate < 4; candidate++) begin
        int sticky_shift;
        sticky_shift = retry_target_shift(candidate, start);
        if (pick < 25 && sticky_shift <= WALK_DECODABLE_SHIFT) choices.push_back(candidate * 32);
        for (int step = 1; step <= limit && pick >= 25; step++) begin
          int later;
          later = retry_target_shift(candidate, (start + step) % `PLS_ENTRIES);
          if (later <= WALK_DECODABLE_SHIFT && (later - sticky_shift > 8 || sticky_shift - later > 8))
            choices.push_back(candidate * 32 + step);
        end
      end
      if (choices.size() > 0) begin
        int choice;
        choice = choices[$urandom_range(choices.size() - 1, 0)];
        block_class = choice / 32;
        shift = retry_target_shift(block_class, (start + choice % 32) % `PLS_ENTRIES) +
            $urandom_range(2, 0) - 1;
      end else begin
        shift = $urandom_range(30, 0);
      end
    end
    if (shift < 0) shift = 0;
    submit_walk(die, block_class, shift, tag, status, reads);
  end

  wait_idle(job_count * 100000, idle);
  check_sticky_table("after the walk jobs");
  $display("INFO model walks: %0d OK at the sticky entry, %0d OK in the walk, %0d exhausted, %0d other",
           walk_sticky_ok, walk_retry_ok, walk_exhausted, walk_other);
  if (walk_retry_ok == 0 || walk_exhausted == 0)
    error("the jobs did not reach both a retry success and an exhausted walk");
endtask

// Sticky entry 30 with RETRY_LIMIT 4, so the walk reads 31, 0, 1 and 2.
task automatic run_wrap_job(input int die, input int block_class, input int shift,
                            input int want_status, input int want_reads, input string what);
  int tag;
  int status;
  int reads;
  bit idle;
  submit_walk(die, block_class, shift, tag, status, reads);
  if (status != want_status || reads != want_reads)
    error($sformatf("%s: model gives %s after %0d reads, the case needs %s after %0d", what,
                    status_name(status), reads, status_name(want_status), want_reads));
  wait_idle(400000, idle);
  check_sticky_table(what);
endtask

task automatic test_retry_wrap();
  use_nand = 1;
  for (int die = 0; die < `PLS_DIES; die++) cfg_sticky[die] = die;
  cfg_sticky[5] = 30;
  cfg_sticky[9] = 30;
  program_retry_walk(4);

  // class 3 suits shift 0 only at entry 2
  run_wrap_job(5, 3, 0, PLS_STATUS_OK, 5, "success at entry 2");
  if (pls_cfg_get_sticky(5) != 2) error("model sticky entry of die 5 is not 2");
  set_sticky(5, 30);
  run_wrap_job(5, 3, 60, PLS_STATUS_UNCORRECTABLE, 5, "walk 30, 31, 0, 1, 2 exhausted");
  if (pls_cfg_get_sticky(5) != 30) error("model sticky entry of die 5 moved");

  // class 0 suits shift 0 at entry 0
  run_wrap_job(9, 0, 0, PLS_STATUS_OK, 3, "success at entry 0 after the wrap");
  if (pls_cfg_get_sticky(9) != 0) error("model sticky entry of die 9 is not 0");
endtask

// MAIN
initial begin
  bit idle;
  int power_up_cycles;
  if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
  // The simulator's own seed picks the model's seed unless one is given.
  if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom_range(999999, 1));
  trace = $test$plusargs("trace");
  if (!$value$plusargs("jobs=%d", job_count)) job_count = 64;
  if (!$value$plusargs("ber=%f", ber)) ber = 1.0e-3;
  errors = 0;
  cycle = 0;
  z = Z;
  first_in_cycle = -1;
  latency_max = 0;
  if (pls_model_init(Z, seed) != 0) error("model init failed");
  default_settings();
  // tests of the min-sum cores alone run with the tier off
  if ($test$plusargs("bf_off")) cfg_bf_enable = 0;
  // +fmt=2k runs every job in a 2 KiB namespace, +fmt=mixed half of them
  begin
    string fmt_setting;
    if (!$value$plusargs("fmt=%s", fmt_setting)) fmt_setting = "4k";
    submit_namespaces.delete();
    if (fmt_setting == "2k") begin
      format_mask = 32'hFFFF_FFFE;
      for (int ns = 1; ns < `PLS_NAMESPACES; ns++) submit_namespaces.push_back(ns);
    end else if (fmt_setting == "mixed") begin
      format_mask = 32'hAAAA_AAAA;
      for (int ns = 0; ns < `PLS_NAMESPACES; ns++) submit_namespaces.push_back(ns);
    end else if (fmt_setting != "4k") begin
      error($sformatf("unknown format setting %s", fmt_setting));
    end
  end
  $display("INFO test %s Z %0d cores %0d seed %0d jobs %0d ber %g NS_FORMAT 0x%08h", test_name, Z,
           NUM_CORES, seed, job_count, ber, format_mask);

  // +power_up_reset=N holds rst_n low in the first N cycles alone
  if ($value$plusargs("power_up_reset=%d", power_up_cycles)) begin
    short_power_up(power_up_cycles);
  end else begin
    reset_request = 1;
    repeat (8) @(posedge clk);
    hold_reset(2);
  end
  wait_cycles(4);
  configure();

  // Each test runs in a fork of its own, so that Verilator makes it a coroutine of its own. One
  // coroutine with every test inlined was too large for the C++ compiler to optimise.
  case (test_name)
    "bypass_latency": fork test_bypass_latency(); join
    "decode": fork test_decode(); join
    "erased": fork test_erased(); join
    "crc_fail": fork test_crc_fail(); join
    "parity_errors": fork test_parity_errors(); join
    "ceiling": fork test_ceiling(); join
    "duplicate_tag": fork test_duplicate_tag(); join
    "malformed": fork test_malformed(); join
    "timeout": fork test_timeout(); join
    "timeout_backpressure": fork test_timeout_backpressure(); join
    "late_wrap": fork test_late_wrap(); join
    "duplicate_wrap": fork test_duplicate_wrap(); join
    "timeout_zero": fork test_timeout_zero(); join
    "id_exhaustion": fork test_id_exhaustion(); join
    "slots_contend": fork test_slots_contend(); join
    "job_table_full": fork test_job_table_full(); join
    "backpressure": fork test_backpressure(); join
    "output_packets": fork test_output_packets(); join
    "reset": fork test_reset(); join
    "throughput": fork test_throughput(); join
    "nand": fork test_nand(); join
    "id_retire_presented": fork test_id_retire_presented(); join
    "sense_index_fail": fork test_sense_index_fail(); join
    "same_tag_events": fork test_same_tag_events(); join
    "first_cycle_after_reset": fork test_first_cycle_after_reset(); join
    "reset_4core_busy": fork test_reset_4core_busy(); join
    "parity_only": fork test_parity_only(); join
    "ceiling_exact": fork test_ceiling_exact(); join
    "retry_walk": fork test_retry_walk(); join
    "retry_wrap": fork test_retry_wrap(); join
    "write_random": fork test_write_random(); join
    "write_full_rate": fork test_write_full_rate(); join
    "write_round_trip": fork test_write_round_trip(); join
    "write_framing": fork test_write_framing(); join
    "write_reset": fork test_write_reset(); join
    "write_crc_phase": fork test_write_crc_phase(); join
    "stats_mixed": fork test_stats_mixed(); join
    "stats_races": fork test_stats_races(); join
    "stats_derived": fork test_stats_derived(); join
    "stats_control_close": fork test_stats_control_close(); join
    "bypass_between_beats": fork test_bypass_between_beats(); join
    "reset_cores_members": fork test_reset_cores_members(); join
    "reset_pulse": fork test_reset_pulse(); join
    "short_reset_power_up": fork test_short_reset_power_up(); join
    "short_reset_packet": fork test_short_reset_packet(); join
    "soft_decode": fork test_soft_decode(); join
    "soft_mix": fork test_soft_mix(); join
    "soft_ladder": fork test_soft_ladder(); join
    "soft_fail": fork test_soft_fail(); join
    "soft_sets_busy": fork test_soft_sets_busy(); join
    "soft_faults": fork test_soft_faults(); join
    "soft_reset": fork test_soft_reset(); join
    "sense_index_sweep": fork test_sense_index_sweep(); join
    "hard_stall": fork test_hard_stall(); join
    "rebuild_corner": fork test_rebuild_corner(); join
    "rebuild_masks": fork test_rebuild_masks(); join
    "rebuild_member_fail": fork test_rebuild_member_fail(); join
    "rebuild_table_full": fork test_rebuild_table_full(); join
    "rebuild_order": fork test_rebuild_order(); join
    "rebuild_reset": fork test_rebuild_reset(); join
    "soft_member_first": fork test_soft_member_first(); join
    "bf_decode": fork test_bf_decode(); join
    "bf_throughput": fork test_bf_throughput(); join
    "bf_throughput_ratio": fork test_bf_throughput_ratio(); join
    "bf_buffers_full": fork test_bf_buffers_full(); join
    "bf_check_fail": fork test_bf_check_fail(); join
    "bf_settings_race": fork test_bf_settings_race(); join
    "bf_settings_edge": fork test_bf_settings_edge(); join
    "bf_reset": fork test_bf_reset(); join
    "bf_weight_limit": fork test_bf_weight_limit(); join
    "bf_max_iter": fork test_bf_max_iter(); join
    "bf_counters": fork test_bf_counters(); join
    "bf_fallback_busy": fork test_bf_fallback_busy(); join
    "release_wait": fork test_release_wait(); join
    "rebuild_report_wait": fork test_rebuild_report_wait(); join
    "open_packet_wait": fork test_open_packet_wait(); join
    "retry_read_wait": fork test_retry_read_wait(); join
    "settings_edge_enable": fork test_settings_edge_enable(); join
    "settings_edge_result": fork test_settings_edge_result(); join
    "settings_edge_request": fork test_settings_edge_request(); join
    "settings_edge_ladder": fork test_settings_edge_ladder(); join
    "settings_edge_llr": fork test_settings_edge_llr(); join
    "settings_edge_decode": fork test_settings_edge_decode(); join
    "settings_edge_llr_hard": fork test_settings_edge_llr_hard(); join
    "settings_edge_llr_soft": fork test_settings_edge_llr_soft(); join
    "settings_edge_crc_insert": fork test_settings_edge_crc_insert(); join
    "settings_edge_irq_enable": fork test_settings_edge_irq_enable(); join
    "settings_edge_error_clear": fork test_settings_edge_error_clear(); join
    "settings_edge_id_retire": fork test_settings_edge_id_retire(); join
    "qlc_mixed": fork test_qlc_mixed(); join
    "qlc_walk_sticky": fork test_qlc_walk_sticky(); join
    "qlc_soft_rebuild": fork test_qlc_soft_rebuild(); join
    "qlc_throughput": fork test_qlc_throughput(); join
    "qlc_mode_switch": fork test_qlc_mode_switch(); join
    "qlc_alternate_modes": fork test_qlc_alternate_modes(); join
    "qlc_sticky_sweep": fork test_qlc_sticky_sweep(); join
    "qlc_reset_random": fork test_qlc_reset_random(); join
    "qlc_ext_window": fork test_qlc_ext_window(); join
    "qlc_soft_decode": fork test_qlc_soft_decode(); join
    "qlc_soft_after_walk": fork test_qlc_soft_after_walk(); join
    "qlc_soft_rebuild_fail": fork test_qlc_soft_rebuild_fail(); join
    "soft_modes_interleaved": fork test_soft_modes_interleaved(); join
    "soft_qlc_sweep": fork test_soft_qlc_sweep(); join
    "soft_qlc_reset": fork test_soft_qlc_reset(); join
    "sticky_firmware_sweep": fork test_sticky_firmware_sweep(); join
    "sticky_member_window": fork test_sticky_member_window(); join
    "sticky_two_completions": fork test_sticky_two_completions(); join
    "fmt_registers": fork test_fmt_registers(); join
    "fmt_decode": fork test_fmt_decode(); join
    "fmt_latency": fork test_fmt_latency(); join
    "fmt_throughput": fork test_fmt_throughput(); join
    "fmt_parity_only": fork test_fmt_parity_only(); join
    "fmt_ceiling": fork test_fmt_ceiling(); join
    "fmt_erased": fork test_fmt_erased(); join
    "fmt_wrong_length": fork test_fmt_wrong_length(); join
    "fmt_ns_edge": fork test_fmt_ns_edge(); join
    "fmt_ns_switch": fork test_fmt_ns_switch(); join
    "fmt_reset_mixed": fork test_fmt_reset_mixed(); join
    "fmt_stats_mixed": fork test_fmt_stats_mixed(); join
    "fmt_write_framing": fork test_fmt_write_framing(); join
    "fmt_write_edge": fork test_fmt_write_edge(); join
    "fmt_ladder": fork test_fmt_ladder(); join
    "event_burst_timeout": fork test_event_burst_timeout(); join
    "event_burst_decode": fork test_event_burst_decode(); join
    "release_hol": fork test_release_hol(); join
    "release_hol_bf": fork test_release_hol_bf(); join
    "mixed": begin
      data_ready_pct = 70;
      cpl_ready_pct = 60;
      random_traffic(job_count, ber);
    end
    default: error($sformatf("unknown test %s", test_name));
  endcase
  wait_idle(400000, idle);
  finish_test();
end

// WATCHDOG
initial begin
  int limit;
  if (!$value$plusargs("max_cycles=%d", limit)) limit = 3000000;
  wait (cycle >= longint'(limit));
  error($sformatf("simulation stopped at %0d cycles", limit));
  finish_test();
end
