// QLC SOFT READS
// QLC jobs of class 2 read their entries in retry class 3, whose LLR table holds the table
// tuned on the model for QLC soft reads (with SOFT_DELTA_QLC at its reset value, that table is
// the reset table). TLC jobs keep classes 0 and 1 and the LLR tables of their entries.
localparam int QLC_SOFT_CLASS = 2;
localparam int QLC_SOFT_TABLE = 3;
localparam int QLC_EOL_ENTRY = 16;  // entry of the model's QLC table set for the end-of-life shift
localparam int QLC_CALIBRATION_DIE = 31;
localparam int QLC_CALIBRATION_BLOCK = 66000;
localparam int QLC_CALIBRATION_PAGES = 4;

// The model's QLC table in one class with the QLC retry class, and its LLR table, read back
task automatic program_qlc_soft_table(input int block_class);
  bit [119:0] offsets;
  bit [119:0] stored;
  int stored_class;
  bit [31:0] value;
  for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
    void'(pls_model_qlc_retry_offsets(entry, offsets));
    write_retry_entry_qlc(block_class, entry, offsets, QLC_SOFT_TABLE);
    read_retry_entry_full(block_class, entry, stored, stored_class);
    if (stored != offsets || stored_class != QLC_SOFT_TABLE)
      error($sformatf("QLC class %0d entry %0d reads 0x%030h class %0d, written 0x%030h class %0d",
                      block_class, entry, stored, stored_class, offsets, QLC_SOFT_TABLE));
  end
  for (int bin = 0; bin < 8; bin++) begin
    int llr = pls_model_qlc_llr(bin);
    cfg_llr[QLC_SOFT_TABLE][bin] = llr;
    axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_LLR_BASE + 4 * (8 * QLC_SOFT_TABLE + bin)),
               32'(llr) & PLS_LLR_VALUE_MASK);
    axil_read(`PLS_AXIL_ADDR_W'(`PLS_REG_LLR_BASE + 4 * (8 * QLC_SOFT_TABLE + bin)), value);
    if ((value & PLS_LLR_VALUE_MASK) != (32'(llr) & PLS_LLR_VALUE_MASK))
      error($sformatf("LLR table %0d bin %0d reads 0x%0h, written %0d", QLC_SOFT_TABLE, bin, value,
                      llr));
  end
  mirror_config();
endtask

// A QLC page of a given type (0 lower to 3 top) on a fresh block
function automatic int qlc_page_of_type(input int page_type);
  return 4 * $urandom_range(1023, 0) + page_type;
endfunction

// CENTRE SENSE
// Raw BER of the hard read at an entry of the model's QLC table, on pages of one type whose
// block carries a retention shift and a noise setting.
function automatic real qlc_centre_ber(input int percent, input int shift, input int entry,
                                       input int page_type);
  int written;
  int sensed;
  int flipped;
  bit [`PLS_OFFSETS_W-1:0] offsets;
  void'(pls_model_qlc_retry_offsets(entry, offsets));
  written = pls_cw_alloc();
  sensed = pls_cw_alloc();
  flipped = 0;
  for (int index = 0; index < QLC_CALIBRATION_PAGES; index++) begin
    int block;
    block = QLC_CALIBRATION_BLOCK + index;
    void'(pls_nand_set_mode(QLC_CALIBRATION_DIE, block, 1));
    void'(pls_nand_set_retention(QLC_CALIBRATION_DIE, block, shift));
    void'(pls_nand_set_noise(QLC_CALIBRATION_DIE, block, percent));
    void'(pls_cw_random(written, 1));
    void'(pls_nand_program(QLC_CALIBRATION_DIE, block, 4 * index + page_type, 0, written));
    void'(pls_nand_read_mode(sensed, QLC_CALIBRATION_DIE, block, 4 * index + page_type, 0, offsets, 0,
                             0, 1));
    flipped += pls_cw_diff(written, sensed);
  end
  pls_cw_free(written);
  pls_cw_free(sensed);
  return real'(flipped) / real'(QLC_CALIBRATION_PAGES * `PLS_COLS * z);
endfunction

function automatic int qlc_noise_for_ber(input real target, input int shift, input int entry,
                                         input int page_type);
  int low;
  int high;
  low = 10;
  high = 3000;
  while (high - low > 1) begin
    int middle;
    middle = (low + high) / 2;
    if (qlc_centre_ber(middle, shift, entry, page_type) < target) low = middle;
    else high = middle;
  end
  $display("INFO QLC page type %0d, shift %0d, entry %0d: noise %0d%% gives raw BER %g on the centre read, target %g",
           page_type, shift, entry, high, qlc_centre_ber(high, shift, entry, page_type), target);
  return high;
endfunction

// Raw BER of the centre sense of one job's page at the entry it will be read at
function automatic int qlc_page_flips(input int die, input int block, input int page, input int cw,
                                      input int entry);
  int sensed;
  int flipped;
  bit [`PLS_OFFSETS_W-1:0] offsets;
  longint key;
  key = location_key(die, block, page, cw);
  void'(pls_model_qlc_retry_offsets(entry, offsets));
  sensed = pls_cw_alloc();
  void'(pls_nand_read_mode(sensed, die, block, page, cw, offsets, 0, 0, 1));
  flipped = page_handle.exists(key) ? pls_cw_diff(page_handle[key], sensed) : 0;
  pls_cw_free(sensed);
  return flipped;
endfunction

// A QLC page with its own shift and noise, and a job on it built from the model's ladder
task automatic qlc_soft_job(input int die, input int shift, input int noise, input int page_type,
                            output int tag, output job_t job);
  int block;
  int page;
  int cw;
  block = next_block++;
  page = qlc_page_of_type(page_type);
  cw = $urandom_range(3, 0);
  nand_qlc_block(die, block, shift);
  void'(make_page(die, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
  void'(pls_nand_set_noise(die, block, noise));
  wait_free_tag(tag);
  build_mode_job(tag, die, block, page, cw, QLC_SOFT_CLASS, job);
endtask

// Soft reads of one tag since a point of the read log, each against the step of its mode
function automatic int soft_reads_of_tag(input int tag, input int from, input int tlc_step,
                                         input int qlc_step, input string what);
  int count;
  count = 0;
  for (int index = from; index < read_log.size(); index++) begin
    if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) != tag || !read_log[index].is_soft) continue;
    count++;
    if (int'(read_log[index].soft_delta) != (read_log[index].mode ? qlc_step : tlc_step))
      error($sformatf("%s: tag %0d soft read of die %0d in mode %0d with step %0d, written %0d", what,
                      tag, read_log[index].die, read_log[index].mode, read_log[index].soft_delta,
                      read_log[index].mode ? qlc_step : tlc_step));
  end
  return count;
endfunction

task automatic report_soft_steps();
  $display("INFO soft requests checked against the step sampled in R-2: %0d TLC, %0d QLC",
           soft_steps_checked[0], soft_steps_checked[1]);
endtask

// SOFT DECODES
// Every job is a QLC job whose hard read at its sticky entry fails at SYN_CEILING 1, so it goes
// on to a soft read at that entry. Half the dies read pages without retention shift at entry 0,
// the other half end-of-life pages at the entry set for them, each page type at the noise that
// puts its centre sense at the target raw BER.
task automatic test_qlc_soft_decode();
  int noise[2][4];
  int eol;
  int model_ok;
  int first;
  longint flipped;
  bit idle;
  use_nand = 1;
  eol = pls_model_qlc_eol_shift();
  data_ready_pct = 85;
  cpl_ready_pct = 85;
  job_valid_pct = 100;
  for (int page_type = 0; page_type < 4; page_type++) begin
    noise[0][page_type] = qlc_noise_for_ber(ber, 0, 0, page_type);
    noise[1][page_type] = qlc_noise_for_ber(ber, eol, QLC_EOL_ENTRY, page_type);
  end
  program_qlc_soft_table(QLC_SOFT_CLASS);
  set_class_mode(4'(1 << QLC_SOFT_CLASS));
  enable_ladder(1, 0, -1);
  set_retry_limit(0);
  set_syn_ceiling(1);
  for (int die = 0; die < `PLS_DIES; die++) set_sticky_mode(die, 1, (die % 2 != 0) ? QLC_EOL_ENTRY : 0);
  first = read_log.size();
  model_ok = 0;
  flipped = 0;
  for (int index = 0; index < job_count; index++) begin
    int die;
    int group;
    int page_type;
    int tag;
    job_t job;
    die = $urandom_range(`PLS_DIES - 2, 0);
    group = die % 2;
    page_type = $urandom_range(3, 0);
    qlc_soft_job(die, group ? eol : 0, noise[group][page_type], page_type, tag, job);
    flipped += qlc_page_flips(die, int'(job.block), int'(job.page), int'(job.cw),
                              group ? QLC_EOL_ENTRY : 0);
    if (ladder_reads[tag].size() != 2 || ladder_reads[tag][1].kind != PLS_READ_SOFT ||
        ladder_reads[tag][1].entry != ladder_reads[tag][0].entry)
      error($sformatf("tag %0d: the model's ladder is not a hard and a soft read at one entry", tag));
    if (job.expected.status == PLS_STATUS_OK) model_ok++;
    queue_mode_job(job);
  end
  wait_idle(job_count * 200000, idle);
  begin
    int soft_reads;
    soft_reads = 0;
    for (int index = first; index < read_log.size(); index++) begin
      if (!read_log[index].mode) error("a TLC read in a test of QLC jobs only");
      if (read_log[index].is_soft) soft_reads++;
    end
    $display("INFO %0d QLC soft reads of %0d jobs, mean raw BER of the centre sense %g, model OK on %0d",
             soft_reads, job_count, real'(flipped) / real'(job_count * `PLS_COLS * z), model_ok);
    $display("METRIC qlc_soft_model_ok %0d of %0d", model_ok, job_count);
    if (soft_reads != job_count) error($sformatf("%0d soft reads for %0d jobs", soft_reads, job_count));
  end
  if (model_ok == 0) error("the model decoded no QLC page at the soft step");
  if (completions_by_mode[1][PLS_STATUS_OK] != model_ok)
    error($sformatf("%0d QLC jobs completed OK, the model %0d", completions_by_mode[1][PLS_STATUS_OK],
                    model_ok));
  check_sticky_tables("after the QLC soft decodes");
  report_soft_steps();
  report_modes();
  set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
endtask

// SOFT READ AFTER A FAILED WALK
// A QLC job on each of eight dies, walking RETRY_LIMIT + 1 entries from its sticky entry over a
// page shifted past the first of them and noisy enough that no hard read decodes. The soft read
// then takes the entry of least syndrome weight, a later one than the sticky entry, and
// decodes. Every request (die, entry offsets, mode and step) is compared with the model's.
localparam int WALK_SOFT_LIMIT = 3;
localparam int WALK_SOFT_JOBS = 8;
localparam int WALK_SOFT_TRIES = 80;

task automatic test_qlc_soft_after_walk();
  int dies[$];
  int eol;
  int base_noise;
  int found;
  int first;
  int tags[$];
  bit idle;
  use_nand = 1;
  eol = pls_model_qlc_eol_shift();
  job_valid_pct = 100;
  base_noise = qlc_noise_for_ber(ber, (eol * 4) / QLC_EOL_ENTRY, 4, 1);
  program_qlc_soft_table(QLC_SOFT_CLASS);
  set_class_mode(4'(1 << QLC_SOFT_CLASS));
  enable_ladder(1, 0, -1);
  set_retry_limit(WALK_SOFT_LIMIT);
  while (dies.size() < WALK_SOFT_JOBS) begin
    int die;
    die = $urandom_range(`PLS_DIES - 2, 0);
    if (!(die inside {dies})) dies.push_back(die);
  end
  foreach (dies[index]) set_sticky_mode(dies[index], 1, $urandom_range(8, 0));
  first = read_log.size();
  found = 0;
  foreach (dies[index]) begin
    int die;
    int start;
    bit done;
    die = dies[index];
    start = pls_cfg_get_sticky_mode(die, 1);
    done = 0;
    for (int attempt = 0; attempt < WALK_SOFT_TRIES && !done; attempt++) begin
      int tag;
      int shift;
      int noise;
      int soft_entry;
      job_t job;
      // a shift between two later entries of the walk
      shift = (eol * (2 * start + $urandom_range(2 * WALK_SOFT_LIMIT, 2))) / (2 * QLC_EOL_ENTRY);
      noise = base_noise * $urandom_range(130, 85) / 100;
      qlc_soft_job(die, shift, noise, $urandom_range(3, 0), tag, job);
      soft_entry = -1;
      for (int read = 0; read < ladder_reads[tag].size(); read++)
        if (ladder_reads[tag][read].kind == PLS_READ_SOFT) soft_entry = ladder_reads[tag][read].entry;
      if (job.expected.status == PLS_STATUS_OK && job.expected.step == PLS_STEP_SOFT &&
          job.expected.reads == WALK_SOFT_LIMIT + 2 && soft_entry >= 0 && soft_entry != start) begin
        done = 1;
        found++;
        tags.push_back(tag);
        $display("INFO die %0d: shift %0d noise %0d%%, walk from entry %0d fails, soft read at entry %0d decodes",
                 die, shift, noise, start, soft_entry);
        queue_mode_job(job);
      end else begin
        drop_mode_job(job, start);
      end
    end
  end
  wait_idle(WALK_SOFT_JOBS * 400000, idle);
  foreach (tags[index]) begin
    int count;
    count = soft_reads_of_tag(tags[index], first, cfg_soft_delta, cfg_soft_delta_qlc, "after the walk");
    if (count != 1) error($sformatf("tag %0d made %0d soft reads, the model one", tags[index], count));
    if (!last_status.exists(tags[index]) || last_status[tags[index]] != PLS_STATUS_OK)
      error($sformatf("tag %0d did not end OK", tags[index]));
  end
  if (found < WALK_SOFT_JOBS)
    error($sformatf("the model gave %0d of %0d dies a page whose walk fails and whose soft read decodes",
                    found, WALK_SOFT_JOBS));
  check_sticky_tables("after the walks and soft reads");
  report_soft_steps();
  report_modes();
endtask

// SOFT FAILURE, THEN REBUILD
// The job's own QLC page is too noisy for its soft read, so the job rebuilds from three QLC
// members: one clean at its sticky entry, one shifted so its walk finds it, and one whose walk
// fails and whose soft read decodes. A second stripe has that member too noisy for its soft
// read, so the rebuild fails. Members must be read in QLC with SOFT_DELTA_QLC, and every request
// is compared with the model's.
localparam int REBUILD_SOFT_LIMIT = 2;
localparam int REBUILD_SOFT_TRIES = 40;

task automatic qlc_rebuild_soft_case(input bit member_fails, input int own_die, input int members[3],
                                     input int soft_noise, input int fail_noise);
  int eol;
  int mask;
  int tag;
  int first;
  bit done;
  bit idle;
  string what;
  what = member_fails ? "rebuild whose soft member fails" : "rebuild after a failed soft read";
  eol = pls_model_qlc_eol_shift();
  mask = 1 << own_die;
  foreach (members[index]) mask |= 1 << members[index];
  enable_ladder(1, 1, mask);
  done = 0;
  for (int attempt = 0; attempt < REBUILD_SOFT_TRIES && !done; attempt++) begin
    int block;
    int page;
    int original;
    int sticky_before[`PLS_DIES];
    int own_soft_failed;
    int member_soft;
    job_t job;
    block = next_block++;
    page = qlc_page_of_type($urandom_range(3, 0));
    for (int die = 0; die < `PLS_DIES; die++) sticky_before[die] = pls_cfg_get_sticky_mode(die, 1);
    nand_qlc_block(own_die, block, 0);
    void'(pls_nand_set_noise(own_die, block, fail_noise));
    nand_qlc_block(members[0], block, (eol * pls_cfg_get_sticky_mode(members[0], 1)) / QLC_EOL_ENTRY);
    void'(pls_nand_set_noise(members[0], block, MEMBER_CLEAN));
    nand_qlc_block(members[1], block,
                   (eol * (pls_cfg_get_sticky_mode(members[1], 1) + $urandom_range(REBUILD_SOFT_LIMIT, 1))) /
                   QLC_EOL_ENTRY);
    void'(pls_nand_set_noise(members[1], block, MEMBER_CLEAN));
    nand_qlc_block(members[2], block, (eol * pls_cfg_get_sticky_mode(members[2], 1)) / QLC_EOL_ENTRY);
    void'(pls_nand_set_noise(members[2], block, member_fails ? fail_noise :
                             soft_noise * $urandom_range(120, 90) / 100));
    original = program_stripe(mask, random_die_of(mask), block, page, 0, own_die);
    wait_free_tag(tag);
    build_mode_job(tag, own_die, block, page, 0, QLC_SOFT_CLASS, job);
    own_soft_failed = 0;
    member_soft = 0;
    for (int index = 0; index < pls_policy_read_count(); index++) begin
      int read_die, entry, kind, weight, outcome;
      void'(pls_policy_get_read(index, read_die, entry, kind, weight, outcome));
      if (kind != PLS_READ_SOFT) continue;
      if (read_die == own_die && outcome != PLS_OUTCOME_DECODED && outcome != PLS_OUTCOME_BYPASS &&
          outcome != PLS_OUTCOME_ERASED)
        own_soft_failed++;
      if (read_die == members[2]) member_soft++;
    end
    if (job.expected.step == PLS_STEP_REBUILD && own_soft_failed == 1 && member_soft == 1 &&
        job.expected.status == (member_fails ? PLS_STATUS_UNCORRECTABLE : PLS_STATUS_OK)) begin
      done = 1;
      if (!member_fails && pls_cw_diff(job.expected.data_handle, original) != 0)
        error("the model's rebuilt codeword is not the stripe's");
      $display("INFO %s: model %s at the rebuild step after %0d reads", what,
               status_name(job.expected.status), job.expected.reads);
      first = read_log.size();
      queue_mode_job(job);
    end else begin
      if (job.expected.owned && job.expected.data_handle >= 0) pls_cw_free(job.expected.data_handle);
      ladder_reads.delete(tag);
      for (int die = 0; die < `PLS_DIES; die++)
        void'(pls_cfg_set_sticky_mode(die, 1, sticky_before[die]));
    end
    pls_cw_free(original);
  end
  if (!done) begin
    error($sformatf("%s: the model gave no such stripe in %0d tries", what, REBUILD_SOFT_TRIES));
    return;
  end
  wait_idle(800000, idle);
  begin
    int member_reads;
    int soft_reads;
    member_reads = 0;
    for (int index = first; index < read_log.size(); index++) begin
      if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) != tag) continue;
      if (read_log[index].die != own_die) member_reads++;
      if (!read_log[index].mode)
        error($sformatf("%s: read of die %0d in TLC mode", what, read_log[index].die));
    end
    soft_reads = soft_reads_of_tag(tag, first, cfg_soft_delta, cfg_soft_delta_qlc, what);
    $display("INFO %s: %0d member reads and %0d soft reads, each against the model's ladder", what,
             member_reads, soft_reads);
    if (soft_reads != 2) error($sformatf("%s: %0d soft reads, expected the own and one member's", what,
                                         soft_reads));
  end
