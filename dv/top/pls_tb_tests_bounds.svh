// BOUNDED WAITS
// The waits that the interface note bounds, measured inside the block at the request ports of
// the unit that makes the choice, as the BF tests read the dispatcher. A request waits in the
// cycles in which it is offered and not taken, so one taken at once waits 0 cycles.

// Release checker: decoded release requests of the sequencer (members included, releases as
// read left out because they skip the check queue), BF release requests and final releases
int     release_wait_decoded_most;
int     release_wait_bf_most;
int     release_wait_final_most;
int     release_wait_decoded_tag;  // tag of the longest decoded wait
int     release_wait_decoded_count;
int     release_wait_bf_count;
int     release_wait_final_count;
int     release_wait_decoded_met;  // decoded requests that met a BF request at the port
int     release_wait_decoded_overtaken;  // of them, passed by at least one BF request
int     release_wait_bf_passed_most;  // BF handshakes during one decoded wait
int     release_wait_decoded_passed_most;  // decoded handshakes during one BF wait
longint release_wait_decoded_sum;

// Rebuild unit: the report of a finished rebuild, from the cycle in which its final release
// ends to the handshake of its report, against the reports that leave the done queue first
longint rebuild_request_cycle[int];  // tag -> handshake of its latest rebuild request
int     rebuild_requests_seen;
int     rebuild_reports_seen;
int     report_waits_seen;  // finished rebuilds measured
int     report_wait_most;  // cycles from the final done to the report's handshake
int     report_ahead_most;  // reports that left the done queue during one wait
int     report_late_ahead;  // of them, reports of requests taken after the rebuild ended
int     report_met_requests;  // waits during which a rebuild request was presented
int     report_met_ahead;  // waits with a report ahead of the finished one
int     request_wait_most;  // cycles from a rebuild request's valid to its handshake
longint rebuild_final_done_at;  // cycle of the last final done

function automatic void clear_release_waits();
  release_wait_decoded_most = 0;
  release_wait_bf_most = 0;
  release_wait_final_most = 0;
  release_wait_decoded_tag = -1;
  release_wait_decoded_count = 0;
  release_wait_bf_count = 0;
  release_wait_final_count = 0;
  release_wait_decoded_met = 0;
  release_wait_decoded_overtaken = 0;
  release_wait_bf_passed_most = 0;
  release_wait_decoded_passed_most = 0;
  release_wait_decoded_sum = 0;
endfunction

initial clear_release_waits();

`ifndef PLS_GATE_LEVEL
wire                  release_decoded_valid = u_dut.u_release.s_rel_valid;
wire                  release_decoded_ready = u_dut.u_release.s_rel_ready;
wire [`PLS_TAG_W-1:0] release_decoded_tag = u_dut.u_release.s_rel_tag;
wire                  release_bf_valid = u_dut.u_release.s_brel_valid;
wire                  release_bf_ready = u_dut.u_release.s_brel_ready;
wire                  release_final_valid = u_dut.u_release.s_frel_valid;
wire                  release_final_ready = u_dut.u_release.s_frel_ready;

longint release_decoded_since;
longint release_bf_since;
longint release_final_since;
bit     release_decoded_meets;
int     release_decoded_passed;
int     release_bf_passed;

