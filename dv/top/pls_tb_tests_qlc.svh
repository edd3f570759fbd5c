// QLC JOBS
// A page of the model's channel at a fresh block: QLC blocks are marked before they are
// programmed, and a negative noise keeps the channel's own setting.
task automatic new_nand_page(input int die, input int mode, input int shift, input int noise,
                             output int block, output int page, output int cw);
  new_nand_page_fmt(die, mode, shift, noise, 0, block, page, cw);
endtask

task automatic new_nand_page_fmt(input int die, input int mode, input int shift, input int noise,
                                 input int fmt, output int block, output int page, output int cw);
  block = next_block++;
  page = $urandom_range(4095, 0);
  cw = $urandom_range((fmt != 0) ? 7 : 3, 0);
  if (mode != 0) nand_qlc_block(die, block, shift);
  void'(make_page_fmt(die, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0, fmt));
  if (mode == 0) void'(pls_nand_set_retention(die, block, shift));
  if (noise >= 0) void'(pls_nand_set_noise(die, block, noise));
endtask

// A job with its expected completion and every read of the model's ladder, in the mode that
// the class has now. The job is built but not queued, so that a test can look at the model's
// outcome first, and the model's sticky entry has moved as the ladder moved it.
task automatic build_mode_job(input int tag, input int die, input int block, input int page,
                              input int cw, input int block_class, output job_t job);
  build_format_job(tag, 0, die, block, page, cw, block_class, job);
endtask

// The same in a given namespace, in the format that NS_FORMAT as last written gives it
task automatic build_format_job(input int tag, input int ns, input int die, input int block,
                                input int page, input int cw, input int block_class,
                                output job_t job);
  longint key;
  int mode;
  int fmt;
  mode = int'(cfg_class_mode[block_class]);
  fmt = int'(cfg_ns_format[ns]);
  key = location_key(die, block, page, cw);
  job.tag = `PLS_TAG_W'(tag);
  job.die = `PLS_DIE_W'(die);
  job.block = `PLS_BLOCK_W'(block);
  job.page = `PLS_PAGE_W'(page);
  job.cw = `PLS_CW_W'(cw);
  job.block_class = `PLS_CLASS_W'(block_class);
  job.ns = `PLS_NS_W'(ns);
  job.duplicate = 0;
  job.expected = expect_policy_fmt(tag, die, block, page, cw, block_class, mode, fmt);
  job.expected.ns = ns;
  job.expected.check_step = 1;
  // a rebuilt codeword is released after a check, whatever its last member read was
  if (job.expected.step == PLS_STEP_REBUILD) job.expected.bypass = 0;
  job.expected.location = key;
  job.expected.page_key = page_handle.exists(key) ? key : -1;
  ladder_reads[tag] = {};
  for (int index = 0; index < pls_policy_read_count(); index++) begin
    ladder_read_t read;
    int weight;
    int outcome;
    bit [`PLS_OFFSETS_W-1:0] model_offsets;
    void'(pls_policy_get_read(index, read.die, read.entry, read.kind, weight, outcome));
    void'(pls_policy_get_read_offsets(index, model_offsets));
    read.block_class = block_class;
    read.mode = mode;
    read.fmt = pls_policy_get_read_format(index);
    read.cw = pls_policy_get_read_cw_index(index);
    // the requests are checked against the mirror, which must hold what the model read
    if (model_offsets != offsets_in_mode(cfg_retry_offsets[block_class][read.entry], mode))
      error($sformatf("tag %0d model read %0d at entry %0d has offsets 0x%030h, the mirror 0x%030h",
                      tag, index, read.entry, model_offsets,
                      offsets_in_mode(cfg_retry_offsets[block_class][read.entry], mode)));
    ladder_reads[tag].push_back(read);
  end
  if (trace)
    $display("TRACE %0d job tag %0d die %0d class %0d mode %0d block %0d: model %s step %0d after %0d reads",
             cycle, tag, die, block_class, mode, block, status_name(job.expected.status),
             job.expected.step, job.expected.reads);
