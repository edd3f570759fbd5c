// BIT-FLIPPING TIER
// Every job's engine results and verdicts are compared with the model by the scoreboard. The
// tests below aim at one case each and fail when the monitors did not count it.

// Model figures of the jobs queued by a test
int model_bf_decodes;
int model_bf_fallbacks;
int model_bf_check_fails;

function automatic void count_model_trail(input expect_t want);
  for (int index = 0; index < want.bf_trail.len(); index++) begin
    if (want.bf_trail[index] == "c" || want.bf_trail[index] == "n") model_bf_decodes++;
    if (want.bf_trail[index] == "n" || want.bf_trail[index] == "f") model_bf_fallbacks++;
    if (want.bf_trail[index] == "f") model_bf_check_fails++;
  end
endfunction

function automatic void count_queued_trails();
  model_bf_decodes = 0;
  model_bf_fallbacks = 0;
  model_bf_check_fails = 0;
  foreach (job_queue[index]) count_model_trail(job_queue[index].expected);
  foreach (expected[tag]) count_model_trail(expected[tag]);
endfunction

function automatic void report_bf(input string what);
  $display("INFO %s: %0d engine requests, %0d results (%0d converged), %0d fallbacks", what,
           bf_requests_seen, bf_results_seen, bf_converged_seen, bf_fallbacks_seen);
  $display("INFO %s: %0d failed release checks, %0d jobs' engine results checked", what,
           bf_check_fails_seen, bf_trail_checked);
  if (bf_offset_count > 0)
    $display("INFO %s: engine request to result is the model's cycles plus %0d to %0d, %0d decodes",
             what, bf_offset_least, bf_offset_most, bf_offset_count);
endfunction

