// DECODE SETTINGS ACROSS THEIR SAMPLING POINT
// The probe die starts at retry entry PROBE_ENTRY, whose retry class picks the LLR table of its
// decodes. MAX_ITER, STALL_ITERS, OFFSET and the LLR bins are taken in the window from the TLAST
// handshake of the read's last sense packet to its first outcome at a port. The retry class is
// taken with the entry, so the last write seen is handshaken at R-3, where m_rd_valid rises
// with the request at R. The machinery is that of the settings sweeps.

localparam int DECODE_SWEEPS = 12;
localparam int HARD_TABLE = 2;  // table of the probe entry in the hard bin sweeps off table 0
localparam int SOFT_TABLE = 1;  // and in the soft bin sweeps
localparam int SPOILED_TABLE = 3;  // hard bins +1 and -1, the new class of the class sweep
localparam int SHORT_MAX_ITER = 2;
localparam int SHORT_STALL_ITERS = 1;
localparam int PLAIN_OFFSET = 0;  // min-sum without offset
localparam int SOFT_MAX_ITER = 5;

typedef enum int {
  DECODE_MAX_ITER,
  DECODE_STALL_ITERS,
  DECODE_OFFSET,
  DECODE_LLR,
  DECODE_RETRY_CLASS
} decode_kind_t;

// SWEEPS
int           decode_count;
decode_kind_t decode_kind[DECODE_SWEEPS];
int           decode_table[DECODE_SWEEPS];  // LLR sweeps
int           decode_bin[DECODE_SWEEPS];
bit           decode_soft[DECODE_SWEEPS];  // the probe's hard read fails and a soft read decodes
int           decode_class[DECODE_SWEEPS];  // retry class of the probe entry before the write
int           decode_old[DECODE_SWEEPS];
int           decode_new[DECODE_SWEEPS];
int           decode_noise_of[DECODE_SWEEPS];
string        decode_name[DECODE_SWEEPS];

// COUNTS
int decode_exact_hits[DECODE_SWEEPS][SWEEP_BINS];
int decode_start_hits[DECODE_SWEEPS][SWEEP_BINS];
int decode_end_hits[DECODE_SWEEPS][SWEEP_BINS];
int decode_inside_new[DECODE_SWEEPS];
int decode_inside_old[DECODE_SWEEPS];
int decode_quiet[DECODE_SWEEPS];
int decode_pages_tried[DECODE_SWEEPS];
int decode_new_taken[DECODE_SWEEPS];  // probes that took the new value
int decode_probes[DECODE_SWEEPS];
int soft_noise;

function automatic int decode_add(input decode_kind_t kind, input int table_index, input int bin,
                                  input bit soft_read);
  int index;
  index = decode_count++;
  decode_kind[index] = kind;
  decode_table[index] = table_index;
  decode_bin[index] = bin;
  decode_soft[index] = soft_read;
  decode_class[index] = (kind == DECODE_LLR) ? table_index : 0;
  decode_noise_of[index] = soft_read ? soft_noise : decode_noise;
  case (kind)
    DECODE_MAX_ITER: begin
      decode_old[index] = cfg_max_iter;
      decode_new[index] = SHORT_MAX_ITER;
      decode_name[index] = "MAX_ITER";
    end
    DECODE_STALL_ITERS: begin
      decode_old[index] = cfg_stall_iters;
      decode_new[index] = SHORT_STALL_ITERS;
      decode_name[index] = "STALL_ITERS";
    end
    DECODE_OFFSET: begin
      decode_old[index] = cfg_offset;
      decode_new[index] = PLAIN_OFFSET;
      decode_name[index] = "OFFSET";
    end
    DECODE_LLR: begin
      // a hard bin is weakened to one, a soft bin is turned round to full scale
      decode_old[index] = cfg_llr[table_index][bin];
      if (soft_read) decode_new[index] = (decode_old[index] > 0) ? -15 : 15;
      else decode_new[index] = (decode_old[index] > 0) ? 1 : -1;
      decode_name[index] = $sformatf("LLR table %0d %s bin %0d", table_index, soft_read ? "soft" : "hard",
                                     bin);
    end
    default: begin
      decode_old[index] = 0;
      decode_new[index] = SPOILED_TABLE;
      decode_name[index] = "retry class";
    end
  endcase
  return index;
endfunction

function automatic bit decode_window(input int index);
  return decode_kind[index] != DECODE_RETRY_CLASS;
