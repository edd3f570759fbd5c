// RELEASES AS READ BEHIND A HELD DECODED RELEASE
// Four hard decodes, one per core, are timed by the model's layer count to end together, so
// that the check engine takes one, its queue two, and the fourth waits at the release port for a
// check pass. Clean codewords stream in back to back meanwhile, and every one of them must put
// its first beat out within 24 cycles of its last sense beat. The cycles per layer, the fixed
// part of a decode and the sense spacing are measured first, so the layer counts follow from
// them. A round that misses the case is run again with the plan corrected by the ends seen.
localparam int HOL_LATENCY_LIMIT = 24;
localparam int HOL_DECODES = 4;
localparam int HOL_CLEAN = 16;
localparam int HOL_TARGET_TAG = 8;  // clean codeword planned to meet the held decoded release
localparam int HOL_MAX_ITER = 20;
localparam int HOL_SYN_CEILING = 2000;
localparam int HOL_OFFSET = 1;
localparam int HOL_END_SPREAD = 32;  // cycles from the first decode end to the last
localparam int HOL_ROUNDS = 3;
localparam int HOL_SEARCH_TRIES = 6000;  // pages drawn for one layer count
localparam int HOL_SEARCH_WIDEN = 1500;  // draws after which one more layer either side is taken
localparam int HOL_SPACING_JOBS = 4;
localparam int HOL_LONE_TAG = 40;  // calibration tags, away from the round's tags 0 to 19
localparam int HOL_SPACING_TAG = 44;
localparam real HOL_BER_START = 3e-3;

// PORT AND CORE MONITOR
bit                 hol_watch;
longint             hol_last_in[int];  // tag -> TLAST handshake of its sense packet
longint             hol_first_out[int];  // tag -> first data-out beat
longint             hol_decode_end[$];  // first cycle with a core idle after a decode
int                 hol_decode_core[$];
bit [NUM_CORES-1:0] hol_busy_before;
int                 hol_worst;  // over every round
int                 hol_worst_tag;
int                 hol_late_count;

