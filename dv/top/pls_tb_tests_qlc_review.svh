// CELL MODES AGAINST THE DESIGN REVIEW CASES
// Each job here is queued with its expected completion from the model's ladder in the mode
// that the job must be accepted with, and every read of the job is then checked for that mode
// and, for a TLC job, for zero levels 8 to 15.

localparam int REVIEW_OWN_FAILS = 400;  // noise at which every read of the own page fails
localparam int REVIEW_MEMBER_CLEAN = 30;
localparam int REVIEW_TRIES = 40;  // pages tried for a case before giving up

// JOB BOOKKEEPING
int     review_class[int];  // tag -> block class
int     review_mode[int];  // tag -> mode the job must carry
int     review_die[int];  // tag -> own die
int     review_log_from[int];  // tag -> read_log index when the job was queued
longint review_accepted_at[int];  // tag -> descriptor handshake cycle
longint review_presented_at[int];  // tag -> first cycle its completion is presented
int     review_class_events[4];  // descriptor and completion handshakes per class
int     review_events;
bit     review_class_seen[4];  // CLASS_ACTIVE bits read as 1

always @(posedge clk) begin
  if (!block_reset) begin
    if (cpl_valid && !review_presented_at.exists(int'(cpl_tag)))
      review_presented_at[int'(cpl_tag)] = cycle;
    if (cpl_valid && cpl_ready) begin
      review_events++;
      if (review_class.exists(int'(cpl_tag))) review_class_events[review_class[int'(cpl_tag)]]++;
    end
    if (job_valid && job_ready) begin
      review_accepted_at[int'(job_tag)] = cycle;
      review_presented_at.delete(int'(job_tag));
      review_events++;
      review_class_events[int'(job_class)]++;
    end
  end
end

// MODEL
// Offsets of an entry as a request of the given mode carries them
function automatic bit [`PLS_OFFSETS_W-1:0] review_sent_offsets(input int block_class,
                                                                input int entry, input int mode);
  bit [`PLS_OFFSETS_W-1:0] offsets;
  offsets = cfg_retry_offsets[block_class][entry];
  if (mode == 0) offsets[`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W] = '0;
  return offsets;
endfunction

// The job through the model's ladder in the given mode, and the reads it made
function automatic expect_t review_expect(input int tag, input int die, input int block,
                                          input int page, input int cw, input int block_class,
                                          input int mode, output ladder_read_t reads[$]);
  expect_t result;
  int out;
  int status;
  int final_step;
  int count;
  int corrected;
  out = pls_cw_alloc();
  void'(pls_policy_run_mode(tag, die, block, page, cw, block_class, mode, out, status, final_step,
                            count, corrected));
  result.status = status;
  result.step = final_step;
  result.reads = count;
  result.flips = corrected;
  result.bypass = 0;
  result.check_reads = 1;
  result.check_details = (status == PLS_STATUS_OK);
  result.check_step = 1;
  result.owned = 1;
  result.alt_read_error = 0;
  result.die = die;
  result.weight = -1;
  result.layers = 0;
  result.stop_reason = -1;
  result.raw_handle = -1;
  result.check_bf = 1;
  result.bf_trail = "";
  result.bf_cycles = 0;
  result.page_key = -1;
  result.location = location_key(die, block, page, cw);
  result.mode = mode;
  reads = {};
  for (int index = 0; index < pls_policy_read_count(); index++) begin
    ladder_read_t read;
    int engine, fallback, bf_iterations, weight, outcome;
    void'(pls_policy_get_read_engine(index, engine, fallback, bf_iterations));
    result.bf_trail = {result.bf_trail, bf_step(engine, fallback, bf_iterations)};
    void'(pls_policy_get_read(index, read.die, read.entry, read.kind, weight, outcome));
    read.block_class = block_class;
    read.mode = mode;
    read.fmt = pls_policy_get_read_format(index);
    read.cw = pls_policy_get_read_cw_index(index);
    reads.push_back(read);
    if (index == pls_policy_read_count() - 1 && status == PLS_STATUS_OK)
      result.bypass = (outcome == PLS_OUTCOME_BYPASS) && final_step != PLS_STEP_REBUILD;
  end
  if (status == PLS_STATUS_OK) begin
    result.data_handle = out;
  end else begin
    result.data_handle = -1;
    pls_cw_free(out);
  end
  return result;
endfunction

// Whether one hard read at `entry` releases the page, the model's state left as it was
function automatic bit review_entry_ok(input int die, input int block, input int page,
                                       input int cw, input int block_class, input int mode,
                                       input int entry);
  int saved[3];
  int saved_sticky;
  int out;
  int status;
  int final_step;
  int count;
  int corrected;
  saved[0] = pls_cfg_get(PLS_CFG_RETRY_LIMIT);
  saved[1] = pls_cfg_get(PLS_CFG_SOFT_EN);
  saved[2] = pls_cfg_get(PLS_CFG_REBUILD_EN);
  saved_sticky = pls_cfg_get_sticky_mode(die, mode);
  void'(pls_cfg_set(PLS_CFG_RETRY_LIMIT, 0));
  void'(pls_cfg_set(PLS_CFG_SOFT_EN, 0));
  void'(pls_cfg_set(PLS_CFG_REBUILD_EN, 0));
  void'(pls_cfg_set_sticky_mode(die, mode, entry));
  out = pls_cw_alloc();
  void'(pls_policy_run_mode(0, die, block, page, cw, block_class, mode, out, status, final_step,
                            count, corrected));
  pls_cw_free(out);
  void'(pls_cfg_set(PLS_CFG_RETRY_LIMIT, saved[0]));
  void'(pls_cfg_set(PLS_CFG_SOFT_EN, saved[1]));
  void'(pls_cfg_set(PLS_CFG_REBUILD_EN, saved[2]));
  void'(pls_cfg_set_sticky_mode(die, mode, saved_sticky));
  return status == PLS_STATUS_OK;
endfunction

// A page of the given mode: TLC pages 3w to 3w+2, QLC pages 4w to 4w+3
function automatic int review_page(input int mode);
  return (mode != 0) ? $urandom_range(4095, 0) : 3 * $urandom_range(1364, 0) + $urandom_range(2, 0);
endfunction

// Levels 1 to 7 set for a TLC retention shift. Level k sits between states k-1 and k, so it
// moves down by about shift x (2k - 1) / 14.
function automatic bit [`PLS_TLC_OFFSETS_W-1:0] review_tlc_levels(input int shift);
  bit [`PLS_TLC_OFFSETS_W-1:0] levels;
  for (int level = 1; level <= `PLS_TLC_LEVELS; level++)
    levels[8*(level-1)+:8] = 8'(-((shift * (2 * level - 1) * 2 + 14) / 28));
  return levels;
endfunction

// Entry 0 of the TLC table reads a fresh page and entry e > 0 suits a shift of 24 + 3e, so a
// fresh page fails at every entry but 0.
function automatic int review_tlc_shift(input int entry);
  return (entry == 0) ? 0 : 24 + 3 * entry;
endfunction

task automatic review_tlc_table();
  for (int entry = 0; entry < `PLS_ENTRIES; entry++)
    review_entry_old_way(0, entry, review_tlc_levels(review_tlc_shift(entry)), 0, "TLC table");
endtask

function automatic bit [`PLS_TLC_OFFSETS_W-1:0] review_random_levels();
  bit [63:0] levels;
  levels = {$urandom(), $urandom()};
  return levels[`PLS_TLC_OFFSETS_W-1:0];
endfunction

// A QLC entry by the firmware task, also set in the mirror and the model
task automatic review_qlc_entry_mirrored(input int block_class, input int entry,
                                         input bit [`PLS_OFFSETS_W-1:0] offsets,
                                         input int retry_class);
  write_retry_entry_qlc(block_class, entry, offsets, retry_class);
  cfg_retry_offsets[block_class][entry] = offsets;
  cfg_retry_class[block_class][entry] = retry_class;
  void'(pls_cfg_set_retry(block_class, entry, offsets, retry_class));
endtask

// JOBS
function automatic job_t review_job(input int tag, input int die, input int block,
                                    input int page, input int cw, input int block_class,
                                    input expect_t want);
  job_t job;
  job.tag = `PLS_TAG_W'(tag);
  job.die = `PLS_DIE_W'(die);
  job.block = `PLS_BLOCK_W'(block);
  job.page = `PLS_PAGE_W'(page);
  job.cw = `PLS_CW_W'(cw);
  job.block_class = `PLS_CLASS_W'(block_class);
  job.duplicate = 0;
  job.expected = want;
  return job;
endfunction

function automatic void review_book(input int tag, input int die, input int block_class,
                                    input int mode);
  review_class[tag] = block_class;
  review_mode[tag] = mode;
  review_die[tag] = die;
  review_log_from[tag] = read_log.size();
  review_accepted_at.delete(tag);
  review_presented_at.delete(tag);
  die_active[die]++;
  die_mode_active[2 * die + mode]++;
  tag_in_use[tag] = 1;
endfunction

// One job queued now with the model's ladder in `mode`, its reads checked one by one by the
// channel. A kept page stays stored after the job.
task automatic review_submit(input int tag, input int die, input int block, input int page,
                             input int cw, input int block_class, input int mode,
                             input bit keep_page, output expect_t want);
  job_t job;
  ladder_read_t reads[$];
  longint key;
  key = location_key(die, block, page, cw);
  want = review_expect(tag, die, block, page, cw, block_class, mode, reads);
  want.page_key = (!keep_page && page_handle.exists(key)) ? key : -1;
  ladder_reads[tag] = reads;
  if (trace)
    $display("TRACE %0d job tag %0d die %0d class %0d mode %0d: model %s step %0d after %0d reads",
             cycle, tag, die, block_class, mode, status_name(want.status), want.step, want.reads);
  job = review_job(tag, die, block, page, cw, block_class, want);
  review_book(tag, die, block_class, mode);
  job_queue.push_back(job);
endtask

// READ CHECKS
// Every read of the job since it was queued carries its mode, and a TLC read sends zero
// levels 8 to 15. Called once the job has completed and before its tag is used again.
function automatic int review_check_reads(input int tag, input string what);
  int count;
  int mode;
  mode = review_mode[tag];
  count = 0;
  for (int index = review_log_from[tag]; index < read_log.size(); index++) begin
    read_t read;
    read = read_log[index];
    if (int'(read.rid[`PLS_TAG_W-1:0]) != tag) continue;
    count++;
    if (int'(read.mode) != mode)
      error($sformatf("%s: tag %0d read %0d (die %0d soft %0b) carries mode %0d, accepted in %0d",
                      what, tag, count, read.die, read.is_soft, read.mode, mode));
    if (mode == 0 && read.offsets[`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W] != '0)
      error($sformatf("%s: tag %0d TLC read %0d sends levels 8 to 15 as 0x%016h", what, tag, count,
                      read.offsets[`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W]));
  end
  return count;
endfunction

// Reads of the job issued from cycle `from` on: own-die hard, soft and member reads
function automatic void review_reads_since(input int tag, input longint from,
                                           output int own_reads, output int soft_reads,
                                           output int member_reads);
  own_reads = 0;
  soft_reads = 0;
  member_reads = 0;
  for (int index = review_log_from[tag]; index < read_log.size(); index++) begin
    if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) != tag || read_log[index].issued < from) continue;
    if (read_log[index].die != review_die[tag]) member_reads++;
    else if (read_log[index].is_soft) soft_reads++;
    else own_reads++;
  end
endfunction

// Both sticky tables read back against the model
task automatic review_check_sticky(input string what);
  bit [31:0] value;
  for (int die = 0; die < `PLS_DIES; die++) begin
    for (int mode = 0; mode < 2; mode++) begin
      bit [`PLS_AXIL_ADDR_W-1:0] address;
      address = `PLS_AXIL_ADDR_W'(((mode != 0) ? `PLS_REG_STICKY_QLC_BASE : `PLS_REG_STICKY_BASE) +
                                  4 * die);
      axil_read(address, value);
      if (value != 32'(pls_cfg_get_sticky_mode(die, mode)))
        error($sformatf("%s: %s[%0d] reads %0d, model %0d", what,
                        (mode != 0) ? "STICKY_QLC" : "STICKY", die, value,
                        pls_cfg_get_sticky_mode(die, mode)));
    end
  end
endtask

// A sticky entry set by firmware in the block and in the model
task automatic review_set_sticky(input int die, input int mode, input int entry);
  set_sticky_mode(die, mode, entry);
  void'(pls_cfg_set_sticky_mode(die, mode, entry));
endtask

// STATUS
// Bit c of CLASS_ACTIVE must read 1 when a job of class c is active over the whole read and 0
// when none is, and the active-job count must match when no descriptor or completion falls
// inside the read.
function automatic bit [3:0] review_classes_active();
  bit [3:0] active;
  active = '0;
  foreach (expected[tag]) if (review_class.exists(tag)) active[review_class[tag]] = 1'b1;
  return active;
endfunction

task automatic review_sample_status(input string what, output bit [3:0] class_active);
  bit [3:0] active_before;
  bit [3:0] active_after;
  int events_before[4];
  int total_before;
  int count_before;
  int active_jobs;
  active_before = review_classes_active();
  events_before = review_class_events;
  total_before = review_events;
  count_before = expected.size();
  read_status(active_jobs, class_active);
  active_after = review_classes_active();
  for (int block_class = 0; block_class < 4; block_class++) begin
    if (class_active[block_class]) review_class_seen[block_class] = 1;
    if (events_before[block_class] != review_class_events[block_class]) continue;
    if (active_before[block_class] && active_after[block_class] && !class_active[block_class])
      error($sformatf("%s: CLASS_ACTIVE bit %0d reads 0 with a job of the class active", what,
                      block_class));
    if (!active_before[block_class] && !active_after[block_class] && class_active[block_class])
      error($sformatf("%s: CLASS_ACTIVE bit %0d reads 1 with no job of the class", what,
                      block_class));
  end
  if (total_before == review_events && active_jobs != count_before)
    error($sformatf("%s: STATUS reads %0d active jobs, %0d active", what, active_jobs,
                    count_before));
endtask

task automatic review_wait_idle_status(input string what, input int limit);
  bit [3:0] class_active;
  bit idle;
  int polls;
  polls = 0;
  while ((job_queue.size() > 0 || job_valid || expected.size() > 0) && polls < limit) begin
    review_sample_status(what, class_active);
    wait_cycles($urandom_range(30, 5));
    polls++;
  end
  wait_idle(100000, idle);
  review_sample_status({what, ", idle"}, class_active);
  if (class_active != 0)
    error($sformatf("%s: CLASS_ACTIVE reads 0x%0h with no job active", what, class_active));
endtask

// RAW REGISTER WRITE
// A write with any strobe, its response returned rather than checked
task automatic review_axil_write(input bit [`PLS_AXIL_ADDR_W-1:0] address, input bit [31:0] value,
                                 input bit [3:0] strobe, output bit [1:0] response);
  bit address_done;
  bit data_done;
  bit address_now;
  bit data_now;
  bit response_now;
  int waited;
  @(posedge clk);
  axil_awvalid <= 1'b1;
  axil_awaddr <= address;
  axil_wvalid <= 1'b1;
  axil_wdata <= value;
  axil_wstrb <= strobe;
  axil_bready <= 1'b1;
  address_done = 0;
  data_done = 0;
  waited = 0;
  response = 2'b11;
  while (!(address_done && data_done)) begin
    @(negedge clk);
    address_now = axil_awvalid && axil_awready;
    data_now = axil_wvalid && axil_wready;
    @(posedge clk);
    if (address_now) begin
      address_done = 1;
      axil_awvalid <= 1'b0;
    end
    if (data_now) begin
      data_done = 1;
      axil_wvalid <= 1'b0;
      axil_wstrb <= 4'hF;
    end
    if (++waited > 1000) begin
      error($sformatf("register write 0x%04h not accepted", address));
      axil_awvalid <= 1'b0;
      axil_wvalid <= 1'b0;
      axil_bready <= 1'b0;
      return;
    end
  end
  do begin
    @(negedge clk);
    response_now = axil_bvalid && axil_bready;
    response = axil_bresp;
    @(posedge clk);
    if (++waited > 2000) begin
      error($sformatf("no write response for 0x%04h", address));
      axil_bready <= 1'b0;
      return;
    end
  end while (!response_now);
  axil_bready <= 1'b0;
endtask

// TABLE BY THE SPECIFICATION'S RULE
// The word-0 staging holds the last word 0, the extension staging the last extension words,
// and a word-1 write stores both with word 1 and clears the extension staging.
bit [`PLS_OFFSETS_W-1:0] review_table[4][32];
int                      review_table_class[4][32];
bit [31:0]               review_stage_word0;
bit [63:0]               review_stage_ext;

function automatic void review_table_reset();
  for (int block_class = 0; block_class < 4; block_class++) begin
    for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
      review_table[block_class][entry] = '0;
      review_table_class[block_class][entry] = 0;
    end
  end
  review_stage_word0 = '0;
  review_stage_ext = '0;
endfunction

function automatic bit [`PLS_AXIL_ADDR_W-1:0] review_entry_address(input bit extension,
                                                                    input int block_class,
                                                                    input int entry,
                                                                    input int word);
  return `PLS_AXIL_ADDR_W'((extension ? `PLS_REG_RETRY_EXT_BASE : `PLS_REG_RETRY_BASE) +
                           8 * (`PLS_ENTRIES * block_class + entry) + 4 * word);
