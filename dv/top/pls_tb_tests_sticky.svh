// STICKY ENTRIES AGAINST FIRMWARE WRITES, MEMBERS AND OTHER JOBS

// PORT EVENTS
longint sticky_accepted_at[int];  // tag -> descriptor handshake
longint sticky_first_beat_at[int];  // tag -> handshake of its first data beat
longint sticky_last_beat_at[int];  // tag -> handshake of its last data beat
longint sticky_presented_at[int];  // tag -> first cycle its completion is presented
longint sticky_taken_at[int];  // tag -> completion handshake
longint sticky_write_at;  // later handshake of the last register write
bit [`PLS_AXIL_ADDR_W-1:0] sticky_write_address;

typedef struct {
  int     tag;
  int     die;
  longint presented;  // first cycle on m_rd_valid
  longint taken;
} sticky_read_t;

typedef struct {
  int     tag;
  int     die;  // of the read that the packet answers
  longint last;  // TLAST handshake
} sticky_packet_t;

sticky_read_t   sticky_reads[$];
sticky_packet_t sticky_packets[$];

longint sticky_read_from = -1;  // cycle from which the current request is presented
int     sticky_read_die[int];  // read ID -> die of its latest request
bit     sticky_packet_open;
bit [`PLS_SENSE_USER_W-1:0] sticky_packet_user;
bit     sticky_address_done;
bit     sticky_data_done;
longint sticky_later;
bit [`PLS_AXIL_ADDR_W-1:0] sticky_pending_address;

always @(posedge clk) begin
  if (block_reset) begin
    sticky_read_from = -1;
    sticky_packet_open = 0;
    sticky_address_done = 0;
    sticky_data_done = 0;
  end else begin
    if (job_valid && job_ready) begin
      sticky_accepted_at[int'(job_tag)] = cycle;
      sticky_first_beat_at.delete(int'(job_tag));
      sticky_last_beat_at.delete(int'(job_tag));
      sticky_presented_at.delete(int'(job_tag));
      sticky_taken_at.delete(int'(job_tag));
    end
    if (cpl_valid && !sticky_presented_at.exists(int'(cpl_tag)))
      sticky_presented_at[int'(cpl_tag)] = cycle;
    if (cpl_valid && cpl_ready) sticky_taken_at[int'(cpl_tag)] = cycle;
    if (data_tvalid && data_tready) begin
      if (!sticky_first_beat_at.exists(int'(data_tid))) sticky_first_beat_at[int'(data_tid)] = cycle;
      if (data_tlast) sticky_last_beat_at[int'(data_tid)] = cycle;
    end

    // read requests
    if (rd_valid && sticky_read_from < 0) sticky_read_from = cycle;
    if (rd_valid && rd_ready) begin
      sticky_read_t read;
      read.tag = int'(rd_id[`PLS_TAG_W-1:0]);
      read.die = int'(rd_die);
      read.presented = sticky_read_from;
      read.taken = cycle;
      sticky_reads.push_back(read);
      sticky_read_die[int'(rd_id)] = int'(rd_die);
      sticky_read_from = -1;
    end

    // sense packets, TUSER from the first beat
    if (sense_tvalid && sense_tready) begin
      if (!sticky_packet_open) sticky_packet_user = sense_tuser;
      sticky_packet_open = !sense_tlast;
      if (sense_tlast) begin
        sticky_packet_t packet;
        packet.tag = int'(sticky_packet_user[`PLS_TAG_W-1:0]);
        packet.die = sticky_read_die.exists(int'(sticky_packet_user[`PLS_RID_W-1:0])) ?
            sticky_read_die[int'(sticky_packet_user[`PLS_RID_W-1:0])] : -1;
        packet.last = cycle;
        sticky_packets.push_back(packet);
      end
    end

    // register writes
    if (axil_awvalid && axil_awready) begin
      sticky_address_done = 1;
      sticky_pending_address = axil_awaddr;
      sticky_later = cycle;
    end
    if (axil_wvalid && axil_wready) begin
      sticky_data_done = 1;
      sticky_later = cycle;
    end
    if (sticky_address_done && sticky_data_done) begin
      sticky_write_at = sticky_later;
      sticky_write_address = sticky_pending_address;
      sticky_address_done = 0;
      sticky_data_done = 0;
    end
  end
end

// MODEL
// One hard read at `entry` through the model's ladder, its settings and sticky entry left as
// they were
function automatic void sticky_probe(input int die, input int block, input int page,
                                     input int cw, input int block_class, input int mode,
                                     input int entry, output int outcome, output int weight,
                                     output int engine);
  int saved[3];
  int saved_sticky;
  int out;
  int status;
  int final_step;
  int count;
  int corrected;
  int read_die;
  int read_entry;
  int kind;
  int fallback;
  int iterations;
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
  void'(pls_policy_get_read(0, read_die, read_entry, kind, weight, outcome));
  void'(pls_policy_get_read_engine(0, engine, fallback, iterations));
  void'(pls_cfg_set(PLS_CFG_RETRY_LIMIT, saved[0]));
  void'(pls_cfg_set(PLS_CFG_SOFT_EN, saved[1]));
  void'(pls_cfg_set(PLS_CFG_REBUILD_EN, saved[2]));
  void'(pls_cfg_set_sticky_mode(die, mode, saved_sticky));
endfunction

// The job through the model's ladder from `start` in the given mode, and the reads it made.
// The model's entry is left as the ladder wrote it.
function automatic expect_t sticky_expect(input int tag, input int die, input int block,
                                          input int page, input int cw, input int block_class,
                                          input int mode, input int start,
                                          output ladder_read_t reads[$]);
  expect_t result;
  int out;
  int status;
  int final_step;
  int count;
  int corrected;
  void'(pls_cfg_set_sticky_mode(die, mode, start));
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
    int engine;
    int fallback;
    int bf_iterations;
    int weight;
    int outcome;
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

// JOBS
int sticky_log_from[int];  // tag -> read_log index when the job was queued
int sticky_reads_from[int];  // tag -> sticky_reads index when the job was queued

task automatic sticky_queue(input int tag, input int die, input int block, input int page,
                            input int cw, input int block_class, input int mode,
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
  sticky_log_from[tag] = read_log.size();
  sticky_reads_from[tag] = sticky_reads.size();
  sticky_accepted_at.delete(tag);
  sticky_first_beat_at.delete(tag);
  sticky_last_beat_at.delete(tag);
  sticky_presented_at.delete(tag);
  sticky_taken_at.delete(tag);
  tag_in_use[tag] = 1;
  die_active[die]++;
  die_mode_active[2 * die + mode]++;
  job_queue.push_back(job);
endtask

// Every read of the job against the model's list: die, kind, mode and the offsets of the entry
// in the job's class as a request of its mode carries them
function automatic void sticky_check_reads(input int tag, input ladder_read_t want[$],
                                           input string what);
  int count;
  count = 0;
  for (int index = sticky_log_from[tag]; index < read_log.size(); index++) begin
    read_t read;
    bit [`PLS_OFFSETS_W-1:0] offsets;
    read = read_log[index];
    if (int'(read.rid[`PLS_TAG_W-1:0]) != tag) continue;
    if (count >= want.size()) begin
      error($sformatf("%s: tag %0d read %0d (die %0d soft %0b) is past the model's %0d reads",
                      what, tag, count + 1, read.die, read.is_soft, want.size()));
    end else begin
      offsets = offsets_in_mode(cfg_retry_offsets[want[count].block_class][want[count].entry],
                                want[count].mode);
      if (read.die != want[count].die || read.is_soft != (want[count].kind == PLS_READ_SOFT) ||
          int'(read.mode) != want[count].mode || read.offsets != offsets)
        error($sformatf({"%s: tag %0d read %0d die %0d soft %0b mode %0d offsets 0x%030h, ",
                         "model die %0d soft %0b mode %0d entry %0d"}, what, tag, count + 1,
                        read.die, read.is_soft, read.mode, read.offsets, want[count].die,
                        want[count].kind == PLS_READ_SOFT, want[count].mode, want[count].entry));
    end
    count++;
  end
  if (count != want.size())
    error($sformatf("%s: tag %0d made %0d reads, the model %0d", what, tag, count, want.size()));
endfunction

// The nth read request of the job (from 1) at a die, -1 for any die. Returns its index in
// sticky_reads, or -1.
function automatic int sticky_find_read(input int tag, input int die, input int nth);
  int count;
  count = 0;
  for (int index = sticky_reads_from[tag]; index < sticky_reads.size(); index++) begin
    if (sticky_reads[index].tag != tag || (die >= 0 && sticky_reads[index].die != die)) continue;
    count++;
    if (count == nth) return index;
  end
  return -1;
endfunction

// TLAST handshake of the last sense packet of the job at a die, -1 for none
function automatic longint sticky_last_packet(input int tag, input int die, input longint after);
  longint last;
  last = -1;
  foreach (sticky_packets[index])
    if (sticky_packets[index].tag == tag && sticky_packets[index].die == die &&
        sticky_packets[index].last > after)
      last = sticky_packets[index].last;
  return last;
endfunction

// STICKY ENTRIES
function automatic bit [`PLS_AXIL_ADDR_W-1:0] sticky_address(input int die, input int mode);
  return ((mode != 0) ? `PLS_REG_STICKY_QLC_BASE : `PLS_REG_STICKY_BASE) +
      `PLS_AXIL_ADDR_W'(4 * die);
endfunction

function automatic string sticky_name(input int die, input int mode);
  return $sformatf("%s[%0d]", (mode != 0) ? "STICKY_QLC" : "STICKY", die);
endfunction

function automatic int sticky_other_entry(input int a, input int b, input int c);
  int entry;
  do entry = $urandom_range(`PLS_ENTRIES - 1, 0); while (entry == a || entry == b || entry == c);
  return entry;
endfunction

task automatic sticky_read_entry(input int die, input int mode, output int entry);
  bit [31:0] value;
  axil_read(sticky_address(die, mode), value);
  entry = int'(value);
endtask

task automatic sticky_expect_entry(input int die, input int mode, input int want,
                                   input string what);
  int entry;
  sticky_read_entry(die, mode, entry);
  if (entry != want)
    error($sformatf("%s: %s reads %0d, expected %0d", what, sticky_name(die, mode), entry, want));
endtask

// A full-strobe write with AW and W presented together from the cycle before `at`, so that an
// idle port takes both in `at`. The cycle of the later handshake is left in sticky_write_at.
task automatic sticky_write_at_cycle(input bit [`PLS_AXIL_ADDR_W-1:0] address,
                                     input bit [31:0] value, input longint at);
  bit address_now;
  bit data_now;
  bit response_now;
  bit address_done;
  bit data_done;
  bit [1:0] response;
  int waited;
  while (cycle < at - 1) @(posedge clk);
  axil_awvalid <= 1'b1;
  axil_awaddr <= address;
  axil_wvalid <= 1'b1;
  axil_wdata <= value;
  axil_wstrb <= 4'hF;
  axil_bready <= 1'b1;
  address_done = 0;
  data_done = 0;
  waited = 0;
  while (!(address_done && data_done) && waited < 1000) begin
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
    end
    waited++;
  end
  response_now = 0;
  while (!response_now && waited < 2000) begin
    @(negedge clk);
    response_now = axil_bvalid && axil_bready;
    response = axil_bresp;
    @(posedge clk);
    waited++;
  end
  axil_awvalid <= 1'b0;
  axil_wvalid <= 1'b0;
  axil_bready <= 1'b0;
  if (!response_now) error($sformatf("sticky write to 0x%03h not answered", address));
  else if (response != 2'b00) error($sformatf("sticky write to 0x%03h answered %0d", address, response));
  if (sticky_write_address != address)
    error($sformatf("the last write seen at the port is to 0x%03h, not 0x%03h",
                    sticky_write_address, address));
endtask

// Waits for an event of the job, false when it did not come
task automatic sticky_wait_first_beat(input int tag, input int limit, output bit seen);
  int waited;
  waited = 0;
  while (!sticky_first_beat_at.exists(tag) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  seen = sticky_first_beat_at.exists(tag);
endtask

task automatic sticky_wait_presented(input int tag, input int limit, output bit seen);
  int waited;
  waited = 0;
  while (!sticky_presented_at.exists(tag) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  seen = sticky_presented_at.exists(tag);
endtask

task automatic sticky_wait_read(input int tag, input int die, input int nth, input int limit,
                                output int index);
  int waited;
  waited = 0;
  index = sticky_find_read(tag, die, nth);
  while (index < 0 && waited < limit) begin
    @(posedge clk);
    waited++;
    index = sticky_find_read(tag, die, nth);
  end
endtask

// The entry that a firmware write in cycle h leaves, with A and B of the hardware write:
// 0 the hardware value, 1 the firmware value, 2 either
function automatic int sticky_rule(input longint h, input longint a, input longint b);
  if (h <= a) return 0;
  if (h >= b - 1) return 1;
  return 2;
endfunction

function automatic string sticky_rule_name(input int rule);
  return (rule == 0) ? "the hardware value" : (rule == 1) ? "the firmware value" :
      "either value";
endfunction

// Model settings of every test here: failing reads stop at SYN_CEILING, so no decode runs to
// MAX_ITER, and a fixed tR with every port ready repeats each case to the cycle.
localparam int STICKY_CEILING = 300;
localparam int STICKY_NOISE_CLEAN = 30;  // reads at the right entry come out error-free
localparam int STICKY_TRIES = 16;

task automatic sticky_settings();
  use_nand = 1;
  tr_min = 60;
  tr_max = 60;
  gap_max = 0;
  rd_ready_pct = 100;
  data_ready_pct = 100;
  cpl_ready_pct = 100;
  job_valid_pct = 100;
  program_retry_walk(4);
  program_qlc_table(1);
  set_class_mode(4'b0010);
  set_syn_ceiling(STICKY_CEILING);
endtask

// PAGES
// Jobs of a mode use one class, class 2 for TLC and class 1 for QLC. In class 2 of the walk
// table entries 16 to 31 suit shifts 0 to 45 and entries 14 and 15 shifts 90 and 93, and in
// the QLC table entry 0 reads a fresh block, so a fresh block fails at entries far from these.
function automatic int sticky_class(input int mode);
  return (mode != 0) ? 1 : 2;
endfunction

function automatic int sticky_page(input int mode);
  return (mode != 0) ? $urandom_range(4095, 0) : 3 * $urandom_range(1364, 0) + $urandom_range(2, 0);
endfunction

function automatic void sticky_block(input int die, input int block, input int mode,
                                     input int shift, input int noise);
  if (mode != 0) nand_qlc_block(die, block, shift);
  else void'(pls_nand_set_retention(die, block, shift));
  void'(pls_nand_set_noise(die, block, noise));
endfunction

// The outcome of one hard read of the page at each entry of the mode's class
function automatic void sticky_outcomes(input int die, input int block, input int page,
                                        input int cw, input int mode, output int outcome[32]);
  for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
    int weight;
    int engine;
    sticky_probe(die, block, page, cw, sticky_class(mode), mode, entry, outcome[entry], weight,
                 engine);
  end
endfunction

// A walk of one die: the page fails above SYN_CEILING at OLD and OLD + 1 and is released at
// NEW = OLD + 2, as read with `clean` and by a decode without
typedef struct {
  int mode;
  int block_class;
  int die;
  int block;
  int page;
  int cw;
  int old_entry;
  int new_entry;
  bit clean;
} sticky_walk_t;

task automatic sticky_find_walk(input int mode, input int die, input bit clean,
                                output sticky_walk_t walk, output bit found);
  int outcome[32];
  walk.mode = mode;
  walk.block_class = sticky_class(mode);
  walk.die = die;
  walk.clean = clean;
  found = 0;
  for (int attempt = 0; attempt < STICKY_TRIES && !found; attempt++) begin
    walk.block = next_block++;
    sticky_block(die, walk.block, mode, 0, clean ? STICKY_NOISE_CLEAN : 100);
    walk.page = sticky_page(mode);
    walk.cw = $urandom_range(3, 0);
    void'(make_page(die, walk.block, walk.page, walk.cw, PAGE_CLEAN, 0.0, 0, 0, 0));
    sticky_outcomes(die, walk.block, walk.page, walk.cw, mode, outcome);
    for (int entry = 0; entry < `PLS_ENTRIES && !found; entry++) begin
      int old_entry;
      old_entry = (entry + `PLS_ENTRIES - 2) % `PLS_ENTRIES;
      if (outcome[entry] == (clean ? PLS_OUTCOME_BYPASS : PLS_OUTCOME_DECODED) &&
          outcome[old_entry] == PLS_OUTCOME_CEILING &&
          outcome[(old_entry + 1) % `PLS_ENTRIES] == PLS_OUTCOME_CEILING) begin
        walk.old_entry = old_entry;
        walk.new_entry = entry;
        found = 1;
      end
    end
  end
  if (!found)
    error($sformatf("%s: no page that fails twice above SYN_CEILING and is then %s",
                    (mode != 0) ? "QLC" : "TLC", clean ? "read clean" : "decoded"));
endtask

// TEST 1: FIRMWARE WRITES AROUND THE WRITE OF AN OK COMPLETION
// Entries of one run: the job's own entry (die D, table T), D's entry in the other table and
// entries of die E in both tables. The firmware write goes to one of the first three.
localparam int STICKY_OWN = 0;
localparam int STICKY_OTHER_TABLE = 1;
localparam int STICKY_OTHER_DIE = 2;

// Anchors of the firmware write
localparam int STICKY_AT_FIRST_READ = 0;  // the job's first read request presented
localparam int STICKY_AT_FIRST_BEAT = 1;  // its first data beat
localparam int STICKY_AT_COMPLETION = 2;  // its completion presented

int sticky_rule_count[3];  // same-entry runs by the rule that applied
int sticky_either_hardware;  // runs in the window that kept the hardware value
int sticky_either_firmware;

task automatic sticky_firmware_run(input sticky_walk_t walk, input int other_die,
                                   input int preset[4], input int firmware[3],
                                   input int target, input int anchor, input int offset,
                                   input string what, output longint a, output longint b,
                                   output longint h, output longint first_beat);
  int tag;
  int hardware;
  int dies[4];
  int modes[4];
  int want[4];
  int rule;
  int entry;
  int own_entry;
  bit seen;
  bit idle;
  int index;
  longint from;
  expect_t want_job;
  ladder_read_t reads[$];
  string where;

  dies = '{walk.die, walk.die, other_die, other_die};
  modes = '{walk.mode, 1 - walk.mode, walk.mode, 1 - walk.mode};
  for (int slot = 0; slot < 4; slot++) set_sticky_mode(dies[slot], modes[slot], preset[slot]);

  wait_free_tag(tag);
  want_job = sticky_expect(tag, walk.die, walk.block, walk.page, walk.cw, walk.block_class,
                           walk.mode, walk.old_entry, reads);
  hardware = pls_cfg_get_sticky_mode(walk.die, walk.mode);
  if (want_job.status != PLS_STATUS_OK || want_job.reads != 3 || hardware != walk.new_entry)
    error($sformatf("%s: the model gives %s after %0d reads at entry %0d, the case needs OK after 3 at %0d",
                    what, status_name(want_job.status), want_job.reads, hardware, walk.new_entry));
  sticky_queue(tag, walk.die, walk.block, walk.page, walk.cw, walk.block_class, walk.mode,
               want_job);

  // the firmware write, from its anchor
  from = -1;
  case (anchor)
    STICKY_AT_FIRST_READ: begin
      sticky_wait_read(tag, -1, 1, 20000, index);
      if (index >= 0) from = sticky_reads[index].presented;
    end
    STICKY_AT_FIRST_BEAT: begin
      sticky_wait_first_beat(tag, 40000, seen);
      if (seen) from = sticky_first_beat_at[tag];
    end
    default: begin
      sticky_wait_presented(tag, 40000, seen);
      if (seen) from = sticky_presented_at[tag];
    end
  endcase
  if (from < 0) begin
    error($sformatf("%s: the job's anchor event %0d did not come", what, anchor));
    from = cycle;
  end
  sticky_write_at_cycle(sticky_address(dies[target], modes[target]), 32'(firmware[target]),
                        from + offset);
  h = sticky_write_at;
  wait_idle(100000, idle);

  sticky_check_reads(tag, reads, what);
  a = sticky_last_beat_at.exists(tag) ? sticky_last_beat_at[tag] : -1;
  b = sticky_presented_at.exists(tag) ? sticky_presented_at[tag] : -1;
  first_beat = sticky_first_beat_at.exists(tag) ? sticky_first_beat_at[tag] : -1;
  if (a < 0 || b < 0) begin
    error($sformatf("%s: the job's last data beat or completion was not seen", what));
    return;
  end
  if (b - a < 2)
    error($sformatf({"%s: completion presented in cycle %0d, %0d after the last data beat, ",
                     "which leaves no cycle for the sticky write between A and B"}, what, b,
                    b - a));

  // every entry of the run against the rule
  for (int slot = 0; slot < 4; slot++) want[slot] = preset[slot];
  want[STICKY_OWN] = hardware;
  if (target != STICKY_OWN) want[target] = firmware[target];
  rule = (target == STICKY_OWN) ? sticky_rule(h, a, b) : 1;
  where = $sformatf("%s, firmware write in cycle %0d, A %0d, B %0d", what, h, a, b);
  for (int slot = 0; slot < 4; slot++) begin
    sticky_read_entry(dies[slot], modes[slot], entry);
    if (slot == STICKY_OWN) own_entry = entry;
    if (slot == target && target == STICKY_OWN) begin
      sticky_rule_count[rule]++;
      if (rule == 2 && entry == hardware) sticky_either_hardware++;
      if (rule == 2 && entry == firmware[target]) sticky_either_firmware++;
      if (!(rule != 1 && entry == hardware || rule != 0 && entry == firmware[target]))
        error($sformatf("%s: %s reads %0d, the job wrote %0d and firmware %0d, so %s is due",
                        where, sticky_name(dies[slot], modes[slot]), entry, hardware,
                        firmware[target], sticky_rule_name(rule)));
    end else if (entry != want[slot]) begin
      error($sformatf("%s: %s reads %0d, expected %0d", where, sticky_name(dies[slot], modes[slot]),
                      entry, want[slot]));
    end
  end
  if (trace)
    $display("TRACE %0d %s: h - A %0d, B - A %0d, own entry reads %0d", cycle, what, h - a, b - a,
             own_entry);
endtask

// One mode and release kind: a far-late write first gives A and B, then the same-entry write
// is swept from 16 cycles before A to 16 after B, and the two other entries around the window
task automatic sticky_firmware_sweep(input int mode, input bit clean);
  sticky_walk_t walk;
  bit found;
  int die;
  int other_die;
  int preset[4];
  int firmware[3];
  int gap;
  int beat_to_a;
  int lag;
  int reached_own[int];
  int reached_other[2][int];
  longint a;
  longint b;
  longint h;
  longint first_beat;
  string label;
  label = $sformatf("%s %s", (mode != 0) ? "QLC" : "TLC", clean ? "read clean" : "decoded");
  die = $urandom_range(`PLS_DIES - 1, 0);
  do other_die = $urandom_range(`PLS_DIES - 1, 0); while (other_die == die);
  sticky_find_walk(mode, die, clean, walk, found);
  if (!found) return;
  preset[STICKY_OWN] = walk.old_entry;
  for (int slot = 1; slot < 4; slot++) preset[slot] = $urandom_range(`PLS_ENTRIES - 1, 0);
  firmware[STICKY_OWN] = sticky_other_entry(walk.old_entry, walk.new_entry, -1);
  firmware[STICKY_OTHER_TABLE] = sticky_other_entry(preset[STICKY_OTHER_TABLE], -1, -1);
  firmware[STICKY_OTHER_DIE] = sticky_other_entry(preset[STICKY_OTHER_DIE], -1, -1);
  $display("INFO %s on die %0d (other die %0d): OLD %0d, NEW %0d, firmware %0d", label, die,
           other_die, walk.old_entry, walk.new_entry, firmware[STICKY_OWN]);

  // far after B, then right after the job's start
  sticky_firmware_run(walk, other_die, preset, firmware, STICKY_OWN, STICKY_AT_COMPLETION, 100,
                      {label, ", after B"}, a, b, h, first_beat);
  gap = int'(b - a);
  beat_to_a = int'(a - first_beat);
  $display("INFO %s: A is %0d cycles after the first data beat, B %0d after A", label,
           beat_to_a, gap);
  sticky_firmware_run(walk, other_die, preset, firmware, STICKY_OWN, STICKY_AT_FIRST_READ, 2,
                      {label, ", after the first read"}, a, b, h, first_beat);
  if (h - a >= -16) error($sformatf("%s: the early write came only %0d cycles before A", label, a - h));

  // h - A from -16 to B - A + 16, each missed offset aimed again
  lag = 0;
  for (int round = 0; round < 3; round++) begin
    for (int k = -16; k <= gap + 16; k++) begin
      if (reached_own.exists(k)) continue;
      sticky_firmware_run(walk, other_die, preset, firmware, STICKY_OWN, STICKY_AT_FIRST_BEAT,
                          beat_to_a + k - lag, $sformatf("%s, h - A = %0d", label, k), a, b, h,
                          first_beat);
      reached_own[int'(h - a)] = 1;
      if (h - a != k) lag += int'(h - a) - k;
    end
    for (int slot = 1; slot < 3; slot++) begin
      for (int k = -2; k <= gap + 2; k++) begin
        if (reached_other[slot-1].exists(k)) continue;
        sticky_firmware_run(walk, other_die, preset, firmware, slot, STICKY_AT_FIRST_BEAT,
                            beat_to_a + k - lag,
                            $sformatf("%s, %s written at h - A = %0d", label,
                                      (slot == STICKY_OTHER_TABLE) ? "other table" : "other die", k),
                            a, b, h, first_beat);
        reached_other[slot-1][int'(h - a)] = 1;
        if (h - a != k) lag += int'(h - a) - k;
      end
    end
  end
  for (int k = -16; k <= gap + 16; k++)
    if (!reached_own.exists(k)) error($sformatf("%s: h - A = %0d not reached", label, k));
  for (int slot = 1; slot < 3; slot++)
    for (int k = -2; k <= gap + 2; k++)
      if (!reached_other[slot-1].exists(k))
        error($sformatf("%s: write of the %s at h - A = %0d not reached", label,
                        (slot == STICKY_OTHER_TABLE) ? "other table" : "other die", k));
endtask

task automatic test_sticky_firmware_sweep();
  sticky_settings();
  sticky_firmware_sweep(0, 0);
  sticky_firmware_sweep(0, 1);
  sticky_firmware_sweep(1, 0);
  sticky_firmware_sweep(1, 1);
  $display("INFO %s", $sformatf({"same-entry writes: %0d with the hardware value due, %0d with ",
                                 "the firmware value, %0d with either (%0d kept the hardware ",
                                 "value, %0d the firmware value)"}, sticky_rule_count[0],
                                sticky_rule_count[1], sticky_rule_count[2],
                                sticky_either_hardware, sticky_either_firmware));
endtask

// TEST 2: A PASSING MEMBER BEFORE A FAILING ONE
// The job's own page fails above SYN_CEILING, the soft step is off and RETRY_LIMIT is 1, so
// rebuild starts after two own reads. Member M1 fails at its start S1 and is released at
// S1 + 1, and member M2 (M1 < M2) ends ERASED on an unwritten word line or UNCORRECTABLE.
typedef struct {
  int mode;
  int block_class;
  int block;
  int page;
  int cw;
  int dies[3];  // own die, M1, M2
  int starts[3];
  bit erased;
  bit clean;
} sticky_stripe_t;

localparam int STICKY_OWN_NOISE = 400;

// The first entry with outcome `first` whose next entry has outcome `second` (any when
// negative), -1 for none
function automatic int sticky_start_for(input int outcome[32], input int first,
                                        input int second);
  for (int entry = 0; entry < `PLS_ENTRIES; entry++) begin
    int next;
    next = outcome[(entry + 1) % `PLS_ENTRIES];
    if (outcome[entry] == first && (second < 0 || next == second)) return entry;
  end
  return -1;
endfunction

task automatic sticky_find_stripe(input int mode, input bit erased, input bit clean,
                                  output sticky_stripe_t stripe, output bit found);
  int outcome[32];
  int order[$];
  stripe.mode = mode;
  stripe.block_class = sticky_class(mode);
  stripe.erased = erased;
  stripe.clean = clean;
  found = 0;
  for (int attempt = 0; attempt < STICKY_TRIES && !found; attempt++) begin
    order = {};
    while (order.size() < 3) begin
      int die;
      die = $urandom_range(`PLS_DIES - 1, 0);
      if (!(die inside {order})) order.push_back(die);
    end
    stripe.dies[0] = order[0];
    stripe.dies[1] = (order[1] < order[2]) ? order[1] : order[2];
    stripe.dies[2] = (order[1] < order[2]) ? order[2] : order[1];
    stripe.block = next_block++;
    stripe.page = sticky_page(mode);
    stripe.cw = $urandom_range(3, 0);
    sticky_block(stripe.dies[0], stripe.block, mode, 0, STICKY_OWN_NOISE);
    sticky_block(stripe.dies[1], stripe.block, mode, 0, clean ? STICKY_NOISE_CLEAN : 100);
    sticky_block(stripe.dies[2], stripe.block, mode, 0, erased ? 100 : STICKY_OWN_NOISE);
    for (int member = 0; member < 3; member++)
      if (member != 2 || !erased)
        void'(make_page(stripe.dies[member], stripe.block, stripe.page, stripe.cw, PAGE_CLEAN, 0.0,
                        0, 0, 0));

    sticky_outcomes(stripe.dies[0], stripe.block, stripe.page, stripe.cw, mode, outcome);
    stripe.starts[0] = sticky_start_for(outcome, PLS_OUTCOME_CEILING, PLS_OUTCOME_CEILING);
    sticky_outcomes(stripe.dies[1], stripe.block, stripe.page, stripe.cw, mode, outcome);
    stripe.starts[1] = sticky_start_for(outcome, PLS_OUTCOME_CEILING,
                                        clean ? PLS_OUTCOME_BYPASS : PLS_OUTCOME_DECODED);
    sticky_outcomes(stripe.dies[2], stripe.block, stripe.page, stripe.cw, mode, outcome);
    stripe.starts[2] = erased ? sticky_start_for(outcome, PLS_OUTCOME_ERASED, -1) :
        sticky_start_for(outcome, PLS_OUTCOME_CEILING, PLS_OUTCOME_CEILING);
    found = stripe.starts[0] >= 0 && stripe.starts[1] >= 0 && stripe.starts[2] >= 0;
  end
  if (!found)
    error($sformatf("%s: no stripe with a failing own page, a member %s at its second entry and a member %s",
                    (mode != 0) ? "QLC" : "TLC", clean ? "read clean" : "decoded",
                    erased ? "erased" : "failing"));
endtask

int sticky_member_either[2];  // window runs that kept the member's value, the firmware value

// One rebuild job. With `write` set, a firmware write of `firmware` to M1's entry aimed at
// `offset` cycles after M1's last read request. A is the TLAST handshake of that read's packet
// and B the cycle in which M2's first read request is presented.
task automatic sticky_member_run(input sticky_stripe_t stripe, input int other_table[3],
                                 input bit write, input int firmware, input int offset,
                                 input string what, output longint a, output longint b,
                                 output longint h);
  int tag;
  int member_entry;
  int member_reads;
  int index;
  int entry;
  int rule;
  bit idle;
  longint from;
  expect_t want;
  ladder_read_t reads[$];
  string where;

  for (int member = 0; member < 3; member++) begin
    set_sticky_mode(stripe.dies[member], stripe.mode, stripe.starts[member]);
    set_sticky_mode(stripe.dies[member], 1 - stripe.mode, other_table[member]);
  end

  // the model walks the members from their starts and leaves M1 at its released entry
  wait_free_tag(tag);
  for (int member = 1; member < 3; member++)
    void'(pls_cfg_set_sticky_mode(stripe.dies[member], stripe.mode, stripe.starts[member]));
  want = sticky_expect(tag, stripe.dies[0], stripe.block, stripe.page, stripe.cw,
                       stripe.block_class, stripe.mode, stripe.starts[0], reads);
  member_entry = pls_cfg_get_sticky_mode(stripe.dies[1], stripe.mode);
  member_reads = 0;
  foreach (reads[read]) if (reads[read].die == stripe.dies[1]) member_reads++;
  if (want.status != PLS_STATUS_UNCORRECTABLE || want.step != PLS_STEP_REBUILD ||
      member_entry != (stripe.starts[1] + 1) % `PLS_ENTRIES || member_reads != 2 ||
      pls_cfg_get_sticky_mode(stripe.dies[0], stripe.mode) != stripe.starts[0] ||
      pls_cfg_get_sticky_mode(stripe.dies[2], stripe.mode) != stripe.starts[2])
    error($sformatf({"%s: the model gives %s at step %0d with M1 at entry %0d after %0d reads, ",
                     "the case needs UNCORRECTABLE at the rebuild step with M1 at %0d after 2"},
                    what, status_name(want.status), want.step, member_entry, member_reads,
                    (stripe.starts[1] + 1) % `PLS_ENTRIES));
  sticky_queue(tag, stripe.dies[0], stripe.block, stripe.page, stripe.cw, stripe.block_class,
               stripe.mode, want);

  h = -1;
  if (write) begin
    sticky_wait_read(tag, stripe.dies[1], 2, 40000, index);
    if (index < 0) begin
      error($sformatf("%s: M1's second read was not seen", what));
      from = cycle;
    end else begin
      from = sticky_reads[index].taken;
    end
    sticky_write_at_cycle(sticky_address(stripe.dies[1], stripe.mode), 32'(firmware),
                          from + offset);
    h = sticky_write_at;
  end
  wait_idle(100000, idle);
  sticky_check_reads(tag, reads, what);

  index = sticky_find_read(tag, stripe.dies[1], 2);
  a = (index >= 0) ? sticky_last_packet(tag, stripe.dies[1], sticky_reads[index].taken) : -1;
  index = sticky_find_read(tag, stripe.dies[2], 1);
  b = (index >= 0) ? sticky_reads[index].presented : -1;
  if (a < 0 || b < 0) begin
    error($sformatf("%s: M1's last packet or M2's first read was not seen", what));
    return;
  end
  if (b - a < 2)
    error($sformatf({"%s: M2's first read presented in cycle %0d, %0d after M1's last TLAST, ",
                     "which leaves no cycle for M1's sticky write"}, what, b, b - a));

  // M1's entry in the parent's table by the rule, every other entry as preset
  where = write ? $sformatf("%s, firmware write in cycle %0d, A %0d, B %0d", what, h, a, b) : what;
  for (int member = 0; member < 3; member++) begin
    sticky_expect_entry(stripe.dies[member], 1 - stripe.mode, other_table[member], where);
    if (member != 1) begin
      sticky_expect_entry(stripe.dies[member], stripe.mode, stripe.starts[member], where);
      continue;
    end
    sticky_read_entry(stripe.dies[member], stripe.mode, entry);
    rule = write ? sticky_rule(h, a, b) : 0;
    if (write && rule == 2 && entry == member_entry) sticky_member_either[0]++;
    if (write && rule == 2 && entry == firmware) sticky_member_either[1]++;
    if (!(rule != 1 && entry == member_entry || rule != 0 && entry == firmware))
      error($sformatf("%s: M1 %s reads %0d, the member passed at %0d%s, so %s is due", where,
                      sticky_name(stripe.dies[1], stripe.mode), entry, member_entry,
                      write ? $sformatf(" and firmware wrote %0d", firmware) : "",
                      sticky_rule_name(rule)));
  end
  if (trace)
    $display("TRACE %0d %s: h - A %0d, B - A %0d, M1 reads %0d", cycle, what, h - a, b - a, entry);
endtask

// A case without a firmware write, then with `sweep` the write across M1's window: every cycle
// from 12 before A to 12 after it and around B, every 8 cycles between
task automatic sticky_member_case(input int mode, input bit erased, input bit clean,
                                  input bit sweep);
  sticky_stripe_t stripe;
  bit found;
  int other_table[3];
  int firmware;
  int gap;
  int read_to_a;
  int lag;
  int targets[$];
  int reached[int];
  int mask;
  longint a;
  longint b;
  longint h;
  string label;
  label = $sformatf("%s, M1 %s, M2 %s", (mode != 0) ? "QLC" : "TLC",
                    clean ? "read clean" : "decoded", erased ? "ERASED" : "UNCORRECTABLE");
  sticky_find_stripe(mode, erased, clean, stripe, found);
  if (!found) return;
  mask = 0;
  for (int member = 0; member < 3; member++) begin
    mask |= 1 << stripe.dies[member];
    other_table[member] = sticky_other_entry(stripe.starts[member], -1, -1);
  end
  enable_ladder(0, 1, mask);
  set_retry_limit(1);
  firmware = sticky_other_entry(stripe.starts[1], (stripe.starts[1] + 1) % `PLS_ENTRIES, -1);
  $display("INFO %s: own die %0d from %0d, M1 die %0d from %0d, M2 die %0d from %0d, firmware %0d",
           label, stripe.dies[0], stripe.starts[0], stripe.dies[1], stripe.starts[1],
           stripe.dies[2], stripe.starts[2], firmware);
  sticky_member_run(stripe, other_table, 0, 0, 0, label, a, b, h);
  $display("INFO %s: B is %0d cycles after A", label, b - a);
  if (!sweep) return;

  // far after B gives the distance from M1's last read request to A
  sticky_member_run(stripe, other_table, 1, firmware, 2000, {label, ", after B"}, a, b, h);
  read_to_a = 0;
  for (int read = sticky_reads.size() - 1; read >= 0; read--) begin
    if (sticky_reads[read].die == stripe.dies[1] && sticky_reads[read].taken < a) begin
      read_to_a = int'(a - sticky_reads[read].taken);
      break;
    end
  end
  gap = int'(b - a);
  for (int k = -12; k <= 12; k++) targets.push_back(k);
  for (int k = 20; k < gap - 12; k += 8) targets.push_back(k);
  for (int k = (gap - 12 > 13) ? gap - 12 : 13; k <= gap + 12; k++) targets.push_back(k);
  lag = 0;
  for (int round = 0; round < 3; round++) begin
    foreach (targets[index]) begin
      int k;
      k = targets[index];
      if (reached.exists(k)) continue;
      sticky_member_run(stripe, other_table, 1, firmware, read_to_a + k - lag,
                        $sformatf("%s, h - A = %0d", label, k), a, b, h);
      reached[int'(h - a)] = 1;
      if (h - a != k) lag += int'(h - a) - k;
    end
  end
  foreach (targets[index])
    if (!reached.exists(targets[index]))
      error($sformatf("%s: h - A = %0d not reached", label, targets[index]));
endtask

task automatic test_sticky_member_window();
  sticky_settings();
  sticky_member_case(0, 0, 1, 1);
  sticky_member_case(1, 1, 1, 1);
  sticky_member_case(0, 1, 0, 0);
  sticky_member_case(1, 0, 0, 0);
  $display("INFO member window: %0d runs kept M1's entry, %0d the firmware value",
           sticky_member_either[0], sticky_member_either[1]);
endtask

// TEST 3: TWO OK COMPLETIONS OF ONE DIE AND MODE
// Job X walks from S to NEW = S + 2, and job Y reads its own block at S, so Y writes the value
// that the entry already held. One of the two is read clean and the other decoded. Y is queued
// a swept delay after X's descriptor, and the entry must end with the value of the job whose
// completion was presented later. Near the delay at which the order flips, the release as read
// takes the port from the decoded packet, so the decoded job's completion follows the other
// closely. With the completion port held, the two are presented back to back.
typedef struct {
  sticky_walk_t walk;  // job X, read clean when walk.clean, else decoded
  int block;  // job Y
  int page;
  int cw;
} sticky_pair_t;

int sticky_pair_later[2];  // runs in which X, Y was presented later
int sticky_pair_closest[2];  // least distance of the two presentations, by the later job
int sticky_pair_back_to_back[2];  // held runs with the later presented right after the handshake
int sticky_pair_x_latency;  // X's descriptor to its completion in the last run
int sticky_pair_from_x;  // runs in which Y started from X's entry

task automatic sticky_find_pair(input int mode, input int die, input bit walk_clean,
                                output sticky_pair_t pair, output bit found);
  int shift;
  int outcome;
  int weight;
  int engine;
  sticky_find_walk(mode, die, walk_clean, pair.walk, found);
  if (!found) return;
  found = 0;
  shift = (mode != 0) ? pls_model_qlc_eol_shift() * pair.walk.old_entry / 16 :
      retry_target_shift(pair.walk.block_class, pair.walk.old_entry);
  for (int attempt = 0; attempt < STICKY_TRIES && !found; attempt++) begin
    pair.block = next_block++;
    // at a large shift the states widen, so a decodable page needs less noise
    sticky_block(die, pair.block, mode, shift,
                 walk_clean ? 90 - 10 * (attempt % 6) : STICKY_NOISE_CLEAN);
    pair.page = sticky_page(mode);
    pair.cw = $urandom_range(3, 0);
    void'(make_page(die, pair.block, pair.page, pair.cw, PAGE_CLEAN, 0.0, 0, 0, 0));
    sticky_probe(die, pair.block, pair.page, pair.cw, pair.walk.block_class, mode,
                 pair.walk.old_entry, outcome, weight, engine);
    // a decode that the BF engine finishes keeps the run short
    found = walk_clean ? outcome == PLS_OUTCOME_DECODED && engine == PLS_ENGINE_BF :
        outcome == PLS_OUTCOME_BYPASS;
  end
  if (!found)
    error($sformatf("%s: no page %s at entry %0d at retention shift %0d",
                    (mode != 0) ? "QLC" : "TLC", walk_clean ? "decoded" : "read clean",
                    pair.walk.old_entry, shift));
endtask

// One run. Returns which job was presented later (0 X, 1 Y, -1 unknown) and the distance of
// the two first presentations.
task automatic sticky_pair_run(input sticky_pair_t pair, input int delay, input bit hold,
                               input string what, output int later, output int distance);
  sticky_walk_t walk;
  int tag_x;
  int tag_y;
  int tags[2];
  int first;
  int value_x;
  int value_y;
  int value_alt;
  int want;
  int entry;
  int index;
  int waited;
  bit idle;
  bit from_start;
  bit alt_ok;
  longint d_y;
  longint r_y;
  expect_t want_x;
  expect_t want_y;
  expect_t want_alt;
  ladder_read_t reads_x[$];
  ladder_read_t reads_y[$];
  ladder_read_t reads_alt[$];
  string where;

  walk = pair.walk;
  later = -1;
  distance = -1;
  set_sticky_mode(walk.die, walk.mode, walk.old_entry);
  if (hold) cpl_ready_pct = 0;

  // Y from S, or from X's entry if it starts after X's write
  wait_free_tag(tag_x);
  tag_in_use[tag_x] = 1;
  wait_free_tag(tag_y);
  tag_in_use[tag_y] = 1;
  want_x = sticky_expect(tag_x, walk.die, walk.block, walk.page, walk.cw, walk.block_class,
                         walk.mode, walk.old_entry, reads_x);
  value_x = pls_cfg_get_sticky_mode(walk.die, walk.mode);
  want_y = sticky_expect(tag_y, walk.die, pair.block, pair.page, pair.cw, walk.block_class,
                         walk.mode, walk.old_entry, reads_y);
  value_y = pls_cfg_get_sticky_mode(walk.die, walk.mode);
  want_alt = sticky_expect(tag_y, walk.die, pair.block, pair.page, pair.cw, walk.block_class,
                           walk.mode, value_x, reads_alt);
  value_alt = pls_cfg_get_sticky_mode(walk.die, walk.mode);
  alt_ok = want_alt.status == PLS_STATUS_OK;
  if (want_x.status != PLS_STATUS_OK || want_x.reads != 3 || value_x != walk.new_entry)
    error($sformatf("%s: the model gives X %s after %0d reads at entry %0d", what,
                    status_name(want_x.status), want_x.reads, value_x));
  if (want_y.status != PLS_STATUS_OK || want_y.reads != 1 || value_y != walk.old_entry ||
      want_alt.reads == 1)
    error($sformatf("%s: the model gives Y %s after %0d reads from %0d and %s after %0d from %0d",
                    what, status_name(want_y.status), want_y.reads, walk.old_entry,
                    status_name(want_alt.status), want_alt.reads, value_x));

  // a negative delay queues Y first, and X writes nothing that Y's start could take
  tags = '{tag_x, tag_y};
  first = (delay < 0) ? 1 : 0;
  if (first == 0) begin
    sticky_queue(tag_x, walk.die, walk.block, walk.page, walk.cw, walk.block_class, walk.mode,
                 want_x);
  end else begin
    want_alt.owned = 0;
    if (want_alt.data_handle >= 0) pls_cw_free(want_alt.data_handle);
    sticky_queue(tag_y, walk.die, pair.block, pair.page, pair.cw, walk.block_class, walk.mode,
                 want_y);
  end
  waited = 0;
  while (!sticky_accepted_at.exists(tags[first]) && waited < 10000) begin
    @(posedge clk);
    waited++;
  end
  while (sticky_accepted_at.exists(tags[first]) &&
         cycle < sticky_accepted_at[tags[first]] + ((delay < 0) ? -delay : delay))
    @(posedge clk);
  if (first == 0) begin
    expected_alt[tag_y] = want_alt;
    sticky_queue(tag_y, walk.die, pair.block, pair.page, pair.cw, walk.block_class, walk.mode,
                 want_y);
  end else begin
    sticky_queue(tag_x, walk.die, walk.block, walk.page, walk.cw, walk.block_class, walk.mode,
                 want_x);
  end

  // with the port held, both completions wait until both jobs have sent their data
  if (hold) begin
    waited = 0;
    while (!(sticky_last_beat_at.exists(tag_x) && sticky_last_beat_at.exists(tag_y)) &&
           waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(20);
    cpl_ready_pct = 100;
  end
  wait_idle(100000, idle);
  if (!sticky_presented_at.exists(tag_x) || !sticky_presented_at.exists(tag_y) ||
      !sticky_taken_at.exists(tag_x) || !sticky_taken_at.exists(tag_y) ||
      !sticky_accepted_at.exists(tag_y)) begin
    error($sformatf("%s: a handshake of the two jobs was not seen", what));
    return;
  end

  // the entry Y started from, and its start window against X's write
  from_start = 0;
  for (int read = sticky_log_from[tag_y]; read < read_log.size(); read++) begin
    if (int'(read_log[read].rid[`PLS_TAG_W-1:0]) != tag_y) continue;
    from_start = read_log[read].offsets ==
        offsets_in_mode(cfg_retry_offsets[walk.block_class][walk.old_entry], walk.mode);
    break;
  end
  index = sticky_find_read(tag_y, -1, 1);
  d_y = sticky_accepted_at[tag_y];
  r_y = (index >= 0) ? sticky_reads[index].presented : -1;
  if (!from_start && r_y >= 0 && sticky_last_beat_at.exists(tag_x) &&
      r_y <= sticky_last_beat_at[tag_x])
    error($sformatf({"%s: Y's first read, presented in cycle %0d, took X's entry %0d, whose ",
                     "write comes after X's last data beat in cycle %0d"}, what, r_y, value_x,
                    sticky_last_beat_at[tag_x]));
  if (from_start && d_y >= sticky_presented_at[tag_x])
    error($sformatf({"%s: Y, accepted in cycle %0d, started from %0d, after X's completion ",
                     "was presented in cycle %0d"}, what, d_y, walk.old_entry,
                    sticky_presented_at[tag_x]));
  sticky_check_reads(tag_x, reads_x, {what, ", X"});
  if (from_start) sticky_check_reads(tag_y, reads_y, {what, ", Y"});
  else sticky_check_reads(tag_y, reads_alt, {what, ", Y"});
  if (!from_start) sticky_pair_from_x++;
  if (sticky_accepted_at.exists(tag_x))
    sticky_pair_x_latency = int'(sticky_presented_at[tag_x] - sticky_accepted_at[tag_x]);

  // the later presentation decides, and a Y that failed from X's entry writes nothing
  later = (sticky_presented_at[tag_y] > sticky_presented_at[tag_x]) ? 1 : 0;
  distance = int'(sticky_presented_at[tags[later]] - sticky_presented_at[tags[1-later]]);
  if (later == 0 || !from_start && !alt_ok) want = value_x;
  else want = from_start ? value_y : value_alt;
  sticky_read_entry(walk.die, walk.mode, entry);
  where = $sformatf({"%s: X (tag %0d, entry %0d) last data beat %0d, completion presented %0d; ",
                     "Y (tag %0d, entry %0d%s) last data beat %0d, completion presented %0d"},
                    what, tag_x, value_x,
                    sticky_last_beat_at.exists(tag_x) ? sticky_last_beat_at[tag_x] : -1,
                    sticky_presented_at[tag_x], tag_y, from_start ? value_y : value_alt,
                    from_start ? "" : ", from X's entry",
                    sticky_last_beat_at.exists(tag_y) ? sticky_last_beat_at[tag_y] : -1,
                    sticky_presented_at[tag_y]);
  if (entry != want)
    error($sformatf("%s: %s reads %0d, the later completion's %0d is due", where,
                    sticky_name(walk.die, walk.mode), entry, want));
  if (from_start) begin
    sticky_pair_later[later]++;
    if (!hold && (sticky_pair_closest[later] < 0 || distance < sticky_pair_closest[later]))
      sticky_pair_closest[later] = distance;
    if (hold && sticky_presented_at[tags[later]] == sticky_taken_at[tags[1-later]] + 1)
      sticky_pair_back_to_back[later]++;
  end
  if (trace) $display("TRACE %0d %s, delay %0d", cycle, where, delay);
