// EVENT BURSTS
localparam int BURST_LATENCY_LIMIT = 24;
localparam int BURST_CLEAN_TAG = 63;
localparam int BURST_LOST_DEFAULT = 40;
localparam int BURST_ERROR_BASE = 18;  // READ_ERROR bound, plus 2 per other READ_ERROR ending
localparam int BURST_ERROR_MOST = 144;
localparam int BURST_LIMIT_LEAD = 4;  // READ_TIMEOUT write handshaken at least this far ahead
localparam int BURST_PLAN_LEAD = 16;  // cycles from a presented request to its handshake
localparam int BURST_READ_SPACING = 32;
localparam int BURST_HOLD = 10000000;  // a held packet's delay, replaced by the test
localparam real BURST_NOISE = 0.05;  // raw BER of a page that never converges

// PORT MONITOR
bit     burst_watch;
int     burst_tag;  // the error-free codeword's tag
int     burst_limit[int];  // tag -> READ_TIMEOUT that its request takes
int     burst_count[int];  // tag -> counted cycles since the request handshake
longint burst_reached[int];  // tag -> cycle in which the count reached READ_TIMEOUT
longint burst_tlast;  // TLAST handshake of the error-free packet
longint burst_first_out;  // first data-out beat of the error-free packet
int     burst_completions[int];  // completion handshakes by tag
longint burst_cpl_cycle[int];
int     burst_cpl_status[int];