endfunction

// One word of either window, full strobe unless given, with the response the rule asks for
task automatic review_word(input bit extension, input int block_class, input int entry,
                           input int word, input bit [31:0] value, input bit [3:0] strobe,
                           input string what);
  bit [1:0] response;
  review_axil_write(review_entry_address(extension, block_class, entry, word), value, strobe,
                    response);
  if (strobe != 4'hF) begin
    if (response != 2'b10)
      error($sformatf("%s: partial-strobe write 0x%0h to %s word %0d of class %0d entry %0d answered %0d",
                      what, strobe, extension ? "RETRY_EXT" : "RETRY_ENTRY", word, block_class,
                      entry, response));
    return;
  end
  if (response != 2'b00)
    error($sformatf("%s: write to %s word %0d of class %0d entry %0d answered %0d", what,
                    extension ? "RETRY_EXT" : "RETRY_ENTRY", word, block_class, entry, response));
  if (!mirror_at_port)
    mirror_register_write(review_entry_address(extension, block_class, entry, word), value);
  if (extension) begin
    review_stage_ext[32*word+:32] = value;
  end else if (word == 0) begin
    review_stage_word0 = value;
  end else begin
    review_table[block_class][entry] = {review_stage_ext, value[23:0], review_stage_word0};
    review_table_class[block_class][entry] = int'(value[25:24]);
    review_stage_ext = '0;
  end
endtask

// An entry written the release 1.0 way
task automatic review_entry_old_way(input int block_class, input int entry,
                                    input bit [`PLS_TLC_OFFSETS_W-1:0] levels,
                                    input int retry_class, input string what);
  review_word(0, block_class, entry, 0, levels[31:0], 4'hF, what);
  review_word(0, block_class, entry, 1, {6'd0, 2'(retry_class), levels[55:32]}, 4'hF, what);
endtask

// An entry written by the QLC firmware task
task automatic review_entry_qlc(input int block_class, input int entry,
                                input bit [`PLS_OFFSETS_W-1:0] offsets, input int retry_class);
  write_retry_entry_qlc(block_class, entry, offsets, retry_class);
  review_stage_ext = '0;
  review_table[block_class][entry] = offsets;
  review_table_class[block_class][entry] = retry_class;
  review_stage_word0 = offsets[31:0];
  review_stage_ext = '0;
endtask

// The table as the rule gives it, into the testbench's mirror and the model
function automatic void review_table_mirror();
  for (int block_class = 0; block_class < 4; block_class++) begin
    for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
      cfg_retry_offsets[block_class][entry] = review_table[block_class][entry];
      cfg_retry_class[block_class][entry] = review_table_class[block_class][entry];
      void'(pls_cfg_set_retry(block_class, entry, review_table[block_class][entry],
                              review_table_class[block_class][entry]));
    end
  end
endfunction

// Every entry read back in both windows
task automatic review_check_table(input string what);
  bit [`PLS_OFFSETS_W-1:0] offsets;
  int retry_class;
  for (int block_class = 0; block_class < 4; block_class++) begin
    for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
      read_retry_entry_full(block_class, entry, offsets, retry_class);
      if (offsets != review_table[block_class][entry] ||
          retry_class != review_table_class[block_class][entry])
        error($sformatf("%s: class %0d entry %0d reads 0x%030h class %0d, expected 0x%030h class %0d",
                        what, block_class, entry, offsets, retry_class,
                        review_table[block_class][entry], review_table_class[block_class][entry]));
    end
  end
endtask

function automatic bit [`PLS_OFFSETS_W-1:0] review_random_offsets();
  bit [`PLS_OFFSETS_W-1:0] offsets;
  for (int level = 0; level < `PLS_LEVELS; level++) begin
    offsets[8*level+:8] = 8'($urandom_range(40, 1) - 20);
    if (offsets[8*level+:8] == 8'd0) offsets[8*level+:8] = 8'd1;
  end
  return offsets;
endfunction

// A WORD-1 STORE MEETING A WALK
// Every entry of class 1 holds a QLC entry, and a QLC job of the class walks all 32 entries on a
// page that fails every read without a decode (SYN_CEILING 0, no valid CRC), so its requests
// come at a fixed pitch. Ahead of each request the entry it will read is staged with levels
// that all differ from the stored ones, and the word-1 write that stores them is aimed a few
// cycles before the request. With R the cycle in which m_rd_valid rises with the request and H
// the store's later handshake, the request carries the whole new entry if H < R - 2 and the
// whole old one otherwise.
localparam int REVIEW_STORE_TR = 60;
localparam int REVIEW_STORE_AIMS[8] = '{3, 2, 4, 1, 3, 2, 5, 0};  // R - H aimed at

longint review_rise_at[longint];  // handshake cycle of a request -> cycle in which it was raised
longint review_rise;
bit     review_rise_open;

always @(posedge clk) begin
  if (block_reset) begin
    review_rise_open = 0;
  end else begin
    if (rd_valid && !review_rise_open) review_rise = cycle;
    if (rd_valid && rd_ready) review_rise_at[cycle] = review_rise;
    review_rise_open = rd_valid && !rd_ready;
  end
end

// Levels that all differ from the given ones, none zero
function automatic bit [`PLS_OFFSETS_W-1:0] review_other_offsets(
    input bit [`PLS_OFFSETS_W-1:0] old);
  bit [`PLS_OFFSETS_W-1:0] offsets;
  for (int level = 0; level < `PLS_LEVELS; level++) begin
    do begin
      offsets[8*level+:8] = 8'($urandom_range(40, 1) - 20);
    end while (offsets[8*level+:8] == 8'd0 || offsets[8*level+:8] == old[8*level+:8]);
  end
  return offsets;
endfunction

// read_log index of read n of a job, -1 while it is not issued
function automatic int review_read_index(input int tag, input int n);
  int count;
  count = 0;
  for (int index = review_log_from[tag]; index < read_log.size(); index++) begin
    if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) != tag) continue;
    if (count == n) return index;
    count++;
  end
  return -1;