always @(posedge clk) begin
  if (block_reset) begin
    release_decoded_since = -1;
    release_bf_since = -1;
    release_final_since = -1;
  end else begin
    if (release_decoded_valid) begin
      if (release_decoded_since < 0) begin
        release_decoded_since = cycle;
        release_decoded_meets = 0;
        release_decoded_passed = 0;
      end
      if (release_bf_valid) release_decoded_meets = 1;
      if (release_bf_valid && release_bf_ready) release_decoded_passed++;
      if (release_decoded_ready) begin
        int waited;
        waited = int'(cycle - release_decoded_since);
        release_wait_decoded_count++;
        release_wait_decoded_sum += waited;
        if (waited > release_wait_decoded_most) begin
          release_wait_decoded_most = waited;
          release_wait_decoded_tag = int'(release_decoded_tag);
        end
        if (release_decoded_meets) release_wait_decoded_met++;
        if (release_decoded_passed > 0) release_wait_decoded_overtaken++;
        if (release_decoded_passed > release_wait_bf_passed_most)
          release_wait_bf_passed_most = release_decoded_passed;
        if (trace)
          $display("TRACE %0d decoded release tag %0d waited %0d cycles, %0d BF requests taken meanwhile",
                   cycle, release_decoded_tag, waited, release_decoded_passed);
        release_decoded_since = -1;
      end
    end
    if (release_bf_valid) begin
      if (release_bf_since < 0) begin
        release_bf_since = cycle;
        release_bf_passed = 0;
      end
      if (release_decoded_valid && release_decoded_ready) release_bf_passed++;
      if (release_bf_ready) begin
        if (release_bf_passed > release_wait_decoded_passed_most)
          release_wait_decoded_passed_most = release_bf_passed;
        release_wait_bf_count++;
        if (int'(cycle - release_bf_since) > release_wait_bf_most)
          release_wait_bf_most = int'(cycle - release_bf_since);
        release_bf_since = -1;
      end
    end
    if (release_final_valid) begin
      if (release_final_since < 0) release_final_since = cycle;
      if (release_final_ready) begin
        release_wait_final_count++;
        if (int'(cycle - release_final_since) > release_wait_final_most)
          release_wait_final_most = int'(cycle - release_final_since);
        release_final_since = -1;
      end
    end
  end
end

`ifndef PLS_NO_REBUILD
wire                  rebuild_request_valid = u_dut.u_rebuild.s_rbreq_valid;
wire                  rebuild_request_ready = u_dut.u_rebuild.s_rbreq_ready;
wire [`PLS_TAG_W-1:0] rebuild_request_tag = u_dut.u_rebuild.s_rbreq_tag;
wire                  rebuild_report_valid = u_dut.u_rebuild.m_rbdone_valid;
wire                  rebuild_report_ready = u_dut.u_rebuild.m_rbdone_ready;
wire [`PLS_TAG_W-1:0] rebuild_report_tag = u_dut.u_rebuild.m_rbdone_tag;
wire                  rebuild_final_taken = u_dut.u_rebuild.m_frel_valid
    && u_dut.u_rebuild.m_frel_ready;
wire [`PLS_TAG_W-1:0] rebuild_final_tag = u_dut.u_rebuild.m_frel_tag;
wire                  rebuild_final_done = u_dut.u_rebuild.s_fdone_valid
    && u_dut.u_rebuild.s_fdone_ready;

int     report_tag;  // rebuild whose final release was taken, -1 for none
bit     report_waiting;  // from its final done to its report
longint report_since;
int     report_ahead;
bit     report_met;
longint request_since;

always @(posedge clk) begin
  if (block_reset) begin
    report_tag = -1;
    report_waiting = 0;
    request_since = -1;
  end else begin
    if (rebuild_final_taken) report_tag = int'(rebuild_final_tag);
    if (rebuild_final_done) begin
      rebuild_final_done_at = cycle;
      if (report_waiting)
        error($sformatf("a final release ended while the report of tag %0d waited", report_tag));
      report_waiting = 1;
      report_since = cycle;
      report_ahead = 0;
      report_met = 0;
    end
    if (rebuild_request_valid) begin
      if (request_since < 0) request_since = cycle;
      if (report_waiting) report_met = 1;
      if (rebuild_request_ready) begin
        rebuild_request_cycle[int'(rebuild_request_tag)] = cycle;
        rebuild_requests_seen++;
        if (int'(cycle - request_since) > request_wait_most)
          request_wait_most = int'(cycle - request_since);
        request_since = -1;
      end
    end
    if (rebuild_report_valid && rebuild_report_ready) begin
      int tag;
      tag = int'(rebuild_report_tag);
      rebuild_reports_seen++;
      if (report_waiting && tag == report_tag) begin
        int waited;
        waited = int'(cycle - report_since);
        report_waits_seen++;
        if (waited > report_wait_most) report_wait_most = waited;
        if (report_ahead > report_ahead_most) report_ahead_most = report_ahead;
        if (report_met) report_met_requests++;
        if (report_ahead > 0) report_met_ahead++;
        if (trace)
          $display("TRACE %0d rebuild report of tag %0d after %0d cycles, %0d reports ahead, requests presented %0b",
                   cycle, tag, waited, report_ahead, report_met);
        report_waiting = 0;
        report_tag = -1;
      end else if (report_waiting) begin
        report_ahead++;
        if (rebuild_request_cycle.exists(tag) && rebuild_request_cycle[tag] >= report_since) begin
          report_late_ahead++;
          error($sformatf({"the report of tag %0d, requested at cycle %0d, left ahead of the ",
                           "rebuild of tag %0d that ended at cycle %0d"}, tag,
                          rebuild_request_cycle[tag], report_tag, report_since));
        end
      end
    end
  end
end
`endif
`endif

// RELEASE WAIT
// An unbroken run of BF-eligible hard pages at the sense rate, with reads always ready in the
// channel sequencer, packets in request order with no gap between them, and data out always
// ready, so that BF release requests keep arriving at the check queue. Among them, pages that a
// core decodes: groups of four reads of one page heavier than BF_WEIGHT_LIMIT, back to back,
// whose decodes take the same time, so that their releases come one read apart, single pages on
// which the engine stops at BF_MAX_ITER, and every sixth page a stored
// codeword with a wrong CRC on which the engine converges and whose check fails, so that a core
// decodes it again and it takes two passes of the check engine. Those keep the check engine
// busy, because one pass (147 cycles) is about as long as a sense packet (about 152 cycles).
// Every decoded and BF release request must be taken within the bound of the interface note
// (Release check order), with at most one request of the other kind taken ahead of it, and
// enough decoded requests must meet a BF request at the port.
localparam int RELEASE_WAIT_BOUND = 440;  // cycles of waiting, three check-engine passes
localparam int RELEASE_MEETINGS_NEEDED = 6;
localparam int RELEASE_GROUP_EVERY = 40;  // jobs from one group of heavy reads to the next
localparam int RELEASE_GROUP = 4;  // reads of one heavy page in a group
localparam int RELEASE_FALLBACK_AT = 30;  // place of the fallback page among the 40 jobs
localparam int RELEASE_CHECK_FAIL_EVERY = 6;  // one page whose BF result fails its check

// A page heavier than BF_WEIGHT_LIMIT and not above SYN_CEILING that a core decodes
function automatic int heavy_core_page(input int die, input int block);
  for (int attempt = 0; attempt < 200; attempt++) begin
    int handle;
    int weight;
    handle = make_page(die, block, 0, 0, PAGE_FLIPS, 0.0, $urandom_range(170, 110), 0,
                       `PLS_COLS - 1);
    weight = pls_cw_syndrome_weight(handle);
    if (weight > cfg_bf_weight_limit && weight <= cfg_syn_ceiling && correctable(handle))
      return handle;
  end
  return -1;
endfunction

// A page under BF_WEIGHT_LIMIT on which the engine stops at BF_MAX_ITER, and that a core then
// decodes
function automatic int fallback_core_page(input int die, input int block);
  for (int flips = 80; flips <= 104; flips += 4) begin
    int handle;
    handle = find_bf_page(die, block, flips, (cfg_bf_max_iter == 0) ? 1 : cfg_bf_max_iter, 0,
                          cfg_bf_max_iter);
    if (handle >= 0 && correctable(handle)) return handle;
  end
  return -1;
endfunction

// A job on a stored codeword with a wrong CRC read with a few bit errors: the engine converges
// on it, the check fails, and a core decodes it again, so the page takes two check-engine passes
// and ends UNCORRECTABLE
task automatic submit_check_fail_page();
  int tag;
  int die;
  int block;
  wait_free_tag(tag);
  die = $urandom_range(`PLS_DIES - 1, 0);
  block = next_block++;
  if (bad_crc_page(die, block, 0) < 0) begin
    error("no page found whose BF result fails the release check");
    return;
  end
  submit_on(tag, die, block, 0, 0, FAULT_NONE, 0, 0);
endtask

// A job on a page for a core: a fallback page, a fresh heavy page, or a copy of the heavy page
// `same` at a location of its own. Returns the page's handle.
task automatic submit_core_page(input bit fallback, input int same, output int handle);
  int tag;
  int die;
  int block;
  string trail;
  wait_free_tag(tag);
  die = $urandom_range(`PLS_DIES - 1, 0);
  block = next_block++;
  if (fallback) begin
    handle = fallback_core_page(die, block);
  end else if (same >= 0) begin
    handle = make_page(die, block, 0, 0, PAGE_CLEAN, 0.0, 0, 0, 0);
    void'(pls_cw_copy(handle, same));
  end else begin
    handle = heavy_core_page(die, block);
  end
  if (handle < 0) begin
    error($sformatf("no %s page found", fallback ? "fallback" : "heavy"));
    return;
  end
  submit_on(tag, die, block, 0, 0, FAULT_NONE, 0, 0);
  trail = job_queue[$].expected.bf_trail;
  if (job_queue[$].expected.status != PLS_STATUS_OK || job_queue[$].expected.bypass ||
      (fallback ? (trail.len() < 2 || trail[0] != "n") : (trail != "")))
    error($sformatf("%s page: the model gives %s with engine results \"%s\"",
                    fallback ? "fallback" : "heavy", status_name(job_queue[$].expected.status),
                    trail));
endtask

// The traffic: `count` jobs, groups of heavy reads from job 20 on
task automatic release_wait_traffic(input int count, output int heavy, output int fallbacks,
                                    output int check_fails);
  int tag;
  int handle;
  int group_page;
  bit idle;
  heavy = 0;
  fallbacks = 0;
  check_fails = 0;
  for (int index = 0; index < count; index++) begin
    int position;
    position = index % RELEASE_GROUP_EVERY;
    if (index >= RELEASE_GROUP_EVERY / 2 && position < RELEASE_GROUP) begin
      submit_core_page(0, (position == 0) ? -1 : group_page, handle);
      if (position == 0) group_page = handle;
      heavy++;
    end else if (position == RELEASE_FALLBACK_AT) begin
      submit_core_page(1, -1, handle);
      fallbacks++;
    end else if (position % RELEASE_CHECK_FAIL_EVERY == RELEASE_CHECK_FAIL_EVERY - 1) begin
      submit_check_fail_page();
      check_fails++;
    end else begin
      submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
    end
  end
  wait_idle(count * 5000, idle);
endtask

// The waits of a run against the bounds. The bound in cycles holds only while every pass lasts
// 147 cycles, so it is checked only with data out always ready.
task automatic release_wait_check(input string phase, input int heavy, input int fallbacks,
                                  input bit cycles_bound, output int met);
  real mean;
  mean = (release_wait_decoded_count > 0) ?
      real'(release_wait_decoded_sum) / real'(release_wait_decoded_count) : 0.0;
  $display("INFO %s: %0d pages for a core (%0d heavier than BF_WEIGHT_LIMIT, %0d fallbacks)",
           phase, heavy + fallbacks, heavy, fallbacks);
  $display("INFO %s: decoded release requests: %0d, mean wait %0.1f cycles, longest %0d (tag %0d)",
           phase, release_wait_decoded_count, mean, release_wait_decoded_most,
           release_wait_decoded_tag);
  $display("INFO %s: decoded requests that met a BF request: %0d, passed by one: %0d, most BF requests taken during one wait: %0d",
           phase, release_wait_decoded_met, release_wait_decoded_overtaken,
           release_wait_bf_passed_most);
  $display("INFO %s: BF release requests: %0d, longest wait %0d, most decoded requests taken during one wait: %0d",
           phase, release_wait_bf_count, release_wait_bf_most, release_wait_decoded_passed_most);
  $display("METRIC release_wait_%s_decoded_max_cycles %0d", phase, release_wait_decoded_most);
  $display("METRIC release_wait_%s_bf_max_cycles %0d", phase, release_wait_bf_most);
  $display("METRIC release_wait_%s_decoded_met_bf %0d", phase, release_wait_decoded_met);
  $display("METRIC release_wait_%s_bf_taken_ahead_max %0d", phase, release_wait_bf_passed_most);
  if (release_wait_decoded_count < heavy + fallbacks)
    error($sformatf("%s: %0d decoded release requests seen, %0d pages went to a core", phase,
                    release_wait_decoded_count, heavy + fallbacks));
  if (cycles_bound && release_wait_decoded_most > RELEASE_WAIT_BOUND)
    error($sformatf("%s: a decoded release request of tag %0d waited %0d cycles, bound %0d",
                    phase, release_wait_decoded_tag, release_wait_decoded_most,
                    RELEASE_WAIT_BOUND));
  if (cycles_bound && release_wait_bf_most > RELEASE_WAIT_BOUND)
    error($sformatf("%s: a BF release request waited %0d cycles, bound %0d", phase,
                    release_wait_bf_most, RELEASE_WAIT_BOUND));
  if (release_wait_bf_passed_most > 1)
    error($sformatf("%s: %0d BF requests were taken while one decoded request waited, bound 1",
                    phase, release_wait_bf_passed_most));
  if (release_wait_decoded_passed_most > 1)
    error($sformatf("%s: %0d decoded requests were taken while one BF request waited, bound 1",
                    phase, release_wait_decoded_passed_most));
  met = release_wait_decoded_met;
endtask

task automatic test_release_wait();
  int heavy;
  int fallbacks;
  int check_fails;
  int met;
  tr_min = 10;
  tr_max = 20;
  gap_max = 0;
  rd_ready_pct = 100;
  job_valid_pct = 100;
  data_ready_pct = 100;
  cpl_ready_pct = 100;
  channel_in_order = 1;
  clear_release_waits();
  release_wait_traffic(job_count, heavy, fallbacks, check_fails);
  $display("INFO %0d pages whose BF result fails its check", check_fails);
  release_wait_check("ready", heavy, fallbacks, 1, met);
  report_bf("release wait");
  if (met < RELEASE_MEETINGS_NEEDED)
    error($sformatf("only %0d decoded release requests met a BF request, %0d needed", met,
                    RELEASE_MEETINGS_NEEDED));
  check_bf_counters("release wait", 0);
endtask

// REBUILD REPORT WAIT
// Rebuilds of a four-die stripe among jobs on dies outside STRIPE_MASK whose read fails without
// a decode, so that their rebuild requests are refused and their reports share the done queue
// with the finished rebuilds. A finished rebuild's report must leave the queue behind at most
// four earlier reports, and never behind a refusal whose request was taken in or after the
// cycle in which the rebuild ended, because from that cycle until the report is queued the
// rebuild unit takes no request (interface note, Bounded waits). The final release of each
// rebuild must be taken within one check-engine pass (Release check order).
//
// First the rebuilds run one after another in a stream of refusals, with completions held back
// at random. A refused request rarely meets the few cycles between a rebuild's end and its
// report, so a refused job is then timed against a rebuild's end, one rebuild at a time, from
// SWEEP cycles before to SWEEP cycles after, from the lags of one rebuild and one refusal run
// alone on an idle block.
localparam int REPORT_STRIPE_MASK = 32'h0000_000F;
localparam int REPORT_REBUILDS = 8;
localparam int REPORT_REFUSALS = 12;  // refused jobs queued after each rebuild of the stream
localparam int REPORT_SWEEP = 10;
localparam int REPORT_AHEAD_BOUND = 4;
localparam int REPORT_MEETINGS_NEEDED = 3;
localparam int FINAL_WAIT_BOUND = 146;  // cycles of waiting, one check-engine pass

task automatic submit_refused(output int tag);
  int die;
  int block;
  int page;
  expect_t want;
  wait_free_tag(tag);
  die = $urandom_range(`PLS_DIES - 1, 4);
  block = next_block++;
  page = middle_page();
  void'(make_page(die, block, page, 0, PAGE_NO_CRC, 0.0, 0, 0, 0));
  void'(pls_nand_set_noise(die, block, 0));
  submit_ladder(tag, die, block, page, 0, 0, -1, want);
  need_model(want, PLS_STATUS_UNCORRECTABLE, PLS_STEP_STICKY, "refused rebuild");
endtask

// A rebuild at die 0 of a stripe read without noise, so that every member is released as read
task automatic submit_quiet_rebuild(output int tag);
  expect_t want;
  submit_stripe(0, REPORT_STRIPE_MASK, OWN_BAD_CRC, 0, -1, tag, want);
  need_model(want, PLS_STATUS_OK, PLS_STEP_REBUILD, "rebuild of a quiet stripe");
endtask

// Issue cycle of the last member read of a rebuild's tag, -1 if none
function automatic longint last_member_issue(input int tag, input int from);
  longint issued;
  issued = -1;
  for (int index = from; index < read_log.size(); index++)
    if (int'(read_log[index].rid[`PLS_TAG_W-1:0]) == tag && read_log[index].die == 3)
      issued = read_log[index].issued;
  return issued;
endfunction

task automatic test_rebuild_report_wait();
  int tag;
  int refused_tag;
  int from;
  int lag_end;
  int lag_request;
  int met_before;
  string met_offsets;
  bit idle;
  longint started;
  expect_t want;
  use_nand = 1;
  enable_ladder(1'b0, 1'b1, REPORT_STRIPE_MASK);
  set_retry_limit(0);
  job_valid_pct = 100;
  rd_ready_pct = 100;
  tr_min = 10;
  tr_max = 40;
  gap_max = 0;
  data_ready_pct = 100;
  cpl_ready_pct = 30;
  clear_release_waits();

  // rebuilds in a stream of refusals
  for (int round = 0; round < REPORT_REBUILDS; round++) begin
    submit_stripe(round % 4, REPORT_STRIPE_MASK, OWN_BAD_CRC, MEMBER_CLEAN, -1, tag, want);
    need_model(want, PLS_STATUS_OK, PLS_STEP_REBUILD, "rebuild among refusals");
    for (int index = 0; index < REPORT_REFUSALS; index++) submit_refused(tag);
  end
  wait_idle(2000000, idle);
  $display("INFO stream: %0d finished reports, %0d with a rebuild request presented while they waited",
           report_waits_seen, report_met_requests);

  // lags of a rebuild and of a refusal alone
  cpl_ready_pct = 100;
  tr_min = 20;
  tr_max = 20;
  from = read_log.size();
  submit_quiet_rebuild(tag);
  wait_idle(200000, idle);
  lag_end = int'(rebuild_final_done_at - last_member_issue(tag, from));
  started = cycle;
  submit_refused(refused_tag);
  wait_idle(200000, idle);
  lag_request = int'(rebuild_request_cycle[refused_tag] - started);
  $display("INFO alone: a rebuild ends %0d cycles after its last member read, a refused request is taken %0d cycles after its job is queued",
           lag_end, lag_request);

  // a refused job timed against each rebuild's end
  for (int offset = -REPORT_SWEEP; offset <= REPORT_SWEEP; offset++) begin
    longint member_issued;
    from = read_log.size();
    submit_quiet_rebuild(tag);
    member_issued = -1;
    while (member_issued < 0) begin
      @(posedge clk);
      member_issued = last_member_issue(tag, from);
    end
    while (cycle < member_issued + lag_end + offset - lag_request) @(posedge clk);
    met_before = report_met_requests;
    submit_refused(refused_tag);
    wait_idle(200000, idle);
    if (report_met_requests > met_before) met_offsets = {met_offsets, $sformatf(" %0d", offset)};
    if (trace)
      $display("TRACE offset %0d: rebuild of tag %0d ended at %0d, refused request of tag %0d taken at %0d",
               offset, tag, rebuild_final_done_at, refused_tag, rebuild_request_cycle[refused_tag]);
  end
  $display("INFO sweep: a refused request presented while a finished report waited at offsets%s",
           (met_offsets == "") ? " none" : met_offsets);

  report_ladder();
  $display("INFO %0d rebuild requests, %0d reports, %0d finished rebuilds measured",
           rebuild_requests_seen, rebuild_reports_seen, report_waits_seen);
  $display("INFO finished reports: longest wait %0d cycles after the final done, at most %0d reports left ahead, bound %0d",
           report_wait_most, report_ahead_most, REPORT_AHEAD_BOUND);
  $display("INFO finished reports with a rebuild request presented meanwhile: %0d, with a report ahead: %0d",
           report_met_requests, report_met_ahead);
  $display("INFO longest rebuild request wait %0d cycles, longest final release wait %0d cycles",
           request_wait_most, release_wait_final_most);
  $display("METRIC rebuild_report_wait_max_cycles %0d", report_wait_most);
  $display("METRIC rebuild_report_ahead_max %0d", report_ahead_most);
  $display("METRIC rebuild_report_met_requests %0d", report_met_requests);
  $display("METRIC rebuild_report_late_refusals_ahead %0d", report_late_ahead);
  $display("METRIC release_wait_final_max_cycles %0d", release_wait_final_most);
  if (report_waits_seen != REPORT_REBUILDS + 2 * REPORT_SWEEP + 2)
    error($sformatf("%0d finished rebuilds measured, %0d run", report_waits_seen,
                    REPORT_REBUILDS + 2 * REPORT_SWEEP + 2));
  if (report_ahead_most > REPORT_AHEAD_BOUND)
    error($sformatf("%0d reports left the done queue ahead of a finished rebuild's, bound %0d",
                    report_ahead_most, REPORT_AHEAD_BOUND));
  if (report_met_requests < REPORT_MEETINGS_NEEDED)
    error($sformatf("only %0d finished reports waited while a rebuild request was presented, %0d needed",
                    report_met_requests, REPORT_MEETINGS_NEEDED));
  if (report_met_ahead == 0) error("no finished report had another report ahead of it");
  if (release_wait_final_most > FINAL_WAIT_BOUND)
    error($sformatf("a final release waited %0d cycles, bound %0d", release_wait_final_most,
                    FINAL_WAIT_BOUND));
endtask

// BYPASS PACKETS INSIDE AN OPEN DECODED PACKET
// Codewords released as read back to back at the sense rate, with a decoded codeword among
// every few of them and data out always ready, so that bypass packets keep taking the port
// from open decoded packets. At most 19 bypass packets may start between a decoded packet's
// first beat and its TLAST (interface note, Bounded waits). Seen at the data-out port alone.
localparam int OPEN_PACKET_BYPASS_BOUND = 19;
localparam int OPEN_PACKET_DECODED_EVERY = 6;  // one decoded codeword in this many jobs
localparam int OPEN_PACKET_MEETINGS_NEEDED = 8;  // decoded packets with two bypass packets inside

int open_decoded_tag;  // decoded packet open on data out, -1 for none
int open_decoded_bypasses;  // bypass packets started inside it
int open_bypass_most;
int open_decoded_packets;
int open_decoded_met;  // decoded packets with at least two bypass packets inside
int open_beats[`PLS_TAGS];

initial begin
  open_decoded_tag = -1;
  foreach (open_beats[tag]) open_beats[tag] = 0;
end

always @(posedge clk) begin
  if (block_reset) begin
    open_decoded_tag = -1;
    foreach (open_beats[tag]) open_beats[tag] = 0;
  end else if (data_tvalid && data_tready) begin
    int tag;
    tag = int'(data_tid);
    if (open_beats[tag] == 0) begin
      if (expected.exists(tag) && !expected[tag].bypass) begin
        if (open_decoded_tag >= 0)
          error($sformatf("decoded packet of tag %0d started while that of tag %0d was open", tag,
                          open_decoded_tag));
        open_decoded_tag = tag;
        open_decoded_bypasses = 0;
      end else if (open_decoded_tag >= 0) begin
        open_decoded_bypasses++;
      end
    end
    open_beats[tag]++;
    if (data_tlast) begin
      open_beats[tag] = 0;
      if (tag == open_decoded_tag) begin
        open_decoded_packets++;
        if (open_decoded_bypasses > open_bypass_most) open_bypass_most = open_decoded_bypasses;
        if (open_decoded_bypasses >= 2) open_decoded_met++;
        open_decoded_tag = -1;
      end
    end
  end
end

task automatic test_open_packet_wait();
  int tag;
  bit idle;
  tr_min = 10;
  tr_max = 20;
  gap_max = 0;
  rd_ready_pct = 100;
  job_valid_pct = 100;
  data_ready_pct = 100;
  cpl_ready_pct = 100;
  open_bypass_most = 0;
  open_decoded_packets = 0;
  open_decoded_met = 0;
  for (int index = 0; index < job_count; index++) begin
    if (index % OPEN_PACKET_DECODED_EVERY == OPEN_PACKET_DECODED_EVERY / 2)
      submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
    else submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
  end
  wait_idle(job_count * 5000, idle);
  $display("INFO %0d decoded packets, %0d with at least two bypass packets inside, at most %0d inside one, bound %0d",
           open_decoded_packets, open_decoded_met, open_bypass_most, OPEN_PACKET_BYPASS_BOUND);
  $display("METRIC open_packet_bypass_max %0d", open_bypass_most);
  if (open_bypass_most > OPEN_PACKET_BYPASS_BOUND)
    error($sformatf("%0d bypass packets started inside one decoded packet, bound %0d",
                    open_bypass_most, OPEN_PACKET_BYPASS_BOUND));
  if (open_decoded_met < OPEN_PACKET_MEETINGS_NEEDED)
    error($sformatf("only %0d decoded packets had two bypass packets inside, %0d needed",
                    open_decoded_met, OPEN_PACKET_MEETINGS_NEEDED));
endtask

// RETRY-TABLE REGISTER READ
// RETRY_ENTRY words read back to back while a burst of new jobs makes the sequencer read the
// table for every read request. RVALID comes three cycles after the AR handshake of a
// retry-table read, and one cycle later when the read waits for the sequencer's (interface
// note, Register port and Bounded waits). No retry entry is stored during the test.
localparam int RETRY_READ_LATENCY = 3;
localparam int RETRY_READ_WAIT_BOUND = 1;
localparam int RETRY_READ_ROUNDS = 6;
localparam int RETRY_READ_MEETINGS_NEEDED = 4;

longint retry_read_ar_cycle;
bit     retry_read_open;
bit     retry_read_table;
int     retry_read_count;
int     retry_read_waited;  // reads that waited for the sequencer
int     retry_read_latency_least;
int     retry_read_latency_most;

always @(posedge clk) begin
  if (block_reset) begin
    retry_read_open = 0;
  end else begin
    if (axil_rvalid && axil_rready && retry_read_open) begin
      if (retry_read_table) begin
        int latency;
        latency = int'(cycle - retry_read_ar_cycle);
        if (retry_read_count == 0 || latency < retry_read_latency_least)
          retry_read_latency_least = latency;
        if (retry_read_count == 0 || latency > retry_read_latency_most)
          retry_read_latency_most = latency;
        if (latency > RETRY_READ_LATENCY) retry_read_waited++;
        retry_read_count++;
      end
      retry_read_open = 0;
    end
    if (axil_arvalid && axil_arready) begin
      retry_read_ar_cycle = cycle;
      retry_read_open = 1;
      retry_read_table = axil_araddr >= `PLS_REG_RETRY_BASE &&
          axil_araddr < `PLS_REG_RETRY_BASE + 12'h400;
    end
  end
end

task automatic test_retry_read_wait();
  int tag;
  bit idle;
  bit [31:0] value;
  tr_min = 10;
  tr_max = 20;
  gap_max = 0;
  rd_ready_pct = 100;
  job_valid_pct = 100;
  retry_read_count = 0;
  retry_read_waited = 0;
  for (int round = 0; round < RETRY_READ_ROUNDS; round++) begin
    for (int index = 0; index < `PLS_TAGS; index++) submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, tag);
    repeat (100) begin
      int entry;
      entry = $urandom_range(4 * 32 * 2 - 1, 0);
      axil_read(`PLS_AXIL_ADDR_W'(`PLS_REG_RETRY_BASE + 4 * entry), value);
      if (value != 0) error($sformatf("RETRY_ENTRY word %0d reads 0x%08h, never written", entry, value));
    end
    wait_idle(200000, idle);
  end
  $display("INFO %0d retry-table reads, RVALID %0d to %0d cycles after the AR handshake, %0d waited for the sequencer",
           retry_read_count, retry_read_latency_least, retry_read_latency_most, retry_read_waited);
  $display("METRIC retry_read_latency_max %0d", retry_read_latency_most);
  if (retry_read_latency_least < RETRY_READ_LATENCY)
    error($sformatf("a retry-table read answered %0d cycles after its AR handshake, specified %0d",
                    retry_read_latency_least, RETRY_READ_LATENCY));
  if (retry_read_latency_most > RETRY_READ_LATENCY + RETRY_READ_WAIT_BOUND)
    error($sformatf("a retry-table read answered %0d cycles after its AR handshake, bound %0d",
                    retry_read_latency_most, RETRY_READ_LATENCY + RETRY_READ_WAIT_BOUND));
  if (retry_read_waited < RETRY_READ_MEETINGS_NEEDED)
    error($sformatf("only %0d retry-table reads waited for the sequencer, %0d needed",
                    retry_read_waited, RETRY_READ_MEETINGS_NEEDED));
endtask
