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
// The channel sequencer and buffer manager are reset with the block.
task automatic hold_reset(input int cycles);
  @(negedge clk);
  reset_request = 1;
  repeat (cycles) @(posedge clk);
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
  for (int tag = 0; tag < `PLS_TAGS; tag++) tag_in_use[tag] = 0;
  @(negedge clk);
  reset_request = 0;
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

  latency_count = 0;
  bypass_preemptions = 0;
  for (int index = 0; index < job_count; index++) begin
    if (index % 3 == 0) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
    else submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
  end
  wait_idle(400000, idle);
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
  for (int count = 1; count <= 12; count++)
    submit_new(PAGE_FLIPS, 0.0, count * 3, `PLS_INFO_COLS, `PLS_COLS - 1, FAULT_NONE, tag);
  wait_idle(200000, idle);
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
  for (int index = 0; index < job_count; index++) begin
    if (index % 4 == 0) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
    else submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
  end
  wait_idle(job_count * 20000, idle);
  $display("INFO %0d bypass packets started inside a decoded packet, at most %0d packets open",
           bypass_preemptions, most_open_packets);
  $display("INFO longest decoded packet took %0d cycles", decoded_packet_longest);
  if (bypass_preemptions == 0) error("no bypass packet preempted a decoded packet");
  if (decoded_packet_longest > 4000)
    error($sformatf("a decoded packet stayed open for %0d cycles", decoded_packet_longest));
endtask

// Reset with cores busy, then an access on every port in the first cycle after it. The
// descriptor waits for the enable that firmware writes later.
task automatic test_reset();
  int tag;
  bit idle;
  bit [31:0] value;
  int completed;
  int accepted_before_reset;
  job_valid_pct = 100;
  tr_min = 10;
  tr_max = 40;
  for (int index = 0; index < 40; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  completed = jobs_completed;
  while (jobs_completed < completed + 6) @(posedge clk);
  $display("INFO reset with %0d jobs active", expected.size());

  hold_reset(8);
  accepted_before_reset = jobs_accepted;
  // stray packet and descriptor wait in the models and start with the reset release
  stray_queue.push_back({3'd0, 2'd0, 6'd33});
  stray_length.push_back(`PLS_COLS);
  void'(make_page(9, 1200, 0, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  tag_in_use[33] = 1;
  submit_on(33, 9, 1200, 0, 0, FAULT_NONE, 0, 0);
  rd_ready_pct = 100;
  data_ready_pct = 100;
  cpl_ready_pct = 100;
  @(posedge clk);
  axil_arvalid <= 1'b1;
  axil_araddr <= `PLS_REG_ID;
  axil_rready <= 1'b1;
  axil_awvalid <= 1'b1;
  axil_awaddr <= `PLS_REG_IRQ_ENABLE;
  axil_wvalid <= 1'b1;
  axil_wdata <= 32'h5;
  axil_bready <= 1'b1;
  begin
    bit read_done;
    bit write_done;
    read_done = 0;
    write_done = 0;
    for (int waited = 0; waited < 200 && !(read_done && write_done); waited++) begin
      bit read_address_now;
      bit write_address_now;
      bit write_data_now;
      bit read_data_now;
      bit response_now;
      bit [31:0] read_value;
      @(negedge clk);
      read_address_now = axil_arvalid && axil_arready;
      write_address_now = axil_awvalid && axil_awready;
      write_data_now = axil_wvalid && axil_wready;
      read_data_now = axil_rvalid && axil_rready;
      response_now = axil_bvalid && axil_bready;
      read_value = axil_rdata;
      @(posedge clk);
      if (read_address_now) axil_arvalid <= 1'b0;
      if (write_address_now) axil_awvalid <= 1'b0;
      if (write_data_now) axil_wvalid <= 1'b0;
      if (read_data_now) begin
        read_done = 1;
        axil_rready <= 1'b0;
        if (read_value != `PLS_ID_VALUE)
          error($sformatf("first read after reset gave 0x%08h", read_value));
      end
      if (response_now) begin
        write_done = 1;
        axil_bready <= 1'b0;
      end
    end
    if (!(read_done && write_done)) error("register access in the first cycle after reset lost");
  end
  @(posedge clk);
  axil_read(`PLS_REG_IRQ_ENABLE, value);
  if (value != 32'h5) error($sformatf("IRQ_ENABLE written in the first cycle reads 0x%0h", value));
  axil_write(`PLS_REG_IRQ_ENABLE, 32'h0);
  wait_cycles(400);
  check_stray_count(1, "packet in the first cycle after reset");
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

// MAIN
initial begin
  bit idle;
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
  $display("INFO test %s Z %0d cores %0d seed %0d jobs %0d ber %g", test_name, Z, NUM_CORES, seed,
           job_count, ber);

  reset_request = 1;
  repeat (8) @(posedge clk);
  hold_reset(2);
  wait_cycles(4);
  configure();

  case (test_name)
    "bypass_latency": test_bypass_latency();
    "decode": test_decode();
    "erased": test_erased();
    "crc_fail": test_crc_fail();
    "parity_errors": test_parity_errors();
    "ceiling": test_ceiling();
    "duplicate_tag": test_duplicate_tag();
    "malformed": test_malformed();
    "timeout": test_timeout();
    "timeout_backpressure": test_timeout_backpressure();
    "late_wrap": test_late_wrap();
    "duplicate_wrap": test_duplicate_wrap();
    "timeout_zero": test_timeout_zero();
    "id_exhaustion": test_id_exhaustion();
    "slots_contend": test_slots_contend();
    "job_table_full": test_job_table_full();
    "backpressure": test_backpressure();
    "output_packets": test_output_packets();
    "reset": test_reset();
    "throughput": test_throughput();
    "nand": test_nand();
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