endfunction

function automatic bit decode_bins_full(input int index);
  for (int bin = 0; bin < SWEEP_BINS; bin++) begin
    if (decode_window(index)) begin
      if (decode_start_hits[index][bin] == 0 || decode_end_hits[index][bin] == 0) return 0;
    end else if (decode_exact_hits[index][bin] == 0) begin
      return 0;
    end
  end
  return 1;
endfunction

// REGISTERS AND MODEL
function automatic bit [31:0] decode_register_value(input int index, input int value);
  int max_iter;
  int stall_iters;
  int offset;
  max_iter = cfg_max_iter;
  stall_iters = cfg_stall_iters;
  offset = cfg_offset;
  case (decode_kind[index])
    DECODE_MAX_ITER: max_iter = value;
    DECODE_STALL_ITERS: stall_iters = value;
    DECODE_OFFSET: offset = value;
    DECODE_LLR: return 32'(value) & PLS_LLR_VALUE_MASK;
    default: return 32'(value) << 24;
  endcase
  return (max_iter << PLS_DECODE_MAX_ITER_SHIFT) | (stall_iters << PLS_DECODE_STALL_ITERS_SHIFT) |
      (offset << PLS_DECODE_OFFSET_SHIFT);
endfunction

function automatic bit [`PLS_AXIL_ADDR_W-1:0] decode_register(input int index);
  case (decode_kind[index])
    DECODE_LLR: return `PLS_AXIL_ADDR_W'(`PLS_REG_LLR_BASE + 4 * (8 * decode_table[index] + decode_bin[index]));
    DECODE_RETRY_CLASS: return `PLS_AXIL_ADDR_W'(`PLS_REG_RETRY_BASE + 8 * PROBE_ENTRY + 4);
    default: return `PLS_REG_DECODE;
  endcase
endfunction

// The class sweep writes word 1 alone, so the staged word 0 must hold zero offsets.
task automatic decode_write(input int index, input int value);
  axil_write(decode_register(index), decode_register_value(index, value));
endtask

function automatic void decode_model(input int index, input int value);
  case (decode_kind[index])
    DECODE_MAX_ITER: void'(pls_cfg_set(PLS_CFG_MAX_ITER, value));
    DECODE_STALL_ITERS: void'(pls_cfg_set(PLS_CFG_STALL_ITERS, value));
    DECODE_OFFSET: void'(pls_cfg_set(PLS_CFG_OFFSET, value));
    DECODE_LLR: void'(pls_cfg_set_llr(decode_table[index], decode_bin[index], value));
    default: void'(pls_cfg_set_retry(0, PROBE_ENTRY, '0, value));
  endcase
endfunction

task automatic decode_readback(input int index);
  bit [31:0] seen;
  bit [31:0] want;
  want = decode_register_value(index, decode_old[index]);
  axil_read(decode_register(index), seen);
  if (decode_kind[index] == DECODE_LLR) seen = seen & PLS_LLR_VALUE_MASK;
  if (seen != want)
    error($sformatf("%s: register 0x%03h reads 0x%08h after the probe, written 0x%08h",
                    decode_name[index], decode_register(index), seen, want));
endtask

task automatic write_probe_entry(input int retry_class);
  cfg_retry_offsets[0][PROBE_ENTRY] = '0;
  cfg_retry_class[0][PROBE_ENTRY] = retry_class;
  axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_RETRY_BASE + 8 * PROBE_ENTRY), 32'd0);
  axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_RETRY_BASE + 8 * PROBE_ENTRY + 4), 32'(retry_class) << 24);
endtask

task automatic write_llr(input int table_index, input int bin, input int value);
  cfg_llr[table_index][bin] = value;
  axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_LLR_BASE + 4 * (8 * table_index + bin)), 32'(value) & PLS_LLR_VALUE_MASK);
endtask

// The probe's ladder: the sticky read at PROBE_ENTRY, then for a soft sweep a soft read at the
// same entry, whose hard read fails at its result because SYN_CEILING is 1. A soft decode that
// the new bin spoils runs to MAX_ITER, so the soft sweeps lower it to keep the probes short.
int decode_saved_max_iter;

task automatic write_decode_register();
  axil_write(`PLS_REG_DECODE, (cfg_max_iter << PLS_DECODE_MAX_ITER_SHIFT) |
                                  (cfg_stall_iters << PLS_DECODE_STALL_ITERS_SHIFT) |
                                  (cfg_offset << PLS_DECODE_OFFSET_SHIFT));
