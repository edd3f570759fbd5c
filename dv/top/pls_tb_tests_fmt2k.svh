// CODEWORD FORMATS
// Namespaces 0 to 15 are 4 KiB and 16 to 31 are 2 KiB unless a test writes NS_FORMAT itself.
localparam bit [31:0] FMT_SPLIT_MASK = 32'hFFFF_0000;

// NS_FORMAT written with the split, and every later job and codeword placed by format
task automatic fmt_split_namespaces();
  format_mask = FMT_SPLIT_MASK;
  set_ns_format(FMT_SPLIT_MASK);
  submit_namespaces.delete();
endtask

// A new page of one format at a fresh location and a job on it in a namespace of that format
task automatic submit_new_fmt(input int fmt, input int kind, input real ber, input int count,
                              input int first, input int last, input int fault, input int delay,
                              output int tag);
  int ns;
  int die;
  int block;
  int page;
  int cw;
  wait_free_tag(tag);
  ns = ns_of_format(fmt);
  if (ns < 0) begin
    error($sformatf("no namespace holds the %s format", fmt_name(fmt)));
    ns = 0;
  end
  die = $urandom_range(`PLS_DIES - 1, 0);
  block = next_block++;
  page = $urandom_range(4095, 0);
  cw = $urandom_range((fmt != 0) ? 7 : 3, 0);
  void'(make_page_fmt(die, block, page, cw, kind, ber, count, first, last, fmt));
  submit_on_ns(tag, ns, die, block, page, cw, fault, delay, 0);
endtask

function automatic void fmt_report();
  $display("INFO reads by format: %0d 4K, %0d 2K", reads_by_fmt[0], reads_by_fmt[1]);
  for (int fmt = 0; fmt < 2; fmt++)
    $display("INFO %s completions: %0d OK, %0d ERASED, %0d UNCORRECTABLE, %0d READ_ERROR",
             fmt_name(fmt), completions_by_fmt[fmt][0], completions_by_fmt[fmt][1],
             completions_by_fmt[fmt][2], completions_by_fmt[fmt][3]);
  foreach (packets_by_length[length])
    $display("INFO sense packets of %0d beats: %0d", length, packets_by_length[length]);
  for (int index = 0; index < FMT_CASES; index++)
    $display("INFO format case %0d reached %0d times", index, fmt_cases[index]);
endfunction

// REGISTERS
// NS_FORMAT resets to 0, holds every bit and takes the bytes that WSTRB selects. CAPABILITY
// shows FORMAT_2K in every build, and ID gives release 1.2.
task automatic test_fmt_registers();
  bit [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5C3_0F96, 32'h8000_0001};
  bit [31:0] value;
  bit [31:0] want;
  bit [1:0] response;
  axil_read(`PLS_REG_NS_FORMAT, value);
  if (value != 0) error($sformatf("NS_FORMAT reads 0x%08h after reset", value));
  axil_read(`PLS_REG_CAPABILITY, value);
  if ((value & PLS_CAPABILITY_FORMAT_2K_MASK) == 0)
    error($sformatf("CAPABILITY reads 0x%08h without FORMAT_2K", value));
  if (value != capability_expected())
    error($sformatf("CAPABILITY reads 0x%08h, the build gives 0x%08h", value, capability_expected()));
  axil_read(`PLS_REG_ID, value);
  if (value != `PLS_ID_VALUE || value[15:0] != 16'h5312)
    error($sformatf("ID reads 0x%08h, release 1.2 gives 0x504C5312", value));
  foreach (patterns[index]) set_ns_format(patterns[index]);
  want = 32'h8000_0001;
  for (int strobe = 1; strobe < 16; strobe += 3) begin
    review_axil_write(`PLS_REG_NS_FORMAT, 32'h5A69_C33C ^ (32'(strobe) * 32'h0101_0101), 4'(strobe),
                      response);
    want = strobe_merge(want, 32'h5A69_C33C ^ (32'(strobe) * 32'h0101_0101), 4'(strobe));
    if (response != 2'b00) error($sformatf("NS_FORMAT write with WSTRB %04b answered %0d", strobe, response));
    axil_read(`PLS_REG_NS_FORMAT, value);
    if (value != want)
      error($sformatf("NS_FORMAT reads 0x%08h after a write with WSTRB %04b, expected 0x%08h", value,
                      strobe, want));
    if (cfg_ns_format != want)
      error($sformatf("testbench mirror of NS_FORMAT 0x%08h, expected 0x%08h", cfg_ns_format, want));
  end
  hold_reset(3);
  wait_cycles(4);
  axil_read(`PLS_REG_NS_FORMAT, value);
  if (value != 0) error($sformatf("NS_FORMAT reads 0x%08h after a reset", value));
  configure();
endtask

// BIT-EXACT DECODES
// Each job of a stored page in either format, the model's decode compared bit by bit. The
// rows of the test list choose the format with +fmt and the raw BER with +ber.
task automatic test_fmt_decode();
  int tag;
  bit idle;
  for (int index = 0; index < job_count; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  wait_idle(job_count * 20000, idle);
  fmt_report();
  if (completions_by_fmt[1][PLS_STATUS_OK] == 0) error("no 2 KiB codeword was released");
endtask

// ERROR-FREE LATENCY
// A clean 2 KiB codeword right behind a clean 4 KiB one while a decoded packet is open. Job A
// decodes, and B (4 KiB) and C (2 KiB) are clean with their packets held back by a delay that
// steps across A's decode, so that B's bypass packet takes the output from A's decoded packet
// and C's from B's. Every bypass packet's first beat must leave within 24 cycles of its last
// input beat, and the newest open packet must go first.
task automatic test_fmt_latency();
  int tag;
  bit idle;
  int idle_max;
  int rounds;
  fmt_split_namespaces();
  measure_latency = 1;
  gap_max = 0;
  rd_ready_pct = 100;
  data_ready_pct = 100;
  job_valid_pct = 100;
  channel_in_order = 1;
  tr_min = 20;
  tr_max = 20;

  for (int index = 0; index < 16; index++) begin
    submit_new_fmt(1, PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, 0, tag);
    wait_idle(20000, idle);
  end
  idle_max = latency_max;
  $display("INFO 2 KiB bypass latency idle: %0d codewords, max %0d cycles", latency_count, idle_max);

  rounds = 0;
  for (int delay = 100; delay < 3000 && fmt_cases[FMT_CASE_THREE_OPEN] < 3; delay += 23) begin
    submit_new_fmt(0, PAGE_BER, ber, 0, 0, 0, FAULT_NONE, 0, tag);
    submit_new_fmt(0, PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_SLOW, delay, tag);
    submit_new_fmt(1, PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_SLOW, delay, tag);
    wait_idle(40000, idle);
    rounds++;
  end
  $display("INFO %0d rounds: %0d bypass packets measured, %0d opened inside another bypass, %0d times two bypass and one decoded packet open",
           rounds, latency_count, fmt_cases[FMT_CASE_BYPASS_OVER_BYPASS],
           fmt_cases[FMT_CASE_THREE_OPEN]);
  $display("METRIC fmt2k_bypass_latency_cycles %0d", latency_max);
  if (latency_max > 24) error($sformatf("error-free latency %0d cycles, limit 24", latency_max));
  if (fmt_cases[FMT_CASE_BYPASS_OVER_BYPASS] == 0)
    error("no bypass packet opened inside another, so the case of the design review was not reached");
  if (fmt_cases[FMT_CASE_THREE_OPEN] == 0)
    error("two bypass packets and a decoded packet were never open together");
  fmt_report();
endtask

// THROUGHPUT
// Every job 2 KiB, hard reads at the raw BER of +ber, data out always ready. The target is
// 6 GB/s on the cores alone (+bf_off) and 11 GB/s with the tier on. The sense port's busy share
// and the gap from one packet's TLAST to the next packet's first beat are reported.
task automatic test_fmt_throughput();
  int tag;
  bit idle;
  real seconds;
  real gbps;
  real target;
  longint span;
  format_mask = 32'hFFFF_FFFF;
  set_ns_format(32'hFFFF_FFFF);
  tr_min = 20;
  tr_max = 60;
  gap_max = 0;
  rd_ready_pct = 100;
  job_valid_pct = 100;
  data_ready_pct = 100;
  first_in_cycle = -1;
  packets_out = 0;
  user_bytes_out = 0;
  sense_measure_start();
  for (int index = 0; index < job_count; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  wait_idle(job_count * 5000, idle);
  span = last_out_cycle - first_in_cycle;
  seconds = real'(span) / 450.0e6;
  gbps = real'(user_bytes_out) / seconds / 1.0e9;
  target = cfg_bf_enable ? 11.0 : 6.0;
  $display("INFO %0d codewords out in %0d cycles, first sense beat to last data beat, BF_ENABLE %0b",
           packets_out, span, cfg_bf_enable);
  $display("INFO sense port busy in %0d of %0d cycles; %0d gaps, mean %0.1f and longest %0d cycles, of which %0.1f waiting for TREADY",
           sense_busy_cycles, span, sense_gap_count,
           real'(sense_gap_sum) / real'((sense_gap_count > 0) ? sense_gap_count : 1),
           sense_gap_max,
           real'(sense_wait_sum) / real'((sense_gap_count > 0) ? sense_gap_count : 1));
  $display("METRIC fmt2k_throughput_%s_gbps %0.3f", cfg_bf_enable ? "bf" : "cores", gbps);
  $display("METRIC fmt2k_sense_busy_share_%s %0.3f", cfg_bf_enable ? "bf" : "cores",
           real'(sense_busy_cycles) / real'(span));
  $display("METRIC fmt2k_sense_gap_mean_%s %0.2f", cfg_bf_enable ? "bf" : "cores",
           real'(sense_gap_sum) / real'((sense_gap_count > 0) ? sense_gap_count : 1));
  if (packets_out != job_count)
    error($sformatf("%0d of %0d codewords released", packets_out, job_count));
  if (gbps < target) error($sformatf("throughput %0.3f GB/s, target %0.0f", gbps, target));
  if (cfg_bf_enable && bf_results_seen < job_count / 2)
    error($sformatf("only %0d of %0d codewords went to a BF engine", bf_results_seen, job_count));
  fmt_report();
endtask

// CORNER CASES IN 2 KIB
// Errors in parity columns 65 to 72 alone, spread and in single columns.
task automatic test_fmt_parity_only();
  int tag;
  bit idle;
  int counts[6] = '{1, 3, 8, 24, 48, 96};
  int first;
  int last;
  fmt_split_namespaces();
  first = `PLS_INFO_COLS_2K;
  last = `PLS_COLS_2K - 1;
  foreach (counts[index]) submit_new_fmt(1, PAGE_FLIPS, 0.0, counts[index], first, last, FAULT_NONE, 0, tag);
  for (int col = first; col <= last; col++) submit_new_fmt(1, PAGE_FLIPS, 0.0, 6, col, col, FAULT_NONE, 0, tag);
  submit_new_fmt(1, PAGE_FLIPS, 0.0, 40, last - 1, last, FAULT_NONE, 0, tag);
  wait_idle(400000, idle);
  fmt_report();
  if (completions_by_fmt[1][PLS_STATUS_OK] < 10)
    error($sformatf("only %0d parity-only 2 KiB codewords released", completions_by_fmt[1][PLS_STATUS_OK]));
endtask

// The weight-3 parity column of the 2 KiB code
function automatic int fmt_weight_three_column();
  int handle;
  int found;
  found = -1;
  handle = cw_alloc_fmt(1);
  for (int col = `PLS_INFO_COLS_2K; col < `PLS_COLS_2K && found < 0; col++) begin
    void'(pls_cw_random(handle, 1));
    void'(pls_cw_flip_bit(handle, col, 0));
    if (pls_cw_syndrome_weight(handle) == 3) found = col;
  end
  pls_cw_free(handle);
  return found;
endfunction

function automatic bit fmt_correctable(int handle);
  expect_t probe;
  int saved;
  saved = cfg_syn_ceiling;
  cfg_syn_ceiling = 32 * z;
  probe = expect_hard_step_fmt(handle, 0, 1);
  cfg_syn_ceiling = saved;
  if (probe.owned && probe.data_handle >= 0) pls_cw_free(probe.data_handle);
  return probe.status == PLS_STATUS_OK && !probe.bypass;
endfunction

// A 2 KiB page of syndrome weight w is decoded with SYN_CEILING 2w and 2w + 1, whose halves are
// w, and one of weight w + 1 ends UNCORRECTABLE without a decode. RETRY_LIMIT is 0. A 4 KiB page
// of weight 2w + 1 then passes at SYN_CEILING 2w + 1, so the setting is halved for 2 KiB only.
task automatic test_fmt_ceiling();
  bit idle;
  int column;
  int pairs;
  fmt_split_namespaces();
  column = fmt_weight_three_column();
  $display("INFO 2 KiB weight-3 column %0d", column);
  if (column < 0) begin
    error("no 2 KiB parity column of weight 3");
    return;
  end
  pairs = 0;
  for (int attempt = 0; attempt < 80 && pairs < 4; attempt++) begin
    int handles[2];
    int weights[2];
    int low;
    int block;
    int tag;
    int ns;
    block = 2700 + 2 * attempt;
    for (int side = 0; side < 2; side++) begin
      handles[side] = make_page_fmt(15, block + side, 4, 5, PAGE_FLIPS, 0.0, $urandom_range(10, 3), 0,
                                    `PLS_COLS_2K - 1, 1);
      if (side == 1) void'(pls_cw_flip_n(handles[side], 1, column, column));
      weights[side] = pls_cw_syndrome_weight(handles[side]);
    end
    if (weights[1] != weights[0] + 1 && weights[0] != weights[1] + 1) continue;
    if (!fmt_correctable(handles[0]) || !fmt_correctable(handles[1])) continue;
    low = (weights[0] < weights[1]) ? 0 : 1;
    pairs++;
    // an odd setting halves to the same ceiling as the even one below it
    set_syn_ceiling(2 * weights[low] + (pairs % 2));
    $display("INFO SYN_CEILING %0d: 2 KiB pages at %0d and %0d", cfg_syn_ceiling, weights[low],
             weights[1 - low]);
    ns = ns_of_format(1);
    tag = 2 * pairs;
    tag_in_use[tag] = 1;
    submit_on_ns(tag, ns, 15, block + low, 4, 5, FAULT_NONE, 0, 0);
    tag_in_use[tag + 1] = 1;
    submit_on_ns(tag + 1, ns, 15, block + 1 - low, 4, 5, FAULT_NONE, 0, 0);
    wait_idle(100000, idle);
    if (last_status[tag] != PLS_STATUS_OK)
      error($sformatf("2 KiB weight %0d at SYN_CEILING %0d was not decoded", weights[low],
                      cfg_syn_ceiling));
    if (last_status[tag + 1] != PLS_STATUS_UNCORRECTABLE)
      error($sformatf("2 KiB weight %0d at SYN_CEILING %0d did not end UNCORRECTABLE without a decode",
                      weights[1 - low], cfg_syn_ceiling));
  end
  if (pairs < 4) error($sformatf("only %0d 2 KiB page pairs one weight apart found", pairs));

  // the 4 KiB code keeps the whole setting
  begin
    int handle;
    int weight;
    int tag;
    int block;
    for (int attempt = 0; attempt < 40; attempt++) begin
      block = 3900 + attempt;
      handle = make_page_fmt(16, block, 4, 1, PAGE_FLIPS, 0.0, $urandom_range(8, 3), 0,
                             `PLS_COLS - 1, 0);
      weight = pls_cw_syndrome_weight(handle);
      if (correctable(handle) && weight > 2 && weight % 2 == 1) break;
    end
    set_syn_ceiling(weight);
    tag = 40;
    tag_in_use[tag] = 1;
    submit_on_ns(tag, ns_of_format(0), 16, block, 4, 1, FAULT_NONE, 0, 0);
    wait_idle(100000, idle);
    if (last_status[tag] != PLS_STATUS_OK)
      error($sformatf("4 KiB weight %0d at SYN_CEILING %0d was not decoded", weight, cfg_syn_ceiling));
  end
  set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
  fmt_report();
endtask

// ERASED_THRESHOLD is compared halved for 2 KiB: zero counts at the half are erased and one
// above is not, for an even and an odd setting. A 4 KiB page one above the half stays erased.
task automatic test_fmt_erased();
  int tag;
  bit idle;
  bit [31:0] settings[2] = '{32'd256, 32'd201};
  fmt_split_namespaces();
  foreach (settings[index]) begin
    int half;
    int erased_before;
    cfg_erased_threshold = int'(settings[index]);
    axil_write(`PLS_REG_ERASED_THRESHOLD, settings[index]);
    mirror_config();
    half = cfg_erased_threshold >> 1;
    erased_before = completions_by_fmt[1][PLS_STATUS_ERASED];
    submit_new_fmt(1, PAGE_ERASED, 0.0, 0, 0, 0, FAULT_NONE, 0, tag);
    submit_new_fmt(1, PAGE_ERASED, 0.0, half, 0, 0, FAULT_NONE, 0, tag);
    submit_new_fmt(1, PAGE_ERASED, 0.0, half + 1, 0, 0, FAULT_NONE, 0, tag);
    submit_new_fmt(0, PAGE_ERASED, 0.0, half + 1, 0, 0, FAULT_NONE, 0, tag);
    submit_new_fmt(0, PAGE_ERASED, 0.0, cfg_erased_threshold + 1, 0, 0, FAULT_NONE, 0, tag);
    submit_new_fmt(1, PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, 0, tag);
    wait_idle(100000, idle);
    if (completions_by_fmt[1][PLS_STATUS_ERASED] - erased_before != 2)
      error($sformatf("ERASED_THRESHOLD %0d: %0d 2 KiB pages erased, expected 2", cfg_erased_threshold,
                      completions_by_fmt[1][PLS_STATUS_ERASED] - erased_before));
  end
  fmt_report();
endtask

// WRONG LENGTHS
// A 146-beat packet for a 2 KiB read and a 73-beat packet for a 4 KiB read each end their job
// READ_ERROR, as do 72 and 74 beats for a 2 KiB read. Clean jobs of both formats follow each.
task automatic test_fmt_wrong_length();
  int tag;
  bit idle;
  int faults[3] = '{FAULT_OTHER_LENGTH, FAULT_SHORT, FAULT_LONG};
  fmt_split_namespaces();
  for (int round = 0; round < 4; round++) begin
    foreach (faults[index]) begin
      submit_new_fmt(1, PAGE_BER, 1.0e-3, 0, 0, 0, faults[index], 0, tag);
      submit_new_fmt(1, PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, 0, tag);
      submit_new_fmt(0, PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, 0, tag);
    end
    submit_new_fmt(0, PAGE_BER, 1.0e-3, 0, 0, 0, FAULT_OTHER_LENGTH, 0, tag);
    submit_new_fmt(0, PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, 0, tag);
    submit_new_fmt(1, PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, 0, tag);
    wait_idle(200000, idle);
  end
  fmt_report();
  if (completions_by_fmt[1][PLS_STATUS_READ_ERROR] != 12 || completions_by_fmt[0][PLS_STATUS_READ_ERROR] != 4)
    error($sformatf("READ_ERROR on %0d 2 KiB and %0d 4 KiB jobs, expected 12 and 4",
                    completions_by_fmt[1][PLS_STATUS_READ_ERROR],
                    completions_by_fmt[0][PLS_STATUS_READ_ERROR]));
  if (fmt_cases[FMT_CASE_LONG_FOR_2K] != 4 || fmt_cases[FMT_CASE_SHORT_FOR_4K] != 4)
    error("the packets of the other format's length were not all sent");
endtask

// NS_FORMAT AT THE DESCRIPTOR PORT
// Descriptors of erased pages, which end ERASED in either format, in namespace 3 while
// NS_FORMAT toggles bit 3 close to each handshake. The format of every read request must follow
// the rule that a write handshaken in H is seen by a descriptor handshaken in D if H < D.
longint fmt_job_taken[int];  // tag -> cycle of the descriptor handshake

always @(posedge clk) begin
  if (!block_reset && job_valid && job_ready) fmt_job_taken[int'(job_tag)] = cycle;
end

task automatic test_fmt_ns_edge();
  int offsets[int];
  int tag;
  bit idle;
  int handle;
  job_valid_pct = 100;
  fmt_split_namespaces();
  for (int round = 0; round < 60; round++) begin
    longint written;
    job_t job;
    int lead;
    wait_free_tag(tag);
    // an all-ones page reads erased in either format
    handle = make_page_fmt(7, next_block, 4, 2, PAGE_ERASED, 0.0, 0, 0, 0, 0);
    page_fmt.delete(location_key(7, next_block, 4, 2));
    job.tag = `PLS_TAG_W'(tag);
    job.die = 7;
    job.block = `PLS_BLOCK_W'(next_block);
    job.page = 4;
    job.cw = 2;
    job.block_class = 0;
    job.ns = 3;
    job.duplicate = 0;
    job.expected = expect_hard_step_fmt(handle, 7, 0);
    job.expected.fmt = -1;
    job.expected.ns = 3;
    job.expected.location = location_key(7, next_block, 4, 2);
    job.expected.page_key = job.expected.location;
    next_block++;
    // the descriptor goes out up to 5 cycles before or 6 after the write starts
    lead = $urandom_range(11, 0) - 5;
    fork
      begin
        repeat ((lead > 0) ? lead : 0) @(posedge clk);
        tag_in_use[tag] = 1;
        job_queue.push_back(job);
      end
      begin
        repeat ((lead < 0) ? -lead : 0) @(posedge clk);
        axil_write(`PLS_REG_NS_FORMAT, cfg_ns_format ^ 32'h0000_0008);
      end
    join
    written = ns_format_writes[$].at;
    wait_idle(20000, idle);
    if (fmt_job_taken.exists(tag)) begin
      int offset;
      offset = int'(fmt_job_taken[tag] - written);
      if (offset >= -3 && offset <= 3) begin
        if (!offsets.exists(offset)) offsets[offset] = 0;
        offsets[offset]++;
      end
    end
  end
  foreach (offsets[offset])
    $display("INFO descriptor %0d cycles after the NS_FORMAT write: %0d times", offset, offsets[offset]);
  for (int offset = -1; offset <= 1; offset++)
    if (!offsets.exists(offset))
      error($sformatf("no descriptor handshake %0d cycles after an NS_FORMAT write", offset));
  fmt_report();
endtask

// NS_FORMAT WHILE JOBS WALK
// Jobs of namespace 5 walk the retry table in 2 KiB, and NS_FORMAT turns namespace 5 to 4 KiB
// while they walk. Jobs in flight keep their format on every read, and later jobs of namespace
// 5 read in 4 KiB. The namespace then turns back with 4 KiB jobs walking.
task automatic test_fmt_ns_switch();
  bit idle;
  int dies[$];
  use_nand = 1;
  fmt_split_namespaces();
  program_retry_walk(31);
  for (int die = 0; die < `PLS_DIES; die++) set_sticky(die, 0);
  enable_ladder(1, 0, -1);
  for (int round = 0; round < 2; round++) begin
    int fmt;
    int switched;
    fmt = (round == 0) ? 1 : 0;
    set_ns_format(fmt ? (cfg_ns_format | 32'h20) : (cfg_ns_format & ~32'h20));
    format_mask = cfg_ns_format;
    switched = fmt_cases[FMT_CASE_NS_WRITE_ACTIVE];
    for (int die = 0; die < 8; die++) fmt_walk_job(die, 5, 3 + die % 4);
    // the jobs are on their way when the first read of each is out
    wait_cycles(600);
    set_ns_format(cfg_ns_format ^ 32'h20);
    format_mask = cfg_ns_format;
    if (fmt_cases[FMT_CASE_NS_WRITE_ACTIVE] == switched)
      error("NS_FORMAT changed with no job of the namespace active");
    for (int die = 8; die < 16; die++) fmt_walk_job(die, 5, 2);
    wait_idle(800000, idle);
  end
  fmt_report();
  if (reads_by_fmt[0] == 0 || reads_by_fmt[1] == 0) error("reads of one format only");
endtask

// A TLC job in namespace `ns` on a fresh page whose retention shift suits the entry `ahead`
// places past the die's sticky entry, so the walk reads that many entries first.
task automatic fmt_walk_job(input int die, input int ns, input int ahead);
  int block;
  int page;
  int cw;
  int tag;
  int fmt;
  job_t job;
  fmt = int'(cfg_ns_format[ns]);
  while (die_mode_active[2 * die] != 0) @(posedge clk);
  new_nand_page_fmt(die, 0, retry_target_shift(0, (pls_cfg_get_sticky(die) + ahead) % `PLS_ENTRIES),
                    -1, fmt, block, page, cw);
  wait_free_tag(tag);
  build_format_job(tag, ns, die, block, page, cw, 0, job);
  queue_mode_job(job);
endtask

// RESET WITH BOTH SIZES
// Reset comes while every core decodes and a rebuild member read is out, with jobs of both
// sizes in flight. The rebuild test's own run does it with the split namespaces.
task automatic test_fmt_reset_mixed();
  format_mask = FMT_SPLIT_MASK;
  set_ns_format(FMT_SPLIT_MASK);
  for (int ns = 0; ns < `PLS_NAMESPACES; ns++) submit_namespaces.push_back(ns);
  test_rebuild_reset();
  fmt_report();
  if (fmt_cases[FMT_CASE_RESET_MIXED] == 0) error("no reset came with jobs of both sizes in flight");
endtask

// STATISTICS OF MIXED SIZES
// Intervals of eight codewords with known corrected bits: all 4 KiB, all 2 KiB and mixed. The
// raw BER sum adds a 2 KiB codeword's bits twice, and the histogram, minimum, maximum, sum and
// mean take them once. Expected values are computed here from the completions.
int          fmt_stats_flips[$];
int          fmt_stats_fmts[$];

always @(posedge clk) begin
  if (!block_reset && cpl_valid && cpl_ready && expected.exists(int'(cpl_tag)) &&
      int'(cpl_status) == PLS_STATUS_OK) begin
    fmt_stats_flips.push_back(int'(cpl_flips));
    fmt_stats_fmts.push_back(job_fmt.exists(int'(cpl_tag)) ? job_fmt[int'(cpl_tag)] : 0);
  end
end

task automatic test_fmt_stats_mixed();
  int tag;
  bit idle;
  bit [31:0] value;
  int mixes[3] = '{0, 8, 3};  // 2 KiB codewords of the eight
  fmt_split_namespaces();
  // bins 4 bits wide, intervals of 8 codewords
  axil_write(`PLS_AXIL_ADDR_W'(PLS_STATS_CONTROL), 32'h0000_0302);
  foreach (mixes[index]) begin
    longint sum;
    longint ber_sum;
    longint want_ber;
    int least;
    int most;
    int weight_bins[16];
    bit [31:0] sequence_before;
    fmt_stats_flips.delete();
    fmt_stats_fmts.delete();
    axil_read(`PLS_AXIL_ADDR_W'(PLS_STATS_SEQUENCE), sequence_before);
    for (int cw = 0; cw < 8; cw++) begin
      int fmt;
      fmt = (cw < mixes[index]) ? 1 : 0;
      // one released as read, the others decoded with a few errors in information columns
      if (cw == 7) submit_new_fmt(fmt, PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, 0, tag);
      else submit_new_fmt(fmt, PAGE_FLIPS, 0.0, 1 + 3 * cw, 0, fmt_info_cols(fmt) - 1, FAULT_NONE, 0, tag);
      wait_idle(100000, idle);
    end
    if (fmt_stats_flips.size() != 8) begin
      error($sformatf("interval %0d: %0d of 8 codewords released OK", index, fmt_stats_flips.size()));
      continue;
    end
    sum = 0;
    ber_sum = 0;
    least = 'hFFFF;
    most = 0;
    foreach (weight_bins[bin]) weight_bins[bin] = 0;
    foreach (fmt_stats_flips[cw]) begin
      sum += fmt_stats_flips[cw];
      ber_sum += (fmt_stats_fmts[cw] != 0) ? 2 * fmt_stats_flips[cw] : fmt_stats_flips[cw];
      if (fmt_stats_flips[cw] < least) least = fmt_stats_flips[cw];
      if (fmt_stats_flips[cw] > most) most = fmt_stats_flips[cw];
      weight_bins[(fmt_stats_flips[cw] >> 2 > 15) ? 15 : fmt_stats_flips[cw] >> 2]++;
    end
    if (mixes[index] > 0 && mixes[index] < 8) fmt_cases[FMT_CASE_MIXED_INTERVAL]++;
    want_ber = (ber_sum << 32) / (longint'(8) * `PLS_COLS * Z);
    axil_read(`PLS_AXIL_ADDR_W'(PLS_STATS_SEQUENCE), value);
    if (value != sequence_before + 1)
      error($sformatf("interval %0d: STATS_SEQUENCE %0d, expected %0d", index, value, sequence_before + 1));
    fmt_stats_check(index, PLS_STATS_COUNT, 8, "STATS_COUNT");
    fmt_stats_check(index, PLS_STATS_SUM, sum, "STATS_SUM");
    fmt_stats_check(index, PLS_STATS_MIN, least, "STATS_MIN");
    fmt_stats_check(index, PLS_STATS_MAX, most, "STATS_MAX");
    fmt_stats_check(index, PLS_STATS_MEAN, (sum << 8) / 8, "STATS_MEAN");
    fmt_stats_check(index, PLS_STATS_RAW_BER, want_ber, "STATS_RAW_BER");
    for (int bin = 0; bin < 16; bin++)
      fmt_stats_check(index, PLS_STATS_HIST_BASE + 4 * bin, weight_bins[bin], $sformatf("STATS_HIST[%0d]", bin));
    $display("INFO interval %0d: %0d of 8 codewords 2 KiB, sum %0d, raw BER sum %0d, STATS_RAW_BER %0d",
             index, mixes[index], sum, ber_sum, want_ber);
  end
  fmt_report();
endtask

task automatic fmt_stats_check(input int interval, input int address, input longint want,
                               input string name);
  bit [31:0] value;
  axil_read(`PLS_AXIL_ADDR_W'(address), value);
  if (longint'(value) != want)
    error($sformatf("interval %0d: %s reads %0d, expected %0d", interval, name, value, want));
endtask

// WRITE-PATH FRAMING IN BOTH FORMATS
// Namespaces 0 and 1 start 4 KiB and 2 KiB. Each step queues one codeword in one of them,
// framed, with an early TLAST or with TLAST missing, and NS_FORMAT changes between codewords and
// once inside one. A 4 KiB codeword cut at beat 72 gives 73 beats, the length of a 2 KiB
// codeword, and only the framing flag tells them apart.
task automatic test_fmt_write_framing();
  int steps;
  int framing_errors;
  bit [31:0] value;
  wr_valid_pct = 70;
  wr_ready_pct = 70;
  format_mask = 32'h0000_0002;
  set_ns_format(32'h0000_0002);
  write_set_crc_insert(1'b1);
  steps = 0;
  framing_errors = 0;
  for (int round = 0; round < 3; round++) begin
    for (int ns = 0; ns < 2; ns++) begin
      for (int kind = 0; kind < 4; kind++) begin
        int fmt;
        fmt = int'(cfg_ns_format[ns]);
        write_ns = `PLS_NS_W'(ns);
        case (kind)
          0: write_queue(WRITE_RANDOM, fmt_info_cols(fmt), 1);
          1: write_queue(WRITE_RANDOM, (fmt != 0) ? $urandom_range(63, 1) : 73, 1);
          2: begin
            // TLAST missing on the last information beat, so the codeword runs on to a later
            // TLAST, which for 2 KiB falls where a 4 KiB codeword's beat 72 would be
            write_queue(WRITE_RANDOM, fmt_info_cols(fmt), 0);
            write_queue(WRITE_RANDOM, (fmt != 0) ? 73 - fmt_info_cols(fmt) : 5, 1);
          end
          default: write_queue(WRITE_RANDOM, fmt_info_cols(fmt), 1);
        endcase
        if (kind == 1 || kind == 2) framing_errors++;
        steps++;
        write_wait_done(20000, $sformatf("step %0d", steps));
        // between codewords, and on the last kind while the next codeword streams
        if (kind == 3) begin
          write_ns = `PLS_NS_W'(ns);
          write_queue(WRITE_RANDOM, fmt_info_cols(fmt), 1);
          wait_cycles($urandom_range(40, 5));
          set_ns_format(cfg_ns_format ^ 32'h0000_0003);
          write_wait_done(20000, $sformatf("step %0d, written inside", steps));
        end else begin
          set_ns_format(cfg_ns_format ^ (32'h1 << $urandom_range(1, 0)));
        end
        format_mask = cfg_ns_format;
      end
    end
  end
  axil_read(`PLS_REG_ERROR, value);
  if (!value[`PLS_ERR_WRITE_FRAMING]) error("ERROR.WRITE_FRAMING not set after framing errors");
  $display("INFO write path: %0d codewords checked; by format and framing 4K %0d/%0d/%0d, 2K %0d/%0d/%0d",
           write_packets_checked, write_by_fmt_kind[0][0], write_by_fmt_kind[0][1],
           write_by_fmt_kind[0][2], write_by_fmt_kind[1][0], write_by_fmt_kind[1][1],
           write_by_fmt_kind[1][2]);
  for (int fmt = 0; fmt < 2; fmt++)
    for (int kind = 0; kind < 3; kind++)
      if (write_by_fmt_kind[fmt][kind] == 0)
        error($sformatf("no %s write codeword of framing kind %0d", fmt_name(fmt), kind));
  if (fmt_cases[FMT_CASE_NS_WRITE_WRITE_PATH] == 0)
    error("NS_FORMAT was never written inside a write-path codeword");
endtask

// NS_FORMAT AT THE WRITE PATH
// Codewords in namespace 2 while NS_FORMAT toggles bit 2 close to each first beat. The monitor
// takes the format by the rule that a write handshaken in H is seen by a first beat in F if
// H < F, and checks each output packet's length and TUSER against it.
task automatic test_fmt_write_edge();
  int offsets[int];
  wr_valid_pct = 100;
  wr_ready_pct = 100;
  write_set_crc_insert(1'b1);
  for (int round = 0; round < 40; round++) begin
    longint written;
    longint first;
    int lead;
    lead = $urandom_range(11, 0) - 5;
    write_wait_done(20000, $sformatf("round %0d", round));
    fork
      begin
        repeat ((lead > 0) ? lead : 0) @(posedge clk);
        write_ns = 2;
        write_queue(WRITE_RANDOM, `PLS_INFO_COLS_2K, 1);
      end
      begin
        repeat ((lead < 0) ? -lead : 0) @(posedge clk);
        axil_write(`PLS_REG_NS_FORMAT, cfg_ns_format ^ 32'h0000_0004);
      end
    join
    written = ns_format_writes[$].at;
    // 65 beats are a 2 KiB codeword, or a 4 KiB one with an early TLAST
    write_wait_done(20000, $sformatf("round %0d", round));
    first = write_in_first_cycle;
    if (trace)
      $display("TRACE %0d codeword %0d: NS_FORMAT written in %0d, first beat in %0d", cycle,
               write_in_number - 1, written, first);
    if (first - written >= -3 && first - written <= 3) begin
      if (!offsets.exists(int'(first - written))) offsets[int'(first - written)] = 0;
      offsets[int'(first - written)]++;
    end
  end
  write_wait_done(20000, "write edge");
  foreach (offsets[offset])
    $display("INFO first beat %0d cycles after the NS_FORMAT write: %0d times", offset, offsets[offset]);
  for (int offset = -1; offset <= 1; offset++)
    if (!offsets.exists(offset))
      error($sformatf("no write-path first beat %0d cycles after an NS_FORMAT write", offset));
endtask

// LADDER AGAINST THE MODEL
// 64 jobs of both sizes and both cell modes on the model's channel with retry walk, soft read
// and rebuild, every read request (die, kind, entry offsets, mode, format) compared with the
// model's ladder, with status, step, read count and released bit. At most one job runs per die
// and mode, so the model's sticky entries follow the block's. Rebuild stripes are dies 24 to 27,
// one stripe at a time, and the other jobs use dies 0 to 23, outside STRIPE_MASK.
localparam int FMT_STRIPE_DIES = 32'h0F00_0000;

int fmt_ladder_counts[2][2][4];  // by format and mode: OK first read, OK walk or soft, rebuild, other

task automatic test_fmt_ladder();
  bit idle;
  int eol;
  int stripe_tag;
  bit [31:0] capability;
  bit rebuild;
  use_nand = 1;
  data_ready_pct = 85;
  cpl_ready_pct = 85;
  fmt_split_namespaces();
  axil_read(`PLS_REG_CAPABILITY, capability);
  rebuild = (capability & PLS_CAPABILITY_REBUILD_MASK) != 0;
  eol = pls_model_qlc_eol_shift();
  for (int die = 0; die < `PLS_DIES; die++) cfg_sticky[die] = $urandom_range(12, 0);
  program_retry_walk(31);
  set_class_mode(4'b1100);
  program_qlc_table(2);
  program_qlc_table(3);
  for (int die = 0; die < `PLS_DIES; die++) set_sticky_mode(die, 1, (die % 2 == 0) ? 0 : $urandom_range(31, 0));
  enable_ladder(1, 1, FMT_STRIPE_DIES);
  stripe_tag = -1;

  for (int index = 0; index < job_count; index++) begin
    int fmt;
    int mode;
    int block_class;
    int ns;
    int tag;
    job_t job;
    fmt = $urandom_range(1, 0);
    mode = $urandom_range(1, 0);
    block_class = 2 * mode + $urandom_range(1, 0);
    ns = ns_of_format(fmt);
    if (rebuild && index % 8 == 5) begin
      // one stripe at a time, so that its members meet no other job's sticky entries
      while (stripe_tag >= 0 && tag_in_use[stripe_tag]) @(posedge clk);
      fmt_stripe_job(fmt, mode, block_class, ns, stripe_tag);
      fmt_ladder_counts[fmt][mode][2]++;
      continue;
    end
    begin
      int pairs[$];
      int die;
      int shift;
      int block;
      int page;
      int cw;
      int pick;
      forever begin
        pairs.delete();
        for (int candidate = 0; candidate < 24; candidate++)
          if (die_mode_active[2 * candidate + mode] == 0) pairs.push_back(candidate);
        if (pairs.size() > 0) break;
        @(posedge clk);
      end
      die = pairs[$urandom_range(pairs.size() - 1, 0)];
      pick = $urandom_range(99, 0);
      if (mode != 0) shift = (pick < 60) ? eol : (pick < 80) ? eol / 2 : 0;
      else if (pick < 70)
        shift = retry_target_shift(block_class, (pls_cfg_get_sticky(die) + $urandom_range(3, 0)) %
                                   `PLS_ENTRIES) + $urandom_range(2, 0) - 1;
      else shift = $urandom_range(30, 0);
      if (shift < 0) shift = 0;
      new_nand_page_fmt(die, mode, shift, -1, fmt, block, page, cw);
      wait_free_tag(tag);
      build_format_job(tag, ns, die, block, page, cw, block_class, job);
      if (job.expected.status == PLS_STATUS_OK && job.expected.reads == 1) fmt_ladder_counts[fmt][mode][0]++;
      else if (job.expected.status == PLS_STATUS_OK) fmt_ladder_counts[fmt][mode][1]++;
      else fmt_ladder_counts[fmt][mode][3]++;
      queue_mode_job(job);
    end
  end
  wait_idle(job_count * 200000, idle);
  for (int fmt = 0; fmt < 2; fmt++)
    for (int mode = 0; mode < 2; mode++)
      $display("INFO model ladders %s %s: %0d OK at the first read, %0d OK later, %0d rebuilt, %0d other",
               fmt_name(fmt), mode ? "QLC" : "TLC", fmt_ladder_counts[fmt][mode][0],
               fmt_ladder_counts[fmt][mode][1], fmt_ladder_counts[fmt][mode][2],
               fmt_ladder_counts[fmt][mode][3]);
  report_modes();
  fmt_report();
  check_sticky_tables("after the mixed ladder");
  if (reads_by_fmt[0] == 0 || reads_by_fmt[1] == 0 || reads_by_mode[0] == 0 || reads_by_mode[1] == 0)
    error("the ladder did not read both sizes in both modes");
  if (rebuild && fmt_cases[FMT_CASE_MEMBER_READ] == 0) error("no 2 KiB rebuild member was read");
  if (cfg_soft_en && fmt_cases[FMT_CASE_SOFT_READ] == 0) error("no 2 KiB job read soft");
endtask

// A job on a stripe over dies 24 to 27 whose own page has a bad CRC, so that no own read
// releases and it walks the table, reads soft and rebuilds.
task automatic fmt_stripe_job(input int fmt, input int mode, input int block_class, input int ns,
                              output int tag);
  int dies[$];
  int mask;
  int die;
  int block;
  int page;
  int original;
  int bad;
  job_t job;
  while (dies.size() < 4) begin
    int candidate;
    candidate = 24 + $urandom_range(3, 0);
    if (!(candidate inside {dies})) dies.push_back(candidate);
  end
  mask = 0;
  foreach (dies[index]) mask |= 1 << dies[index];
  die = dies[0];
  block = next_block++;
  page = middle_page();
  foreach (dies[index]) begin
    if (mode != 0) void'(pls_nand_set_mode(dies[index], block, 1));
    void'(pls_nand_set_noise(dies[index], block, MEMBER_CLEAN));
  end
  original = program_stripe_fmt(mask, dies[$urandom_range(3, 0)], block, page, 0, die, fmt);
  bad = cw_alloc_fmt(fmt);
  void'(pls_cw_random(bad, 0));
  void'(nand_program(die, block, page, 0, bad));
  pls_cw_free(bad);
  wait_free_tag(tag);
  build_format_job(tag, ns, die, block, page, 0, block_class, job);
  if (job.expected.status == PLS_STATUS_OK && pls_cw_diff(job.expected.data_handle, original) != 0)
    error($sformatf("tag %0d: the model's rebuilt codeword is not the stripe's die %0d", tag, die));
  pls_cw_free(original);
  queue_mode_job(job);
endtask