// A fresh page whose hard read, decoded alone by the model's engine, ends as asked. The
// engine runs on the read with `max_iter` and the thresholds in force.
function automatic int find_bf_page(input int die, input int block, input int flips,
                                    input int want_iterations, input bit want_converged,
                                    input int max_iter);
  for (int attempt = 0; attempt < 400; attempt++) begin
    int handle;
    int out;
    int iterations;
    int converged;
    int cycles;
    handle = make_page(die, block, 0, 0, PAGE_FLIPS, 0.0, flips, 0, `PLS_COLS - 1);
    out = pls_cw_alloc();
    void'(pls_bf_decode(handle, out, max_iter, cfg_bf_threshold[0], cfg_bf_threshold[1],
                        cfg_bf_threshold[2], iterations, converged, cycles));
    if (converged != 0 && pls_cw_crc_pass(out) == 0) converged = 0;
    pls_cw_free(out);
    if (iterations == want_iterations && (converged != 0) == want_converged &&
        pls_cw_syndrome_weight(handle) <= cfg_bf_weight_limit)
      return handle;
  end
  return -1;
endfunction

// BIT-EXACT
// Hard reads at one raw BER, every bit, iteration count and fallback against the model.
task automatic test_bf_decode();
  int tag;
  bit idle;
  for (int index = 0; index < job_count; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  count_queued_trails();
  $display("INFO model: %0d BF decodes, %0d fallbacks of %0d codewords", model_bf_decodes,
           model_bf_fallbacks, job_count);
  wait_idle(job_count * 20000, idle);
  report_bf("bit-exact");
  check_bf_counters("bit-exact", 0);
  if (bf_converged_seen == 0) error("no codeword was decoded by a BF engine");
  if ($test$plusargs("need_fallback") && bf_fallbacks_seen == 0)
    error("no BF decode fell back to a core, so the fallback case was not reached");
  if (bf_offset_count > 0 && bf_offset_least != bf_offset_most)
    error($sformatf("engine time is the model's plus %0d to %0d cycles, not a fixed figure",
                    bf_offset_least, bf_offset_most));
endtask

// THROUGHPUT
// Hard reads with data out always ready, from the first sense beat to the last data beat,
// as top_throughput measures it.
task automatic bf_throughput_run(input int count, input real noise, output real gbps);
  int tag;
  bit idle;
  real seconds;
  tr_min = 20;
  tr_max = 60;
  gap_max = 0;
  rd_ready_pct = 100;
  job_valid_pct = 100;
  data_ready_pct = 100;
  first_in_cycle = -1;
  packets_out = 0;
  for (int index = 0; index < count; index++) submit_new(PAGE_BER, noise, 0, 0, 0, FAULT_NONE, tag);
  wait_idle(count * 5000, idle);
  seconds = real'(last_out_cycle - first_in_cycle) / 450.0e6;
  gbps = real'(packets_out) * 4096.0 / seconds / 1.0e9;
  $display("INFO %0d codewords out in %0d cycles at raw BER %g with BF_ENABLE %0b: %0.3f GB/s",
           packets_out, last_out_cycle - first_in_cycle, noise, cfg_bf_enable, gbps);
endtask

// 256 codewords at raw BER 1e-3 with the tier on: at least 11 GB/s, and a mean engine time of
// at most 300 cycles, counted both as busy cycles and from request to result.
task automatic test_bf_throughput();
  real gbps;
  real busy_mean;
  real request_mean;
  bf_throughput_run(job_count, ber, gbps);
  report_bf("throughput");
  busy_mean = bf_results_seen > 0 ? real'(bf_busy_cycles) / real'(bf_results_seen) : 1.0e9;
  request_mean = bf_results_seen > 0 ? real'(bf_request_to_result) / real'(bf_results_seen) : 1.0e9;
  $display("METRIC bf_throughput_gbps %0.3f", gbps);
  $display("METRIC bf_engine_busy_cycles_mean %0.1f", busy_mean);
  $display("METRIC bf_engine_request_to_result_mean %0.1f", request_mean);
  $display("METRIC bf_engine_no_buffer_waiting_cycles %0d", bf_no_buffer_waiting_cycles);
  $display("INFO %0d cycles with a request waiting for an engine, %0d of them with an engine out of buffers",
           bf_waiting_cycles, bf_no_buffer_waiting_cycles);
  if (bf_results_seen < job_count / 2)
    error($sformatf("only %0d of %0d codewords went to a BF engine", bf_results_seen, job_count));
  if (gbps < 11.0) error($sformatf("throughput %0.3f GB/s with BF on, target 11", gbps));
  if (busy_mean > 300.0 || request_mean > 300.0)
    error($sformatf("mean engine time %0.1f cycles busy, %0.1f request to result, target 300",
                    busy_mean, request_mean));
  check_bf_counters("throughput", 0);
endtask

// At raw BER 4e-3 the tier must keep at least 95% of the throughput without it. The same
// codewords run twice, first with BF_ENABLE 0, after the model is started again from the seed.
task automatic test_bf_throughput_ratio();
  real off_gbps;
  real on_gbps;
  set_bf_config(0, cfg_bf_weight_limit, cfg_bf_max_iter);
  if (pls_model_init(Z, seed) != 0) error("model init failed");
  mirror_config();
  bf_throughput_run(job_count, ber, off_gbps);
  if (bf_requests_seen != 0) error("a BF engine decoded with BF_ENABLE 0");
  set_bf_config(1, cfg_bf_weight_limit, cfg_bf_max_iter);
  if (pls_model_init(Z, seed) != 0) error("model init failed");
  mirror_config();
  bf_throughput_run(job_count, ber, on_gbps);
  report_bf("throughput at 4e-3");
  $display("METRIC bf_throughput_off_gbps %0.3f", off_gbps);
  $display("METRIC bf_throughput_on_gbps %0.3f", on_gbps);
  $display("METRIC bf_throughput_ratio %0.4f", on_gbps / off_gbps);
  if (bf_requests_seen == 0) error("no codeword went to a BF engine at this raw BER");
  if (on_gbps < 0.95 * off_gbps)
    error($sformatf("throughput with BF on %0.3f GB/s, below 95%% of %0.3f with BF off", on_gbps,
                    off_gbps));
  check_bf_counters("throughput at 4e-3", 0);
endtask

// RESULT BUFFERS FULL
// Data out held not ready while decodable pages keep coming: every engine ends up holding its
// three result buffers while an eligible request waits, and every engine is seen busy at once.
// The hold is then released and every job completes as the model says.
task automatic test_bf_buffers_full();
  int tag;
  bit idle;
  longint waited;
  tr_min = 10;
  tr_max = 40;
  gap_max = 0;
  rd_ready_pct = 100;
  job_valid_pct = 100;
  data_hold = 1;
  for (int index = 0; index < job_count; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  waited = 0;
  while (waited < 300000 && bf_all_full_waiting_cycles < 200) begin
    @(posedge clk);
    waited++;
  end
  $display("INFO data out held %0d cycles: %0d with every engine out of buffers and a request waiting, %0d with every engine busy",
           waited, bf_all_full_waiting_cycles, bf_all_busy_cycles);
  data_hold = 0;
  wait_idle(job_count * 20000, idle);
  report_bf("buffers full");
  $display("METRIC bf_all_full_waiting_cycles %0d", bf_all_full_waiting_cycles);
  if (bf_all_full_waiting_cycles == 0)
    error("no engine held all its result buffers while a request waited");
  if (bf_all_busy_cycles == 0) error("the BF engines were never busy at once");
  check_bf_counters("buffers full", 0);
endtask

// RELEASE CHECK FAILURE
// A page whose stored codeword has a wrong CRC, read with a few bit errors, so that BF converges
// on it and the release check fails. The request must fall back to a core with no read in
// between, nothing may be released, and STICKY[die] must keep its value. The core converges on
// the same codeword, so the step still fails. Every read of the job is followed by exactly one
// BF result, one failed verdict and then a core decode before the next read or the completion.
int     check_watch_tag;
longint check_reads_at[$];
longint check_verdicts_at[$];
longint check_cores_at[$];
bit [NUM_CORES-1:0] check_cores_before;

always @(posedge clk) begin
  if (!block_reset && check_watch_tag >= 0) begin
    if (rd_valid && rd_ready && int'(rd_id[`PLS_TAG_W-1:0]) == check_watch_tag)
      check_reads_at.push_back(cycle);
`ifndef PLS_GATE_LEVEL
    if (verdict_valid && int'(verdict_tag) == check_watch_tag && !verdict_pass)
      check_verdicts_at.push_back(cycle);
    if (|(core_busy & ~check_cores_before)) check_cores_at.push_back(cycle);
    check_cores_before = core_busy;
`endif
  end
end