endfunction

task automatic review_store_during_walk();
  bit [`PLS_OFFSETS_W-1:0] old_entry[32];
  bit [`PLS_OFFSETS_W-1:0] new_entry[32];
  longint stored_at[int];  // entry -> later handshake of its word-1 store
  int distances[int];  // R - H -> requests
  int die;
  int block;
  int page;
  int tag;
  int start;
  int count;
  int retry_class;
  longint pitch;
  longint lag;
  longint called;
  longint previous;
  bit idle;
  expect_t want;
  tr_min = REVIEW_STORE_TR;
  tr_max = REVIEW_STORE_TR;
  gap_max = 0;
  rd_ready_pct = 100;
  data_ready_pct = 100;
  cpl_ready_pct = 100;
  job_valid_pct = 100;
  set_syn_ceiling(0);
  set_retry_limit(`PLS_ENTRIES - 1);
  for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
    old_entry[entry] = review_random_offsets();
    review_entry_qlc(1, entry, old_entry[entry], $urandom_range(3, 0));
  end
  review_table_mirror();

  die = $urandom_range(`PLS_DIES - 1, 0);
  start = $urandom_range(`PLS_ENTRIES - 1, 0);
  review_set_sticky(die, 1, start);
  block = next_block++;
  page = review_page(1);
  nand_qlc_block(die, block, 0);
  void'(make_page(die, block, page, 0, PAGE_NO_CRC, 0.0, 0, 0, 0));
  wait_free_tag(tag);
  review_submit(tag, die, block, page, 0, 1, 1, 0, want);
  if (want.status != PLS_STATUS_UNCORRECTABLE || want.reads != `PLS_ENTRIES)
    error($sformatf("store during a walk: the model gives %s after %0d reads, the case needs UNCORRECTABLE after %0d",
                    status_name(want.status), want.reads, `PLS_ENTRIES));
  // the channel would check each read against the table as it is now, which the stores change
  ladder_reads.delete(tag);

  // the pitch from the first two requests, then one store aimed at each later request
  pitch = 0;
  lag = 2;
  for (int n = 1; n < `PLS_ENTRIES; n++) begin
    int entry;
    int index;
    int waited;
    longint target;
    waited = 0;
    index = review_read_index(tag, n - 1);
    while (index < 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
      index = review_read_index(tag, n - 1);
    end
    if (index < 0) begin
      error($sformatf("store during a walk: request %0d not seen", n - 1));
      break;
    end
    if (!review_rise_at.exists(read_log[index].issued)) begin
      error($sformatf("store during a walk: no cycle in which request %0d was raised", n - 1));
      break;
    end
    if (n == 1) begin
      previous = review_rise_at[read_log[index].issued];
      continue;
    end
    pitch = review_rise_at[read_log[index].issued] - previous;
    previous = review_rise_at[read_log[index].issued];
    entry = (start + n) % `PLS_ENTRIES;
    new_entry[entry] = review_other_offsets(old_entry[entry]);
    review_word(1, 1, entry, 0, new_entry[entry][87:56], 4'hF, "extension word 0 during a walk");
    review_word(1, 1, entry, 1, new_entry[entry][119:88], 4'hF, "extension word 1 during a walk");
    review_word(0, 1, entry, 0, new_entry[entry][31:0], 4'hF, "word 0 during a walk");
    target = previous + pitch - REVIEW_STORE_AIMS[(n - 2) % 8] - lag;
    while (cycle < target) @(posedge clk);
    called = cycle;
    retry_class = $urandom_range(3, 0);
    review_word(0, 1, entry, 1, {6'd0, 2'(retry_class), new_entry[entry][55:32]}, 4'hF,
                "word 1 during a walk");
    stored_at[entry] = write_effect_cycle - 1;
    lag = stored_at[entry] - called;
  end
  wait_idle(100000, idle);

  // each request against the entry before and after its store
  count = 0;
  for (int index = review_log_from[tag]; index < read_log.size(); index++) begin
    read_t read;
    int entry;
    bit stored;
    bit want_new;
    longint raised;
    read = read_log[index];
    if (int'(read.rid[`PLS_TAG_W-1:0]) != tag) continue;
    entry = (start + count) % `PLS_ENTRIES;
    count++;
    if (!review_rise_at.exists(read.issued)) begin
      error($sformatf("store during a walk: no cycle in which request %0d was raised", count - 1));
      continue;
    end
    raised = review_rise_at[read.issued];
    stored = stored_at.exists(entry);
    want_new = stored && stored_at[entry] < raised - 2;
    if (stored)
      distances[int'(raised - stored_at[entry])] = distances.exists(int'(raised - stored_at[entry])) ?
          distances[int'(raised - stored_at[entry])] + 1 : 1;
    if (read.offsets != old_entry[entry] && !(stored && read.offsets == new_entry[entry]))
      error($sformatf({"store during a walk: request %0d at entry %0d raised in cycle %0d sends ",
                       "0x%030h, neither the old entry 0x%030h nor the new 0x%030h stored in %0d"},
                      count - 1, entry, raised, read.offsets, old_entry[entry],
                      stored ? new_entry[entry] : '0, stored ? stored_at[entry] : -1));
    else if ((read.offsets == new_entry[entry] && stored) != want_new)
      error($sformatf({"store during a walk: request %0d at entry %0d raised in cycle %0d (R) sends ",
                       "the %s entry, its store's later handshake was in cycle %0d (R - %0d)"},
                      count - 1, entry, raised, want_new ? "old" : "new", stored_at[entry],
                      raised - stored_at[entry]));
  end
  if (count != `PLS_ENTRIES)
    error($sformatf("store during a walk: %0d requests, expected %0d", count, `PLS_ENTRIES));
  foreach (distances[distance])
    $display("INFO store during a walk: %0d requests raised %0d cycles after their store",
             distances[distance], distance);
  if (!distances.exists(2) || !distances.exists(3))
    error("store during a walk: the stores did not reach requests raised 2 and 3 cycles after them");
  void'(review_check_reads(tag, "store during a walk"));
  review_check_table("stores during a walk");
endtask

// DR21: RELEASE 1.0 FIRMWARE AND THE EXTENSION WINDOW
task automatic test_qlc_ext_window();
  bit [`PLS_OFFSETS_W-1:0] qlc_entry;
  bit [`PLS_OFFSETS_W-1:0] tlc_entry;
  bit [31:0] staged;
  int die;
  int tlc_tag;
  int qlc_tag;
  int block;
  int page;
  int reads;
  bit idle;
  expect_t want;
  use_nand = 1;
  review_table_reset();
  review_check_table("after reset");

  // a QLC entry, then entries written the 1.0 way, one of them over the QLC entry
  review_entry_qlc(1, 5, review_random_offsets(), 2);
  review_check_table("QLC entry written");
  review_entry_old_way(1, 6, review_random_levels(), 1, "1.0 entry after a QLC entry");
  review_entry_old_way(2, 5, review_random_levels(), 3, "1.0 entry after a QLC entry");
  review_entry_qlc(3, 20, review_random_offsets(), 0);
  review_entry_old_way(1, 5, review_random_levels(), 0, "1.0 entry over a QLC entry");
  review_check_table("1.0 entries after QLC entries");
  if (review_table[1][5][`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W] != '0 ||
      review_table[3][20][`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W] == '0)
    error("the extension rule of the testbench does not give the case");

  // extension words that no word 1 follows change no entry, nor does a lone word 0
  begin
    bit [63:0] levels;
    levels = {$urandom() | 32'h1, $urandom() | 32'h1};
    write_retry_ext(1, 7, levels);
    review_stage_ext = levels;
    review_check_table("extension words by the firmware task with no word 1");
    levels = {$urandom() | 32'h1, $urandom() | 32'h1};
    review_word(1, 1, 7, 0, levels[31:0], 4'hF, "extension word 0 alone");
    review_word(1, 1, 7, 1, levels[63:32], 4'hF, "extension word 1 alone");
  end
  review_word(0, 0, 3, 0, $urandom(), 4'hF, "word 0 alone");
  review_check_table("extension words with no word 1");

  // the next word-1 write, of another entry, stores the staged levels and then clears them
  staged = $urandom();
  review_word(0, 3, 9, 1, staged, 4'hF, "word 1 of another entry");
  if (review_table[3][9][`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W] == '0)
    error("the staged extension levels were not taken by the rule");
  review_entry_old_way(3, 10, review_random_levels(), 2, "1.0 entry after the staged levels were taken");
  review_check_table("staged levels stored by the next word-1 write");

  // extension word 0 alone, then a 1.0 entry: levels 8 to 11 from it, 12 to 15 zero
  review_word(1, 0, 2, 0, $urandom() | 32'h0101_0101, 4'hF, "extension word 0 alone");
  review_entry_old_way(2, 4, review_random_levels(), 1, "1.0 entry after extension word 0");
  review_check_table("extension word 0 then a 1.0 entry");

  // partial strobes answer SLVERR and change neither an entry nor a staging register
  review_word(1, 0, 0, 1, $urandom() | 32'h0101_0101, 4'hF, "extension word 1");
  review_word(1, 0, 0, 1, $urandom(), 4'b0011, "partial extension word 1");
  review_word(1, 2, 31, 0, $urandom(), 4'b1000, "partial extension word 0");
  review_word(1, 3, 9, 0, $urandom(), 4'b0111, "partial extension word 0");
  review_word(0, 0, 0, 0, $urandom(), 4'b0001, "partial word 0");
  review_word(0, 2, 8, 1, $urandom(), 4'b1110, "partial word 1");
  review_word(0, 1, 6, 1, $urandom(), 4'b0100, "partial word 1 of a written entry");
  review_check_table("partial-strobe writes");
  review_word(0, 2, 8, 1, $urandom(), 4'hF, "word 1 after partial writes");
  review_word(0, 2, 7, 0, $urandom(), 4'hF, "word 0");
  review_word(0, 2, 7, 1, $urandom(), 4'hF, "word 1 after a cleared staging");
  review_check_table("entries after partial writes");

  // A TLC entry with extension levels sends zeros there, a QLC job at the same entry number
  // of another class sends them.
  review_table_mirror();
  set_class_mode(4'b0010);
  tlc_entry = review_random_offsets();
  qlc_entry = review_random_offsets();
  tlc_entry[`PLS_TLC_OFFSETS_W-1:0] = '0;
  review_entry_qlc(0, 12, tlc_entry, 0);
  review_entry_qlc(1, 12, qlc_entry, 0);
  review_table_mirror();
  review_check_table("entries of the two modes");
  die = $urandom_range(`PLS_DIES - 1, 0);
  review_set_sticky(die, 0, 12);
  review_set_sticky(die, 1, 12);

  wait_free_tag(tlc_tag);
  block = next_block++;
  page = review_page(0);
  void'(make_page(die, block, page, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  review_submit(tlc_tag, die, block, page, 0, 0, 0, 0, want);
  wait_free_tag(qlc_tag);
  block = next_block++;
  page = review_page(1);
  nand_qlc_block(die, block, 0);
  void'(make_page(die, block, page, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  review_submit(qlc_tag, die, block, page, 0, 1, 1, 0, want);
  wait_idle(100000, idle);

  foreach (read_log[index]) begin
    int tag;
    tag = int'(read_log[index].rid[`PLS_TAG_W-1:0]);
    if (index < review_log_from[tlc_tag] || (tag != tlc_tag && tag != qlc_tag)) continue;
    if (tag == tlc_tag && read_log[index].offsets != {64'd0, tlc_entry[`PLS_TLC_OFFSETS_W-1:0]})
      error($sformatf("TLC job at entry 12 sends 0x%030h, entry holds 0x%030h", read_log[index].offsets,
                      tlc_entry));
    if (tag == qlc_tag && read_log[index].offsets != qlc_entry)
      error($sformatf("QLC job at entry 12 sends 0x%030h, entry holds 0x%030h", read_log[index].offsets,
                      qlc_entry));
  end
  reads = review_check_reads(tlc_tag, "TLC job on an entry with extension levels");
  reads += review_check_reads(qlc_tag, "QLC job on the same entry of another class");
  if (reads != 2) error($sformatf("%0d reads of the two jobs, expected 2", reads));
  review_check_sticky("after the two jobs");

  // stores of whole entries while a QLC job of the class walks over them
  review_store_during_walk();
endtask

// DR17: CLASS_MODE WRITTEN WHILE ITS JOBS WALK AND REBUILD
// Own pages fail every read, so each stripe job walks to RETRY_LIMIT, fails its soft read and
// is rebuilt from members that read clean at their sticky entry. No sticky entry then moves,
// so the jobs meet on no shared state. Class 1 starts TLC and class 2 QLC, and one write swaps
// them. STICKY and STICKY_QLC of each stripe die name different entries, and each of those
// entries holds small offsets of its own in each class, so the offsets of a member's first
// read show the class, entry and mode it started from.
localparam int REVIEW_STRIPE_DIES[4] = '{3, 8, 17, 26};
localparam int REVIEW_SWITCH_LIMIT = 3;  // RETRY_LIMIT of the mode switch
// A failing read of the own page keeps the one core for about 3,000 cycles, so the first
// member read of two such jobs comes some 30,000 cycles after they are queued.
localparam int REVIEW_MEMBER_WAIT = 200000;

task automatic review_stripe_job(input int die, input int mask, input int block_class,
                                 input int mode, output int tag);
  int block;
  int page;
  int original;
  expect_t want;
  wait_free_tag(tag);
  block = next_block++;
  page = review_page(mode);
  if (mode != 0) begin
    for (int other = 0; other < `PLS_DIES; other++) if (mask[other]) nand_qlc_block(other, block, 0);
  end
  original = program_stripe(mask, random_die_of(mask), block, page, 0, die);
  stripe_noise(mask, die, block, REVIEW_OWN_FAILS, REVIEW_MEMBER_CLEAN);
  review_submit(tag, die, block, page, 0, block_class, mode, 0, want);
  if (want.status != PLS_STATUS_OK || want.step != PLS_STEP_REBUILD ||
      want.reads != cfg_retry_limit + 1 + $countones(mask))
    error($sformatf("tag %0d: the model gives %s at step %0d after %0d reads, the case needs a rebuild after %0d",
                    tag, status_name(want.status), want.step, want.reads,
                    cfg_retry_limit + 1 + $countones(mask)));
  else if (pls_cw_diff(want.data_handle, original) != 0)
    error($sformatf("tag %0d: the model's rebuilt codeword is not the stripe's", tag));
  pls_cw_free(original);
endtask

// Levels of -3 to +3 DAC steps, none zero, which read a fresh page of either mode
function automatic bit [`PLS_OFFSETS_W-1:0] review_small_offsets();
  bit [`PLS_OFFSETS_W-1:0] offsets;
  for (int level = 0; level < `PLS_LEVELS; level++) begin
    offsets[8*level+:8] = 8'($urandom_range(5, 0) - 3);
    if (offsets[8*level+:8] == 8'd0) offsets[8*level+:8] = 8'd3;
  end
  return offsets;
endfunction

// Start entries of the stripe dies, one per die and mode, each with offsets in classes 1 and 2
// whose levels 1 to 7 are found in no other of them
task automatic review_member_starts();
  int entries[$];
  bit [`PLS_TLC_OFFSETS_W-1:0] used[$];
  for (int entry = 1; entry < `PLS_ENTRIES; entry++) entries.push_back(entry);
  entries.shuffle();
  foreach (REVIEW_STRIPE_DIES[index]) begin
    for (int mode = 0; mode < 2; mode++) begin
      int entry;
      entry = entries.pop_front();
      for (int block_class = 1; block_class <= 2; block_class++) begin
        bit [`PLS_OFFSETS_W-1:0] offsets;
        do begin
          offsets = review_small_offsets();
        end while (offsets[`PLS_TLC_OFFSETS_W-1:0] inside {used});
        used.push_back(offsets[`PLS_TLC_OFFSETS_W-1:0]);
        review_qlc_entry_mirrored(block_class, entry, offsets, 0);
      end
      review_set_sticky(REVIEW_STRIPE_DIES[index], mode, entry);
    end
    $display("INFO die %0d starts at entry %0d for TLC jobs and %0d for QLC jobs",
             REVIEW_STRIPE_DIES[index], pls_cfg_get_sticky_mode(REVIEW_STRIPE_DIES[index], 0),
             pls_cfg_get_sticky_mode(REVIEW_STRIPE_DIES[index], 1));
  end
endtask

// The first read of each member die of a stripe job must carry the entry that the model starts
// the member from, the sticky entry of the die in the job's mode, and not that of the other mode
function automatic int review_check_member_starts(input int tag, input string what);
  int mode;
  int block_class;
  int checked;
  bit seen[int];
  mode = review_mode[tag];
  block_class = review_class[tag];
  checked = 0;
  for (int index = review_log_from[tag]; index < read_log.size(); index++) begin
    read_t read;
    int start;
    int other;
    bit [`PLS_OFFSETS_W-1:0] want;
    bit [`PLS_OFFSETS_W-1:0] wrong;
    read = read_log[index];
    if (int'(read.rid[`PLS_TAG_W-1:0]) != tag || read.die == review_die[tag] || seen.exists(read.die))
      continue;
    seen[read.die] = 1;
    checked++;
    start = pls_cfg_get_sticky_mode(read.die, mode);
    other = pls_cfg_get_sticky_mode(read.die, 1 - mode);
    want = review_sent_offsets(block_class, start, mode);
    wrong = review_sent_offsets(block_class, other, 1 - mode);
    if (start == other || want[`PLS_TLC_OFFSETS_W-1:0] == wrong[`PLS_TLC_OFFSETS_W-1:0])
      error($sformatf("%s: member die %0d starts at entry %0d in both modes", what, read.die, start));
    if (read.offsets != want || int'(read.mode) != mode || read.is_soft)
      error($sformatf({"%s: tag %0d member die %0d first read mode %0d soft %0b offsets 0x%030h, ",
                       "model starts it in mode %0d at entry %0d of class %0d with 0x%030h%s"},
                      what, tag, read.die, read.mode, read.is_soft, read.offsets, mode, start,
                      block_class, want,
                      (read.offsets == wrong) ? ", the other mode's start entry" : ""));
  end
  return checked;
endfunction

// A clean page read once at entry 0
task automatic review_clean_job(input int die, input int block_class, input int mode,
                                output int tag);
  int block;
  int page;
  expect_t want;
  wait_free_tag(tag);
  block = next_block++;
  page = review_page(mode);
  if (mode != 0) nand_qlc_block(die, block, 0);
  void'(make_page(die, block, page, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  review_submit(tag, die, block, page, 0, block_class, mode, 0, want);
endtask

task automatic test_qlc_mode_switch();
  int mask;
  int retry_class;
  int first[$];
  int later[$];
  int tag;
  int waited;
  longint written_at;
  longint deadline;
  bit member_seen;
  bit [3:0] class_active;
  bit [`PLS_OFFSETS_W-1:0] offsets;
  int own_after[2];  // reads after the write per accepted mode
  int soft_after[2];
  int member_after[2];
  use_nand = 1;
  tr_min = 40;
  tr_max = 120;
  mask = 0;
  for (int index = 0; index < 4; index++) mask |= 1 << REVIEW_STRIPE_DIES[index];

  // classes 1 and 2: entry 0 at zero offsets, the member start entries, the model's QLC table
  // elsewhere
  program_qlc_table(1);
  program_qlc_table(2);
  review_qlc_entry_mirrored(1, 0, '0, 0);
  review_qlc_entry_mirrored(2, 0, '0, 0);
  review_member_starts();
  set_class_mode(4'b0100);
  set_retry_limit(REVIEW_SWITCH_LIMIT);
  enable_ladder(1, 1, mask);
  for (int block_class = 1; block_class <= 2; block_class++) begin
    for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
      read_retry_entry_full(block_class, entry, offsets, retry_class);
      if (offsets != cfg_retry_offsets[block_class][entry])
        error($sformatf("class %0d entry %0d reads 0x%030h, written 0x%030h", block_class, entry,
                        offsets, cfg_retry_offsets[block_class][entry]));
    end
  end

  // two stripe jobs, one per class, walking until a member is read
  review_stripe_job(REVIEW_STRIPE_DIES[0], mask, 1, 0, tag);
  first.push_back(tag);
  review_stripe_job(REVIEW_STRIPE_DIES[1], mask, 2, 1, tag);
  first.push_back(tag);
  member_seen = 0;
  deadline = cycle + REVIEW_MEMBER_WAIT;
  while (!member_seen && cycle < deadline) begin
    review_sample_status("walks before the write", class_active);
    foreach (first[index]) begin
      int own_reads, soft_reads, member_reads;
      review_reads_since(first[index], 0, own_reads, soft_reads, member_reads);
      if (member_reads > 0) member_seen = 1;
    end
  end
  if (!member_seen) error("no member read before the CLASS_MODE write");

  // one stripe job of each class taken now, so the write meets walks of both modes
  review_stripe_job(REVIEW_STRIPE_DIES[2], mask, 1, 0, tag);
  first.push_back(tag);
  review_stripe_job(REVIEW_STRIPE_DIES[3], mask, 2, 1, tag);
  first.push_back(tag);
  waited = 0;
  while (waited < 100000) begin
    bit started;
    started = 1;
    for (int index = 2; index < 4; index++)
      started &= review_accepted_at.exists(first[index]) && reads_by_tag.exists(first[index]) &&
          reads_by_tag[first[index]] > 0;
    if (started) break;
    @(posedge clk);
    waited++;
  end
  if (waited >= 100000) error("the two stripe jobs taken last did not start before the write");
  foreach (first[index]) begin
    if (!expected.exists(first[index]))
      error($sformatf("tag %0d is no longer active at the CLASS_MODE write", first[index]));
  end
  review_sample_status("before the write", class_active);

  // the write, with every earlier job accepted and none waiting
  if (job_queue.size() > 0 || job_valid) error("a descriptor is waiting at the CLASS_MODE write");
  set_class_mode(4'b0010);
  written_at = cycle;
  $display("INFO CLASS_MODE written at cycle %0d with %0d jobs active", written_at, expected.size());

  // jobs taken after the write carry the new modes
  review_stripe_job(REVIEW_STRIPE_DIES[1], mask, 1, 1, tag);
  later.push_back(tag);
  review_clean_job($urandom_range(2, 0), 2, 0, tag);
  later.push_back(tag);
  review_clean_job($urandom_range(2, 0) + 29, 1, 1, tag);
  later.push_back(tag);
  review_wait_idle_status("mode switch", 100000);

  // every read in the accepted mode, and the write met walks, soft reads and members
  own_after = '{0, 0};
  soft_after = '{0, 0};
  member_after = '{0, 0};
  foreach (first[index]) begin
    int own_reads, soft_reads, member_reads;
    int mode;
    mode = review_mode[first[index]];
    void'(review_check_reads(first[index], "job accepted before the write"));
    review_reads_since(first[index], written_at, own_reads, soft_reads, member_reads);
    own_after[mode] += own_reads;
    soft_after[mode] += soft_reads;
    member_after[mode] += member_reads;
    if (last_status.exists(first[index]) && last_status[first[index]] != PLS_STATUS_OK)
      error($sformatf("tag %0d ended %s", first[index], status_name(last_status[first[index]])));
    if (review_check_member_starts(first[index], "job accepted before the write") != 3)
      error($sformatf("tag %0d read other than three member dies", first[index]));
  end
  foreach (later[index]) void'(review_check_reads(later[index], "job accepted after the write"));
  if (review_check_member_starts(later[0], "stripe job accepted after the write") != 3)
    error($sformatf("tag %0d read other than three member dies", later[0]));
  for (int mode = 0; mode < 2; mode++) begin
    $display("INFO reads of the earlier %s jobs after the write: %0d walk, %0d soft, %0d member",
             (mode != 0) ? "QLC" : "TLC", own_after[mode], soft_after[mode], member_after[mode]);
    if (own_after[mode] == 0 || soft_after[mode] == 0 || member_after[mode] == 0)
      error($sformatf("the write did not meet a walk, a soft read and a rebuild of earlier %s jobs",
                      (mode != 0) ? "QLC" : "TLC"));
  end
  if (!review_class_seen[1] || !review_class_seen[2])
    error($sformatf("CLASS_ACTIVE bits 1 and 2 not both seen set (%0b %0b)", review_class_seen[1],
                    review_class_seen[2]));
  review_check_sticky("after the mode switch");
endtask

// DR18: ALTERNATING MODES ON ONE DIE
// Class 0 is TLC with entry e set for a retention shift of 3e steps, so a fresh TLC page reads
// at entry 0. Class 1 is QLC with the model's end-of-life table, on a block at the end-of-life
// shift. Each page is picked so that it reads at its own mode's sticky entry and fails at the
// other's, so a sticky entry shared by the modes would make every job walk.
task automatic review_pick_page(input int die, input int block, input int block_class,
                                input int mode, input int good, input int bad,
                                output int page, output int cw);
  for (int attempt = 0; attempt < REVIEW_TRIES; attempt++) begin
    page = review_page(mode);
    cw = $urandom_range(3, 0);
    void'(make_page(die, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
    if ((good < 0 || review_entry_ok(die, block, page, cw, block_class, mode, good)) &&
        (bad < 0 || !review_entry_ok(die, block, page, cw, block_class, mode, bad)))
      return;
  end
  error($sformatf("no page of die %0d block %0d reads at entry %0d and fails at %0d", die, block,
                  good, bad));
endtask

task automatic test_qlc_alternate_modes();
  int die;
  int tlc_block;
  int qlc_block;
  int page;
  int cw;
  int first_page;
  int first_cw;
  int start;
  int best;
  int tag;
  bit idle;
  bit ok[32];
  bit seen_ok[2];
  expect_t want;
  use_nand = 1;
  die = $urandom_range(`PLS_DIES - 1, 0);
  review_table_reset();
  review_tlc_table();
  review_table_mirror();
  program_qlc_table(1);
  set_class_mode(4'b0010);
  set_retry_limit(8);

  tlc_block = next_block++;
  qlc_block = next_block++;
  nand_qlc_block(die, qlc_block, pls_model_qlc_eol_shift());

  // the first QLC page walks from a few entries before its lowest good entry
  review_pick_page(die, qlc_block, 1, 1, -1, 0, first_page, first_cw);
  for (int entry = 0; entry < `PLS_ENTRIES; entry++)
    ok[entry] = review_entry_ok(die, qlc_block, first_page, first_cw, 1, 1, entry);
  best = -1;
  for (int entry = 1; entry < `PLS_ENTRIES && best < 0; entry++) if (ok[entry]) best = entry;
  if (best < 0) begin
    error("no entry of the model's QLC table reads the end-of-life page");
    return;
  end
  start = best;
  while (start > 0 && !ok[start-1] && best - start < 4) start--;
  $display("INFO die %0d: QLC page reads at entries %p, STICKY_QLC starts at %0d", die, ok, start);
  review_set_sticky(die, 1, start);

  seen_ok = '{0, 0};
  for (int index = 0; index < 8; index++) begin
    int mode;
    int own;
    int other;
    mode = index % 2;
    own = pls_cfg_get_sticky_mode(die, mode);
    other = pls_cfg_get_sticky_mode(die, 1 - mode);
    if (index > 1) begin
      if (mode == 0) review_pick_page(die, tlc_block, 0, 0, own, (own != other) ? other : -1, page, cw);
      else review_pick_page(die, qlc_block, 1, 1, own, (own != other) ? other : -1, page, cw);
    end else if (mode == 0) begin
      review_pick_page(die, tlc_block, 0, 0, own, -1, page, cw);
    end else begin
      page = first_page;
      cw = first_cw;
    end
    wait_free_tag(tag);
    review_submit(tag, die, (mode != 0) ? qlc_block : tlc_block, page, cw, mode, mode, 0, want);
    $display("INFO job %0d %s from entry %0d: model %s after %0d reads", index,
             (mode != 0) ? "QLC" : "TLC", own, status_name(want.status), want.reads);
    if (want.status != PLS_STATUS_OK)
      error($sformatf("job %0d: the model gives %s", index, status_name(want.status)));
    if (seen_ok[mode] && want.reads != 1)
      error($sformatf("job %0d: the model reads %0d times after its mode's first success", index,
                      want.reads));
    if (index == 1 && want.reads < 2) error("the first QLC job did not walk");
    seen_ok[mode] = seen_ok[mode] || want.status == PLS_STATUS_OK;
    wait_idle(100000, idle);
    void'(review_check_reads(tag, "alternating job"));
    if (index > 1 && last_status[tag] == PLS_STATUS_OK && reads_by_tag.exists(tag) &&
        reads_by_tag[tag] != 1)
      error($sformatf("job %0d read %0d times from its sticky entry", index, reads_by_tag[tag]));
  end
  if (pls_cfg_get_sticky_mode(die, 0) == pls_cfg_get_sticky_mode(die, 1))
    error("the two modes ended on the same best entry");
  $display("INFO die %0d ends at STICKY %0d and STICKY_QLC %0d", die,
           pls_cfg_get_sticky_mode(die, 0), pls_cfg_get_sticky_mode(die, 1));
  review_check_sticky("after alternating jobs");
endtask

// DR19: TWO JOBS ON ONE DIE AND MODE AROUND A STICKY UPDATE
// Job A walks from entry OLD to NEW = OLD + 2 and completes OK, which writes NEW. Job B's page
// also fails at OLD and OLD + 1 and reads at NEW, so B reads once from NEW or three times from
// OLD. With C the first cycle in which A's completion is presented and D B's descriptor
// handshake, k = D - C >= 0 must give NEW and k < 0 either. The channel runs at a fixed tR
// with every port ready, so A's completion comes at the same distance from its descriptor in
// every run and B can be aimed at it.
int review_sweep_new[int];  // k -> runs in which B started from NEW
int review_sweep_old[int];  // k -> runs in which B started from OLD

task automatic review_sweep_run(input int mode, input int die, input int block,
                                input int old_entry, input int new_entry, input int page_a,
                                input int cw_a, input int page_b, input int cw_b,
                                input bit calibrate, input int target, input int lag,
                                output int reached, inout int latency, output int push_lag);
  int tag_a;
  int tag_b;
  longint aim;
  longint pushed;
  bit idle;
  bit took_new;
  int count;
  int want_entries[$];
  expect_t want_a;
  expect_t want_new;
  expect_t want_old;
  ladder_read_t reads_new[$];
  ladder_read_t reads_old[$];
  job_t job_b;

  review_set_sticky(die, mode, old_entry);
  wait_free_tag(tag_a);
  review_submit(tag_a, die, block, page_a, cw_a, mode, mode, 1, want_a);
  if (want_a.status != PLS_STATUS_OK || want_a.reads != 3)
    error($sformatf("job A: the model gives %s after %0d reads, the case needs OK after 3",
                    status_name(want_a.status), want_a.reads));

  // B's two outcomes, the model left at NEW, which either one writes
  do begin
    wait_free_tag(tag_b);
  end while (tag_b == tag_a);
  tag_in_use[tag_b] = 1;
  void'(pls_cfg_set_sticky_mode(die, mode, new_entry));
  want_new = review_expect(tag_b, die, block, page_b, cw_b, mode, mode, reads_new);
  void'(pls_cfg_set_sticky_mode(die, mode, old_entry));
  want_old = review_expect(tag_b, die, block, page_b, cw_b, mode, mode, reads_old);
  void'(pls_cfg_set_sticky_mode(die, mode, new_entry));
  if (want_new.status != PLS_STATUS_OK || want_new.reads != 1 || want_old.status != PLS_STATUS_OK ||
      want_old.reads != 3)
    error($sformatf("job B: the model gives %s after %0d reads from NEW and %s after %0d from OLD",
                    status_name(want_new.status), want_new.reads, status_name(want_old.status),
                    want_old.reads));
  job_b = review_job(tag_b, die, block, page_b, cw_b, mode, want_new);

  // B aimed at k = target from A's descriptor, or with `calibrate` after A's completion
  while (!review_accepted_at.exists(tag_a)) @(posedge clk);
  if (calibrate) begin
    while (!review_presented_at.exists(tag_a)) @(posedge clk);
    wait_cycles(40);
  end else begin
    aim = review_accepted_at[tag_a] + longint'(latency + target - lag);
    while (cycle < aim) @(posedge clk);
  end
  expected_alt[tag_b] = want_old;
  review_book(tag_b, die, mode, mode);
  pushed = cycle;
  job_queue.push_back(job_b);
  wait_idle(100000, idle);

  if (!review_accepted_at.exists(tag_b) || !review_presented_at.exists(tag_a)) begin
    error("sticky sweep: a handshake of the two jobs was not seen");
    reached = 1000000;
    return;
  end
  reached = int'(review_accepted_at[tag_b] - review_presented_at[tag_a]);
  latency = int'(review_presented_at[tag_a] - review_accepted_at[tag_a]);
  push_lag = int'(review_accepted_at[tag_b] - pushed);

  // B's reads against the model's reads of the outcome its first read shows
  took_new = 0;
  count = 0;
  for (int index = review_log_from[tag_b]; index < read_log.size(); index++) begin
    if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) != tag_b) continue;
    if (count == 0) begin
      took_new = read_log[index].offsets == review_sent_offsets(mode, new_entry, mode);
      want_entries = {};
      if (!took_new) begin
        want_entries.push_back(old_entry);
        want_entries.push_back((old_entry + 1) % `PLS_ENTRIES);
      end
      want_entries.push_back(new_entry);
    end
    if (count >= want_entries.size() ||
        read_log[index].offsets != review_sent_offsets(mode, want_entries[count], mode) ||
        read_log[index].is_soft || read_log[index].die != die)
      error($sformatf("sticky sweep k %0d: B read %0d (die %0d soft %0b) sends 0x%030h, not entry %0d of the %s outcome",
                      reached, count, read_log[index].die, read_log[index].is_soft,
                      read_log[index].offsets, (count < want_entries.size()) ? want_entries[count] : -1,
                      took_new ? "NEW" : "OLD"));
    count++;
  end
  void'(review_check_reads(tag_a, "sticky sweep job A"));
  void'(review_check_reads(tag_b, "sticky sweep job B"));
  if (count != (took_new ? 1 : 3))
    error($sformatf("sticky sweep k %0d: B made %0d reads from %s", reached, count,
                    took_new ? "NEW" : "OLD"));
  if (reached >= 0 && !took_new)
    error($sformatf("sticky sweep: B's descriptor %0d cycles after A's completion was presented started from the old entry %0d",
                    reached, old_entry));
  if (took_new) review_sweep_new[reached] = review_sweep_new.exists(reached) ? review_sweep_new[reached] + 1 : 1;
  else review_sweep_old[reached] = review_sweep_old.exists(reached) ? review_sweep_old[reached] + 1 : 1;
  if (trace)
    $display("TRACE %0d sweep target %0d reached %0d, B from %s", cycle, target, reached,
             took_new ? "NEW" : "OLD");
endtask

task automatic review_sweep(input int mode, input int near, input int runs);
  int die;
  int block;
  int page_a;
  int page_b;
  int cw_a;
  int cw_b;
  int old_entry;
  int new_entry;
  int latency;
  int lag;
  int reached;
  int push_lag;
  int targets[$];
  bit ok[32];
  bit found;
  int done;
  review_sweep_new.delete();
  review_sweep_old.delete();
  die = $urandom_range(`PLS_DIES - 1, 0);
  block = next_block++;
  if (mode != 0) nand_qlc_block(die, block, pls_model_qlc_eol_shift());
  else void'(pls_nand_set_retention(die, block, 3 * $urandom_range(15, 12)));

  // OLD and NEW from one page of the block: NEW reads, the two entries before it fail
  found = 0;
  for (int attempt = 0; attempt < REVIEW_TRIES && !found; attempt++) begin
    page_a = review_page(mode);
    cw_a = $urandom_range(3, 0);
    void'(make_page(die, block, page_a, cw_a, PAGE_CLEAN, 0.0, 0, 0, 0));
    for (int entry = 0; entry < `PLS_ENTRIES; entry++)
      ok[entry] = review_entry_ok(die, block, page_a, cw_a, mode, mode, entry);
    for (int entry = 2; entry < `PLS_ENTRIES && !found; entry++) begin
      if (ok[entry] && !ok[entry-1] && !ok[entry-2]) begin
        new_entry = entry;
        old_entry = entry - 2;
        found = 1;
      end
    end
  end
  if (!found) begin
    error($sformatf("mode %0d: no page with a good entry after two failing ones", mode));
    return;
  end
  found = 0;
  for (int attempt = 0; attempt < REVIEW_TRIES && !found; attempt++) begin
    page_b = review_page(mode);
    cw_b = $urandom_range(3, 0);
    if (page_b == page_a && cw_b == cw_a) continue;
    void'(make_page(die, block, page_b, cw_b, PAGE_CLEAN, 0.0, 0, 0, 0));
    found = review_entry_ok(die, block, page_b, cw_b, mode, mode, new_entry) &&
        !review_entry_ok(die, block, page_b, cw_b, mode, mode, old_entry) &&
        !review_entry_ok(die, block, page_b, cw_b, mode, mode, old_entry + 1);
  end
  if (!found) begin
    error($sformatf("mode %0d: no second page that fails at %0d and %0d and reads at %0d", mode,
                    old_entry, old_entry + 1, new_entry));
    return;
  end
  $display("INFO %s sweep on die %0d: OLD %0d, NEW %0d", (mode != 0) ? "QLC" : "TLC", die,
           old_entry, new_entry);

  // the first run, far after A's completion, gives the distance to aim at
  latency = 0;
  lag = 0;
  review_sweep_run(mode, die, block, old_entry, new_entry, page_a, cw_a, page_b, cw_b, 1, 0, 0,
                   reached, latency, push_lag);
  lag = push_lag;
  $display("INFO A completes %0d cycles after its descriptor, B is taken %0d cycles after it is queued",
           latency, lag);
  for (int k = -near; k <= near; k++) targets.push_back(k);
  targets.push_back(-latency + 10);
  targets.push_back(-latency / 2);
  targets.push_back(-30);
  targets.push_back(25);
  done = 0;
  while (targets.size() > 0 && done < runs) begin
    int target;
    target = targets.pop_front();
    if (review_sweep_new.exists(target) || review_sweep_old.exists(target)) continue;
    review_sweep_run(mode, die, block, old_entry, new_entry, page_a, cw_a, page_b, cw_b, 0,
                     target, lag, reached, latency, push_lag);
    lag = push_lag;
    done++;
    // a miss is aimed again from what this run showed
    if (reached != target && target >= -near && target <= near) targets.push_back(target);
  end
  foreach (review_sweep_new[k])
    $display("INFO %s sweep k %0d: B from NEW %0d times", (mode != 0) ? "QLC" : "TLC", k,
             review_sweep_new[k]);
  foreach (review_sweep_old[k])
    $display("INFO %s sweep k %0d: B from OLD %0d times", (mode != 0) ? "QLC" : "TLC", k,
             review_sweep_old[k]);
  for (int k = -near; k <= near; k++)
    if (!review_sweep_new.exists(k) && !review_sweep_old.exists(k))
      error($sformatf("%s sweep: k = %0d not reached", (mode != 0) ? "QLC" : "TLC", k));
  review_check_sticky("after the sweep");
endtask

task automatic test_qlc_sticky_sweep();
  use_nand = 1;
  tr_min = 60;
  tr_max = 60;
  gap_max = 0;
  rd_ready_pct = 100;
  data_ready_pct = 100;
  cpl_ready_pct = 100;
  job_valid_pct = 100;
  review_table_reset();
  review_tlc_table();
  review_table_mirror();
  program_qlc_table(1);
  set_class_mode(4'b0010);
  set_retry_limit(4);
  review_sweep(1, 4, 24);
  review_sweep(0, 2, 10);
endtask

// DR20: RESET UNDER QLC TRAFFIC FROM A RANDOM START STATE
// Programmed entries of both modes, QLC jobs walking, then a reset. In the first normal cycle
// a descriptor and a table read are presented: the table reads zero in both windows, and the
// job, of a class that was QLC, is taken as TLC once ENABLE is set and reads at zero offsets.
// The four rounds read the four words of an entry in that cycle. Word 0 and both extension
// words are staged before the reset, and word 1 written alone after it stores zero levels 1 to
// 4 and 8 to 15, because reset clears the staging. A class set to QLC before ENABLE, its table
// not written, then reads at zero levels 1 to 15 in QLC mode.
task automatic review_check_zero_table(input string what);
  bit [`PLS_OFFSETS_W-1:0] offsets;
  int retry_class;
  for (int block_class = 0; block_class < 4; block_class++) begin
    for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
      read_retry_entry_full(block_class, entry, offsets, retry_class);
      if (offsets != '0 || retry_class != 0)
        error($sformatf("%s: class %0d entry %0d reads 0x%030h class %0d", what, block_class, entry,
                        offsets, retry_class));
    end
  end
endtask

task automatic review_reset_round(input int round);
  int tag;
  int qlc_tag;
  int qlc_class;
  int die;
  int block;
  int page;
  int retry_class;
  int reads;
  bit [31:0] word1;
  bit [31:0] staged_word0;
  bit [63:0] staged_ext;
  int qlc_jobs;
  int completed_before;
  int waited;
  bit [31:0] value;
  bit [3:0] class_active;
  bit [`PLS_OFFSETS_W-1:0] offsets;
  int active_jobs;
  int dies[$];
  bit idle;
  expect_t want;
  string what;
  what = $sformatf("reset round %0d", round);

  // both modes programmed, entry 0 of every class nonzero in both windows
  review_table_reset();
  for (int entry = 0; entry < `PLS_ENTRIES; entry++)
    review_entry_old_way(0, entry, review_tlc_levels(review_tlc_shift(entry)) | 56'h01, 0,
                         "TLC table");
  review_table_mirror();
  program_qlc_table(1);
  for (int block_class = 2; block_class < 4; block_class++)
    for (int entry = 0; entry < 4; entry++)
      review_qlc_entry_mirrored(block_class, entry, review_random_offsets(), entry % 4);
  review_qlc_entry_mirrored(1, 0, review_random_offsets(), 1);
  read_retry_entry_full(1, 0, offsets, active_jobs);
  if (offsets[`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W] == '0 || offsets[31:0] == '0)
    error($sformatf("%s: QLC entry 0 of class 1 reads 0x%030h before reset", what, offsets));
  set_class_mode(4'b1110);
  set_retry_limit(8);
  while (dies.size() < 12) begin
    die = $urandom_range(`PLS_DIES - 1, 0);
    if (!(die inside {dies})) dies.push_back(die);
  end
  foreach (dies[index]) begin
    review_set_sticky(dies[index], 0, $urandom_range(31, 1));
    review_set_sticky(dies[index], 1, $urandom_range(31, 1));
  end

  // word 0 and both extension words staged, no word 1 before the reset
  staged_word0 = $urandom() | 32'h0101_0101;
  staged_ext = {$urandom() | 32'h0101_0101, $urandom() | 32'h0101_0101};
  review_word(0, 3, 5, 0, staged_word0, 4'hF, {what, ", word 0 staged"});
  review_word(1, 3, 5, 0, staged_ext[31:0], 4'hF, {what, ", extension word 0 staged"});
  review_word(1, 3, 5, 1, staged_ext[63:32], 4'hF, {what, ", extension word 1 staged"});

  // QLC walks on eight dies and TLC jobs on four, one job per die
  job_valid_pct = 100;
  foreach (dies[index]) begin
    int mode;
    mode = (index < 8) ? 1 : 0;
    wait_free_tag(tag);
    block = next_block++;
    page = review_page(mode);
    if (mode != 0) nand_qlc_block(dies[index], block, pls_model_qlc_eol_shift());
    void'(make_page(dies[index], block, page, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
    review_submit(tag, dies[index], block, page, 0, mode, mode, 0, want);
  end
  waited = 0;
  qlc_jobs = 0;
  completed_before = jobs_completed;
  while (waited < 40000 && !(jobs_completed > completed_before && qlc_jobs >= 3)) begin
    @(posedge clk);
    waited++;
    qlc_jobs = 0;
    foreach (expected[active])
      if (review_mode.exists(active) && review_mode[active] == 1 && reads_by_tag.exists(active) &&
          reads_by_tag[active] > 1)
        qlc_jobs++;
  end
  $display("INFO %s: reset at cycle %0d with %0d jobs active, %0d QLC jobs past their first read",
           what, cycle, expected.size(), qlc_jobs);
  if (qlc_jobs < 3) error($sformatf("%s: fewer than three QLC jobs walking at the reset", what));
  hold_reset($urandom_range(6, 1));

  // the model and mirror at the reset values, RETRY_LIMIT as configure will write it
  config_defaults();
  cfg_retry_limit = 0;
  mirror_config();
  for (int index = 0; index < `PLS_DIES; index++) begin
    void'(pls_cfg_set_sticky_mode(index, 0, 0));
    void'(pls_cfg_set_sticky_mode(index, 1, 0));
  end
  review_table_reset();
  review_table_mirror();

  // a descriptor of class 1, which was QLC, on a clean TLC page
  die = dies[0];
  block = next_block++;
  page = review_page(0);
  void'(make_page(die, block, page, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  wait_free_tag(tag);
  review_submit(tag, die, block, page, 0, 1, 0, 0, want);
  enter_first_normal_cycle(what);
  register_offer(review_entry_address(round % 2 == 0, 1, 0, round / 2), 1'b0, '0, '0);
  register_finish(what, 1'b0, 1'b0, value);
  if (value != 0)
    error($sformatf("%s: %s word %0d of class 1 entry 0 reads 0x%08h in the first normal cycle",
                    what, (round % 2 == 0) ? "RETRY_EXT" : "RETRY_ENTRY", round / 2, value));
  if (!first_normal_job) error($sformatf("%s: no descriptor presented in the first normal cycle", what));

  // reset values before ENABLE
  if (round == 0) review_check_zero_table(what);
  else begin
    for (int block_class = 0; block_class < 4; block_class++) begin
      read_retry_entry_full(block_class, 0, offsets, active_jobs);
      if (offsets != '0 || active_jobs != 0)
        error($sformatf("%s: class %0d entry 0 reads 0x%030h class %0d", what, block_class, offsets,
                        active_jobs));
    end
  end
  axil_read(`PLS_REG_CLASS_MODE, value);
  if (value != 0) error($sformatf("%s: CLASS_MODE reads 0x%0h after reset", what, value));
  read_status(active_jobs, class_active);
  if (active_jobs != 0 || class_active != 0)
    error($sformatf("%s: STATUS reads %0d jobs and CLASS_ACTIVE 0x%0h after reset", what,
                    active_jobs, class_active));
  review_check_sticky(what);
  if (review_accepted_at.exists(tag)) error($sformatf("%s: descriptor taken before ENABLE", what));

  // word 1 alone after the reset
  word1 = {6'd0, 2'(round), 24'($urandom() | 32'h0001_0101)};
  review_word(0, 3, 5 + round, 1, word1, 4'hF, {what, ", word 1 after the reset"});
  read_retry_entry_full(3, 5 + round, offsets, retry_class);
  if (offsets != {64'd0, word1[23:0], 32'd0} || retry_class != round)
    error($sformatf("%s: word 1 0x%08h alone after the reset stores 0x%030h class %0d, expected 0x%030h class %0d (staged before the reset 0x%016h and 0x%08h)",
                    what, word1, offsets, retry_class, {64'd0, word1[23:0], 32'd0}, round,
                    staged_ext, staged_word0));

  // a class that held QLC entries made QLC before ENABLE, a job on it
  qlc_class = 2 + round % 2;
  set_class_mode(4'(1 << qlc_class));
  block = next_block++;
  page = review_page(1);
  nand_qlc_block(dies[1], block, 0);
  void'(make_page(dies[1], block, page, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  wait_free_tag(qlc_tag);
  review_submit(qlc_tag, dies[1], block, page, 0, qlc_class, 1, 0, want);
  if (want.status != PLS_STATUS_OK || want.reads != 1)
    error($sformatf("%s: the model gives the QLC job %s after %0d reads, the case needs OK after 1",
                    what, status_name(want.status), want.reads));

  configure();
  wait_idle(100000, idle);
  if (review_check_reads(tag, what) != 1)
    error($sformatf("%s: the job after reset did not read exactly once", what));
  foreach (read_log[index]) begin
    if (index >= review_log_from[tag] && int'(read_log[index].rid[`PLS_TAG_W-1:0]) == tag &&
        (read_log[index].offsets != '0 || read_log[index].mode != 0))
      error($sformatf("%s: the job after reset reads with mode %0d offsets 0x%030h", what,
                      read_log[index].mode, read_log[index].offsets));
  end
  if (last_status[tag] != PLS_STATUS_OK)
    error($sformatf("%s: the job after reset ended %s", what, status_name(last_status[tag])));

  // the QLC job reads unwritten entry 0 of its class
  reads = review_check_reads(qlc_tag, {what, ", QLC job"});
  if (reads != 1) error($sformatf("%s: the QLC job after reset made %0d reads", what, reads));
  for (int index = review_log_from[qlc_tag]; index < read_log.size(); index++) begin
    if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) == qlc_tag &&
        (read_log[index].offsets != '0 || read_log[index].mode != 1))
      error($sformatf("%s: the QLC job of class %0d after reset reads with mode %0d offsets 0x%030h",
                      what, qlc_class, read_log[index].mode, read_log[index].offsets));
  end
  if (!last_status.exists(qlc_tag) || last_status[qlc_tag] != PLS_STATUS_OK)
    error($sformatf("%s: the QLC job after reset did not end OK", what));
endtask

task automatic test_qlc_reset_random();
  use_nand = 1;
  tr_min = 20;
  tr_max = 80;
  // the table RAM starts from random contents, and no entry is written yet
  review_table_reset();
  review_check_zero_table("before any write");
  review_reset_round(0);
  review_reset_round(1);
  review_reset_round(2);
  review_reset_round(3);
endtask