endtask

task automatic queue_mode_job(input job_t job);
  die_active[int'(job.die)]++;
  die_mode_active[2 * int'(job.die) + job.expected.mode]++;
  tag_in_use[int'(job.tag)] = 1;
  job_queue.push_back(job);
endtask

// A job that a test will not send: its expectation is dropped and the model's sticky entry of
// the die and mode goes back to `sticky`.
function automatic void drop_mode_job(input job_t job, input int sticky);
  if (job.expected.owned && job.expected.data_handle >= 0) pls_cw_free(job.expected.data_handle);
  ladder_reads.delete(int'(job.tag));
  void'(pls_cfg_set_sticky_mode(int'(job.die), job.expected.mode, sticky));
endfunction

// Both sticky tables read back against the model's copies.
task automatic check_sticky_tables(input string what);
  bit [31:0] value;
  check_sticky_table(what);
  for (int die = 0; die < `PLS_DIES; die++) begin
    axil_read(`PLS_REG_STICKY_QLC_BASE + `PLS_AXIL_ADDR_W'(4 * die), value);
    if (value != 32'(pls_cfg_get_sticky_mode(die, 1)))
      error($sformatf("%s: STICKY_QLC[%0d] reads %0d, model %0d", what, die, value,
                      pls_cfg_get_sticky_mode(die, 1)));
  end
endtask

// Reads of one tag since a point of the read log, by mode
function automatic void reads_of_tag(input int tag, input int from, output int tlc,
                                     output int qlc);
  tlc = 0;
  qlc = 0;
  for (int index = from; index < read_log.size(); index++) begin
    if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) != tag) continue;
    if (read_log[index].mode) qlc++;
    else tlc++;
  end
endfunction

task automatic report_modes();
  $display("INFO reads by mode: %0d TLC, %0d QLC", reads_by_mode[0], reads_by_mode[1]);
  for (int mode = 0; mode < 2; mode++)
    $display("INFO %s completions: %0d OK, %0d ERASED, %0d UNCORRECTABLE, %0d READ_ERROR",
             mode ? "QLC" : "TLC", completions_by_mode[mode][0], completions_by_mode[mode][1],
             completions_by_mode[mode][2], completions_by_mode[mode][3]);
endtask

// MIXED TRAFFIC
// Classes 0 and 1 are TLC with the walk tables, classes 2 and 3 QLC with the model's table.
// QLC pages carry the end-of-life retention shift or less, TLC pages a shift that suits the
// sticky entry, a later entry or none. At most one job runs per die and mode, so the model's
// sticky entries follow the block's, while TLC and QLC jobs of one die overlap.
int qlc_walk_counts[2][4];  // by mode: OK at the sticky entry, OK in the walk, OK soft, other

task automatic test_qlc_mixed();
  int dies[$];
  int eol;
  bit idle;
  use_nand = 1;
  data_ready_pct = 85;
  cpl_ready_pct = 85;
  eol = pls_model_qlc_eol_shift();
  while (dies.size() < 8) begin
    int die;
    die = $urandom_range(`PLS_DIES - 1, 0);
    if (!(die inside {dies})) dies.push_back(die);
  end
  for (int die = 0; die < `PLS_DIES; die++) cfg_sticky[die] = $urandom_range(31, 0);
  foreach (dies[index]) cfg_sticky[dies[index]] = $urandom_range(12, 0);
  $display("INFO QLC end-of-life shift %0d, dies %p", eol, dies);
  program_retry_walk(31);
  set_class_mode(4'b1100);
  program_qlc_table(2);
  program_qlc_table(3);
  foreach (dies[index]) set_sticky_mode(dies[index], 1, (index % 2 == 0) ? 0 : $urandom_range(31, 0));
  enable_ladder(1, 0, -1);

  for (int index = 0; index < job_count; index++) begin
    int pairs[$];
    int pair;
    int die;
    int mode;
    int block_class;
    int shift;
    int block;
    int page;
    int cw;
    int tag;
    int pick;
    job_t job;
    forever begin
      pairs.delete();
      foreach (dies[slot])
        for (int candidate = 0; candidate < 2; candidate++)
          if (die_mode_active[2 * dies[slot] + candidate] == 0)
            pairs.push_back(2 * dies[slot] + candidate);
      if (pairs.size() > 0) break;
      @(posedge clk);
    end
    pair = pairs[$urandom_range(pairs.size() - 1, 0)];
    die = pair / 2;
    mode = pair % 2;
    block_class = 2 * mode + $urandom_range(1, 0);
    pick = $urandom_range(99, 0);
    if (mode != 0) begin
      shift = (pick < 60) ? eol : (pick < 80) ? eol / 2 : 0;
    end else if (pick < 70) begin
      shift = retry_target_shift(block_class, (pls_cfg_get_sticky(die) + $urandom_range(3, 0)) %
                                 `PLS_ENTRIES) + $urandom_range(2, 0) - 1;
    end else begin
      shift = $urandom_range(30, 0);
    end
    if (shift < 0) shift = 0;
    new_nand_page(die, mode, shift, -1, block, page, cw);
    wait_free_tag(tag);
    build_mode_job(tag, die, block, page, cw, block_class, job);
    if (job.expected.status == PLS_STATUS_OK && job.expected.reads == 1)
      qlc_walk_counts[mode][0]++;
    else if (job.expected.status == PLS_STATUS_OK && job.expected.step == PLS_STEP_RETRY)
      qlc_walk_counts[mode][1]++;
    else if (job.expected.status == PLS_STATUS_OK && job.expected.step == PLS_STEP_SOFT)
      qlc_walk_counts[mode][2]++;
    else qlc_walk_counts[mode][3]++;
    queue_mode_job(job);
  end

  wait_idle(job_count * 200000, idle);
  begin
    int active_jobs;
    bit [3:0] class_active;
    read_status(active_jobs, class_active);
    if (active_jobs != 0 || class_active != 0)
      error($sformatf("STATUS shows %0d active jobs and classes 0x%0h with every job complete",
                      active_jobs, class_active));
  end
  check_sticky_tables("after the mixed jobs");
  report_modes();
  for (int mode = 0; mode < 2; mode++)
    $display("INFO model %s ladders: %0d OK at the sticky entry, %0d OK in the walk, %0d OK soft, %0d other",
             mode ? "QLC" : "TLC", qlc_walk_counts[mode][0], qlc_walk_counts[mode][1],
             qlc_walk_counts[mode][2], qlc_walk_counts[mode][3]);
  if (reads_by_mode[0] == 0 || reads_by_mode[1] == 0)
    error("the jobs did not read in both modes");
  if (qlc_walk_counts[1][1] == 0) error("no QLC job found its entry in the retry walk");
  if (completions_by_mode[0][PLS_STATUS_OK] + completions_by_mode[1][PLS_STATUS_OK] == 0)
    error("no job completed OK");
endtask

// WALK AND STICKY ENTRY
// A QLC page at the end-of-life shift, walked from entry 0 to the entry that reads it, then a
// second page of that die and shift, read once at that entry. STICKY of the die keeps its own
// value throughout.
localparam int WALK_DIE = 7;
localparam int WALK_CLASS = 1;
localparam int WALK_TLC_STICKY = 9;
localparam int WALK_TRIES = 16;

task automatic test_qlc_walk_sticky();
  int eol;
  int best;
  int tag;
  bit found;
  bit idle;
  bit [31:0] value;
  job_t job;
  use_nand = 1;
  eol = pls_model_qlc_eol_shift();
  set_class_mode(4'b0010);
  program_qlc_table(WALK_CLASS);
  set_retry_limit(31);
  set_sticky_mode(WALK_DIE, 0, WALK_TLC_STICKY);
  set_sticky_mode(WALK_DIE, 1, 0);

  // the first job walks
  found = 0;
  best = -1;
  for (int attempt = 0; attempt < WALK_TRIES && !found; attempt++) begin
    int block;
    int page;
    int cw;
    new_nand_page(WALK_DIE, 1, eol, -1, block, page, cw);
    wait_free_tag(tag);
    build_mode_job(tag, WALK_DIE, block, page, cw, WALK_CLASS, job);
    if (job.expected.status == PLS_STATUS_OK && job.expected.step == PLS_STEP_RETRY &&
        job.expected.reads > 1) begin
      found = 1;
      best = (job.expected.reads - 1) % `PLS_ENTRIES;
      queue_mode_job(job);
    end else begin
      drop_mode_job(job, 0);
    end
  end
  if (!found) begin
    error($sformatf("the model found no QLC page that its walk recovers in %0d tries", WALK_TRIES));
    return;
  end
  $display("INFO walk from entry 0 recovers the page at entry %0d after %0d reads", best,
           job.expected.reads);
  if (pls_cfg_get_sticky_mode(WALK_DIE, 1) != best)
    error($sformatf("model STICKY_QLC[%0d] is %0d after the walk, the walk ended at %0d", WALK_DIE,
                    pls_cfg_get_sticky_mode(WALK_DIE, 1), best));
  wait_idle(400000, idle);
  axil_read(`PLS_REG_STICKY_QLC_BASE + `PLS_AXIL_ADDR_W'(4 * WALK_DIE), value);
  if (value != 32'(best)) error($sformatf("STICKY_QLC[%0d] reads %0d after the walk, expected %0d",
                                          WALK_DIE, value, best));
  axil_read(`PLS_REG_STICKY_BASE + `PLS_AXIL_ADDR_W'(4 * WALK_DIE), value);
  if (value != WALK_TLC_STICKY)
    error($sformatf("STICKY[%0d] reads %0d after a QLC walk, written %0d", WALK_DIE, value,
                    WALK_TLC_STICKY));
  if (pls_cfg_get_sticky(WALK_DIE) != WALK_TLC_STICKY)
    error("the model's TLC sticky entry moved with a QLC job");

  // the second job reads once at the sticky entry
  found = 0;
  for (int attempt = 0; attempt < WALK_TRIES && !found; attempt++) begin
    int block;
    int page;
    int cw;
    new_nand_page(WALK_DIE, 1, eol, -1, block, page, cw);
    wait_free_tag(tag);
    build_mode_job(tag, WALK_DIE, block, page, cw, WALK_CLASS, job);
    if (job.expected.status == PLS_STATUS_OK && job.expected.step == PLS_STEP_STICKY &&
        job.expected.reads == 1 && ladder_reads[tag][0].entry == best) begin
      found = 1;
      job.expected.check_details = 1;
      queue_mode_job(job);
    end else begin
      drop_mode_job(job, best);
    end
  end
  if (!found) begin
    error($sformatf("the model reads no second page once at entry %0d in %0d tries", best,
                    WALK_TRIES));
    return;
  end
  wait_idle(400000, idle);
  if (reads_by_tag.exists(tag)) $display("INFO second job: %0d reads", reads_by_tag[tag]);
  axil_read(`PLS_REG_STICKY_QLC_BASE + `PLS_AXIL_ADDR_W'(4 * WALK_DIE), value);
  if (value != 32'(best))
    error($sformatf("STICKY_QLC[%0d] reads %0d after the sticky read, expected %0d", WALK_DIE,
                    value, best));
  axil_read(`PLS_REG_STICKY_BASE + `PLS_AXIL_ADDR_W'(4 * WALK_DIE), value);
  if (value != WALK_TLC_STICKY)
    error($sformatf("STICKY[%0d] reads %0d after the QLC jobs, written %0d", WALK_DIE, value,
                    WALK_TLC_STICKY));
  check_sticky_tables("after the QLC walk");
  report_modes();
endtask

// SOFT READ AND REBUILD
// Class 2 is QLC. SYN_CEILING 1 fails every hard read of a noisy fresh page without a decode,
// so the walk ends and the soft read at the centre entry decodes, on a page that the model
// picks over the noise. Then a stripe of end-of-life QLC blocks whose own die holds a page with
// a bad CRC, so the job rebuilds and every member walks from its die's STICKY_QLC entry.
localparam int MODE_CLASS = 2;
localparam int SOFT_DIE = 2;
localparam int SOFT_TRIES = 60;
localparam int REBUILD_DIE = 4;
localparam int REBUILD_MEMBERS = 32'h0020_4200;  // dies 9, 14 and 21
localparam int REBUILD_TRIES = 4;

task automatic test_qlc_soft_rebuild();
  int eol;
  int tag;
  int from;
  int tlc_reads;
  int qlc_reads;
  int mask;
  bit found;
  bit idle;
  job_t job;
  use_nand = 1;
  eol = pls_model_qlc_eol_shift();
  set_class_mode(4'b0100);
  program_qlc_table(MODE_CLASS);
  for (int die = 0; die < `PLS_DIES; die++) set_sticky_mode(die, 0, 17);

  // soft read after the walk
  enable_ladder(1, 0, -1);
  set_retry_limit(4);
  set_syn_ceiling(1);
  set_sticky_mode(SOFT_DIE, 1, 0);
  found = 0;
  for (int attempt = 0; attempt < SOFT_TRIES && !found; attempt++) begin
    int block;
    int page;
    int cw;
    int shift;
    int noise;
    shift = 0;
    noise = $urandom_range(105, 80);
    new_nand_page(SOFT_DIE, 1, shift, noise, block, page, cw);
    wait_free_tag(tag);
    build_mode_job(tag, SOFT_DIE, block, page, cw, MODE_CLASS, job);
    if (job.expected.status == PLS_STATUS_OK && job.expected.step == PLS_STEP_SOFT &&
        job.expected.reads == cfg_retry_limit + 2) begin
      found = 1;
      $display("INFO soft case: shift %0d noise %0d%%, model OK at the soft step after %0d reads",
               shift, noise, job.expected.reads);
      queue_mode_job(job);
    end else begin
      drop_mode_job(job, 0);
    end
  end
  if (!found) error($sformatf("the model gave no QLC page OK at the soft step in %0d tries",
                              SOFT_TRIES));
  from = read_log.size();
  wait_idle(400000, idle);
  if (found) begin
    reads_of_tag(tag, from, tlc_reads, qlc_reads);
    if (tlc_reads != 0 || qlc_reads != cfg_retry_limit + 2)
      error($sformatf("soft job read %0d times in TLC mode and %0d in QLC mode", tlc_reads,
                      qlc_reads));
  end

  // rebuild with QLC members
  set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
  set_retry_limit(31);
  mask = REBUILD_MEMBERS | (1 << REBUILD_DIE);
  enable_ladder(1, 1, mask);
  for (int die = 0; die < `PLS_DIES; die++)
    if (REBUILD_MEMBERS[die]) set_sticky_mode(die, 1, $urandom_range(31, 0));
  found = 0;
  for (int attempt = 0; attempt < REBUILD_TRIES && !found; attempt++) begin
    int block;
    int page;
    int original;
    int bad;
    int sticky_before[`PLS_DIES];
    block = next_block++;
    page = $urandom_range(4095, 0);
    for (int die = 0; die < `PLS_DIES; die++) begin
      sticky_before[die] = pls_cfg_get_sticky_mode(die, 1);
      if (mask[die]) begin
        nand_qlc_block(die, block, eol);
        void'(pls_nand_set_noise(die, block, MEMBER_CLEAN));
      end
    end
    original = program_stripe(mask, random_die_of(REBUILD_MEMBERS), block, page, 0, REBUILD_DIE);
    bad = pls_cw_alloc();
    void'(pls_cw_random(bad, 0));
    void'(pls_nand_program(REBUILD_DIE, block, page, 0, bad));
    pls_cw_free(bad);
    wait_free_tag(tag);
    build_mode_job(tag, REBUILD_DIE, block, page, 0, MODE_CLASS, job);
    if (job.expected.status == PLS_STATUS_OK && job.expected.step == PLS_STEP_REBUILD) begin
      found = 1;
      if (pls_cw_diff(job.expected.data_handle, original) != 0)
        error("the model's rebuilt codeword is not the stripe's");
      $display("INFO rebuild case: model OK at the rebuild step after %0d reads",
               job.expected.reads);
      queue_mode_job(job);
    end else begin
      $display("INFO rebuild try %0d: model %s at step %0d, another stripe", attempt,
               status_name(job.expected.status), job.expected.step);
      if (job.expected.owned && job.expected.data_handle >= 0) pls_cw_free(job.expected.data_handle);
      ladder_reads.delete(tag);
      for (int die = 0; die < `PLS_DIES; die++)
        void'(pls_cfg_set_sticky_mode(die, 1, sticky_before[die]));
    end
    pls_cw_free(original);
  end
  if (!found) error($sformatf("the model rebuilt no QLC stripe in %0d tries", REBUILD_TRIES));
  from = read_log.size();
  wait_idle(800000, idle);
  if (found) begin
    int member_reads;
    member_reads = 0;
    for (int index = from; index < read_log.size(); index++) begin
      if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) != tag) continue;
      if (read_log[index].die != REBUILD_DIE) member_reads++;
      if (!read_log[index].mode)
        error($sformatf("rebuild read of die %0d in TLC mode", read_log[index].die));
    end
    $display("INFO rebuild job: %0d member reads, all checked against the member walks of the model",
             member_reads);
    if (member_reads < $countones(REBUILD_MEMBERS))
      error($sformatf("only %0d member reads for %0d members", member_reads,
                      $countones(REBUILD_MEMBERS)));
  end
  check_sticky_tables("after the QLC rebuild");
  report_modes();