endtask

// Y's delay from -1024 (Y queued first) in steps of 64 until Y's completion comes later, the delay of the flip by halving,
// every delay within 12 of it, and held completions on both sides of it
task automatic sticky_pair_sweep(input int mode, input bit walk_clean);
  sticky_pair_t pair;
  bit found;
  int die;
  int later;
  int distance;
  int low;
  int high;
  bit low_seen;
  bit high_seen;
  int held_later[2];
  string label;
  label = $sformatf("%s, X %s", (mode != 0) ? "QLC" : "TLC",
                    walk_clean ? "read clean and Y decoded" : "decoded and Y read clean");
  die = $urandom_range(`PLS_DIES - 1, 0);
  sticky_find_pair(mode, die, walk_clean, pair, found);
  if (!found) return;
  $display("INFO %s on die %0d: X walks from %0d to %0d, Y reads at %0d", label, die,
           pair.walk.old_entry, pair.walk.new_entry, pair.walk.old_entry);
  low = -1;
  high = -1;
  low_seen = 0;
  high_seen = 0;
  for (int delay = -1024; delay <= 4096 && !high_seen; delay += 64) begin
    sticky_pair_run(pair, delay, 0, $sformatf("%s, Y %0d cycles after X", label, delay), later,
                    distance);
    if (later == 1) high = delay;
    else low = delay;
    high_seen = later == 1;
    low_seen |= later == 0;
  end
  if (!low_seen || !high_seen) begin
    error($sformatf("%s: the order of the two completions did not flip (X later up to delay %0d, Y later from %0d)",
                    label, low, high));
    return;
  end
  while (high - low > 1) begin
    int middle;
    middle = (low + high) / 2;
    sticky_pair_run(pair, middle, 0, $sformatf("%s, Y %0d cycles after X", label, middle), later,
                    distance);
    if (later == 1) high = middle;
    else low = middle;
  end
  $display("INFO %s: X is presented later up to delay %0d, Y from %0d", label, low, high);
  for (int delay = high - 12; delay <= high + 12; delay++)
    if (delay != low && delay != high)
      sticky_pair_run(pair, delay, 0, $sformatf("%s, Y %0d cycles after X", label, delay), later,
                      distance);
  held_later = '{0, 0};
  for (int delay = high - 64; delay <= high + 64; delay += 64) begin
    sticky_pair_run(pair, delay, 1, $sformatf("%s, Y %0d cycles after X, completions held", label,
                                              delay), later, distance);
    if (later >= 0) held_later[later]++;
  end
  if (held_later[0] == 0 || held_later[1] == 0)
    error($sformatf("%s: held completions came in one order only (%0d with X later, %0d with Y later)",
                    label, held_later[0], held_later[1]));

  // Y accepted after X's completion was presented starts from X's entry
  sticky_pair_run(pair, sticky_pair_x_latency + 40, 0,
                  $sformatf("%s, Y %0d cycles after X", label, sticky_pair_x_latency + 40), later,
                  distance);
endtask

task automatic test_sticky_two_completions();
  sticky_settings();
  sticky_pair_closest = '{-1, -1};
  sticky_pair_sweep(0, 0);
  sticky_pair_sweep(0, 1);
  sticky_pair_sweep(1, 0);
  sticky_pair_sweep(1, 1);
  $display("INFO %s", $sformatf({"X presented later in %0d runs (closest %0d cycles apart, ",
                                 "%0d held runs back to back), Y in %0d (closest %0d, %0d back ",
                                 "to back)"}, sticky_pair_later[0], sticky_pair_closest[0],
                                sticky_pair_back_to_back[0], sticky_pair_later[1],
                                sticky_pair_closest[1], sticky_pair_back_to_back[1]));
  if (sticky_pair_later[0] == 0 || sticky_pair_later[1] == 0)
    error("the two completions did not come in both orders");
  if (sticky_pair_from_x != 4)
    error($sformatf("Y started from X's entry in %0d runs, 4 were queued after X's completion",
                    sticky_pair_from_x));
endtask
