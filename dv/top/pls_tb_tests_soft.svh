// LADDER SETTINGS
// CONTROL takes the soft step and rebuild as asked, and the bits stay 0 where the build
// leaves the unit out. The model's copy follows what the block reads back.
task automatic enable_ladder(input bit soft_step, input bit rebuild_step, input int mask);
  bit [31:0] capability;
  bit [31:0] value;
  bit [31:0] want;
  axil_read(`PLS_REG_CAPABILITY, capability);
  cfg_soft_en = soft_step && (capability & PLS_CAPABILITY_SOFT_MASK) != 0;
  cfg_rebuild_en = rebuild_step && (capability & PLS_CAPABILITY_REBUILD_MASK) != 0;
  cfg_stripe_mask = mask;
  axil_write(`PLS_REG_STRIPE_MASK, mask);
  axil_write(`PLS_REG_CONTROL, (32'd1 << `PLS_CTRL_ENABLE) | (32'(soft_step) << `PLS_CTRL_SOFT_EN) |
                                   (32'(rebuild_step) << `PLS_CTRL_REBUILD_EN));
  axil_read(`PLS_REG_CONTROL, value);
  want = (32'd1 << `PLS_CTRL_ENABLE) | (32'(cfg_soft_en) << `PLS_CTRL_SOFT_EN) |
      (32'(cfg_rebuild_en) << `PLS_CTRL_REBUILD_EN);
  if (value != want)
    error($sformatf("CONTROL reads 0x%0h, expected 0x%0h with CAPABILITY 0x%0h", value, want,
                    capability));
  axil_read(`PLS_REG_STRIPE_MASK, value);
  if (value != 32'(mask)) error($sformatf("STRIPE_MASK reads 0x%08h, written 0x%08h", value, mask));
  mirror_config();
endtask

task automatic set_retry_limit(input int limit);
  cfg_retry_limit = limit;
  axil_write(`PLS_REG_RETRY, (cfg_retry_limit << PLS_RETRY_LIMIT_SHIFT) |
                                 (cfg_soft_delta << PLS_RETRY_SOFT_DELTA_SHIFT));
  mirror_config();
endtask

// NAND NOISE
// Raw BER of a centre read at zero offsets on middle pages, for one noise setting.
localparam int CALIBRATION_DIE = 31;
localparam int CALIBRATION_BLOCK = 65000;
localparam int CALIBRATION_PAGES = 4;

function automatic real nand_ber(input int percent);
  int written;
  int sensed;
  int flipped;
  bit [`PLS_OFFSETS_W-1:0] centre;
  centre = '0;
  written = pls_cw_alloc();
  sensed = pls_cw_alloc();
  flipped = 0;
  for (int index = 0; index < CALIBRATION_PAGES; index++) begin
    void'(pls_cw_random(written, 1));
    void'(pls_nand_program(CALIBRATION_DIE, CALIBRATION_BLOCK + index, 4, 0, written));
    void'(pls_nand_set_noise(CALIBRATION_DIE, CALIBRATION_BLOCK + index, percent));
    void'(pls_nand_read(sensed, CALIBRATION_DIE, CALIBRATION_BLOCK + index, 4, 0, centre, 0, 0));
    flipped += pls_cw_diff(written, sensed);
  end
  pls_cw_free(written);
  pls_cw_free(sensed);
  return real'(flipped) / real'(CALIBRATION_PAGES * `PLS_COLS * z);
endfunction

// The noise setting whose centre read comes closest to the target raw BER.
function automatic int noise_for_ber(input real target);
  int low;
  int high;
  low = 10;
  high = 1000;
  while (high - low > 1) begin
    int middle;
    middle = (low + high) / 2;
    if (nand_ber(middle) < target) low = middle;
    else high = middle;
  end
  $display("INFO noise %0d%% of nominal gives raw BER %g on the centre read, target %g", high,
           nand_ber(high), target);
  return high;
endfunction

// Middle pages read three levels, so every job of the soft tests uses one.
function automatic int middle_page();
  return 3 * $urandom_range(1364, 0) + 1;
endfunction

// LADDER JOBS
int ladder_soft_reads;  // model jobs with a soft read
int ladder_soft_ok;  // model jobs released OK at the soft step
int ladder_rebuilds;  // model jobs with a member read

// One job with its expected completion and read list from the model's ladder. With
// fault_read >= 0 the channel faults that read of the model's list, and the job must end
// READ_ERROR at its step after exactly that many reads plus one.
task automatic submit_ladder(input int tag, input int die, input int block, input int page,
                             input int cw, input int block_class, input int fault_read,
                             output expect_t want);
  longint key;
  int ns;
  key = location_key(die, block, page, cw);
  ns = pick_submit_ns();
  if (page_fmt.exists(key) && int'(cfg_ns_format[ns]) != page_fmt[key]) ns = ns_of_format(page_fmt[key]);
  if (ns < 0) begin
    error($sformatf("no namespace of the format of the page at die %0d block %0d", die, block));
    ns = 0;
  end
  submit_ladder_ns(tag, ns, die, block, page, cw, block_class, fault_read, want);
endtask

// The same in a given namespace, in the format that NS_FORMAT as last written gives it
task automatic submit_ladder_ns(input int tag, input int ns, input int die, input int block,
                                input int page, input int cw, input int block_class,
                                input int fault_read, output expect_t want);
  job_t job;
  longint key;
  bit soft_read;
  bit member_read;
  key = location_key(die, block, page, cw);
  job.tag = `PLS_TAG_W'(tag);
  job.die = `PLS_DIE_W'(die);
  job.block = `PLS_BLOCK_W'(block);
  job.page = `PLS_PAGE_W'(page);
  job.cw = `PLS_CW_W'(cw);
  job.block_class = `PLS_CLASS_W'(block_class);
  job.ns = `PLS_NS_W'(ns);
  job.duplicate = 0;
  job.expected = expect_policy_fmt(tag, die, block, page, cw, block_class,
                                   int'(cfg_class_mode[block_class]), int'(cfg_ns_format[ns]));
  job.expected.ns = ns;
  job.expected.check_step = 1;
  // a rebuilt codeword is released after a check, whatever its last member read was
  if (job.expected.step == PLS_STEP_REBUILD) job.expected.bypass = 0;
  job.expected.location = key;
  job.expected.page_key = page_handle.exists(key) ? key : -1;

  ladder_reads[tag] = {};
  soft_read = 0;
  member_read = 0;
  for (int index = 0; index < pls_policy_read_count(); index++) begin
    ladder_read_t read;
    int weight;
    int outcome;
    void'(pls_policy_get_read(index, read.die, read.entry, read.kind, weight, outcome));
    read.block_class = block_class;
    read.mode = job.expected.mode;
    read.fmt = pls_policy_get_read_format(index);
    read.cw = pls_policy_get_read_cw_index(index);
    if (fault_read < 0 || index <= fault_read) ladder_reads[tag].push_back(read);
    if (read.kind == PLS_READ_SOFT && read.die == die) soft_read = 1;
    if (read.die != die) member_read = 1;
    if (index == fault_read) job.expected.step = member_read ? PLS_STEP_REBUILD :
        (read.kind == PLS_READ_SOFT) ? PLS_STEP_SOFT : (index == 0) ? PLS_STEP_STICKY :
        PLS_STEP_RETRY;
  end
  if (soft_read) ladder_soft_reads++;
  if (soft_read && job.expected.status == PLS_STATUS_OK && job.expected.step == PLS_STEP_SOFT)
    ladder_soft_ok++;
  if (member_read) ladder_rebuilds++;
  if (fault_read >= 0) begin
    if (fault_read >= pls_policy_read_count())
      error($sformatf("tag %0d: fault on read %0d, the model reads %0d times", tag, fault_read,
                      pls_policy_read_count()));
    if (job.expected.owned && job.expected.data_handle >= 0) pls_cw_free(job.expected.data_handle);
    job.expected.status = PLS_STATUS_READ_ERROR;
    job.expected.check_bf = 0;
    job.expected.reads = fault_read + 1;
    job.expected.flips = 0;
    job.expected.data_handle = -1;
    job.expected.bypass = 0;
    job.expected.check_details = 0;
    job.expected.owned = 0;
  end
  if (trace)
    $display("TRACE %0d job tag %0d die %0d block %0d: model %s step %0d after %0d reads", cycle,
             tag, die, block, status_name(job.expected.status), job.expected.step,
             job.expected.reads);
  want = job.expected;
  die_active[die]++;
  tag_in_use[tag] = 1;
  job_queue.push_back(job);
endtask

// A fresh clean page of a die at a given noise, and a job on it.
task automatic submit_noisy(input int die, input int percent, input int fault_read,
                            output int tag, output expect_t want);
  wait_free_tag(tag);
  submit_noisy_on(tag, die, percent, fault_read, want);
endtask

task automatic submit_noisy_on(input int tag, input int die, input int percent,
                               input int fault_read, output expect_t want);
  int block;
  int page;
  int cw;
  int ns;
  int fmt;
  ns = pick_submit_ns();
  fmt = int'(cfg_ns_format[ns]);
  block = next_block++;
  page = middle_page();
  cw = $urandom_range((fmt != 0) ? 7 : 3, 0);
  void'(make_page_fmt(die, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0, fmt));
  void'(pls_nand_set_noise(die, block, percent));
  submit_ladder_ns(tag, ns, die, block, page, cw, 0, fault_read, want);
endtask

task automatic report_ladder();
  $display("INFO model ladders: %0d with a soft read, %0d OK at the soft step, %0d with rebuild",
           ladder_soft_reads, ladder_soft_ok, ladder_rebuilds);
endtask

// SOFT READ MONITOR
// A soft read surely holds its plane set from its request to the TLAST of its last sense.
// The set may be held longer, so this bound is the one that the ports can check.
bit     soft_watch;
int     soft_holding;
int     soft_holding_most;
bit     soft_held[`PLS_TAGS];
int     soft_issue_order[$];  // tags in the order of their soft read requests
int     hard_failed_order[$];  // tags in the order of their hard read's TLAST
bit     rid_soft[int];
int     rid_die[int];
longint own_done_cycle[int];  // tag -> TLAST of the job's last packet at its own die
longint member_hard_cycle[int];  // tag -> TLAST of the job's last hard member packet
int     hard_done_tag[$];  // every hard packet's tag and TLAST cycle, in order
longint hard_done_at[$];
bit [`PLS_RID_W-1:0] packet_rid;
int     packet_sense;
bit     packet_open;

always @(posedge clk) begin
  if (block_reset) begin
    packet_open = 0;
    soft_holding = 0;
    for (int tag = 0; tag < `PLS_TAGS; tag++) soft_held[tag] = 0;
  end else begin
    if (rd_valid && rd_ready) begin
      rid_soft[int'(rd_id)] = rd_soft;
      rid_die[int'(rd_id)] = int'(rd_die);
      if (soft_watch && rd_soft) begin
        soft_issue_order.push_back(int'(rd_id[`PLS_TAG_W-1:0]));
        if (!soft_held[rd_id[`PLS_TAG_W-1:0]]) soft_holding++;
        soft_held[rd_id[`PLS_TAG_W-1:0]] = 1;
        if (soft_holding > soft_holding_most) soft_holding_most = soft_holding;
      end
    end
    if (cpl_valid && cpl_ready && soft_held[cpl_tag]) begin
      soft_held[cpl_tag] = 0;
      soft_holding--;
    end
    if (sense_tvalid && sense_tready) begin
      if (!packet_open) begin
        packet_rid = sense_tuser[`PLS_RID_W-1:0];
        packet_sense = int'(sense_tuser[`PLS_SENSE_USER_W-1:`PLS_RID_W]);
      end
      packet_open = !sense_tlast;
      if (sense_tlast && rid_soft.exists(int'(packet_rid)) && rid_soft[int'(packet_rid)] &&
          packet_sense == PLS_MODEL_SENSES - 1 && soft_held[packet_rid[`PLS_TAG_W-1:0]]) begin
        soft_held[packet_rid[`PLS_TAG_W-1:0]] = 0;
        soft_holding--;
      end
      if (sense_tlast && rid_die.exists(int'(packet_rid)) &&
          expected.exists(int'(packet_rid[`PLS_TAG_W-1:0]))) begin
        int tag;
        tag = int'(packet_rid[`PLS_TAG_W-1:0]);
        if (rid_die[int'(packet_rid)] == expected[tag].die) own_done_cycle[tag] = cycle;
        else if (!rid_soft[int'(packet_rid)]) member_hard_cycle[tag] = cycle;
        if (!rid_soft[int'(packet_rid)]) begin
          hard_done_tag.push_back(tag);
          hard_done_at.push_back(cycle);
        end
        if (soft_watch && !rid_soft[int'(packet_rid)] && packet_sense == 0)
          hard_failed_order.push_back(tag);
      end
    end
  end
end

// SOFT TESTS
// Soft decodes against the model, with the centre read at the target raw BER. RETRY_LIMIT 0
// and SYN_CEILING 1 fail each hard read at the sticky entry without a decode, so every job
// goes on to a soft read at the same entry.
task automatic test_soft_decode();
  int tag;
  int percent;
  bit idle;
  expect_t want;
  use_nand = 1;
  percent = noise_for_ber(ber);
  enable_ladder(1, 0, -1);
  set_syn_ceiling(1);
  for (int index = 0; index < job_count; index++)
    submit_noisy($urandom_range(`PLS_DIES - 2, 0), percent, -1, tag, want);
  wait_idle(job_count * 200000, idle);
  report_ladder();
  if (ladder_soft_reads != job_count)
    error($sformatf("only %0d of %0d jobs reached the soft step", ladder_soft_reads, job_count));
  if (ladder_soft_ok == 0) error("no job was released at the soft step");
  set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
endtask

// Hard and soft jobs on four cores with back-pressure on data out, completions and reads.
task automatic test_soft_mix();
  int tag;
  int soft_noise;
  bit idle;
  expect_t want;
  use_nand = 1;
  soft_noise = noise_for_ber(1.2e-2);
  enable_ladder(1, 0, -1);
  data_ready_pct = 40;
  cpl_ready_pct = 40;
  rd_ready_pct = 60;
  job_valid_pct = 100;
  tr_min = 20;
  tr_max = 80;
  for (int index = 0; index < job_count; index++) begin
    int pick;
    int percent;
    pick = $urandom_range(99, 0);
    percent = (pick < 20) ? 30 : (pick < 40) ? 100 : soft_noise + $urandom_range(10, 0) - 5;
    submit_noisy($urandom_range(`PLS_DIES - 2, 0), percent, -1, tag, want);
  end
  wait_idle(job_count * 100000, idle);
  report_ladder();
  if (ladder_soft_reads < job_count / 4 || ladder_soft_ok == 0)
    error("too few jobs reached or passed the soft step for the mix");
endtask

// Retention shift through sticky, the retry walk and the soft step, with full retry tables
// and one LLR table per retry class. One job per die at a time keeps the sticky table exact.
// Every other job, where its walk allows, sits at an entry set for almost no shift, with the
// noise of a soft read, so that the walk fails and the soft read at that centre can pass.
localparam int SOFT_LADDER_SHIFT = 3;

task automatic test_soft_ladder();
  int dies[$];
  int limit;
  int soft_noise;
  bit idle;
  use_nand = 1;
  soft_noise = noise_for_ber(1.2e-2);
  data_ready_pct = 85;
  cpl_ready_pct = 85;
  limit = $urandom_range(6, 2);
  while (dies.size() < 8) begin
    int die;
    die = $urandom_range(`PLS_DIES - 2, 0);
    if (!(die inside {dies})) dies.push_back(die);
  end
  for (int die = 0; die < `PLS_DIES; die++) cfg_sticky[die] = $urandom_range(31, 0);
  program_retry_walk(limit);
  enable_ladder(1, 0, -1);
  $display("INFO RETRY_LIMIT %0d, dies %p", limit, dies);
  for (int index = 0; index < job_count; index++) begin
    int free_dies[$];
    int choices[$];
    int die;
    int tag;
    int block;
    int page;
    int cw;
    int block_class;
    int shift;
    expect_t want;
    forever begin
      free_dies = dies.find(d) with (die_active[d] == 0);
      if (free_dies.size() > 0) break;
      @(posedge clk);
    end
    die = free_dies[$urandom_range(free_dies.size() - 1, 0)];
    wait_free_tag(tag);
    block = next_block++;
    page = middle_page();
    cw = $urandom_range(3, 0);
    block_class = $urandom_range(3, 0);
    shift = $urandom_range(95, 0);
    void'(make_page(die, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
    // walk entries of any class set for almost no shift, whose LLR table can converge
    for (int candidate = 0; candidate < 4 && index % 2 == 1; candidate++) begin
      for (int step = 0; step <= limit; step++) begin
        int entry;
        entry = (pls_cfg_get_sticky(die) + step) % `PLS_ENTRIES;
        if (retry_target_shift(candidate, entry) <= SOFT_LADDER_SHIFT &&
            cfg_retry_class[candidate][entry] != 3)
          choices.push_back(candidate * `PLS_ENTRIES + entry);
      end
    end
    if (choices.size() > 0) begin
      int choice;
      choice = choices[$urandom_range(choices.size() - 1, 0)];
      block_class = choice / `PLS_ENTRIES;
      shift = retry_target_shift(block_class, choice % `PLS_ENTRIES);
      void'(pls_nand_set_noise(die, block, soft_noise));
    end
    void'(pls_nand_set_retention(die, block, shift));
    submit_ladder(tag, die, block, page, cw, block_class, -1, want);
  end
  wait_idle(job_count * 100000, idle);
  check_sticky_table("after the ladder jobs");
  report_ladder();
  if (ladder_soft_reads == 0 || ladder_soft_ok == 0)
    error("no job reached the soft step, or none passed it");
endtask

// A soft read that fails with rebuild off, or left out of the build, ends UNCORRECTABLE at
// the soft step after the walk and the soft read.
task automatic test_soft_fail();
  int tag;
  int percent;
  bit idle;
  bit [31:0] capability;
  expect_t want;
  use_nand = 1;
  enable_ladder(1, 0, -1);
  for (int limit = 0; limit <= 3; limit += 3) begin
    set_retry_limit(limit);
    for (int index = 0; index < 3; index++) begin
      submit_noisy($urandom_range(`PLS_DIES - 2, 0), 400, -1, tag, want);
      if (want.status != PLS_STATUS_UNCORRECTABLE || want.step != PLS_STEP_SOFT ||
          want.reads != limit + 2)
        error($sformatf("model gives %s at step %0d after %0d reads, the case needs a soft failure",
                        status_name(want.status), want.step, want.reads));
      wait_idle(100000, idle);
      if (last_status[tag] != PLS_STATUS_UNCORRECTABLE)
        error($sformatf("tag %0d soft failure ended %s", tag, status_name(last_status[tag])));
    end
  end
  // rebuild asked for in a build without it
  axil_read(`PLS_REG_CAPABILITY, capability);
  if ((capability & PLS_CAPABILITY_REBUILD_MASK) == 0) begin
    enable_ladder(1, 1, -1);
    for (int index = 0; index < 3; index++) begin
      submit_noisy($urandom_range(`PLS_DIES - 2, 0), 400, -1, tag, want);
      wait_idle(100000, idle);
    end
  end
  // jobs after the failures still reach the soft step
  percent = noise_for_ber(8.0e-3);
  for (int index = 0; index < 6; index++)
    submit_noisy($urandom_range(`PLS_DIES - 2, 0), percent, -1, tag, want);
  wait_idle(400000, idle);
endtask

// Every job of a full job table wants the soft step, as SYN_CEILING 1 fails each hard read at
// its sense-0 result. Soft reads must start in the order of those results, at most two at
// a time.
task automatic test_soft_sets_busy();
  int tag;
  int percent;
  int active;
  int most;
  bit idle;
  expect_t want;
  use_nand = 1;
  percent = noise_for_ber(6.0e-3);
  enable_ladder(1, 0, -1);
  set_syn_ceiling(1);
  job_valid_pct = 100;
  rd_ready_pct = 100;
  tr_min = 3000;
  tr_max = 4000;
  soft_watch = 1;
  for (int index = 0; index < `PLS_TAGS; index++) begin
    submit_noisy($urandom_range(`PLS_DIES - 2, 0), percent, -1, tag, want);
    if (want.reads != 2 || pls_policy_read_count() != 2)
      error($sformatf("tag %0d: the model reads %0d times, the case needs a hard and a soft read",
                      tag, want.reads));
  end
  most = 0;
  for (int poll = 0; poll < 100 && most < `PLS_TAGS; poll++) begin
    read_active_jobs(active);
    if (active > most) most = active;
    wait_cycles(20);
  end
  if (most != `PLS_TAGS) error($sformatf("job table reached %0d, expected 64", most));
  while (reads_issued < `PLS_TAGS) @(posedge clk);
  tr_min = 20;
  tr_max = 60;
  wait_idle(4000000, idle);
  soft_watch = 0;
  $display("INFO at most %0d soft reads held plane sets, %0d soft reads, %0d hard reads failed",
           soft_holding_most, soft_issue_order.size(), hard_failed_order.size());
  if (soft_holding_most > `PLS_SOFT_SETS)
    error($sformatf("%0d soft reads held plane sets at once", soft_holding_most));
  if (soft_holding_most < `PLS_SOFT_SETS) error("the two plane sets were never both busy");
  if (soft_issue_order.size() != hard_failed_order.size())
    error($sformatf("%0d soft reads for %0d failed hard reads", soft_issue_order.size(),
                    hard_failed_order.size()));
  foreach (soft_issue_order[index]) begin
    if (index < hard_failed_order.size() && soft_issue_order[index] != hard_failed_order[index]) begin
      error($sformatf("soft read %0d is for tag %0d, hard read %0d failed for tag %0d", index,
                      soft_issue_order[index], index, hard_failed_order[index]));
      break;
    end
  end
  set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
endtask

// One faulted soft read, alone on the channel, and the strays its abandonment leaves.
task automatic run_soft_fault(input int fault, input int sense, input int sense_value,
                              input int percent, input int later_packets, inout int strays,
                              input string what);
  int tag;
  bit idle;
  expect_t want;
  wait_free_tag(tag);
  fault_plan[tag] = fault;
  fault_soft[tag] = 1;
  fault_sense[tag] = sense;
  fault_sense_value[tag] = sense_value;
  fault_delay[tag] = 2 * cfg_read_timeout;
  submit_noisy_on(tag, $urandom_range(`PLS_DIES - 2, 0), percent, 1, want);
  wait_idle(200000, idle);
  while (!channel_idle) @(posedge clk);
  wait_cycles(100);
  strays += later_packets;
  $display("INFO %s: tag %0d %s", what, tag, status_name(last_status[tag]));
  if (last_status[tag] != PLS_STATUS_READ_ERROR)
    error($sformatf("%s: tag %0d ended %s, expected READ_ERROR", what, tag,
                    status_name(last_status[tag])));
  // The packet right after a malformed one may be looked up before the failure takes effect,
  // and it is then accepted and discarded instead of dropped as stray.
  if ((fault == FAULT_SHORT || fault == FAULT_LONG) && later_packets > 0) begin
    bit [31:0] value;
    axil_read(`PLS_REG_STRAY_COUNT, value);
    if (value == strays - 1) begin
      $display("INFO %s: the next sense was taken before the failure, STRAY_COUNT %0d", what,
               value);
      strays = value;
    end
  end
  check_stray_count(strays, what);
  fault_plan.delete(tag);
  fault_soft.delete(tag);
  fault_sense.delete(tag);
  fault_sense_value.delete(tag);
endtask

// Faults on the soft read: a timeout while a packet stalls halfway, short and long packets,
// and a wrong sense index at the first, a middle and the last sense. Senses after the fault
// arrive for an abandoned read and are counted as stray.
task automatic test_soft_faults();
  int percent;
  int strays;
  int tag;
  bit idle;
  expect_t want;
  use_nand = 1;
  percent = noise_for_ber(6.0e-3);
  enable_ladder(1, 0, -1);
  set_syn_ceiling(1);
  set_read_timeout(3000);
  rd_ready_pct = 100;
  tr_min = 40;
  tr_max = 80;
  strays = 0;
  run_soft_fault(FAULT_STALL, 3, 0, percent, 3, strays, "timeout in sense 3");
  if (u_port_checker.timeout_mid_soft_hits == 0)
    error("timeout in sense 3: the read was not abandoned with its packet open");
  run_soft_fault(FAULT_SHORT, 3, 0, percent, 3, strays, "short sense 3");
  run_soft_fault(FAULT_LONG, 3, 0, percent, 3, strays, "long sense 3");
  run_soft_fault(FAULT_SHORT, 0, 0, percent, 6, strays, "short sense 0");
  run_soft_fault(FAULT_LONG, 6, 0, percent, 0, strays, "long sense 6");
  run_soft_fault(FAULT_SENSE, 0, 2, percent, 6, strays, "sense index 2 for sense 0");
  run_soft_fault(FAULT_SENSE, 3, 5, percent, 3, strays, "sense index 5 for sense 3");
  run_soft_fault(FAULT_SENSE, 6, 0, percent, 0, strays, "sense index 0 for sense 6");
  check_error_bits(32'd1 << `PLS_ERR_STRAY, "soft read faults");
  // both plane sets are free again, and eight soft reads queue in the channel, so the short
  // timeout of the fault cases would expire reads that only wait their turn
  set_read_timeout(`PLS_DEF_READ_TIMEOUT);
  for (int index = 0; index < 8; index++)
    submit_noisy($urandom_range(`PLS_DIES - 2, 0), percent, -1, tag, want);
  wait_idle(400000, idle);
  set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
endtask

// Reset while soft reads are in flight, then a register read and a stray soft sense packet
// in the first normal cycle after it, then soft traffic again.
task automatic test_soft_reset();
  int tag;
  int percent;
  bit idle;
  bit [31:0] value;
  bit [31:0] capability;
  longint waited;
  expect_t want;
  use_nand = 1;
  percent = noise_for_ber(6.0e-3);
  axil_read(`PLS_REG_CAPABILITY, capability);
  enable_ladder(1, 1, 0);
  set_syn_ceiling(1);
  job_valid_pct = 100;
  tr_min = 20;
  tr_max = 60;
  for (int index = 0; index < 24; index++)
    submit_noisy($urandom_range(`PLS_DIES - 2, 0), percent, -1, tag, want);
  waited = 0;
  while (!(sense_tvalid && sense_tready && sense_tuser[`PLS_SENSE_USER_W-1:`PLS_RID_W] == 3'd3 &&
           jobs_completed >= 2) && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 200000) error("no soft read reached sense 3");
  $display("INFO reset at cycle %0d with %0d jobs active in the middle of a soft read", cycle,
           expected.size());
  hold_reset(6);

  stray_queue.push_back({3'd4, 2'd1, 6'd45});
  stray_length.push_back(`PLS_COLS);
  read_after_reset("reset in a soft read", `PLS_REG_CONTROL, value);
  if (!first_normal_sense) error("stray soft sense packet not offered in the first normal cycle");
  if (value != (PLS_CONTROL_CRC_INSERT_MASK | ((capability & PLS_CAPABILITY_SOFT_MASK) << 1) |
                ((capability & PLS_CAPABILITY_REBUILD_MASK) << 1)))
    error($sformatf("CONTROL read in the first normal cycle after reset gave 0x%0h", value));
  wait_cycles(400);
  check_stray_count(1, "soft sense packet offered at the reset release");

  // the sticky table and the limits are back at reset values
  for (int die = 0; die < `PLS_DIES; die++) cfg_sticky[die] = 0;
  configure();
  enable_ladder(1, 1, 0);
  set_syn_ceiling(1);
  for (int index = 0; index < 24; index++)
    submit_noisy($urandom_range(`PLS_DIES - 2, 0), percent, -1, tag, want);
  wait_idle(2000000, idle);
  set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
endtask

// A hard read answered with sense index 1 to 6 fails, with the soft step on where the build
// has it. In the hard-only build the soft step stays off whatever CONTROL is given.
task automatic test_sense_index_sweep();
  int tag;
  bit idle;
  expect_t want;
  use_nand = 1;
  enable_ladder(1, 1, 0);
  set_read_timeout(30000);
  for (int index = 1; index < PLS_MODEL_SENSES; index++) begin
    wait_free_tag(tag);
    fault_plan[tag] = FAULT_SENSE;
    fault_sense_value[tag] = index;
    submit_noisy_on(tag, $urandom_range(`PLS_DIES - 2, 0), 30, 0, want);
    wait_idle(100000, idle);
    if (last_status[tag] != PLS_STATUS_READ_ERROR)
      error($sformatf("hard read answered with sense index %0d ended %s", index,
                      status_name(last_status[tag])));
  end
  check_stray_count(0, "wrong sense index on hard reads");
  for (int index = 0; index < 6; index++)
    submit_noisy($urandom_range(`PLS_DIES - 2, 0), (index % 2 == 0) ? 30 : 400, -1, tag, want);
  wait_idle(400000, idle);
endtask

// A hard packet that stalls halfway for longer than READ_TIMEOUT completes as read, because
// the read's timer stopped when its only packet was looked up.
task automatic test_hard_stall();
  int tag;
  bit idle;
  expect_t want;
  use_nand = 1;
  set_read_timeout(2000);
  rd_ready_pct = 100;
  for (int index = 0; index < 6; index++) begin
    wait_free_tag(tag);
    fault_plan[tag] = FAULT_STALL;
    fault_delay[tag] = 3 * cfg_read_timeout;
    submit_noisy_on(tag, $urandom_range(`PLS_DIES - 2, 0), (index % 2 == 0) ? 30 : 100, -1, want);
    wait_idle(100000, idle);
    if (last_status[tag] != want.status)
      error($sformatf("stalled hard packet of tag %0d ended %s, model %s", tag,
                      status_name(last_status[tag]), status_name(want.status)));
  end
  check_stray_count(0, "stalled hard packets");
endtask