endtask

// THROUGHPUT
// Hard reads at raw BER 1e-3 on stored codewords, every job on one of the two QLC classes, as
// top_throughput and top_bf_throughput measure it. The cores alone must give 6 GB/s and the
// cores with the BF tier 11 GB/s.
int status_samples;  // STATUS reads with a class active

task automatic test_qlc_throughput();
  real gbps;
  real target;
  target = cfg_bf_enable ? 11.0 : 6.0;
  set_class_mode(4'b1010);
  submit_classes = '{1, 3};
  status_samples = 0;
  // one read gives the count and the classes of the same cycle, so they must agree
  fork
    repeat (20) begin
      int active_jobs;
      bit [3:0] class_active;
      wait_cycles(1000);
      read_status(active_jobs, class_active);
      if ((active_jobs > 0) != (class_active != 0) || (class_active & 4'b0101) != 0)
        error($sformatf("STATUS shows %0d active jobs and classes 0x%0h, every job on class 1 or 3",
                        active_jobs, class_active));
      if (class_active != 0) status_samples++;
    end
  join_none
  bf_throughput_run(job_count, ber, gbps);
  submit_classes.delete();
  if (status_samples == 0) error("STATUS never showed an active class during the run");
  report_modes();
  $display("METRIC qlc_throughput_gbps %0.3f", gbps);
  if (reads_by_mode[0] != 0 || reads_by_mode[1] < job_count)
    error($sformatf("%0d TLC and %0d QLC reads for %0d QLC jobs", reads_by_mode[0],
                    reads_by_mode[1], job_count));
  if (packets_out != job_count)
    error($sformatf("%0d codewords out of %0d", packets_out, job_count));
  if (gbps < target)
    error($sformatf("throughput %0.3f GB/s with every job QLC and BF_ENABLE %0b, target %0.0f", gbps,
                    cfg_bf_enable, target));
endtask
