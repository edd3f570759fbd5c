// STRIPES
// Every die of the mask holds a random codeword at one location, except the parity die,
// which holds their XOR, plus the start codeword when the data dies are even in number. This
// is the stripe of the interface note, built here from the encoder alone. The codeword of
// `keep_die` is returned, and the caller frees it.
function automatic int program_stripe(input int mask, input int parity_die, input int block,
                                      input int page, input int cw, input int keep_die);
  return program_stripe_fmt(mask, parity_die, block, page, cw, keep_die, 0);
endfunction

function automatic int program_stripe_fmt(input int mask, input int parity_die, input int block,
                                          input int page, input int cw, input int keep_die,
                                          input int fmt);
  int parity;
  int kept;
  int data_dies;
  parity = cw_alloc_fmt(fmt);
  kept = -1;
  data_dies = $countones(mask) - 1;
  void'(pls_cw_zero(parity));
  if (data_dies % 2 == 0) void'(pls_cw_rebuild_init(parity));
  for (int die = 0; die < `PLS_DIES; die++) begin
    int handle;
    if (!mask[die] || die == parity_die) continue;
    handle = cw_alloc_fmt(fmt);
    void'(pls_cw_random(handle, 1));
    void'(nand_program(die, block, page, cw, handle));
    void'(pls_cw_xor(parity, handle));
    if (die == keep_die) kept = handle;
    else pls_cw_free(handle);
  end
  if (pls_cw_syndrome_weight(parity) != 0 || pls_cw_crc_pass(parity) == 0)
    error("stripe parity codeword is not a valid codeword");
  void'(nand_program(parity_die, block, page, cw, parity));
  if (parity_die == keep_die) kept = parity;
  else pls_cw_free(parity);
  return kept;
endfunction

// Noise of every die of the mask at one block, the job's own die apart.
task automatic stripe_noise(input int mask, input int die, input int block, input int own,
                            input int members);
  for (int other = 0; other < `PLS_DIES; other++)
    if (mask[other]) void'(pls_nand_set_noise(other, block, (other == die) ? own : members));
endtask