endtask

task automatic test_qlc_soft_rebuild_fail();
  int members[3];
  int soft_noise;
  int fail_noise;
  use_nand = 1;
  soft_noise = qlc_noise_for_ber(ber, 0, 0, 1);
  fail_noise = qlc_noise_for_ber(3.0e-2, 0, 0, 1);
  program_qlc_soft_table(QLC_SOFT_CLASS);
  set_class_mode(4'(1 << QLC_SOFT_CLASS));
  set_retry_limit(REBUILD_SOFT_LIMIT);
  members = '{9, 14, 21};
  for (int die = 0; die < `PLS_DIES; die++) set_sticky_mode(die, 1, $urandom_range(10, 0));
  qlc_rebuild_soft_case(0, 4, members, soft_noise, fail_noise);
  members = '{3, 17, 26};
  qlc_rebuild_soft_case(1, 12, members, soft_noise, fail_noise);
  check_sticky_tables("after the QLC rebuilds");
  report_soft_steps();
  report_modes();
endtask

// TLC AND QLC SOFT READS INTERLEAVED
// Every job goes to the soft step (RETRY_LIMIT 0, SYN_CEILING 1), TLC jobs on class 0 and QLC
// jobs on class 2, queued alternately on four cores. The two steps are written to different
// values in three phases, the last with each mode given the other's default.
task automatic test_soft_modes_interleaved();
  int tlc_noise;
  int qlc_noise[4];
  int steps[3][2];
  int switches;
  int first;
  int last_mode;
  int soft_count[2];
  use_nand = 1;
  data_ready_pct = 70;
  cpl_ready_pct = 70;
  job_valid_pct = 100;
  tlc_noise = noise_for_ber(ber);
  for (int page_type = 0; page_type < 4; page_type++)
    qlc_noise[page_type] = qlc_noise_for_ber(ber, 0, 0, page_type);
  program_qlc_soft_table(QLC_SOFT_CLASS);
  set_class_mode(4'(1 << QLC_SOFT_CLASS));
  enable_ladder(1, 0, -1);
  set_retry_limit(0);
  set_syn_ceiling(1);
  steps = '{'{pls_model_default(PLS_CFG_SOFT_DELTA), pls_model_default(PLS_CFG_SOFT_DELTA_QLC) + 1},
            '{5, 2},
            '{pls_model_default(PLS_CFG_SOFT_DELTA_QLC), pls_model_default(PLS_CFG_SOFT_DELTA)}};
  first = read_log.size();
  for (int phase = 0; phase < 3; phase++) begin
    int from;
    bit idle;
    if (steps[phase][0] == steps[phase][1])
      error($sformatf("phase %0d gives both modes step %0d", phase, steps[phase][0]));
    set_soft_delta(steps[phase][0]);
    set_soft_delta_qlc(steps[phase][1]);
    $display("INFO phase %0d: SOFT_DELTA %0d, SOFT_DELTA_QLC %0d", phase, cfg_soft_delta,
             cfg_soft_delta_qlc);
    from = read_log.size();
    for (int index = 0; index < job_count / 3; index++) begin
      int tag;
      int die;
      job_t job;
      die = $urandom_range(`PLS_DIES - 2, 0);
      if (index % 2 == 0) begin
        int block;
        int page;
        int cw;
        block = next_block++;
        page = middle_page();
        cw = $urandom_range(3, 0);
        void'(make_page(die, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
        void'(pls_nand_set_noise(die, block, tlc_noise));
        wait_free_tag(tag);
        build_mode_job(tag, die, block, page, cw, 0, job);
      end else begin
        int page_type;
        page_type = $urandom_range(3, 0);
        qlc_soft_job(die, 0, qlc_noise[page_type], page_type, tag, job);
      end
      queue_mode_job(job);
    end
    wait_idle(job_count * 100000, idle);
    for (int index = from; index < read_log.size(); index++) begin
      if (!read_log[index].is_soft) continue;
      if (int'(read_log[index].soft_delta) != steps[phase][read_log[index].mode])
        error($sformatf("phase %0d: soft read of tag %0d in mode %0d with step %0d, written %0d", phase,
                        read_log[index].rid[`PLS_TAG_W-1:0], read_log[index].mode,
                        read_log[index].soft_delta, steps[phase][read_log[index].mode]));
    end
  end
  switches = 0;
  last_mode = -1;
  soft_count = '{0, 0};
  for (int index = first; index < read_log.size(); index++) begin
    if (!read_log[index].is_soft) continue;
    soft_count[read_log[index].mode]++;
    if (last_mode >= 0 && int'(read_log[index].mode) != last_mode) switches++;
    last_mode = int'(read_log[index].mode);
  end
  $display("INFO %0d TLC and %0d QLC soft requests, the mode changing %0d times between consecutive ones",
           soft_count[0], soft_count[1], switches);
  if (soft_count[0] == 0 || soft_count[1] == 0 || switches < (soft_count[0] + soft_count[1]) / 4)
    error("TLC and QLC soft reads were not interleaved");
  report_soft_steps();
  report_modes();
  set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
endtask

// SOFT_DELTA_QLC ACROSS ITS SAMPLING CYCLE
// The settings sweep of SOFT_DELTA, with a QLC probe and SOFT_QLC written around its soft
// request: a write handshaken in R-3 is seen and one in R-2 is not.
task automatic test_soft_qlc_sweep();
  sweep_kind_t kinds[$];
  kinds.push_back(SWEEP_SOFT_DELTA_QLC);
  sweep_run(kinds);
  report_soft_steps();
endtask

// RESET
// SOFT_QLC is written, and a reset comes while QLC soft reads are in flight. A read of SOFT_QLC
// in the first normal cycle returns the reset value. Firmware that then writes RETRY but never
// SOFT_QLC sees the first QLC soft read after the reset carry the reset value, and a write with
// WSTRB[0] low leaves it there. A build without the soft path checks the register alone.
task automatic soft_qlc_reset_round(input int round, input bit soft_path);
  bit [31:0] value;
  bit [1:0] response;
  int written;
  int noise;
  int tag;
  int first;
  int waited;
  int soft_before;
  longint released;
  bit idle;
  job_t job;
  string what;
  what = $sformatf("reset round %0d", round);
  written = (PLS_SOFT_QLC_RESET + 1 + $urandom_range(200, 0)) & 32'hFF;
  set_soft_delta_qlc(written);
  noise = qlc_noise_for_ber(ber, 0, 0, 2);
  tr_min = 20;
  tr_max = 80;
  if (soft_path) begin
    program_qlc_soft_table(QLC_SOFT_CLASS);
    set_class_mode(4'(1 << QLC_SOFT_CLASS));
    enable_ladder(1, 0, -1);
    set_retry_limit(0);
    set_syn_ceiling(1);
    job_valid_pct = 100;
    soft_before = soft_steps_checked[1];
    for (int index = 0; index < 12; index++) begin
      qlc_soft_job($urandom_range(`PLS_DIES - 2, 0), 0, noise, 2, tag, job);
      queue_mode_job(job);
    end
    waited = 0;
    while (waited < 40000 && soft_steps_checked[1] < soft_before + 3) begin
      @(posedge clk);
      waited++;
    end
    if (soft_steps_checked[1] < soft_before + 3)
      error($sformatf("%s: fewer than three QLC soft reads before the reset", what));
    $display("INFO %s: reset at cycle %0d with %0d jobs active", what, cycle, expected.size());
  end
  hold_reset($urandom_range(6, 1));
  released = cycle + 1;

  // the first normal cycle
  read_after_reset(what, `PLS_REG_SOFT_QLC, value);
  if (value != PLS_SOFT_QLC_RESET)
    error($sformatf("%s: SOFT_QLC reads 0x%08h in the first normal cycle, reset value 0x%08h", what,
                    value, PLS_SOFT_QLC_RESET));

  // RETRY written, SOFT_QLC never, and short reads
  config_defaults();
  cfg_soft_delta_qlc = PLS_SOFT_QLC_RESET;
  mirror_config();
  first = read_log.size();
  if (soft_path) begin
    tr_min = 2;
    tr_max = 6;
    axil_write(`PLS_REG_CONTROL, (32'd1 << `PLS_CTRL_ENABLE) | (32'd1 << `PLS_CTRL_SOFT_EN));
    firmware_write(`PLS_REG_CLASS_MODE, 32'(1 << QLC_SOFT_CLASS));
    cfg_retry_limit = 0;
    cfg_syn_ceiling = 1;
    axil_write(`PLS_REG_RETRY, (cfg_retry_limit << PLS_RETRY_LIMIT_SHIFT) |
                                   (cfg_soft_delta << PLS_RETRY_SOFT_DELTA_SHIFT));
    axil_write(`PLS_REG_SYN_CEILING, cfg_syn_ceiling);
    cfg_soft_en = 1;
    cfg_rebuild_en = 0;
    mirror_config();
    void'(pls_cfg_set(PLS_CFG_REBUILD_EN, 0));
    qlc_soft_job($urandom_range(`PLS_DIES - 2, 0), 0, noise, 2, tag, job);
    queue_mode_job(job);
    wait_idle(200000, idle);
    if (soft_reads_of_tag(tag, first, cfg_soft_delta, PLS_SOFT_QLC_RESET, what) != 1)
      error($sformatf("%s: the QLC job after the reset made no soft read", what));
    for (int index = first; index < read_log.size(); index++)
      if (read_log[index].is_soft)
        $display("INFO %s: QLC soft request %0d cycles after the reset with step %0d", what,
                 read_log[index].rose - released, read_log[index].soft_delta);
  end

  // the register itself
  axil_read(`PLS_REG_CAPABILITY, value);
  if ((value | PLS_CAPABILITY_FORMAT_2K_MASK) != capability_expected())
    error($sformatf("%s: CAPABILITY reads 0x%08h after reset, expected 0x%08h", what, value,
                    capability_expected()));
  review_axil_write(`PLS_REG_SOFT_QLC, 32'hFFFF_FF00 | written, 4'b1110, response);
  if (response != 2'b00) error($sformatf("%s: SOFT_QLC write with WSTRB 1110 answered %0d", what, response));
  check_soft_qlc_reset(what);
  if (!soft_path) begin
    // the field stays writable in a build without the soft path
    set_soft_delta_qlc(written);
    set_soft_delta_qlc(PLS_SOFT_QLC_RESET);
  end
  configure();
endtask

task automatic test_soft_qlc_reset();
  bit [31:0] capability;
  use_nand = 1;
  axil_read(`PLS_REG_CAPABILITY, capability);
  for (int round = 0; round < 3; round++)
    soft_qlc_reset_round(round, (capability & PLS_CAPABILITY_SOFT_MASK) != 0);
  report_soft_steps();
endtask