always @(posedge clk) begin
  if (block_reset) begin
    hol_busy_before = '0;
  end else begin
    if (hol_watch) begin
      if (sense_tvalid && sense_tready && sense_tlast)
        hol_last_in[int'(sense_tuser[`PLS_TAG_W-1:0])] = cycle;
      if (data_tvalid && data_tready && !hol_first_out.exists(int'(data_tid)))
        hol_first_out[int'(data_tid)] = cycle;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (hol_busy_before[core] && !core_busy[core]) begin
          hol_decode_end.push_back(cycle);
          hol_decode_core.push_back(core);
        end
      end
    end
    hol_busy_before = core_busy;
  end
end

function automatic void hol_watch_start();
  hol_last_in.delete();
  hol_first_out.delete();
  hol_decode_end.delete();
  hol_decode_core.delete();
  hol_watch = 1;
endfunction

// Every clean codeword of the list against the latency limit
function automatic void hol_check_clean(input int tags[$], input string what);
  foreach (tags[index]) begin
    int tag;
    int latency;
    tag = tags[index];
    if (!hol_last_in.exists(tag) || !hol_first_out.exists(tag)) begin
      error($sformatf("%s: tag %0d has no sense TLAST or no data-out beat", what, tag));
      continue;
    end
    latency = int'(hol_first_out[tag] - hol_last_in[tag]);
    if (latency > hol_worst) begin
      hol_worst = latency;
      hol_worst_tag = tag;
    end
    if (latency > HOL_LATENCY_LIMIT) begin
      hol_late_count++;
      error($sformatf("%s: clean tag %0d: last sense beat in cycle %0d, first data-out beat in cycle %0d, %0d cycles later, limit %0d",
                      what, tag, hol_last_in[tag], hol_first_out[tag], latency,
                      HOL_LATENCY_LIMIT));
    end
  end
endfunction

function automatic string hol_tag_list(input int tags[$]);
  string text;
  text = "";
  foreach (tags[index]) text = {text, $sformatf(" %0d", tags[index])};
  return (text == "") ? " none" : text;
endfunction

// A page at a new location whose hard read the model decodes to OK in `want` layers, drawn at a
// raw BER that follows the layer counts seen. Returns the layers of the page kept, -1 for none.
function automatic int hol_noisy_page(input int die, input int block, input int fmt,
                                      input int want, inout real noise);
  int tolerance;
  tolerance = 0;
  for (int tries = 1; tries <= HOL_SEARCH_TRIES; tries++) begin
    int handle;
    expect_t probe;
    bit decoded;
    handle = make_page_fmt(die, block, 0, 0, PAGE_BER, noise, 0, 0, 0, fmt);
    if (handle < 0) return -1;
    probe = expect_hard_step_fmt(handle, die, fmt);
    if (probe.owned && probe.data_handle >= 0) pls_cw_free(probe.data_handle);
    decoded = probe.status == PLS_STATUS_OK && !probe.bypass;
    if (decoded && probe.layers >= want - tolerance && probe.layers <= want + tolerance)
      return probe.layers;
    if ((decoded && probe.layers > want) || (!decoded && !probe.bypass)) noise = noise * 0.98;
    else noise = noise * 1.02;
    if (tries % HOL_SEARCH_WIDEN == 0) tolerance++;
  end
  return -1;
endfunction

// One decode alone: the cycles from its TLAST handshake to the end of its decode
task automatic hol_lone_decode(input int fmt, input int tag, input int want, output int layers,
                               output longint took);
  real noise;
  int ends;
  bit idle;
  noise = HOL_BER_START;
  took = -1;
  layers = hol_noisy_page(tag % `PLS_DIES, next_block, fmt, want, noise);
  if (layers < 0) begin
    error($sformatf("no page found that decodes in %0d layers", want));
    return;
  end
  hol_watch_start();
  ends = hol_decode_end.size();
  submit_on(tag, tag % `PLS_DIES, next_block, 0, 0, FAULT_NONE, 0, 0);
  next_block++;
  wait_idle(40000, idle);
  hol_watch = 0;
  if (hol_decode_end.size() != ends + 1 || !hol_last_in.exists(tag)) begin
    error($sformatf("lone decode of tag %0d: %0d decode ends seen", tag,
                    hol_decode_end.size() - ends));
    return;
  end
  took = hol_decode_end[ends] - hol_last_in[tag];
  $display("INFO lone decode of %0d layers: ends %0d cycles after its TLAST handshake", layers,
           took);
endtask

// Clean codewords back to back: the cycles between their TLAST handshakes
task automatic hol_sense_spacing(input int fmt, output real spacing);
  int tags[$];
  bit idle;
  string gaps;
  spacing = -1.0;
  hol_watch_start();
  for (int index = 0; index < HOL_SPACING_JOBS; index++) begin
    int tag;
    tag = HOL_SPACING_TAG + index;
    void'(make_page_fmt(tag % `PLS_DIES, next_block, 0, 0, PAGE_CLEAN, 0.0, 0, 0, 0, fmt));
    submit_on(tag, tag % `PLS_DIES, next_block, 0, 0, FAULT_NONE, 0, 0);
    next_block++;
    tags.push_back(tag);
  end
  wait_idle(40000, idle);
  hol_watch = 0;
  hol_check_clean(tags, "spacing");
  gaps = "";
  for (int index = 1; index < HOL_SPACING_JOBS; index++) begin
    if (!hol_last_in.exists(tags[index]) || !hol_last_in.exists(tags[index - 1])) return;
    gaps = {gaps, $sformatf(" %0d", hol_last_in[tags[index]] - hol_last_in[tags[index - 1]])};
  end
  spacing = real'(hol_last_in[tags[HOL_SPACING_JOBS - 1]] - hol_last_in[tags[0]]) /
      real'(HOL_SPACING_JOBS - 1);
  $display("INFO clean %s codewords back to back: TLAST handshakes%s cycles apart", fmt_name(fmt),
           gaps);
endtask

// One round: decode k's layers put its end `planned` cycles after tag 0's TLAST handshake, with
// `fixed` and `per_layer` the measured decode time. Returns the mean end measured from that
// handshake and whether the case was reached.
task automatic hol_round(input int fmt, input int round, input real fixed, input real per_layer,
                         input real spacing, input real planned, output real measured,
                         output bit reached);
  int cols;
  int rows;
  int pass;
  int want[HOL_DECODES];
  int layers[HOL_DECODES];
  int clean[$];
  longint ends[$];
  longint decoded_first[$];
  longint first_end;
  longint last_end;
  longint window_end;
  int window_tags[$];
  string what;
  bit idle;
  real noise;
  cols = fmt_cols(fmt);
  rows = pls_model_rows(fmt);
  pass = cols + 1;
  measured = 0.0;
  reached = 0;
  what = $sformatf("round %0d", round);

  // the four noisy pages, then the clean ones
  noise = HOL_BER_START;
  for (int tag = 0; tag < HOL_DECODES; tag++) begin
    want[tag] = int'((planned - real'(tag) * spacing - fixed) / per_layer);
    if (want[tag] <= rows || want[tag] >= HOL_MAX_ITER * rows) begin
      error($sformatf("%s: tag %0d needs %0d layers, outside %0d to %0d", what, tag, want[tag],
                      rows + 1, HOL_MAX_ITER * rows - 1));
      return;
    end
    layers[tag] = hol_noisy_page(tag, next_block, fmt, want[tag], noise);
    if (layers[tag] < 0) begin
      error($sformatf("%s: no page found that decodes in %0d layers", what, want[tag]));
      return;
    end
    submit_on(tag, tag, next_block, 0, 0, FAULT_NONE, 0, 0);
    next_block++;
  end
  for (int tag = HOL_DECODES; tag < HOL_DECODES + HOL_CLEAN; tag++) begin
    void'(make_page_fmt(tag, next_block, 0, 0, PAGE_CLEAN, 0.0, 0, 0, 0, fmt));
    submit_on(tag, tag, next_block, 0, 0, FAULT_NONE, 0, 0);
    next_block++;
    clean.push_back(tag);
  end
  $display("INFO %s: layers planned %0d %0d %0d %0d, model %0d %0d %0d %0d", what, want[0],
           want[1], want[2], want[3], layers[0], layers[1], layers[2], layers[3]);
  hol_watch_start();
  wait_idle(100000, idle);
  hol_watch = 0;

  // every clean codeword within the limit
  hol_check_clean(clean, what);

  // the four decode ends and the decoded packets
  foreach (hol_decode_end[index]) ends.push_back(hol_decode_end[index]);
  ends.sort();
  if (ends.size() != HOL_DECODES || !hol_last_in.exists(0)) begin
    error($sformatf("%s: %0d decode ends seen, expected %0d", what, ends.size(), HOL_DECODES));
    return;
  end
  for (int tag = 0; tag < HOL_DECODES; tag++) begin
    if (!hol_first_out.exists(tag) || !hol_last_in.exists(tag)) begin
      error($sformatf("%s: decoded tag %0d has no sense TLAST or no data-out beat", what, tag));
      return;
    end
    decoded_first.push_back(hol_first_out[tag]);
    $display("INFO %s: decoded tag %0d, %0d layers, last sense beat in cycle %0d, first data-out beat in cycle %0d",
             what, tag, layers[tag], hol_last_in[tag], hol_first_out[tag]);
  end
  decoded_first.sort();
  first_end = ends[0];
  last_end = ends[HOL_DECODES - 1];
  measured = 0.0;
  foreach (ends[index]) measured += real'(ends[index] - hol_last_in[0]);
  measured = measured / real'(HOL_DECODES);
  $display("INFO %s: decodes ended in cycles %0d %0d %0d %0d (cores %0d %0d %0d %0d), planned %0d cycles after tag 0's TLAST handshake in cycle %0d, seen %0d on average",
           what, ends[0], ends[1], ends[2], ends[3], hol_decode_core[0], hol_decode_core[1],
           hol_decode_core[2], hol_decode_core[3], int'(planned), hol_last_in[0], int'(measured));
  foreach (clean[index])
    if (hol_last_in.exists(clean[index]) && hol_first_out.exists(clean[index]))
      $display("INFO %s: clean tag %0d, last sense beat in cycle %0d, first data-out beat in cycle %0d, latency %0d",
               what, clean[index], hol_last_in[clean[index]], hol_first_out[clean[index]],
               hol_first_out[clean[index]] - hol_last_in[clean[index]]);

  // The case: ends within HOL_END_SPREAD, the third decoded packet more than a pass after the
  // last end, and a clean TLAST handshake after the last end whose release comes before the
  // first check pass can have ended. The check engine takes one release and its queue two, so
  // the fourth decoded release waits at the release port until at least a pass after the first
  // end, and a clean release arriving meanwhile is queued behind it.
  window_end = first_end + pass - HOL_LATENCY_LIMIT;
  foreach (clean[index])
    if (hol_last_in.exists(clean[index]) && hol_last_in[clean[index]] >= last_end &&
        hol_last_in[clean[index]] < window_end)
      window_tags.push_back(clean[index]);
  $display("METRIC release_hol_decode_end_first %0d", first_end);
  $display("METRIC release_hol_decode_end_last %0d", last_end);
  $display("METRIC release_hol_decode_end_spread_cycles %0d", last_end - first_end);
  $display("METRIC release_hol_third_decoded_after_last_end_cycles %0d",
           decoded_first[2] - last_end);
  $display("INFO %s: the fourth decoded release waits at least %0d cycles for the check queue",
           what, first_end + pass - last_end);
  $display("INFO %s: clean TLAST handshakes from cycle %0d to %0d: %0d (tags%s)", what, last_end,
           window_end - 1, window_tags.size(),
           hol_tag_list(window_tags));
  reached = (last_end - first_end <= HOL_END_SPREAD) && (decoded_first[2] - last_end > pass) &&
      (window_tags.size() > 0);
  $display("INFO %s: case %s (end spread %0d, limit %0d; third decoded packet %0d cycles after the last end, a pass is %0d; %0d clean TLAST handshakes in the window)",
           what, reached ? "reached" : "not reached", last_end - first_end, HOL_END_SPREAD,
           decoded_first[2] - last_end, pass, window_tags.size());
endtask

task automatic test_release_hol();
  int fmt;
  int rows;
  int cols;
  int lone_layers[2];
  longint lone_took[2];
  real per_layer;
  real fixed;
  real spacing;
  real planned;
  real measured;
  bit reached;
  int target;
  real place;
  fmt = (format_mask != 0) ? 1 : 0;
  rows = pls_model_rows(fmt);
  cols = fmt_cols(fmt);
  hol_worst = -1;
  hol_worst_tag = -1;
  hol_late_count = 0;

  // BF off, MAX_ITER 20, stall rule off, offset 1, SYN_CEILING 2000, ports always ready and
  // every read request taken at once
  burst_settings();
  rd_ready_pct = 100;
  set_bf_config(0, cfg_bf_weight_limit, cfg_bf_max_iter);
  cfg_max_iter = HOL_MAX_ITER;
  cfg_stall_iters = 0;
  cfg_offset = HOL_OFFSET;
  burst_write_decode(HOL_MAX_ITER);
  set_syn_ceiling(HOL_SYN_CEILING);

  // Two lone decodes three iterations apart give the cycles per layer and the fixed part
  hol_lone_decode(fmt, HOL_LONE_TAG, rows + rows / 2, lone_layers[0], lone_took[0]);
  hol_lone_decode(fmt, HOL_LONE_TAG + 1, 4 * rows + rows / 2, lone_layers[1], lone_took[1]);
  hol_sense_spacing(fmt, spacing);
  if (lone_took[0] < 0 || lone_took[1] < 0 || lone_layers[1] <= lone_layers[0] || spacing <= 0.0)
  begin
    error("calibration failed");
    return;
  end
  per_layer = real'(lone_took[1] - lone_took[0]) / real'(lone_layers[1] - lone_layers[0]);
  fixed = real'(lone_took[0]) - per_layer * real'(lone_layers[0]);
  $display("INFO %s: %.2f cycles per layer, %.1f fixed, TLAST handshakes %.1f cycles apart",
           fmt_name(fmt), per_layer, fixed, spacing);

  // The decodes end so that the target's TLAST handshake lands halfway through the window in
  // which the fourth decoded release waits. With +hol_vary the seed picks the target among
  // tags 6 to 10 and its place from a tenth to nine tenths of the window, so that the decode
  // lengths and the wait behind the held release differ from seed to seed.
  target = HOL_TARGET_TAG;
  place = 0.5;
  if ($test$plusargs("hol_vary")) begin
    target = $urandom_range(10, 6);
    place = real'($urandom_range(90, 10)) / 100.0;
  end
  planned = real'(target) * spacing - real'(cols + 1 - HOL_LATENCY_LIMIT) * place;
  $display("INFO target tag %0d, %.2f of the way through the window", target, place);
  reached = 0;
  for (int round = 0; round < HOL_ROUNDS && !reached; round++) begin
    hol_round(fmt, round, fixed, per_layer, spacing, planned, measured, reached);
    if (!reached) fixed += measured - planned;
  end
  if (!reached) error($sformatf("the case was not reached in %0d rounds", HOL_ROUNDS));
  $display("INFO worst clean latency %0d cycles (tag %0d), %0d clean codewords over the limit",
           hol_worst, hol_worst_tag, hol_late_count);
  $display("METRIC release_hol_latency_cycles %0d", hol_worst);
  $display("METRIC release_hol_worst_tag %0d", hol_worst_tag);
  $display("METRIC release_hol_late_codewords %0d", hol_late_count);
endtask