function automatic int random_die_of(input int mask);
  int dies[$];
  for (int die = 0; die < `PLS_DIES; die++) if (mask[die]) dies.push_back(die);
  return dies[$urandom_range(dies.size() - 1, 0)];
endfunction

// A job at die `die` of a fresh stripe over `mask`. An OK rebuild must give back the
// codeword that the stripe was built from. A negative own noise puts a codeword with a bad
// CRC on the job's own page and reads it clean, so each own read fails without a decode.
task automatic submit_stripe(input int die, input int mask, input int own_noise,
                             input int member_noise, input int fault_read, output int tag,
                             output expect_t want);
  int block;
  int page;
  int original;
  int stripe_mask;
  int ns;
  int fmt;
  wait_free_tag(tag);
  ns = pick_submit_ns();
  fmt = int'(cfg_ns_format[ns]);
  block = next_block++;
  page = middle_page();
  stripe_mask = mask | (1 << die);
  original = program_stripe_fmt(stripe_mask, random_die_of(stripe_mask), block, page, 0, die, fmt);
  stripe_noise(stripe_mask, die, block, (own_noise < 0) ? member_noise : own_noise, member_noise);
  if (own_noise < 0) begin
    int bad;
    bad = cw_alloc_fmt(fmt);
    void'(pls_cw_random(bad, 0));
    void'(nand_program(die, block, page, 0, bad));
    pls_cw_free(bad);
  end
  submit_ladder_ns(tag, ns, die, block, page, 0, 0, fault_read, want);
  if (want.status == PLS_STATUS_OK && pls_cw_diff(want.data_handle, original) != 0)
    error($sformatf("tag %0d: the model's released codeword is not the stripe's die %0d", tag, die));
  pls_cw_free(original);
endtask

// The model's outcome of a case, checked before the block runs it.
function automatic void need_model(input expect_t want, input int status, input int step,
                                   input string what);
  if (want.status != status || want.step != step)
    error($sformatf("%s: the model gives %s at step %0d, the case needs %s at step %0d", what,
                    status_name(want.status), want.step, status_name(status), step));
endfunction

task automatic run_stripe(input int die, input int mask, input int own_noise,
                          input int member_noise, input int status, input int step,
                          input string what);
  int tag;
  bit idle;
  expect_t want;
  enable_ladder(1, 1, mask | (1 << die));
  submit_stripe(die, mask, own_noise, member_noise, -1, tag, want);
  need_model(want, status, step, what);
  wait_idle(400000, idle);
  $display("INFO %s: tag %0d %s after %0d reads, model %s after %0d", what, tag,
           status_name(last_status[tag]), reads_by_tag.exists(tag) ? reads_by_tag[tag] : -1,
           status_name(want.status), want.reads);
  check_sticky_table(what);
endtask

// The model walks its ladder when a job is queued, so the block's own walk must not find the
// own die's page decodable. A heavy noise setting keeps both failing.
localparam int OWN_FAILS = 400;
localparam int OWN_BAD_CRC = -1;
localparam int MEMBER_CLEAN = 30;

// REBUILD TESTS
// The end of the retry table, then a failing soft read, then a rebuild that releases the
// stripe's codeword OK at the rebuild step. Members read clean at their sticky entry, or
// need a decode, so the flips are the members' sum.
task automatic test_rebuild_corner();
  bit [31:0] capability;
  use_nand = 1;
  for (int die = 0; die < `PLS_DIES; die++) cfg_sticky[die] = 0;
  cfg_sticky[5] = 7;
  cfg_sticky[12] = 0;
  program_retry_walk(31);
  axil_read(`PLS_REG_CAPABILITY, capability);
  run_stripe(5, 32'h0010_4224, OWN_FAILS, MEMBER_CLEAN, PLS_STATUS_OK, PLS_STEP_REBUILD,
             "four members read clean");
  run_stripe(12, 32'h0080_0808, OWN_FAILS, 100, PLS_STATUS_OK, PLS_STEP_REBUILD,
             "three members decoded");
  report_ladder();
  if ((capability & PLS_CAPABILITY_SOFT_MASK) != 0 && ladder_soft_reads < 2)
    error("the rebuilt jobs did not fail a soft read first");
endtask

// Odd and even member counts, and the two masks that refuse rebuild.
task automatic test_rebuild_masks();
  int percent;
  bit [31:0] capability;
  use_nand = 1;
  percent = noise_for_ber(6.0e-3);
  axil_read(`PLS_REG_CAPABILITY, capability);
  run_stripe(3, 32'h0000_0106, OWN_FAILS, MEMBER_CLEAN, PLS_STATUS_OK, PLS_STEP_REBUILD,
             "three members");
  run_stripe(20, 32'h0800_0040, OWN_FAILS, MEMBER_CLEAN, PLS_STATUS_OK, PLS_STEP_REBUILD,
             "two members");
  run_stripe(9, 32'h0000_0001, OWN_FAILS, MEMBER_CLEAN, PLS_STATUS_OK, PLS_STEP_REBUILD,
             "one member");
  // a member that needs the soft step uses the member slot and a plane set
  if ((capability & PLS_CAPABILITY_SOFT_MASK) != 0) begin
    set_syn_ceiling(1);
    run_stripe(17, 32'h0000_6000, OWN_FAILS, percent, PLS_STATUS_OK, PLS_STEP_REBUILD,
               "members that need the soft step");
    set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
  end
  refused_rebuild(6, 32'h0000_0e00, "mask without the job's die");
  refused_rebuild(6, 32'h0000_0040, "mask with only the job's die");
  refused_rebuild(6, 32'h0000_0000, "empty mask");
endtask

// A refused rebuild ends UNCORRECTABLE at the step of the last read, with no member read.
task automatic refused_rebuild(input int die, input int mask, input string what);
  int tag;
  bit idle;
  int block;
  int page;
  int reads_before;
  bit [31:0] capability;
  expect_t want;
  axil_read(`PLS_REG_CAPABILITY, capability);
  enable_ladder(1, 1, mask);
  wait_free_tag(tag);
  block = next_block++;
  page = middle_page();
  void'(make_page(die, block, page, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  void'(pls_nand_set_noise(die, block, OWN_FAILS));
  reads_before = reads_issued;
  submit_ladder(tag, die, block, page, 0, 0, -1, want);
  need_model(want, PLS_STATUS_UNCORRECTABLE,
             ((capability & PLS_CAPABILITY_SOFT_MASK) != 0) ? PLS_STEP_SOFT : PLS_STEP_STICKY, what);
  wait_idle(200000, idle);
  if (reads_issued - reads_before != want.reads)
    error($sformatf("%s: %0d reads issued, model %0d", what, reads_issued - reads_before,
                    want.reads));
endtask

// Members that fail: UNCORRECTABLE, erased and timed out. Then a parity page from another
// stripe. Every member passes its own check, so the rebuilt codeword passes too, and the
// block must release the same wrong codeword as the model.
task automatic test_rebuild_member_fail();
  int tag;
  bit idle;
  int block;
  int page;
  int mask;
  int original;
  int member;
  expect_t want;
  use_nand = 1;
  set_read_timeout(3000);

  // the middle member of three cannot be read
  mask = 32'h0001_1102;
  enable_ladder(1, 1, mask);
  wait_free_tag(tag);
  block = next_block++;
  page = middle_page();
  original = program_stripe(mask, 16, block, page, 0, 1);
  pls_cw_free(original);
  stripe_noise(mask, 1, block, OWN_FAILS, MEMBER_CLEAN);
  void'(pls_nand_set_noise(12, block, OWN_FAILS));
  submit_ladder(tag, 1, block, page, 0, 0, -1, want);
  need_model(want, PLS_STATUS_UNCORRECTABLE, PLS_STEP_REBUILD, "member UNCORRECTABLE");
  wait_idle(200000, idle);

  // an erased member: its whole word line is erased
  mask = 32'h0000_0A30;
  enable_ladder(1, 1, mask);
  wait_free_tag(tag);
  block = next_block++;
  page = middle_page();
  original = program_stripe(mask, 11, block, page, 0, 4);
  pls_cw_free(original);
  stripe_noise(mask, 4, block, OWN_FAILS, MEMBER_CLEAN);
  begin
    int erased;
    erased = pls_cw_alloc();
    void'(pls_cw_all_ones(erased));
    for (int line_page = page - 1; line_page <= page + 1; line_page++)
      void'(pls_nand_program(5, block, line_page, 0, erased));
    pls_cw_free(erased);
  end
  submit_ladder(tag, 4, block, page, 0, 0, -1, want);
  need_model(want, PLS_STATUS_UNCORRECTABLE, PLS_STEP_REBUILD, "member ERASED");
  wait_idle(200000, idle);

  // the second member's first read is lost and times out
  mask = 32'h0000_C101;
  enable_ladder(1, 1, mask);
  wait_free_tag(tag);
  block = next_block++;
  page = middle_page();
  original = program_stripe(mask, 15, block, page, 0, 8);
  pls_cw_free(original);
  stripe_noise(mask, 8, block, OWN_FAILS, MEMBER_CLEAN);
  member = 14;
  begin
    int first_member_read;
    int probe;
    int read_die;
    int entry;
    int kind;
    int weight;
    int outcome;
    int status;
    int step;
    int reads;
    int flips;
    // the model's list gives the index of the member's first read
    probe = pls_cw_alloc();
    void'(pls_policy_run(tag, 8, block, page, 0, 0, probe, status, step, reads, flips));
    pls_cw_free(probe);
    first_member_read = -1;
    for (int index = 0; index < pls_policy_read_count() && first_member_read < 0; index++) begin
      void'(pls_policy_get_read(index, read_die, entry, kind, weight, outcome));
      if (read_die == member) first_member_read = index;
    end
    fault_plan[tag] = FAULT_LOST;
    fault_die[tag] = member;
    submit_ladder(tag, 8, block, page, 0, 0, first_member_read, want);
  end
  need_model(want, PLS_STATUS_READ_ERROR, PLS_STEP_REBUILD, "member READ_ERROR");
  wait_idle(200000, idle);

  // the parity page holds a codeword of another stripe
  mask = 32'h0200_0084;
  enable_ladder(1, 1, mask);
  wait_free_tag(tag);
  block = next_block++;
  page = middle_page();
  original = program_stripe(mask, 25, block, page, 0, 2);
  begin
    int other;
    other = pls_cw_alloc();
    void'(pls_cw_random(other, 1));
    void'(pls_nand_program(25, block, page, 0, other));
    pls_cw_free(other);
  end
  stripe_noise(mask, 2, block, OWN_FAILS, MEMBER_CLEAN);
  submit_ladder(tag, 2, block, page, 0, 0, -1, want);
  need_model(want, PLS_STATUS_OK, PLS_STEP_REBUILD, "parity page of another stripe");
  if (want.status == PLS_STATUS_OK && pls_cw_diff(want.data_handle, original) == 0)
    error("the model rebuilt the stripe's codeword from a wrong parity page");
  pls_cw_free(original);
  wait_idle(200000, idle);
  check_sticky_table("after the member failures");
endtask

// A full job table on four cores with eight rebuilds among decodes and soft reads. Every job
// must complete within the cycle watchdog.
task automatic test_rebuild_table_full();
  int tag;
  int active;
  int most;
  int soft_noise;
  bit idle;
  expect_t want;
  use_nand = 1;
  soft_noise = noise_for_ber(6.0e-3);
  enable_ladder(1, 1, 32'h0000_00FF);
  job_valid_pct = 100;
  rd_ready_pct = 100;
  data_ready_pct = 70;
  cpl_ready_pct = 70;
  tr_min = 2000;
  tr_max = 3000;
  for (int index = 0; index < `PLS_TAGS; index++) begin
    if (index % 8 == 0) begin
      submit_stripe(index / 8, 32'h0000_00FF, OWN_FAILS, MEMBER_CLEAN, -1, tag, want);
      need_model(want, PLS_STATUS_OK, PLS_STEP_REBUILD, "rebuild in a full job table");
    end else begin
      submit_noisy(8 + $urandom_range(`PLS_DIES - 10, 0), (index % 3 == 0) ? soft_noise : 120, -1,
                   tag, want);
    end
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
  tr_max = 80;
  wait_idle(2000000, idle);
  report_ladder();
endtask

// Jobs that reach rebuild close together are served one at a time, in the order they got
// there. The own page holds a codeword with a bad CRC, so each read fails at its last
// packet without a decode, and the stripe was built from the good one.
task automatic test_rebuild_order();
  int mask;
  bit idle;
  mask = 32'h0000_00FE;
  use_nand = 1;
  enable_ladder(1, 1, mask);
  tr_min = 40;
  tr_max = 400;
  for (int round = 2; round <= 3; round++) begin
    int tags[$];
    int first_read;
    first_read = read_log.size();
    for (int index = 0; index < round; index++) begin
      int tag;
      int die;
      int block;
      int page;
      int original;
      int bad;
      expect_t want;
      die = 1 + index;
      wait_free_tag(tag);
      block = next_block++;
      page = middle_page();
      original = program_stripe(mask, 7, block, page, 0, die);
      bad = pls_cw_alloc();
      void'(pls_cw_random(bad, 0));
      void'(pls_nand_program(die, block, page, 0, bad));
      pls_cw_free(bad);
      stripe_noise(mask, die, block, MEMBER_CLEAN, MEMBER_CLEAN);
      submit_ladder(tag, die, block, page, 0, 0, -1, want);
      need_model(want, PLS_STATUS_OK, PLS_STEP_REBUILD, "rebuild order");
      if (want.status == PLS_STATUS_OK && pls_cw_diff(want.data_handle, original) != 0)
        error($sformatf("tag %0d: the model's rebuilt codeword is not the stripe's", tag));
      pls_cw_free(original);
      tags.push_back(tag);
    end
    wait_idle(800000, idle);
    check_member_order(tags, first_read);
  end
endtask

// Member reads of one rebuild never interleave with those of another, and rebuilds start in
// the order in which the jobs' own last packets ended.
task automatic check_member_order(input int tags[$], input int first_read);
  int served[$];
  int arrived[$];
  int die_of[int];
  foreach (tags[index]) die_of[tags[index]] = 1 + index;
  for (int index = first_read; index < read_log.size(); index++) begin
    int tag;
    tag = int'(read_log[index].rid[`PLS_TAG_W-1:0]);
    if (!die_of.exists(tag) || read_log[index].die == die_of[tag]) continue;
    if (served.size() == 0 || served[$] != tag) begin
      if (tag inside {served})
        error($sformatf("member reads of tag %0d resumed after another rebuild", tag));
      served.push_back(tag);
    end
  end
  arrived = tags;
  arrived.sort() with (own_done_cycle[item]);
  $display("INFO rebuilds served in tag order %p, own reads ended in order %p", served, arrived);
  // the case needs the next job at the rebuild step before the first rebuild's last member read
  if (served.size() > 0 && arrived.size() > 1) begin
    longint last_member;
    last_member = -1;
    for (int index = first_read; index < read_log.size(); index++)
      if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) == served[0] &&
          read_log[index].die != die_of[served[0]])
        last_member = read_log[index].issued;
    if (own_done_cycle[arrived[1]] >= last_member)
      error($sformatf("tag %0d ended its own reads at %0d, after the last member read of tag %0d at %0d, so no rebuild waited",
                      arrived[1], own_done_cycle[arrived[1]], served[0], last_member));
  end
  if (served.size() != tags.size())
    error($sformatf("%0d of %0d jobs had member reads", served.size(), tags.size()));
  else
    foreach (served[index])
      if (served[index] != arrived[index])
        error($sformatf("rebuild %0d served tag %0d, tag %0d got there first", index,
                        served[index], arrived[index]));
endtask

// Reset while four cores decode and member reads are in flight, then a register read and a
// stray packet in the first normal cycle after it, then new traffic with rebuild.
task automatic test_rebuild_reset();
  int tag;
  bit idle;
  bit [31:0] value;
  longint waited;
  int decoding;
  int decoding_most;
  bit member_out;
  expect_t want;
  use_nand = 1;
  enable_ladder(1, 1, 32'h0000_003F);
  job_valid_pct = 100;
  rd_ready_pct = 100;
  tr_min = 10;
  tr_max = 40;
  gap_max = 0;
  // A short walk brings the stripes to their member reads while the noisy jobs still decode.
  set_retry_limit(1);
  for (int index = 0; index < 2; index++)
    submit_stripe(index, 32'h0000_003F, OWN_BAD_CRC, MEMBER_CLEAN, -1, tag, want);
  for (int index = 0; index < 40; index++)
    submit_noisy(8 + $urandom_range(`PLS_DIES - 10, 0), 115, -1, tag, want);

  // a decode is waiting or running when the job's only read has arrived and it is not done
  waited = 0;
  decoding = 0;
  decoding_most = 0;
  member_out = 0;
  while (!(decoding >= NUM_CORES && member_out) && waited < 100000) begin
    @(posedge clk);
    waited++;
    decoding = 0;
    member_out = 0;
    foreach (expected[active]) begin
      if (expected[active].status == PLS_STATUS_OK && !expected[active].bypass &&
          expected[active].reads == 1 && last_in_cycle.exists(active))
        decoding++;
      if (expected[active].step == PLS_STEP_REBUILD && reads_by_tag.exists(active) &&
          reads_by_tag[active] > 2 && reads_by_tag[active] < expected[active].reads)
        member_out = 1;
    end
    if (decoding > decoding_most) decoding_most = decoding;
    // keep the cores busy until the members are read
    if (!member_out && decoding < NUM_CORES && waited % 64 == 0 && expected.size() < 48)
      submit_noisy(8 + $urandom_range(`PLS_DIES - 10, 0), 115, -1, tag, want);
  end
  $display("INFO reset at cycle %0d with %0d decodes pending (at most %0d), member read out %0b",
           cycle, decoding, decoding_most, member_out);
  if (!(decoding >= NUM_CORES && member_out))
    error("four decodes and a member read were never in flight together");
  hold_reset(10);

  stray_queue.push_back({3'd0, 2'd2, 6'd50});
  stray_length.push_back(`PLS_COLS);
  read_after_reset("reset with member reads out", `PLS_REG_STRIPE_MASK, value);
  if (!first_normal_sense) error("stray packet not offered in the first normal cycle");
  if (value != 32'hFFFF_FFFF)
    error($sformatf("STRIPE_MASK read in the first normal cycle after reset gave 0x%08h", value));
  wait_cycles(400);
  if (data_tvalid || cpl_valid) error("output after reset with no job");
  check_stray_count(1, "packet offered at the reset release");

  for (int die = 0; die < `PLS_DIES; die++) cfg_sticky[die] = 0;
  configure();
  enable_ladder(1, 1, 32'h0000_003F);
  for (int index = 0; index < 3; index++)
    submit_stripe(index, 32'h0000_003F, (index == 0) ? OWN_BAD_CRC : OWN_FAILS, MEMBER_CLEAN, -1,
                  tag, want);
  for (int index = 0; index < 30; index++)
    submit_noisy(8 + $urandom_range(`PLS_DIES - 10, 0), 115, -1, tag, want);
  wait_idle(2000000, idle);
  report_ladder();
endtask

// A member that needs the soft step goes ahead of jobs already waiting for a plane set. The
// member's hard read fails at SYN_CEILING 1 while soft jobs queue, so the next soft read
// after its result must be the member's. Another job's soft read within a margin of the
// result may have been granted first.
localparam int MEMBER_GRANT_MARGIN = 40;

task automatic test_soft_member_first();
  int rebuild_tag;
  int tag;
  int percent;
  int member_index;
  int first_after;
  int overtaken;
  longint failed_at;
  bit idle;
  expect_t want;
  use_nand = 1;
  percent = noise_for_ber(6.0e-3);
  enable_ladder(1, 1, 32'h0000_0003);
  set_syn_ceiling(1);
  job_valid_pct = 100;
  rd_ready_pct = 100;
  tr_min = 20;
  tr_max = 60;
  submit_stripe(0, 32'h0000_0003, OWN_BAD_CRC, percent, -1, rebuild_tag, want);
  need_model(want, PLS_STATUS_OK, PLS_STEP_REBUILD, "member with a soft read");
  if (want.reads != 4) error($sformatf("the model reads %0d times, the case needs 4", want.reads));
  for (int index = 0; index < 40; index++)
    submit_noisy(8 + $urandom_range(`PLS_DIES - 10, 0), percent, -1, tag, want);
  wait_idle(2000000, idle);

  member_index = -1;
  foreach (read_log[index])
    if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) == rebuild_tag && read_log[index].die == 1 &&
        read_log[index].is_soft)
      member_index = index;
  if (member_index < 0 || !member_hard_cycle.exists(rebuild_tag)) begin
    error("no soft read of the member was seen");
    return;
  end
  failed_at = member_hard_cycle[rebuild_tag];
  first_after = -1;
  overtaken = 0;
  // a soft read of another job within the margin may have been granted before the member queued
  foreach (read_log[index]) begin
    if (!read_log[index].is_soft || read_log[index].issued <= failed_at) continue;
    if (index == member_index ||
        read_log[index].issued > failed_at + MEMBER_GRANT_MARGIN) begin
      first_after = index;
      break;
    end
  end
  // jobs whose hard read had failed before the member's and whose soft read came later
  foreach (hard_done_tag[done]) begin
    if (hard_done_tag[done] == rebuild_tag || hard_done_at[done] >= failed_at) continue;
    foreach (read_log[index]) begin
      if (read_log[index].is_soft && read_log[index].issued > hard_done_at[done] &&
          int'(read_log[index].rid[`PLS_TAG_W-1:0]) == hard_done_tag[done]) begin
        if (index > member_index) overtaken++;
        break;
      end
    end
  end
  $display("INFO member hard read failed at %0d, member soft read issued at %0d, %0d waiting jobs overtaken",
           failed_at, read_log[member_index].issued, overtaken);
  if (first_after != member_index)
    error($sformatf("first soft read after the member's hard result is read %0d of tag %0d, not the member's",
                    first_after, (first_after >= 0) ? int'(read_log[first_after].rid[`PLS_TAG_W-1:0]) : -1));
  if (overtaken == 0) error("no job was waiting when the member asked for a plane set");
  set_syn_ceiling(pls_model_default(PLS_CFG_SYN_CEILING));
endtask