endtask

task automatic decode_setup(input int index);
  ctl_soft = decode_soft[index];
  ctl_rebuild = 0;
  sweep_retry_limit = 0;
  sweep_soft_delta = cfg_soft_delta;
  write_control();
  axil_write(`PLS_REG_RETRY, (sweep_retry_limit << PLS_RETRY_LIMIT_SHIFT) |
                                 (sweep_soft_delta << PLS_RETRY_SOFT_DELTA_SHIFT));
  cfg_syn_ceiling = decode_soft[index] ? 1 : default_ceiling;
  axil_write(`PLS_REG_SYN_CEILING, cfg_syn_ceiling);
  write_probe_entry(decode_class[index]);
  decode_saved_max_iter = cfg_max_iter;
  if (decode_soft[index]) begin
    cfg_max_iter = SOFT_MAX_ITER;
    write_decode_register();
  end
  if (decode_kind[index] == DECODE_RETRY_CLASS) begin
    write_llr(SPOILED_TABLE, 0, 1);
    write_llr(SPOILED_TABLE, 7, -1);
  end
  cfg_sticky[PROBE_DIE] = PROBE_ENTRY;
  cfg_soft_en = ctl_soft;
  cfg_rebuild_en = 0;
  cfg_retry_limit = 0;
  mirror_config();
endtask