function automatic int bad_crc_page(input int die, input int block, input int page);
  for (int attempt = 0; attempt < 50; attempt++) begin
    int handle;
    expect_t probe;
    handle = make_page(die, block, page, 0, PAGE_NO_CRC, 0.0, 0, 0, 0);
    if (pls_cw_crc_pass(handle) != 0) continue;
    void'(pls_cw_flip_n(handle, $urandom_range(12, 2), 0, `PLS_COLS - 1));
    if (use_nand) void'(pls_nand_program(die, block, page, 0, handle));
    probe = expect_hard_step(handle, die);
    if (probe.owned && probe.data_handle >= 0) pls_cw_free(probe.data_handle);
    if (probe.bf_trail.len() > 2 && probe.bf_trail[probe.bf_trail.len()-2] == "f" &&
        probe.status == PLS_STATUS_UNCORRECTABLE)
      return handle;
  end
  return -1;
endfunction

task automatic check_fail_order(input int tag, input int reads, input string what);
  if (check_reads_at.size() != reads || check_verdicts_at.size() != reads) begin
    error($sformatf("%s: %0d reads and %0d failed verdicts for tag %0d, %0d of each expected",
                    what, check_reads_at.size(), check_verdicts_at.size(), tag, reads));
    return;
  end
  for (int index = 0; index < reads; index++) begin
    longint next_read;
    bit core_seen;
    next_read = (index + 1 < reads) ? check_reads_at[index+1] : last_cpl_cycle[tag];
    if (check_verdicts_at[index] < check_reads_at[index] || check_verdicts_at[index] > next_read)
      error($sformatf("%s: failed verdict %0d at cycle %0d is not between read %0d and the next event",
                      what, index, check_verdicts_at[index], index));
    core_seen = 0;
    foreach (check_cores_at[k])
      if (check_cores_at[k] > check_verdicts_at[index] && check_cores_at[k] < next_read) core_seen = 1;
    if (!core_seen)
      error($sformatf("%s: no core started between failed verdict %0d (cycle %0d) and cycle %0d",
                      what, index, check_verdicts_at[index], next_read));
  end
endtask

task automatic test_bf_check_fail();
  bit idle;
  bit [31:0] value;
  int handle;
  int tag;
  int die;
  int fails_before;
  expect_t want;
  check_watch_tag = -1;

  // one read: RETRY_LIMIT 0, STICKY[die] preset to an entry other than 0
  for (int round = 0; round < 3; round++) begin
    die = 20 + round;
    handle = bad_crc_page(die, 2300 + round, 7);
    if (handle < 0) begin
      error("no page found whose BF result fails the release check");
      return;
    end
    set_sticky(die, 5 + round);
    tag = 40 + round;
    check_reads_at.delete();
    check_verdicts_at.delete();
    check_cores_at.delete();
    check_cores_before = '1;
    check_watch_tag = tag;
    fails_before = bf_check_fails_seen;
    tag_in_use[tag] = 1;
    submit_on(tag, die, 2300 + round, 7, 0, FAULT_NONE, 0, 0);
    wait_idle(100000, idle);
    check_watch_tag = -1;
    if (bf_check_fails_seen != fails_before + 1)
      error($sformatf("round %0d: %0d failed release checks of BF results seen, 1 expected", round,
                      bf_check_fails_seen - fails_before));
    check_fail_order(tag, 1, "one read");
    if (last_status[tag] != PLS_STATUS_UNCORRECTABLE)
      error($sformatf("round %0d: the job ended %s", round, status_name(last_status[tag])));
    axil_read(`PLS_AXIL_ADDR_W'(`PLS_REG_STICKY_BASE + 4 * die), value);
    if (value != 32'(5 + round))
      error($sformatf("round %0d: STICKY[%0d] reads %0d after the failed check, written %0d",
                      round, die, value, 5 + round));
  end

  // a retry walk of three reads on the same kind of page, every read checked in order
  use_nand = 1;
  set_retry_limit(2);
  for (int round = 0; round < 2; round++) begin
    die = 24 + round;
    handle = -1;
    void'(pls_nand_set_noise(die, 2400 + round, 0));
    handle = bad_crc_page(die, 2400 + round, 9);
    if (handle < 0) begin
      error("no page found whose BF result fails the release check");
      break;
    end
    set_sticky(die, 3);
    wait_free_tag(tag);
    check_reads_at.delete();
    check_verdicts_at.delete();
    check_cores_at.delete();
    check_cores_before = '1;
    check_watch_tag = tag;
    submit_ladder(tag, die, 2400 + round, 9, 0, 0, -1, want);
    $display("INFO retry walk over a page with a bad CRC: model engine results \"%s\"", want.bf_trail);
    need_model(want, PLS_STATUS_UNCORRECTABLE, PLS_STEP_RETRY, "walk over a page with a bad CRC");
    wait_idle(200000, idle);
    check_watch_tag = -1;
    check_fail_order(tag, 3, "retry walk");
    axil_read(`PLS_AXIL_ADDR_W'(`PLS_REG_STICKY_BASE + 4 * die), value);
    if (value != 32'd3)
      error($sformatf("retry walk: STICKY[%0d] reads %0d, written 3", die, value));
  end
  use_nand = 0;
  set_retry_limit(0);
  report_bf("release check failure");
  $display("METRIC bf_check_fails %0d", bf_check_fails_seen);
  if (bf_check_fails_seen < 9) error($sformatf("%0d failed release checks of BF results, 9 expected", bf_check_fails_seen));
  check_bf_counters("release check failure", 0);
endtask

// SETTINGS WRITTEN IN FLIGHT
// MAX_ITER, BF_ENABLE, BF_WEIGHT_LIMIT and BF_MAX_ITER are written at random times while BF
// decodes and fallbacks are in flight. Every request's expected result is taken from the model
// with the settings it had when the dispatcher took it, as the writes reached the register file.
int     race_writes;
int     race_writes_bf_busy;  // taking effect while an engine decodes
int     race_writes_fallback;  // taking effect while a fallback is queued or on a core
bit     race_running;

function automatic bit fallback_in_flight();
  foreach (bf_trail_seen[tag])
    if (expected.exists(tag) && (bf_trail_seen[tag].len() > 0) &&
        (bf_trail_seen[tag][bf_trail_seen[tag].len()-2] == "f" ||
         bf_trail_seen[tag][0] == "n"))
      return 1;
  return 0;
endfunction

task automatic race_writer();
  int max_iter_choices[4] = '{1, 3, 8, 20};
  int bf_iter_choices[5] = '{0, 1, 2, 4, 8};
  // the reset rows, all 3 and all 4
  int threshold_choices[3] = '{0, 32'h6DB6DB, 32'h924924};
  while (race_running) begin
    int pick;
    wait_cycles($urandom_range(300, 20));
    if (!race_running) break;
    pick = $urandom_range(9, 0);
    if (pick < 3) begin
      axil_write(`PLS_REG_DECODE, (max_iter_choices[$urandom_range(3, 0)] << PLS_DECODE_MAX_ITER_SHIFT) |
                                      ($urandom_range(4, 0) << PLS_DECODE_STALL_ITERS_SHIFT) |
                                      ($urandom_range(2, 1) << PLS_DECODE_OFFSET_SHIFT));
    end else if (pick < 8) begin
      int enable;
      int limit;
      enable = ($urandom_range(9, 0) < 8) ? 1 : 0;
      limit = $urandom_range(2 * z + z / 2, z / 2);
      axil_write(`PLS_REG_BF_CONFIG, enable | (bf_iter_choices[$urandom_range(4, 0)] << PLS_BF_CONFIG_MAX_ITER_SHIFT) |
                                         (limit << PLS_BF_CONFIG_WEIGHT_LIMIT_SHIFT));
    end else if (pick == 8) begin
      int row;
      int value;
      row = $urandom_range(2, 0);
      value = threshold_choices[$urandom_range(2, 0)];
      if (value == 0) value = pls_bf_default(PLS_BF_CFG_THRESHOLD_W4 + row);
      axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_BF_THRESHOLD_W4 + 4 * row), value);
    end else begin
      // a hard bin of LLR table 0 one step from its reset value
      int bin;
      int value;
      bin = $urandom_range(1, 0) ? 0 : 7;
      value = pls_model_default_llr(0, bin) + $urandom_range(2, 0) - 1;
      axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_LLR_BASE + 4 * bin), value & 32'h1F);
    end
    race_writes++;