// The timer counts cycles with the sense port ready or idle, from the request handshake on.
always @(posedge clk) begin
  if (!block_reset && burst_watch) begin
    bit counted;
    counted = sense_tready || !sense_tvalid;
    foreach (burst_count[tag]) begin
      if (!burst_reached.exists(tag)) begin
        if (counted) burst_count[tag]++;
        if (burst_count[tag] == burst_limit[tag]) burst_reached[tag] = cycle;
      end
    end
    if (rd_valid && rd_ready && burst_limit.exists(int'(rd_id[`PLS_TAG_W-1:0]))) begin
      int tag;
      tag = int'(rd_id[`PLS_TAG_W-1:0]);
      burst_count[tag] = counted ? 1 : 0;
      if (burst_count[tag] == burst_limit[tag]) burst_reached[tag] = cycle;
    end
    if (sense_tvalid && sense_tready && sense_tlast &&
        int'(sense_tuser[`PLS_TAG_W-1:0]) == burst_tag)
      burst_tlast = cycle;
    if (data_tvalid && data_tready && int'(data_tid) == burst_tag && burst_first_out < 0)
      burst_first_out = cycle;
    if (cpl_valid && cpl_ready) begin
      int tag;
      tag = int'(cpl_tag);
      if (!burst_completions.exists(tag)) burst_completions[tag] = 0;
      burst_completions[tag]++;
      burst_cpl_cycle[tag] = cycle;
      burst_cpl_status[tag] = int'(cpl_status);
    end
  end
end

function automatic void burst_watch_start(input int tag);
  burst_tag = tag;
  burst_limit.delete();
  burst_count.delete();
  burst_reached.delete();
  burst_completions.delete();
  burst_cpl_cycle.delete();
  burst_cpl_status.delete();
  burst_tlast = -1;
  burst_first_out = -1;
  burst_watch = 1;
endfunction

// Data out and completions always ready, no gap between packets, and read requests taken only
// in the cycles that a test chooses.
task automatic burst_settings();
  data_ready_pct = 100;
  cpl_ready_pct = 100;
  data_hold = 0;
  gap_max = 0;
  job_valid_pct = 100;
  channel_in_order = 1;
  tr_min = 20;
  tr_max = 20;
  rd_ready_pct = 0;
  wait_cycles(2);
endtask

// The channel model has queued the packet of this read. It becomes due in cycle `due`, so that
// on an idle port its first beat is presented in cycle due + 1.
function automatic void burst_packet_due(input bit [`PLS_RID_W-1:0] rid, input longint due);
  int found;
  found = 0;
  foreach (u_channel.pending[index]) begin
    if (u_channel.pending[index].read.rid == rid) begin
      u_channel.pending[index].due = due;
      found++;
    end
  end
  if (found != 1) error($sformatf("read ID %0d has %0d held packets, expected 1", rid, found));
endfunction

// Read-request ready high in cycle `at` alone. The channel model drives it at the edge that
// opens the cycle, from rd_ready_pct as it stands there, so the setting changes at falling edges.
task automatic burst_ready_in(input longint at, output bit done);
  done = 0;
  @(posedge clk);
  if (cycle > at - 2) begin
    error($sformatf("read request planned for cycle %0d, too late at %0d", at, cycle));
    rd_ready_pct = 0;
    return;
  end
  while (cycle < at - 2) @(posedge clk);
  @(negedge clk);
  rd_ready_pct = 100;
  @(posedge clk);
  @(negedge clk);
  rd_ready_pct = 0;
  @(posedge clk);
  @(negedge clk);
  done = 1;
endtask

// Takes the request presented next in a cycle of the test's choosing. With a limit it first
// writes READ_TIMEOUT so that the read's count reaches it in cycle `reach`, with the write's
// later handshake at least BURST_LIMIT_LEAD cycles before the request's.
task automatic burst_take_request(input bit set_limit, input longint reach, output int tag,
                                  output bit [`PLS_RID_W-1:0] rid, output longint taken);
  longint at;
  longint written;
  int limit;
  bit done;
  int logged;
  tag = -1;
  taken = -1;
  for (int waited = 0; ; waited++) begin
    @(posedge clk);
    if (rd_valid) break;
    if (waited > 5000) begin
      error("no read request presented");
      return;
    end
  end
  tag = int'(rd_id[`PLS_TAG_W-1:0]);
  rid = rd_id;
  at = cycle + BURST_PLAN_LEAD;
  if (set_limit) begin
    limit = int'(reach - at + 1);
    set_read_timeout(limit);
    written = write_effect_cycle - 1;
    if (written > at - BURST_LIMIT_LEAD)
      error($sformatf("READ_TIMEOUT for tag %0d handshaken in cycle %0d, its request in %0d", tag,
                      written, at));
    burst_limit[tag] = limit;
  end
  logged = read_log.size();
  burst_ready_in(at, done);
  if (!done) return;
  if (read_log.size() != logged + 1 || read_log[logged].issued != at || read_log[logged].rid != rid)
    error($sformatf("request of tag %0d not taken alone in cycle %0d", tag, at));
  taken = at;
endtask

// READ TIMEOUTS TOGETHER
// Job 63 reads an error-free page and its packet is held. Jobs 0 to N - 1 (+burst, 40 by
// default) read pages whose packets never come, each with READ_TIMEOUT written before its
// request so that every count reaches it in one cycle D, and the held packet is sent so that its
// TLAST handshake comes in cycle D. The format comes from +fmt.
task automatic test_event_burst_timeout();
  int fmt;
  int cols;
  int lost;
  int tag;
  bit [`PLS_RID_W-1:0] clean_rid;
  bit [`PLS_RID_W-1:0] rid;
  longint taken;
  longint reach;
  longint last_taken;
  longint burst_cycle;
  int latency;
  int latest_wait;
  int latest_bound;
  int latest_tag;
  bit seen[int];
  bit idle;
  fmt = (format_mask != 0) ? 1 : 0;
  cols = fmt_cols(fmt);
  if (!$value$plusargs("burst=%d", lost)) lost = BURST_LOST_DEFAULT;
  if (lost < 1 || lost > BURST_CLEAN_TAG) begin
    error($sformatf("+burst=%0d, the test takes 1 to %0d reads", lost, BURST_CLEAN_TAG));
    return;
  end
  burst_settings();
  burst_watch_start(BURST_CLEAN_TAG);

  // the error-free read, taken with the READ_TIMEOUT that configure wrote
  void'(make_page_fmt(0, next_block, 1, 0, PAGE_CLEAN, 0.0, 0, 0, 0, fmt));
  tag_in_use[BURST_CLEAN_TAG] = 1;
  submit_on(BURST_CLEAN_TAG, 0, next_block, 1, 0, FAULT_SLOW, BURST_HOLD, 0);
  next_block++;
  burst_take_request(0, 0, tag, clean_rid, taken);
  if (tag != BURST_CLEAN_TAG) error($sformatf("request of tag %0d taken first, expected %0d", tag,
                                              BURST_CLEAN_TAG));

  // the cycle D, and the held packet's first beat cols - 1 cycles before it
  reach = cycle + lost * BURST_READ_SPACING + cols + 64;
  burst_packet_due(clean_rid, reach - cols);
  for (int index = 0; index < lost; index++) begin
    void'(make_page_fmt(1 + index % (`PLS_DIES - 1), next_block, 1, 0, PAGE_CLEAN, 0.0, 0, 0, 0,
                        fmt));
    tag_in_use[index] = 1;
    submit_on(index, 1 + index % (`PLS_DIES - 1), next_block, 1, 0, FAULT_LOST, 0, 0);
    next_block++;
  end
  last_taken = -1;
  for (int index = 0; index < lost; index++) begin
    burst_take_request(1, reach, tag, rid, taken);
    if (tag < 0 || tag >= lost || seen.exists(tag))
      error($sformatf("request of tag %0d taken among the lost reads", tag));
    seen[tag] = 1;
    last_taken = taken;
  end
  if (last_taken >= reach - cols + 1)
    error($sformatf("last lost read taken in cycle %0d, the held packet starts in %0d", last_taken,
                    reach - cols + 1));
  wait_idle(40000, idle);
  burst_watch = 0;

  // the burst landed: every count reached READ_TIMEOUT in the cycle of the TLAST handshake
  burst_cycle = burst_tlast;
  foreach (seen[lost_tag]) begin
    if (!burst_reached.exists(lost_tag))
      error($sformatf("tag %0d: its count never reached READ_TIMEOUT %0d", lost_tag,
                      burst_limit[lost_tag]));
    else if (burst_reached[lost_tag] != burst_cycle)
      error($sformatf("tag %0d reached READ_TIMEOUT in cycle %0d, the TLAST handshake came in %0d",
                      lost_tag, burst_reached[lost_tag], burst_cycle));
  end
  $display("INFO %0d reads reached READ_TIMEOUT in cycle %0d, planned %0d; %s TLAST handshake of tag %0d in cycle %0d",
           lost, burst_cycle, reach, fmt_name(fmt), BURST_CLEAN_TAG, burst_tlast);

  // the error-free codeword
  latency = (burst_first_out >= 0 && burst_tlast >= 0) ? int'(burst_first_out - burst_tlast) : -1;
  $display("METRIC event_burst_timeout_latency_cycles %0d", latency);
  if (latency < 0) error($sformatf("tag %0d: no TLAST handshake or no data-out beat", BURST_CLEAN_TAG));
  else if (latency > BURST_LATENCY_LIMIT)
    error($sformatf("tag %0d: first data-out beat %0d cycles after its TLAST handshake, limit %0d",
                    BURST_CLEAN_TAG, latency, BURST_LATENCY_LIMIT));
  if (!burst_completions.exists(BURST_CLEAN_TAG) || burst_completions[BURST_CLEAN_TAG] != 1 ||
      burst_cpl_status[BURST_CLEAN_TAG] != PLS_STATUS_OK)
    error($sformatf("tag %0d: not one OK completion", BURST_CLEAN_TAG));

  // each timed-out job once, READ_ERROR, 18 cycles plus 2 per other READ_ERROR ending before it
  latest_wait = -1;
  latest_bound = 0;
  latest_tag = -1;
  foreach (seen[lost_tag]) begin
    int others;
    int bound;
    int waited;
    if (!burst_completions.exists(lost_tag) || burst_completions[lost_tag] != 1) begin
      error($sformatf("tag %0d: %0d completions", lost_tag,
                      burst_completions.exists(lost_tag) ? burst_completions[lost_tag] : 0));
      continue;
    end
    if (burst_cpl_status[lost_tag] != PLS_STATUS_READ_ERROR)
      error($sformatf("tag %0d completed %s, expected READ_ERROR", lost_tag,
                      status_name(burst_cpl_status[lost_tag])));
    others = 0;
    foreach (seen[other])
      if (other != lost_tag && burst_cpl_cycle.exists(other) &&
          burst_cpl_status[other] == PLS_STATUS_READ_ERROR &&
          burst_cpl_cycle[other] >= burst_cycle && burst_cpl_cycle[other] < burst_cpl_cycle[lost_tag])
        others++;
    bound = BURST_ERROR_BASE + 2 * others;
    if (bound > BURST_ERROR_MOST) bound = BURST_ERROR_MOST;
    waited = int'(burst_cpl_cycle[lost_tag] - burst_cycle);
    if (waited > bound)
      error($sformatf("tag %0d completed %0d cycles after its count reached READ_TIMEOUT, bound %0d with %0d others first",
                      lost_tag, waited, bound, others));
    if (waited > latest_wait) begin
      latest_wait = waited;
      latest_bound = bound;
      latest_tag = lost_tag;
    end
  end
  $display("INFO latest READ_ERROR completion: tag %0d, %0d cycles after the count, bound %0d",
           latest_tag, latest_wait, latest_bound);
  $display("METRIC event_burst_timeout_read_error_cycles %0d", latest_wait);
  $display("METRIC event_burst_timeout_read_error_bound %0d", latest_bound);
endtask

// DECODES ENDING TOGETHER
// Four decodes of pages that never converge run to MAX_ITER, which is sampled when each decode
// is dispatched, with the stall rule off and the tier off, so each takes a fixed time per
// iteration. Their packets come one iteration apart, the first at MAX_ITER 5 and each later one
// at one iteration fewer, so that all four end together. An error-free packet ends near that
// cycle, right behind another error-free packet and while eight descriptors arrive. Its TLAST
// handshake must meet every offset from -BURST_DECODE_EARLY to +BURST_DECODE_LATE cycles of the
// first of the four completions, and every round's latency is checked. The offset is measured
// at the ports, and a round that misses its offset is run again with the plan corrected.
localparam int BURST_DECODES = 4;
localparam int BURST_DECODE_EARLY = 28;
localparam int BURST_DECODE_LATE = 4;
localparam int BURST_DECODE_SPREAD = 8;  // cycles from the first of the four completions to the last
localparam int BURST_DECODE_TRIES = 6;  // rounds that aim at one offset
localparam int BURST_AHEAD_TAG = 62;  // error-free codeword whose packet ends right before
localparam int BURST_AHEAD_GAP = 4;
localparam int BURST_NEW_JOBS = 8;  // descriptors offered from two cycles before the TLAST handshake

task automatic burst_write_decode(input int max_iter);
  axil_write(`PLS_REG_DECODE, (max_iter << PLS_DECODE_MAX_ITER_SHIFT) |
                                  (0 << PLS_DECODE_STALL_ITERS_SHIFT) |
                                  (cfg_offset << PLS_DECODE_OFFSET_SHIFT));
endtask

// A job on a new page that the model decodes to MAX_ITER and fails, and its held packet
task automatic burst_noisy_job(input int tag, input int fmt, input bit hold);
  int die;
  die = 1 + tag;
  void'(make_page_fmt(die, next_block, 2, 0, PAGE_BER, BURST_NOISE, 0, 0, 0, fmt));
  tag_in_use[tag] = 1;
  submit_on(tag, die, next_block, 2, 0, hold ? FAULT_SLOW : FAULT_NONE, BURST_HOLD, 0);
  next_block++;
  if (job_queue[job_queue.size() - 1].expected.status != PLS_STATUS_UNCORRECTABLE)
    error($sformatf("tag %0d: the model gives %s, the case needs a decode that fails", tag,
                    status_name(job_queue[job_queue.size() - 1].expected.status)));
endtask

// Cycles from a lone decode's TLAST handshake to its completion at the given MAX_ITER
task automatic burst_lone_decode(input int fmt, input int max_iter, output longint took);
  bit idle;
  burst_write_decode(max_iter);
  burst_noisy_job(0, fmt, 0);
  wait_idle(40000, idle);
  took = last_cpl_cycle[0] - last_in_cycle[0];
  $display("INFO lone decode at MAX_ITER %0d: completion %0d cycles after its TLAST handshake",
           max_iter, took);
endtask

// One round whose error-free TLAST handshake is planned `planned` cycles from the first of the
// four completions, with `lone` the cycles of a two-iteration decode. Returns the offset
// measured at the ports and the latency.
task automatic burst_decode_round(input int fmt, input longint step, input longint lone,
                                  input int planned, output int measured, output int latency);
  bit [`PLS_RID_W-1:0] rids[BURST_DECODES + 2];
  longint base;
  longint clean_end;
  longint first_cpl;
  longint last_cpl;
  bit idle;
  int logged;
  int cols;
  cols = fmt_cols(fmt);
  measured = 0;
  burst_watch_start(BURST_CLEAN_TAG);
  burst_write_decode(BURST_DECODES + 1);
  logged = read_log.size();
  for (int index = 0; index < BURST_DECODES; index++) burst_noisy_job(index, fmt, 1);
  for (int index = 0; index < 2; index++) begin
    void'(make_page_fmt(index, next_block, 3, 0, PAGE_CLEAN, 0.0, 0, 0, 0, fmt));
    tag_in_use[BURST_AHEAD_TAG + index] = 1;
    submit_on(BURST_AHEAD_TAG + index, index, next_block, 3, 0, FAULT_SLOW, BURST_HOLD, 0);
    next_block++;
  end
  for (int waited = 0; waited < 5000 && read_log.size() < logged + BURST_DECODES + 2; waited++)
    @(posedge clk);
  wait_cycles(1);
  if (read_log.size() != logged + BURST_DECODES + 2)
    error($sformatf("%0d of %0d read requests taken", read_log.size() - logged, BURST_DECODES + 2));
  for (int index = logged; index < read_log.size(); index++) begin
    int tag;
    tag = int'(read_log[index].rid[`PLS_TAG_W-1:0]);
    rids[(tag >= BURST_AHEAD_TAG) ? BURST_DECODES + tag - BURST_AHEAD_TAG : tag] = read_log[index].rid;
  end

  // decode k ends its packet k iterations after decode 0 and runs k iterations fewer, the last
  // one two iterations, so that two packets fit between its packet and the completions
  base = cycle + cols + 64;
  for (int index = 0; index < BURST_DECODES; index++)
    burst_packet_due(rids[index], base + index * step - cols);
  clean_end = base + (BURST_DECODES - 1) * step + lone + planned;
  burst_packet_due(rids[BURST_DECODES], clean_end - 2 * cols - BURST_AHEAD_GAP);
  burst_packet_due(rids[BURST_DECODES + 1], clean_end - cols);
  for (int index = 1; index < BURST_DECODES; index++) begin
    while (cycle < base + (index - 1) * step + step / 2) @(posedge clk);
    burst_write_decode(BURST_DECODES + 1 - index);
  end

  // descriptors offered around the TLAST handshake, their packets sent after the measurement
  while (cycle < clean_end - 2) @(posedge clk);
  for (int index = 0; index < BURST_NEW_JOBS; index++) begin
    void'(make_page_fmt(8 + index, next_block, 4, 0, PAGE_CLEAN, 0.0, 0, 0, 0, fmt));
    tag_in_use[BURST_DECODES + index] = 1;
    submit_on(BURST_DECODES + index, 8 + index, next_block, 4, 0, FAULT_SLOW, BURST_HOLD, 0);
    next_block++;
  end
  for (int waited = 0; waited < 20000 && (burst_first_out < 0 ||
       read_log.size() < logged + BURST_DECODES + 2 + BURST_NEW_JOBS); waited++)
    @(posedge clk);
  for (int index = logged + BURST_DECODES + 2; index < read_log.size(); index++)
    u_channel.bring_forward(read_log[index].rid);
  wait_idle(40000, idle);
  burst_watch = 0;

  first_cpl = -1;
  last_cpl = -1;
  for (int index = 0; index < BURST_DECODES; index++) begin
    if (!burst_cpl_cycle.exists(index) || burst_cpl_status[index] != PLS_STATUS_UNCORRECTABLE) begin
      error($sformatf("tag %0d did not complete UNCORRECTABLE", index));
      continue;
    end
    if (first_cpl < 0 || burst_cpl_cycle[index] < first_cpl) first_cpl = burst_cpl_cycle[index];
    if (burst_cpl_cycle[index] > last_cpl) last_cpl = burst_cpl_cycle[index];
  end
  if (last_cpl - first_cpl > BURST_DECODE_SPREAD)
    error($sformatf("the four decodes completed from cycle %0d to %0d, not together", first_cpl,
                    last_cpl));
  measured = int'(burst_tlast - first_cpl);
  latency = (burst_first_out >= 0 && burst_tlast >= 0) ? int'(burst_first_out - burst_tlast) : -1;
  $display("INFO planned %0d: TLAST handshake %0d cycles from the first decode completion, completions over %0d cycles, latency %0d",
           planned, measured, last_cpl - first_cpl, latency);
  if (latency < 0) error("no TLAST handshake or no data-out beat");
  else if (latency > BURST_LATENCY_LIMIT)
    error($sformatf("TLAST handshake %0d cycles from the first decode completion: first data-out beat %0d cycles after it, limit %0d",
                    measured, latency, BURST_LATENCY_LIMIT));
endtask

task automatic test_event_burst_decode();
  int fmt;
  int cols;
  longint lone[2];
  longint step;
  int worst;
  int worst_offset;
  int rounds;
  int correction;
  int reached[int];  // measured offset -> latency
  string missed;
  string skipped;
  fmt = (format_mask != 0) ? 1 : 0;
  cols = fmt_cols(fmt);
  burst_settings();
  rd_ready_pct = 100;
  set_bf_config(0, cfg_bf_weight_limit, cfg_bf_max_iter);
  // the model runs every noisy decode to five iterations, and the block to two to five
  cfg_max_iter = BURST_DECODES + 1;
  cfg_stall_iters = 0;
  mirror_config();

  burst_lone_decode(fmt, 1, lone[0]);
  burst_lone_decode(fmt, 2, lone[1]);
  step = lone[1] - lone[0];
  if (step < cols + 8) begin
    error($sformatf("an iteration takes %0d cycles, too few to space %0d-beat packets", step, cols));
    return;
  end

  worst = -1;
  worst_offset = 0;
  rounds = 0;
  correction = 0;
  for (int target = -BURST_DECODE_EARLY; target <= BURST_DECODE_LATE; target++) begin
    int planned;
    bit tried[int];
    planned = target + correction;
    for (int attempt = 0; attempt < BURST_DECODE_TRIES && !reached.exists(target); attempt++) begin
      int measured;
      int latency;
      // the lookup of a first beat moves the TLAST handshake by a cycle or two, so a plan that
      // was tried already is moved to the nearest one that was not
      for (int step_aside = 1; tried.exists(planned); step_aside++)
        planned += (step_aside % 2 != 0) ? step_aside : -step_aside;
      tried[planned] = 1;
      burst_decode_round(fmt, step, lone[1], planned, measured, latency);
      rounds++;
      if (!reached.exists(measured) || latency > reached[measured]) reached[measured] = latency;
      if (latency > worst) begin
        worst = latency;
        worst_offset = measured;
      end
      planned += target - measured;
      correction = planned - target;
    end
  end
  // The TLAST handshake can jump over a cycle, because the first beat's lookup waits a cycle
  // longer there. A lone offset so skipped is logged, and a wider gap fails.
  missed = "";
  skipped = "";
  for (int target = -BURST_DECODE_EARLY; target <= BURST_DECODE_LATE; target++) begin
    if (reached.exists(target)) continue;
    if (reached.exists(target - 1) && reached.exists(target + 1))
      skipped = {skipped, $sformatf(" %0d", target)};
    else missed = {missed, $sformatf(" %0d", target)};
  end
  if (skipped != "")
    $display("INFO offsets skipped by the TLAST handshake in %0d tries each, both neighbours reached:%s",
             BURST_DECODE_TRIES, skipped);
  if (missed != "") error($sformatf("offsets from the first decode completion not reached:%s", missed));
  $display("INFO %0d rounds, an iteration of %0d cycles, longest latency %0d with the TLAST handshake %0d cycles from the first decode completion",
           rounds, step, worst, worst_offset);
  $display("METRIC event_burst_decode_latency_cycles %0d", worst);
endtask