task automatic decode_restore(input int index);
  ctl_soft = 0;
  write_control();
  cfg_soft_en = 0;
  cfg_syn_ceiling = default_ceiling;
  axil_write(`PLS_REG_SYN_CEILING, cfg_syn_ceiling);
  write_probe_entry(0);
  if (cfg_max_iter != decode_saved_max_iter) begin
    cfg_max_iter = decode_saved_max_iter;
    write_decode_register();
  end
  if (decode_kind[index] == DECODE_RETRY_CLASS) begin
    write_llr(SPOILED_TABLE, 0, pls_model_default_llr(SPOILED_TABLE, 0));
    write_llr(SPOILED_TABLE, 7, pls_model_default_llr(SPOILED_TABLE, 7));
  end
  cfg_sticky[PROBE_DIE] = 0;
  axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_STICKY_BASE + 4 * PROBE_DIE), 0);
  mirror_config();
  sweep_location_valid = 0;
endtask

// PROBE
function automatic expect_t decode_expect(input int index, input int tag, input int block,
                                         input int page, input int cw, input int value);
  expect_t want;
  decode_model(index, value);
  want = expect_policy(tag, PROBE_DIE, block, page, cw, 0);
  mirror_config();
  want.check_step = 1;
  return want;
endfunction

// A page whose completion the two values change, kept for every probe of the sweep so that its
// decode time stays the same
function automatic bit decode_probe(input int index, input int tag, output job_t job,
                                   output bit new_is_alt);
  expect_t want_old;
  expect_t want_new;
  for (int attempt = 0; attempt < 400; attempt++) begin
    int block;
    int page;
    int cw;
    if (sweep_location_valid) begin
      block = sweep_block;
      page = sweep_page;
      cw = sweep_cw;
    end else begin
      block = next_block++;
      page = middle_page();
      cw = $urandom_range(3, 0);
      void'(make_page(PROBE_DIE, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
      void'(pls_nand_set_noise(PROBE_DIE, block, decode_noise_of[index]));
      decode_pages_tried[index]++;
    end
    want_old = decode_expect(index, tag, block, page, cw, decode_old[index]);
    want_new = decode_expect(index, tag, block, page, cw, decode_new[index]);
    if (same_outcome(want_old, want_new) ||
        want_old.data_handle >= 0 && want_new.data_handle >= 0 &&
        pls_cw_diff(want_old.data_handle, want_new.data_handle) != 0) begin
      if (want_old.owned && want_old.data_handle >= 0) pls_cw_free(want_old.data_handle);
      if (want_new.owned && want_new.data_handle >= 0) pls_cw_free(want_new.data_handle);
      sweep_location_valid = 0;
      continue;
    end
    sweep_location_valid = 1;
    sweep_block = block;
    sweep_page = page;
    sweep_cw = cw;
    new_is_alt = want_old.data_handle >= 0 || want_new.data_handle < 0;
    job.tag = `PLS_TAG_W'(tag);
    job.die = `PLS_DIE_W'(PROBE_DIE);
    job.block = `PLS_BLOCK_W'(block);
    job.page = `PLS_PAGE_W'(page);
    job.cw = `PLS_CW_W'(cw);
    job.block_class = 0;
    job.duplicate = 0;
    job.expected = new_is_alt ? want_old : want_new;
    job.expected.location = location_key(PROBE_DIE, block, page, cw);
    job.expected.page_key = -1;
    expected_alt[tag] = new_is_alt ? want_new : want_old;
    if (trace)
      $display("TRACE %0d probe tag %0d %s: old %0d gives %s at step %0d, new %0d gives %s at step %0d",
               cycle, tag, decode_name[index], decode_old[index], status_name(want_old.status),
               want_old.step, decode_new[index], status_name(want_new.status), want_new.step);
    return 1;
  end
  return 0;
endfunction

task automatic decode_timed_write(input int index, input int value, output longint handshake);
  longint started;
  started = cycle;
  decode_write(index, value);
  handshake = write_effect_cycle - 1;
  write_lead = int'(handshake - started);
  count_traffic();
endtask

// ONE PROBE
// A window sweep times the write from beat MARK_BEAT of the read's last sense packet (packet 0
// hard, packet 7 soft), the class sweep from the queueing of the descriptor.
task automatic decode_once(input int index, input int offset, input bit quiet, output bit done,
                           output int at_start, output int at_end);
  job_t job;
  int tag;
  bit new_is_alt;
  longint handshake;
  longint start;
  bit seen;
  int packet;
  done = 0;
  at_start = 1 << 20;
  at_end = 1 << 20;
  if (quiet) begin
    sweep_background_hold = 1;
    while (job_queue.size() > 0 || job_valid || expected.size() > 0) @(posedge clk);
    data_ready_pct = 100;
  end
  wait_free_tag(tag);
  tag_in_use[tag] = 1;
  if (!decode_probe(index, tag, job, new_is_alt)) begin
    error($sformatf("%s: no page whose outcome the two values change", decode_name[index]));
    tag_in_use[tag] = 0;
    sweep_background_hold = 0;
    data_ready_pct = 70;
    return;
  end

  // old value, probe die at its entry
  decode_write(index, decode_old[index]);
  axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_STICKY_BASE + 4 * PROBE_DIE), PROBE_ENTRY);
  probe_clear(tag);

  packet = decode_soft[index] ? PLS_MODEL_SENSES : 0;
  if (!decode_window(index)) begin
    if (offset >= 0) begin
      job_queue.push_back(job);
      wait_cycles(offset);
      decode_timed_write(index, decode_new[index], handshake);
    end else begin
      fork
        decode_timed_write(index, decode_new[index], handshake);
        begin
          wait_cycles(-offset);
          job_queue.push_back(job);
        end
      join
    end
  end else begin
    job_queue.push_back(job);
    while (probe_mark.size() <= packet && !probe_cpl_seen) @(posedge clk);
    if (probe_cpl_seen) error($sformatf("%s: probe completed before its packet %0d", decode_name[index], packet));
    wait_cycles(offset);
    decode_timed_write(index, decode_new[index], handshake);
  end

  // the probe's completion, then the old value back
  start = cycle;
  while (!(probe_cpl_seen && !tag_in_use[tag]) && cycle - start < 200000) @(posedge clk);
  probe_tag = -1;
  sweep_background_hold = 0;
  data_ready_pct = 70;
  if (!probe_cpl_seen || tag_in_use[tag]) begin
    error($sformatf("%s: probe tag %0d did not complete", decode_name[index], tag));
    return;
  end
  decode_write(index, decode_old[index]);
  decode_readback(index);
  if (probe_back_to_back) error($sformatf("%s: a probe read request rose in the cycle after a handshake",
                                          decode_name[index]));
  seen = outcome_alt[tag] == int'(new_is_alt);
  decode_probes[index]++;
  if (seen) decode_new_taken[index]++;

  // the rule
  if (!decode_window(index)) begin
    longint last_seen;
    int k;
    if (probe_rise.size() == 0) begin
      error($sformatf("%s: probe request not seen", decode_name[index]));
      return;
    end
    last_seen = probe_rise[0] - 3;
    k = int'(handshake - last_seen);
    at_start = k;
    if (k >= -SWEEP_SPAN && k <= SWEEP_SPAN) decode_exact_hits[index][k + SWEEP_SPAN]++;
    $display("INFO %s: write handshaken at H = B%s%0d, probe took the %s value", decode_name[index],
             (k < 0) ? "" : "+", k, seen ? "new" : "old");
    if (seen != (k <= 0)) begin
      sweep_mismatch++;
      error($sformatf("%s: write handshaken at H = B%s%0d (B = %0d is the last cycle seen), probe took the %s value, expected the %s one",
                      decode_name[index], (k < 0) ? "" : "+", k, last_seen, seen ? "new" : "old",
                      (k <= 0) ? "new" : "old"));
    end
  end else begin
    longint window_start;
    longint window_end;
    int from_start;
    int from_end;
    if (probe_tlast.size() <= packet) begin
      error($sformatf("%s: probe packet %0d not seen", decode_name[index], packet));
      return;
    end
    window_start = probe_tlast[packet];
    window_end = probe_shown_after(window_start, 1);
    if (window_end < 0) begin
      error($sformatf("%s: window of the probe not seen", decode_name[index]));
      return;
    end
    from_start = int'(handshake - window_start);
    from_end = int'(handshake - window_end);
    at_start = from_start;
    at_end = from_end;
    if (from_start >= -SWEEP_SPAN && from_start <= SWEEP_SPAN) decode_start_hits[index][from_start + SWEEP_SPAN]++;
    if (from_end >= -SWEEP_SPAN && from_end <= SWEEP_SPAN) decode_end_hits[index][from_end + SWEEP_SPAN]++;
    if (from_start > 0 && from_end < 0) begin
      if (seen) decode_inside_new[index]++;
      else decode_inside_old[index]++;
    end
    $display("INFO %s: write handshaken at S0%s%0d, S1%s%0d (window of %0d cycles), probe took the %s value",
             decode_name[index], (from_start < 0) ? "" : "+", from_start, (from_end < 0) ? "" : "+",
             from_end, int'(window_end - window_start), seen ? "new" : "old");
    if (from_start <= 0 && !seen || from_end >= 0 && seen) begin
      sweep_mismatch++;
      error($sformatf("%s: write handshaken at S0%s%0d, S1%s%0d (S0 = %0d, S1 = %0d), probe took the %s value, expected the %s one",
                      decode_name[index], (from_start < 0) ? "" : "+", from_start,
                      (from_end < 0) ? "" : "+", from_end, window_start, window_end,
                      seen ? "new" : "old", (from_start <= 0) ? "new" : "old"));
    end
  end
  done = 1;
endtask

// ONE SWEEP
// Each probe aims at the next point not yet reached, from the offset and the point of the last
// probe. The probes aimed at a window's end run with the background paused, because its bypass
// packets delay the probe's first data beat.
task automatic decode_sweep(input int index);
  int last_offset[2];
  int last_at[2];
  bit known[2];
  int last_target;
  int last_aim;
  int repeats;
  decode_setup(index);
  known = '{0, 0};
  last_target = 1 << 20;
  last_aim = -1;
  repeats = 0;
  for (int attempt = 0; attempt < 60 && !decode_bins_full(index); attempt++) begin
    int target;
    int offset;
    int aim;
    int at[2];
    bit found;
    bit done;
    found = 0;
    target = 0;
    aim = 0;
    for (int bin = 0; bin < SWEEP_BINS && !found; bin++) begin
      if (decode_window(index) ? decode_start_hits[index][bin] == 0 :
          decode_exact_hits[index][bin] == 0) begin
        found = 1;
        target = bin - SWEEP_SPAN;
      end
    end
    for (int bin = 0; bin < SWEEP_BINS && !found && decode_window(index); bin++) begin
      if (decode_end_hits[index][bin] == 0) begin
        found = 1;
        target = bin - SWEEP_SPAN;
        aim = 1;
      end
    end
    if (!known[aim]) offset = (aim == 0) ? 6 : ((known[0] ? last_offset[0] - last_at[0] : 6) +
                                                (known[1] ? 0 : 20));
    else offset = last_offset[aim] + target - last_at[aim];
    if (target == last_target && aim == last_aim) repeats++;
    else repeats = 0;
    if (repeats > 1) offset += $urandom_range(2, 0) - 1;
    last_target = target;
    last_aim = aim;
    if (decode_window(index) && offset < 0) offset = 0;
    decode_once(index, offset, aim == 1, done, at[0], at[1]);
    if (aim == 1) decode_quiet[index]++;
    if (!done) continue;
    for (int side = 0; side < 2; side++) begin
      if (at[side] < (1 << 20)) begin
        known[side] = 1;
        last_offset[side] = offset;
        last_at[side] = at[side];
      end
    end
  end
  decode_restore(index);
  decode_report(index);
endtask

function automatic void decode_report(input int index);
  string line;
  $display("INFO %s: %0d against %0d, %0d pages tried, %0d of %0d probes took the new value",
           decode_name[index], decode_old[index], decode_new[index], decode_pages_tried[index],
           decode_new_taken[index], decode_probes[index]);
  if (decode_window(index)) begin
    line = "";
    for (int bin = 0; bin < SWEEP_BINS; bin++) line = {line, $sformatf(" %0d", decode_start_hits[index][bin])};
    $display("INFO %s window start, H - S0 from -3 to +3:%s", decode_name[index], line);
    line = "";
    for (int bin = 0; bin < SWEEP_BINS; bin++) line = {line, $sformatf(" %0d", decode_end_hits[index][bin])};
    $display("INFO %s window end, H - S1 from -3 to +3:%s", decode_name[index], line);
    $display("INFO %s inside the window: %0d probes took the new value, %0d the old one",
             decode_name[index], decode_inside_new[index], decode_inside_old[index]);
    $display("INFO %s: %0d probes aimed at the window end ran with the background paused",
             decode_name[index], decode_quiet[index]);
  end else begin
    line = "";
    for (int bin = 0; bin < SWEEP_BINS; bin++) line = {line, $sformatf(" %0d", decode_exact_hits[index][bin])};
    $display("INFO %s exact point, H - B from -3 to +3:%s", decode_name[index], line);
  end
  if (!decode_bins_full(index)) error($sformatf("%s: not every point from -3 to +3 was reached", decode_name[index]));
endfunction

// THE TESTS
task automatic decode_run(input int sweeps[$]);
  bit idle;
  sweep_running = 1;
  write_lead = 2;
  fork
    sweep_background();
    begin
      foreach (sweeps[index]) decode_sweep(sweeps[index]);
      sweep_running = 0;
    end
  join
  wait_idle(200000, idle);
  $display("INFO %0d background jobs, %0d probes against the rule, %0d of %0d swept writes with background jobs active, %0d RREADY and %0d BREADY stalls",
           sweep_background_jobs, sweep_mismatch, swept_writes_in_traffic, swept_writes,
           u_port_checker.axil_read_stalls, u_port_checker.axil_write_stalls);
  if (u_port_checker.axil_read_stalls == 0) error("RVALID never met RREADY low");
  if (swept_writes_in_traffic * 2 < swept_writes) error("fewer than half the swept writes met background jobs");
endtask

task automatic test_settings_edge_decode();
  int sweeps[$];
  sweep_prepare();
  sweeps.push_back(decode_add(DECODE_MAX_ITER, 0, 0, 0));
  // a shorter stall limit changes about one page in a hundred at 3e-3, so this sweep reads noisier pages
  sweeps.push_back(decode_add(DECODE_STALL_ITERS, 0, 0, 0));
  decode_noise_of[sweeps[$]] = noise_for_ber(4.5e-3);
  sweeps.push_back(decode_add(DECODE_OFFSET, 0, 0, 0));
  decode_run(sweeps);
endtask

// Hard bin 7 of table 0, both hard bins of another table, and the retry class
task automatic test_settings_edge_llr_hard();
  int sweeps[$];
  sweep_prepare();
  sweeps.push_back(decode_add(DECODE_LLR, 0, 7, 0));
  sweeps.push_back(decode_add(DECODE_LLR, HARD_TABLE, 0, 0));
  sweeps.push_back(decode_add(DECODE_LLR, HARD_TABLE, 7, 0));
  sweeps.push_back(decode_add(DECODE_RETRY_CLASS, 0, 0, 0));
  decode_run(sweeps);
endtask

// The inner bins, which only a soft read uses, from first_bin to last_bin
task automatic test_settings_edge_llr_soft();
  int sweeps[$];
  int first;
  int last;
  sweep_prepare();
  soft_noise = noise_for_ber(4.0e-3);
  if (!$value$plusargs("first_bin=%d", first)) first = 1;
  if (!$value$plusargs("last_bin=%d", last)) last = 6;
  for (int bin = first; bin <= last; bin++) sweeps.push_back(decode_add(DECODE_LLR, SOFT_TABLE, bin, 1));
  decode_run(sweeps);
endtask