`ifndef PLS_GATE_LEVEL
    if (|bf_busy) race_writes_bf_busy++;
`endif
    if (fallback_in_flight()) race_writes_fallback++;
  end
endtask

task automatic test_bf_settings_race();
  int tag;
  bit idle;
  mirror_at_port = 1;
  sample_at_dispatch = 1;
  race_running = 1;
  tr_min = 10;
  tr_max = 60;
  fork
    race_writer();
    begin
      for (int index = 0; index < job_count; index++) begin
        real noise;
        noise = (index % 4 == 0) ? ber / 3.0 : ber;
        submit_new(PAGE_BER, noise, 0, 0, 0, FAULT_NONE, tag);
      end
      wait_idle(job_count * 30000, idle);
      race_running = 0;
    end
  join
  report_bf("settings race");
  $display("INFO %0d writes, %0d with an engine decoding, %0d with a fallback in flight",
           race_writes, race_writes_bf_busy, race_writes_fallback);
  $display("INFO %0d requests sampled at the dispatcher: %0d decoded by BF, %0d fallbacks, %0d to a core alone",
           bf_dispatch_samples, bf_sampled[0], bf_sampled[1], bf_sampled[2]);
  if (race_writes_bf_busy < 5 || race_writes_fallback < 5)
    error("too few writes met BF decodes or fallbacks in flight");
  if (bf_sampled[0] == 0 || bf_sampled[1] == 0 || bf_sampled[2] == 0)
    error("requests did not reach BF, fallback and core-only decodes under changing settings");
  mirror_at_port = 0;
  sample_at_dispatch = 0;
  // the settings are left as the last writes made them
  check_bf_counters("settings race", 0);
endtask

// SETTINGS WRITTEN AT THE DISPATCH CYCLE
// One job at a time, a write that changes the job's outcome is swept from three cycles before
// to three after the cycle in which the dispatcher takes the job's request. A write that takes
// effect in that cycle must reach the request, and one a cycle later must not. The three
// writes are BF_ENABLE cleared (the page goes to a core alone instead of an engine), MAX_ITER
// from 20 to 1 with the tier off, and the hard bin 0 of LLR table 0 from its reset value to
// +1, which OFFSET 1 cancels.
function automatic int edge_page(input int block, input int kind);
  for (int attempt = 0; attempt < 200; attempt++) begin
    int handle;
    expect_t old_result;
    expect_t new_result;
    handle = make_page(21, block, 0, 0, PAGE_FLIPS, 0.0, $urandom_range(3 * z / 8, z / 8), 0,
                       `PLS_COLS - 1);
    edge_settings(kind, 0);
    old_result = expect_hard_step(handle, 21);
    edge_settings(kind, 1);
    new_result = expect_hard_step(handle, 21);
    edge_settings(kind, 0);
    if (old_result.owned && old_result.data_handle >= 0) pls_cw_free(old_result.data_handle);
    if (new_result.owned && new_result.data_handle >= 0) pls_cw_free(new_result.data_handle);
    if (old_result.status != new_result.status || old_result.bf_trail != new_result.bf_trail) return handle;
  end
  return -1;
endfunction

// The model's mirror for the old (0) or new (1) value of a sweep
function automatic void edge_settings(input int kind, input bit new_value);
  void'(pls_bf_cfg_set(PLS_BF_CFG_ENABLE, (kind == 0) ? !new_value : 0));
  void'(pls_cfg_set(PLS_CFG_MAX_ITER, (kind == 1 && new_value) ? 1 : 20));
  void'(pls_cfg_set_llr(0, 0, (kind == 2 && new_value) ? 1 : pls_model_default_llr(0, 0)));
endfunction

task automatic edge_write(input int kind, input bit new_value);
  case (kind)
    0: axil_write(`PLS_REG_BF_CONFIG, (new_value ? 0 : 1) | (cfg_bf_max_iter << PLS_BF_CONFIG_MAX_ITER_SHIFT) |
                                         (cfg_bf_weight_limit << PLS_BF_CONFIG_WEIGHT_LIMIT_SHIFT));
    1: axil_write(`PLS_REG_DECODE, ((new_value ? 1 : 20) << PLS_DECODE_MAX_ITER_SHIFT) |
                                       (cfg_stall_iters << PLS_DECODE_STALL_ITERS_SHIFT) |
                                       (cfg_offset << PLS_DECODE_OFFSET_SHIFT));
    default: axil_write(`PLS_REG_LLR_BASE, new_value ? 32'h1 : 32'(pls_model_default_llr(0, 0)) & 32'h1F);
  endcase
endtask

task automatic test_bf_settings_edge();
  string names[3] = '{"BF_ENABLE", "MAX_ITER", "LLR"};
  mirror_at_port = 1;
  sample_at_dispatch = 1;
  job_valid_pct = 100;
  rd_ready_pct = 100;
  gap_max = 0;
  for (int kind = 0; kind < 3; kind++) begin
    int lag;
    int lead;
    int hits[3];
    lag = -1;
    lead = 0;
    hits = '{0, 0, 0};
    // the tier is off for the other two sweeps, so that the page goes to a core
    if (kind != 0) axil_write(`PLS_REG_BF_CONFIG, (cfg_bf_max_iter << PLS_BF_CONFIG_MAX_ITER_SHIFT) |
                                                      (cfg_bf_weight_limit << PLS_BF_CONFIG_WEIGHT_LIMIT_SHIFT));
    for (int offset = -4; offset <= 3; offset++) begin
      int handle;
      int tag;
      bit idle;
      longint started;
      edge_write(kind, 0);
      handle = edge_page(next_block, kind);
      if (handle < 0) begin
        error($sformatf("%s: no page whose outcome the write changes", names[kind]));
        break;
      end
      wait_free_tag(tag);
      tag_in_use[tag] = 1;
      last_in_cycle.delete(tag);
      dispatch_cycle.delete(tag);
      submit_on(tag, 21, next_block, 0, 0, FAULT_NONE, 0, 0);
      next_block++;
      if (offset > -4) begin
        while (!last_in_cycle.exists(tag)) @(posedge clk);
        while (cycle < last_in_cycle[tag] + lag + offset - lead) @(posedge clk);
      end else begin
        while (!dispatch_cycle.exists(tag)) @(posedge clk);
      end
      started = cycle;
      edge_write(kind, 1);
      wait_idle(60000, idle);
      if (!dispatch_cycle.exists(tag)) begin
        error($sformatf("%s: the job's request was not seen at the dispatcher", names[kind]));
        continue;
      end
      if (offset == -4) begin
        // calibration: the request follows the last sense beat by `lag` cycles on an idle block
        lag = int'(dispatch_cycle[tag] - last_in_cycle[tag]);
        lead = int'(write_effect_cycle - started);
        $display("INFO %s: the request is taken %0d cycles after the last sense beat, a write takes effect %0d cycles after it starts",
                 names[kind], lag, lead);
      end else begin
        int delta;
        delta = int'(write_effect_cycle - dispatch_cycle[tag]);
        if (delta == 0) hits[1]++;
        else if (delta == 1) hits[2]++;
        $display("INFO %s: write takes effect %0d cycles after the request is taken, job %s with \"%s\"",
                 names[kind], delta, status_name(last_status[tag]),
                 bf_trail_done.exists(tag) ? bf_trail_done[tag] : "");
      end
    end
    edge_write(kind, 0);
    if (hits[1] == 0 || hits[2] == 0)
      error($sformatf("%s: no write took effect in the request's cycle and in the cycle after",
                      names[kind]));
  end
  mirror_at_port = 0;
  sample_at_dispatch = 0;
endtask

// RESET
// Reset while engines decode, result buffers wait for data out and fallbacks are queued or on
// a core, then BF_CONFIG read in the first normal cycle, counters read as zero, and new traffic.
function automatic int fallbacks_pending();
  int count;
  count = 0;
  foreach (bf_trail_seen[tag])
    if (expected.exists(tag) && bf_trail_seen[tag].len() > 0 &&
        (bf_trail_seen[tag][0] == "n" || bf_trail_seen[tag][bf_trail_seen[tag].len()-2] == "f"))
      count++;
  return count;
endfunction

function automatic int results_waiting();
  int count;
  count = 0;
  foreach (bf_trail_seen[tag])
    if (expected.exists(tag) && bf_trail_seen[tag].len() > 0 &&
        bf_trail_seen[tag][bf_trail_seen[tag].len()-1] != " ")
      count++;
  return count;
endfunction

task automatic test_bf_reset();
  int tag;
  bit idle;
  bit [31:0] value;
  longint waited;
  bit reached;
  tr_min = 10;
  tr_max = 40;
  gap_max = 0;
  rd_ready_pct = 100;
  job_valid_pct = 100;
  set_bf_config(1, cfg_bf_weight_limit, 2);
  for (int round = 0; round < 2; round++) begin
    data_ready_pct = 40;
    for (int index = 0; index < 40; index++)
      submit_new(PAGE_BER, (index % 2 == 0) ? ber / 3.0 : 3.0 * ber, 0, 0, 0, FAULT_NONE, tag);
    waited = 0;
    reached = 0;
    while (waited < 300000 && !reached) begin
      @(negedge clk);
      waited++;
`ifndef PLS_GATE_LEVEL
      reached = |bf_busy && results_waiting() > 0 && fallbacks_pending() > 0;
`endif
    end
    $display("INFO round %0d: reset after %0d cycles with %0d results waiting and %0d fallbacks pending",
             round, waited, results_waiting(), fallbacks_pending());
    if (!reached) error("reset did not meet a decoding engine, a waiting result and a pending fallback");
    data_ready_pct = 100;
    hold_reset_now(6);
    read_after_reset("reset with BF engines busy", `PLS_REG_BF_CONFIG, value);
    if (value != PLS_BF_CONFIG_RESET)
      error($sformatf("BF_CONFIG read in the first normal cycle after reset gave 0x%08h", value));
    check_bf_counters("after reset", 0);
    wait_cycles(200);
    if (data_tvalid || cpl_valid) error("output after reset with no job");
    configure();
    set_bf_config(1, cfg_bf_weight_limit, 2);
  end
  for (int index = 0; index < 30; index++) submit_new(PAGE_BER, ber, 0, 0, 0, FAULT_NONE, tag);
  wait_idle(400000, idle);
  report_bf("reset");
  check_bf_counters("traffic after reset", 0);
endtask

// WEIGHT LIMIT
// Pages one syndrome weight apart, with BF_WEIGHT_LIMIT at the lower weight: that page goes
// to an engine and the other straight to a core.
task automatic test_bf_weight_limit();
  bit idle;
  int column;
  int pairs;
  column = weight_three_column();
  if (column < 0) begin
    error("no parity column of weight 3");
    return;
  end
  pairs = 0;
  for (int attempt = 0; attempt < 80 && pairs < 3; attempt++) begin
    int even_handle;
    int odd_handle;
    int even_weight;
    int odd_weight;
    int block;
    int low_tag;
    int high_tag;
    block = 2600 + 2 * attempt;
    even_handle = make_page(17, block, 4, 0, PAGE_FLIPS, 0.0, $urandom_range(12, 3), 0,
                            `PLS_COLS - 1);
    odd_handle = make_page(17, block + 1, 4, 0, PAGE_FLIPS, 0.0, $urandom_range(12, 3), 0,
                           `PLS_COLS - 1);
    void'(pls_cw_flip_n(odd_handle, 1, column, column));
    even_weight = pls_cw_syndrome_weight(even_handle);
    odd_weight = pls_cw_syndrome_weight(odd_handle);
    if (odd_weight != even_weight + 1 && even_weight != odd_weight + 1) continue;
    if (!correctable(even_handle) || !correctable(odd_handle)) continue;
    pairs++;
    set_bf_config(1, (odd_weight < even_weight) ? odd_weight : even_weight, cfg_bf_max_iter);
    low_tag = 2 * pairs + ((even_weight == cfg_bf_weight_limit) ? 0 : 1);
    high_tag = 2 * pairs + ((even_weight == cfg_bf_weight_limit) ? 1 : 0);
    $display("INFO BF_WEIGHT_LIMIT %0d: pages at %0d and %0d", cfg_bf_weight_limit, even_weight,
             odd_weight);
    tag_in_use[2 * pairs] = 1;
    submit_on(2 * pairs, 17, block, 4, 0, FAULT_NONE, 0, 0);
    tag_in_use[2 * pairs + 1] = 1;
    submit_on(2 * pairs + 1, 17, block + 1, 4, 0, FAULT_NONE, 0, 0);
    wait_idle(100000, idle);
    if (!bf_trail_done.exists(low_tag) || bf_trail_done[low_tag] == "")
      error("the page with weight exactly BF_WEIGHT_LIMIT did not go to a BF engine");
    if (!bf_trail_done.exists(high_tag) || bf_trail_done[high_tag] != "")
      error("the page one above BF_WEIGHT_LIMIT went to a BF engine");
    if (last_status[low_tag] != PLS_STATUS_OK || last_status[high_tag] != PLS_STATUS_OK)
      error("a page of the weight-limit pair did not complete OK");
  end
  if (pairs < 3) error($sformatf("only %0d page pairs one weight apart found", pairs));
  set_bf_config(1, pls_bf_default(PLS_BF_CFG_WEIGHT_LIMIT), cfg_bf_max_iter);
  check_bf_counters("weight limit", 0);
endtask

// ITERATION LIMIT
// Pages that the engine decodes in exactly k iterations, run with BF_MAX_ITER = k, where they
// converge on the last iteration allowed, and with k - 1, where they fall back. A page that
// needs one iteration runs with BF_MAX_ITER = 0, which acts as 1.
task automatic bf_iteration_job(input int handle, input int block, input int max_iter,
                                input string want, input string what);
  int tag;
  bit idle;
  set_bf_config(1, cfg_bf_weight_limit, max_iter);
  wait_free_tag(tag);
  tag_in_use[tag] = 1;
  submit_on(tag, 18, block, 0, 0, FAULT_NONE, 0, 1);
  if (job_queue[$].expected.bf_trail != want)
    error($sformatf("%s: the model gives \"%s\", the case needs \"%s\"", what,
                    job_queue[$].expected.bf_trail, want));
  wait_idle(100000, idle);
  $display("INFO %s: BF_MAX_ITER %0d, engine results \"%s\"", what, max_iter,
           bf_trail_done.exists(tag) ? bf_trail_done[tag] : "none");
  if (!bf_trail_done.exists(tag) || bf_trail_done[tag] != want)
    error($sformatf("%s: engine results \"%s\", expected \"%s\"", what,
                    bf_trail_done.exists(tag) ? bf_trail_done[tag] : "none", want));
endtask

task automatic test_bf_max_iter();
  int found;
  // iterations 5 and 6 rarely end a decode, because of the weight-2 thresholds of those rows
  int limits[5] = '{2, 3, 4, 7, 8};
  found = 0;
  foreach (limits[index]) begin
    int handle;
    int block;
    block = 2800 + index;
    handle = -1;
    for (int flips = 6; flips <= 150 && handle < 0; flips += 6)
      handle = find_bf_page(18, block, flips, limits[index], 1, 8);
    if (handle < 0) begin
      $display("INFO no page found that converges in exactly %0d iterations", limits[index]);
      continue;
    end
    found++;
    bf_iteration_job(handle, block, limits[index], $sformatf("c%0dp ", limits[index]),
                     $sformatf("converges at BF_MAX_ITER %0d", limits[index]));
    bf_iteration_job(handle, block, limits[index] - 1, $sformatf("n%0d ", limits[index] - 1),
                     $sformatf("stops one short at BF_MAX_ITER %0d", limits[index] - 1));
  end
  begin
    int handle;
    handle = -1;
    for (int flips = 1; flips < 8 && handle < 0; flips++) handle = find_bf_page(18, 2810, flips, 1, 1, 8);
    if (handle < 0) error("no page found that converges in one iteration");
    else bf_iteration_job(handle, 2810, 0, "c1p ", "BF_MAX_ITER 0 acts as 1");
  end
  if (found < 4) error($sformatf("only %0d iteration counts reached exactly at BF_MAX_ITER", found));
  set_bf_config(1, cfg_bf_weight_limit, pls_bf_default(PLS_BF_CFG_MAX_ITER));
  check_bf_counters("iteration limit", 0);
endtask

// COUNTERS
// BF_DECODES and BF_FALLBACKS against the handshakes and fallbacks seen, cleared by writes of
// any value, and counting again after the clear. A clearing write is then swept across an
// engine request and across a fallback, one job at a time, so that the write takes effect in
// the event's cycle (counted after the clear) and in the cycle after it (cleared).
function automatic bit bf_event_at(ref longint events[$], input longint at);
  foreach (events[index]) if (events[index] == at) return 1;
  return 0;
endfunction

// One job on a fresh page that the engine stops on after one iteration, with BF_MAX_ITER 1,
// and a clearing write of `address` started `offset` cycles from the expected event. A
// negative `offset` calibrates: the write waits for the job to end.
task automatic bf_clear_sweep_job(input bit fallback, input int offset, inout int lag,
                                  inout int lead, output int hit);
  int tag;
  int handle;
  bit idle;
  longint started;
  longint event_cycle;
  handle = -1;
  for (int flips = 12; flips < 80 && handle < 0; flips += 6)
    handle = find_bf_page(19, next_block, flips, 1, 0, 1);
  if (handle < 0) begin
    error("no page found that the engine stops on after one iteration");
    hit = 0;
    return;
  end
  wait_free_tag(tag);
  tag_in_use[tag] = 1;
  last_in_cycle.delete(tag);
  submit_on(tag, 19, next_block, 0, 0, FAULT_NONE, 0, 0);
  next_block++;
  if (lag >= 0) begin
    // the event follows the packet's last beat by `lag` cycles on an idle block
    while (!last_in_cycle.exists(tag)) @(posedge clk);
    while (cycle < last_in_cycle[tag] + lag + offset - lead) @(posedge clk);
    started = cycle;
    axil_write(fallback ? `PLS_REG_BF_FALLBACKS : `PLS_REG_BF_DECODES, $urandom());
  end
  wait_idle(40000, idle);
  event_cycle = fallback ? bf_fallback_counted[$] : bf_decode_counted[$];
  if (lag < 0) begin
    lag = int'(event_cycle - last_in_cycle[tag]);
    started = cycle;
    axil_write(fallback ? `PLS_REG_BF_FALLBACKS : `PLS_REG_BF_DECODES, $urandom());
    lead = int'((fallback ? bf_fallbacks_cleared_at : bf_decodes_cleared_at) - started);
    hit = 0;
  end else begin
    longint cleared_at;
    cleared_at = fallback ? bf_fallbacks_cleared_at : bf_decodes_cleared_at;
    hit = (cleared_at == event_cycle) ? 1 : (cleared_at == event_cycle + 1) ? 2 : 0;
  end
  check_bf_counters($sformatf("%s clear %0d cycles from the event", fallback ? "fallback" : "decode",
                              offset), 0);
endtask

task automatic test_bf_counters();
  int tag;
  bit idle;
  bit [31:0] value;
  set_bf_config(1, cfg_bf_weight_limit, 2);
  for (int phase = 0; phase < 3; phase++) begin
    int requests_before;
    int fallbacks_before;
    requests_before = bf_requests_seen;
    fallbacks_before = bf_fallbacks_seen;
    for (int index = 0; index < job_count; index++)
      submit_new(PAGE_BER, (index % 3 == 0) ? 3.0 * ber : ber, 0, 0, 0, FAULT_NONE, tag);
    random_traffic(job_count / 4, ber);
    wait_idle(job_count * 20000, idle);
    if (bf_requests_seen == requests_before || bf_fallbacks_seen == fallbacks_before)
      error($sformatf("phase %0d: %0d engine requests and %0d fallbacks, both must count", phase,
                      bf_requests_seen - requests_before, bf_fallbacks_seen - fallbacks_before));
    check_bf_counters($sformatf("phase %0d", phase), 1);
    axil_read(`PLS_REG_BF_DECODES, value);
    if (value != 0) error($sformatf("BF_DECODES reads %0d after the clearing write", value));
    axil_read(`PLS_REG_BF_FALLBACKS, value);
    if (value != 0) error($sformatf("BF_FALLBACKS reads %0d after the clearing write", value));
  end

  set_bf_config(1, cfg_bf_weight_limit, 1);
  for (int kind = 0; kind < 2; kind++) begin
    int lag;
    int lead;
    int hits[3];
    lag = -1;
    lead = 0;
    hits = '{0, 0, 0};
    bf_clear_sweep_job(kind == 1, 0, lag, lead, hits[0]);
    $display("INFO %s: the event comes %0d cycles after the last sense beat, a write takes effect %0d cycles after it starts",
             kind ? "fallback" : "engine request", lag, lead);
    for (int offset = -4; offset <= 4; offset++) begin
      int hit;
      bf_clear_sweep_job(kind == 1, offset, lag, lead, hit);
      hits[hit]++;
    end
    $display("INFO %s: clear in the event's cycle %0d times, in the cycle after %0d times",
             kind ? "fallback" : "engine request", hits[1], hits[2]);
    if (hits[1] == 0 || hits[2] == 0)
      error($sformatf("the clearing write of %s did not meet its event's cycle and the one after",
                      kind ? "BF_FALLBACKS" : "BF_DECODES"));
  end
  report_bf("counters");
endtask

// FALLBACKS WITH EVERY CORE BUSY
// Long decodes go straight to the cores (their pages are above BF_WEIGHT_LIMIT), a rebuild's
// member reads wait for the reserved core, and BF decodes limited to one iteration fall back
// meanwhile. Every job completes as the model's ladder says.
// A page with `flips` bit errors programmed into the channel and read without noise, so every
// read returns exactly those errors.
task automatic submit_flipped(input int die, input int flips, output int tag);
  int block;
  int page;
  expect_t want;
  wait_free_tag(tag);
  block = next_block++;
  page = middle_page();
  void'(make_page(die, block, page, 0, PAGE_FLIPS, 0.0, flips, 0, `PLS_COLS - 1));
  void'(pls_nand_set_noise(die, block, 0));
  submit_ladder(tag, die, block, page, 0, 0, -1, want);
endtask

// Fallbacks counted while every core decodes and a rebuild's member ladder runs, read in the
// rebuild unit as the reset tests do
int fallback_member_cycles;

`ifndef PLS_GATE_LEVEL
`ifndef PLS_NO_REBUILD
always @(posedge clk) begin
  if (!block_reset && fallbacks_counted != 0 && &core_busy && u_dut.u_rebuild.state_reg == 3'd3)
    fallback_member_cycles++;
end
`endif
`endif

task automatic test_bf_fallback_busy();
  int tags[$];
  int stripe_tag;
  int tag;
  bit idle;
  expect_t want;
  longint waited;
  use_nand = 1;
  job_valid_pct = 100;
  rd_ready_pct = 100;
  tr_min = 10;
  tr_max = 30;
  gap_max = 0;
  enable_ladder(1'b0, 1'b1, LONG_STRIPE_MASK);
  set_retry_limit(0);
  set_long_decodes();
  set_bf_config(1, cfg_bf_weight_limit, 1);
  for (int round = 0; round < 2; round++) begin
    submit_long_decodes(NUM_CORES, tags);
    waited = 0;
    while (waited < 100000 && !(&core_busy)) begin
      @(posedge clk);
      waited++;
    end
    submit_stripe($urandom_range(5, 0), LONG_STRIPE_MASK, OWN_BAD_CRC, MEMBER_CLEAN + 60, -1,
                  stripe_tag, want);
    for (int index = 0; index < 12; index++) submit_flipped(6 + index % 2, 3 * z / 8, tag);
    wait_idle(600000, idle);
  end
  use_nand = 0;
  report_bf("fallbacks with every core busy");
  $display("METRIC bf_fallbacks_all_cores_busy %0d", fallback_cores_busy);
  if (fallback_cores_busy == 0) error("no BF fallback happened while every core decoded");
  $display("METRIC bf_fallbacks_member_running %0d", fallback_member_cycles);
  if (fallback_member_cycles == 0)
    error("no BF fallback was counted while every core decoded and a member ladder ran");
  check_bf_counters("fallbacks with every core busy", 0);
endtask
