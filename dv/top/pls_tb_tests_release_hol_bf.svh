// CLEAN CODEWORDS BEHIND A HELD DECODED RELEASE, BF TIER ON
localparam int HOLBF_LATENCY_LIMIT = 24;
localparam int HOLBF_HOLD = 10000000;  // a held packet's delay, replaced by the test
localparam int HOLBF_CLEAN_DEFAULT = 6;
localparam int HOLBF_STEP_DEFAULT = 8;  // cycles between the gaps that the sweep tries
localparam int HOLBF_REACHED_WAIT = 10;  // cycles a decoded release must wait to count
localparam int HOLBF_LAUNCH = 40;  // cycles from the plan to the first packet
int holbf_flips_bf = 8;  // bit errors of a page that the engine decodes
int holbf_flips_core = 10;  // fewest bit errors of a page that a core decodes
int holbf_core_limit = 36;  // BF_WEIGHT_LIMIT of the test, for 4 KiB

// PORT MONITOR
bit     holbf_watch;
longint holbf_tlast[int];  // tag -> last sense beat
longint holbf_first_out[int];  // tag -> first data-out beat
longint holbf_last_out[int];  // tag -> TLAST handshake on data out
int     holbf_cpl_count[int];

// Release checker requests, seen at its request ports as the bounded-wait tests see them
typedef struct {
  int     tag;
  bit     bf;
  longint presented;
  longint taken;
} holbf_request_t;
holbf_request_t holbf_requests[$];
longint       holbf_decoded_since;
longint       holbf_bf_since;

always @(posedge clk) begin
  if (block_reset) begin
    holbf_decoded_since = -1;
    holbf_bf_since = -1;
  end else if (holbf_watch) begin
    if (sense_tvalid && sense_tready && sense_tlast)
      holbf_tlast[int'(sense_tuser[`PLS_TAG_W-1:0])] = cycle;
    if (data_tvalid && data_tready) begin
      int tag;
      tag = int'(data_tid);
      if (!holbf_first_out.exists(tag)) holbf_first_out[tag] = cycle;
      if (data_tlast) holbf_last_out[tag] = cycle;
    end
    if (cpl_valid && cpl_ready) begin
      if (!holbf_cpl_count.exists(int'(cpl_tag))) holbf_cpl_count[int'(cpl_tag)] = 0;
      holbf_cpl_count[int'(cpl_tag)]++;
    end
`ifndef PLS_GATE_LEVEL
    if (release_decoded_valid) begin
      if (holbf_decoded_since < 0) holbf_decoded_since = cycle;
      if (release_decoded_ready) begin
        holbf_request_t request;
        request.tag = int'(release_decoded_tag);
        request.bf = 0;
        request.presented = holbf_decoded_since;
        request.taken = cycle;
        holbf_requests.push_back(request);
        if (trace)
          $display("TRACE %0d check queue: decoded release tag %0d taken, presented in %0d",
                   cycle, request.tag, request.presented);
        holbf_decoded_since = -1;
      end
    end
    if (release_bf_valid) begin
      if (holbf_bf_since < 0) holbf_bf_since = cycle;
      if (release_bf_ready) begin
        holbf_request_t request;
        request.tag = int'(u_dut.u_release.s_brel_tag);
        request.bf = 1;
        request.presented = holbf_bf_since;
        request.taken = cycle;
        holbf_requests.push_back(request);
        if (trace)
          $display("TRACE %0d check queue: BF release tag %0d taken, presented in %0d", cycle,
                   request.tag, request.presented);
        holbf_bf_since = -1;
      end
    end
`endif
  end
end

function automatic void holbf_watch_start();
  holbf_tlast.delete();
  holbf_first_out.delete();
  holbf_last_out.delete();
  holbf_cpl_count.delete();
  holbf_requests.delete();
  holbf_decoded_since = -1;
  holbf_bf_since = -1;
  holbf_watch = 1;
endfunction

// PAGES
// A fresh page of the format whose hard read the model ends OK. Kind "B" is decoded by the BF
// engine in exactly `target` iterations. Kind "H" is decoded by a core because its syndrome
// weight is above BF_WEIGHT_LIMIT, in `target` layers of the model's decoder give or take
// HOLBF_LAYER_SLACK. Returns the model's iterations or layers, or -1 when no page was found.
localparam int HOLBF_LAYER_SLACK = 3;

function automatic int holbf_page(input int die, input int block, input int fmt, input byte kind,
                                input int target);
  int cols;
  cols = fmt_cols(fmt);
  for (int attempt = 0; attempt < 2000; attempt++) begin
    int handle;
    int flips;
    expect_t want;
    bit fits;
    int got;
    flips = (kind == "H") ? holbf_flips_core + (attempt % 8) :
        (kind == "N") ? target + (attempt % 8) : holbf_flips_bf + 2 * (target - 1) + (attempt % 4);
    if (kind == "F") begin
      handle = make_page_fmt(die, block, 0, 0, PAGE_NO_CRC, 0.0, 0, 0, 0, fmt);
      void'(pls_cw_flip_n(handle, flips, 0, cols - 1));
    end else begin
      handle = make_page_fmt(die, block, 0, 0, PAGE_FLIPS, 0.0, flips, 0, cols - 1, fmt);
    end
    want = expect_hard_step_fmt(handle, die, fmt);
    if (kind == "B") begin
      got = target;
      fits = want.status == PLS_STATUS_OK && !want.bypass &&
          want.bf_trail == $sformatf("c%0dp ", target);
    end else if (kind == "N") begin
      got = want.layers;
      fits = want.status == PLS_STATUS_OK && want.bf_trail == $sformatf("n%0d ", cfg_bf_max_iter);
    end else if (kind == "F") begin
      got = want.layers;
      fits = want.status == PLS_STATUS_UNCORRECTABLE && want.bf_trail == $sformatf("c%0df ", target)
          && want.layers > 0 && want.stop_reason == PLS_STOP_CONVERGED;
    end else begin
      got = want.layers;
      fits = want.status == PLS_STATUS_OK && !want.bypass && want.bf_trail == "" &&
          want.layers >= target - HOLBF_LAYER_SLACK && want.layers <= target + HOLBF_LAYER_SLACK;
    end
    if (want.owned && want.data_handle >= 0) pls_cw_free(want.data_handle);
    if (fits) return got;
  end
  return -1;
endfunction

// The noisy pages of a pattern such as "B1B1H40B1H17+120": a kind letter, then the layers of a
// core page or the iterations of a BF page, and optionally + and the idle cycles of the sense
// port before its packet.
function automatic void holbf_parse(input string pattern, output byte kinds[$], output int targets[$],
                                  output int delays[$]);
  int index;
  kinds.delete();
  targets.delete();
  delays.delete();
  index = 0;
  while (index < pattern.len()) begin
    byte kind;
    int value;
    kind = pattern[index];
    index++;
    value = 0;
    while (index < pattern.len() && pattern[index] >= "0" && pattern[index] <= "9") begin
      value = value * 10 + (pattern[index] - "0");
      index++;
    end
    if ((kind != "B" && kind != "H" && kind != "F" && kind != "N") || value <= 0)
      error($sformatf("pattern %s: cannot read it at place %0d", pattern, index));
    kinds.push_back(kind);
    targets.push_back(value);
    value = 0;
    if (index < pattern.len() && pattern[index] == "+") begin
      index++;
      while (index < pattern.len() && pattern[index] >= "0" && pattern[index] <= "9") begin
        value = value * 10 + (pattern[index] - "0");
        index++;
      end
    end
    delays.push_back(value);
  end
endfunction

// Pages of the noisy tokens, made once and read again in every round
int holbf_page_block[int];  // token -> block of its stored page
int holbf_page_value[int];  // token -> model iterations or layers

// ONE ROUND
// The noisy pages of `pattern` are read in that order and their packets sent back to back from
// the plan on, and the clean codewords' packets follow after `gap` idle cycles of the port.
// Returns the longest clean latency, the longest wait of a decoded release at the release
// checker with the cycles from its request to its packet's first beat (-1 for none), and
// whether a clean last sense beat fell inside a wait of HOLBF_REACHED_WAIT cycles or more.
task automatic holbf_round(input int fmt, input string pattern, input int clean, input int gap,
                         input int shift_token, input int shift, output int worst,
                         output int worst_tag, output int held_wait, output int held_delay,
                         output bit reached);
  int noisy;
  byte kinds[$];
  int targets[$];
  int delays[$];
  int tags[$];
  longint due;
  bit [`PLS_RID_W-1:0] rids[int];
  int logged;
  longint base;
  bit idle;
  int cols;
  cols = fmt_cols(fmt);
  holbf_parse(pattern, kinds, targets, delays);
  if (shift_token >= 0 && shift_token < delays.size()) delays[shift_token] += shift;
  noisy = kinds.size();
  worst = -1;
  worst_tag = -1;
  held_wait = 0;
  held_delay = -1;
  reached = 0;
  holbf_watch_start();
  logged = read_log.size();

  // noisy pages, then clean ones, tags in sense order
  for (int index = 0; index < noisy + clean; index++) begin
    int tag;
    int die;
    int got;
    tag = index;
    die = index % `PLS_DIES;
    if (index < noisy) begin
      if (!holbf_page_block.exists(index)) begin
        got = holbf_page(die, next_block, fmt, kinds[index], targets[index]);
        if (got < 0) begin
          error($sformatf("no page of kind %c and %0d found", kinds[index], targets[index]));
          return;
        end
        $display("INFO tag %0d: page of kind %c, model %0d %s", tag, kinds[index], got,
                 (kinds[index] == "B") ? "engine iterations" : "core layers");
        holbf_page_block[index] = next_block;
        holbf_page_value[index] = got;
        next_block++;
      end
      tag_in_use[tag] = 1;
      submit_on(tag, die, holbf_page_block[index], 0, 0, FAULT_SLOW, HOLBF_HOLD, 1);
    end else begin
      void'(make_page_fmt(die, next_block, 0, 0, PAGE_CLEAN, 0.0, 0, 0, 0, fmt));
      tag_in_use[tag] = 1;
      submit_on(tag, die, next_block, 0, 0, FAULT_SLOW, HOLBF_HOLD, 0);
      next_block++;
    end
    tags.push_back(tag);
  end
  for (int waited = 0; waited < 5000 && read_log.size() < logged + noisy + clean; waited++)
    @(posedge clk);
  if (read_log.size() != logged + noisy + clean) begin
    error($sformatf("%0d of %0d read requests taken", read_log.size() - logged, noisy + clean));
    return;
  end
  for (int index = logged; index < read_log.size(); index++)
    rids[int'(read_log[index].rid[`PLS_TAG_W-1:0])] = read_log[index].rid;

  // the noisy packets from the plan on, and the clean ones `gap` cycles after them
  wait_cycles(1);
  base = cycle + HOLBF_LAUNCH;
  due = base;
  for (int index = 0; index < noisy; index++) begin
    due += delays[index];
    burst_packet_due(rids[index], due);
    due += cols + 8;
  end
  for (int index = noisy; index < noisy + clean; index++)
    burst_packet_due(rids[index], due + gap);
  wait_idle(60000, idle);
  holbf_watch = 0;

  // clean latencies
  for (int index = noisy; index < noisy + clean; index++) begin
    int latency;
    if (!holbf_tlast.exists(index) || !holbf_first_out.exists(index)) begin
      error($sformatf("clean tag %0d: no last sense beat or no data-out beat", index));
      continue;
    end
    latency = int'(holbf_first_out[index] - holbf_tlast[index]);
    if (latency > worst) begin
      worst = latency;
      worst_tag = index;
    end
  end

  // decoded releases that waited at the release checker, and clean codewords behind them
  foreach (holbf_requests[index]) begin
    holbf_request_t request;
    int waited;
    request = holbf_requests[index];
    waited = int'(request.taken - request.presented);
    if (request.bf) continue;
    if (waited > held_wait) begin
      held_wait = waited;
      held_delay = holbf_first_out.exists(request.tag) ?
          int'(holbf_first_out[request.tag] - request.presented) : -1;
    end
    if (waited < HOLBF_REACHED_WAIT) continue;
    for (int tag = noisy; tag < noisy + clean; tag++)
      if (holbf_tlast.exists(tag) && holbf_tlast[tag] >= request.presented &&
          holbf_tlast[tag] < request.taken)
        reached = 1;
  end
  if (trace || worst > HOLBF_LATENCY_LIMIT) begin
    foreach (holbf_requests[index])
      $display("INFO   check queue request: %s tag %0d presented in cycle %0d, taken in %0d",
               holbf_requests[index].bf ? "BF" : "decoded", holbf_requests[index].tag,
               holbf_requests[index].presented, holbf_requests[index].taken);
    foreach (tags[index])
      $display("INFO   tag %0d %s: last sense beat %0d, first data beat %0d, TLAST %0d",
               tags[index], (index < noisy) ? $sformatf("%c", kinds[index]) : "clean",
               holbf_tlast.exists(index) ? holbf_tlast[index] : -1,
               holbf_first_out.exists(index) ? holbf_first_out[index] : -1,
               holbf_last_out.exists(index) ? holbf_last_out[index] : -1);
  end
endtask

// Pages that the BF engine decodes and pages that a core decodes are read back to back, so that
// their BF release requests and decoded release requests meet at the check queue, and clean
// codewords with a good CRC follow back to back. A decoded release that waits at the release
// checker for room must not hold a release as read, so every clean codeword's first data-out
// beat must come within 24 cycles of its last sense beat (interface note, Decoded data out).
// Data out and completions are always ready. The sense packets are held in the channel model and
// sent from a plan, and the idle gap before the clean codewords is swept over one sense packet.
// A round reaches the case when a decoded release waits HOLBF_REACHED_WAIT cycles or more at the
// checker with a clean last sense beat inside the wait, and at least one round must reach it.
//
// +pattern gives the noisy pages in sense order: B<n> a page that the engine decodes in n
// iterations, H<n> a page above BF_WEIGHT_LIMIT that a core decodes in about n layers,
// F<n> a page with a wrong CRC on which the engine converges in n iterations, fails the check and
// falls back to a core, and N<n> a page with at least n bit errors on which the engine stops at
// BF_MAX_ITER and a core decodes. +<cycles> after a page idles the port before its packet.
// +explore sweeps that idle time of one page instead (+explore_token, +explore_from,
// +explore_to, +explore_step) to search for a timing.
task automatic test_release_hol_bf();
  int fmt;
  int clean;
  int step;
  int sweep;
  string pattern;
  int worst;
  int worst_gap;
  int rounds_reached;
  int rounds_late;
  int held_most;
  int held_delay_most;
  fmt = (format_mask != 0) ? 1 : 0;
  if (!$value$plusargs("clean=%d", clean)) clean = HOLBF_CLEAN_DEFAULT;
  if (!$value$plusargs("step=%d", step)) step = HOLBF_STEP_DEFAULT;
  void'($value$plusargs("flips_bf=%d", holbf_flips_bf));
  void'($value$plusargs("flips_core=%d", holbf_flips_core));
  void'($value$plusargs("core_limit=%d", holbf_core_limit));
  if (!$value$plusargs("pattern=%s", pattern)) pattern = "H30B1B1B1B1";
  sweep = fmt_cols(fmt) + 8;
  burst_settings();
  rd_ready_pct = 100;
  begin
    int bf_max_iter;
    if (!$value$plusargs("bf_max_iter=%d", bf_max_iter)) bf_max_iter = cfg_bf_max_iter;
    set_bf_config(1, (fmt != 0) ? 2 * holbf_core_limit : holbf_core_limit, bf_max_iter);
  end

  if ($test$plusargs("explore")) begin
    int token;
    int from;
    int to;
    int by;
    int gap;
    void'($value$plusargs("explore_token=%d", token));
    void'($value$plusargs("explore_from=%d", from));
    void'($value$plusargs("explore_to=%d", to));
    void'($value$plusargs("explore_step=%d", by));
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    for (int shift = from; shift <= to; shift += by) begin
      int latency;
      int tag;
      int held;
      int delay;
      bit reached;
      holbf_round(fmt, pattern, clean, gap, token, shift, latency, tag, held, delay, reached);
      $display("EXPLORE shift %0d: latency %0d (tag %0d), decoded wait %0d, reached %0b", shift,
               latency, tag, held, reached);
    end
    return;
  end
  worst = -1;
  worst_gap = 0;
  rounds_reached = 0;
  rounds_late = 0;
  held_most = 0;
  held_delay_most = -1;
  for (int gap = 0; gap < sweep; gap += step) begin
    int latency;
    int tag;
    int held;
    int delay;
    bit reached;
    holbf_round(fmt, pattern, clean, gap, -1, 0, latency, tag, held, delay, reached);
    if (errors > 0 && latency < 0) break;
    $display("INFO gap %0d: longest clean latency %0d (tag %0d), longest decoded wait at the checker %0d, clean codeword inside it %0b",
             gap, latency, tag, held, reached);
    if (reached) rounds_reached++;
    if (held > held_most) begin
      held_most = held;
      held_delay_most = delay;
    end
    if (latency > HOLBF_LATENCY_LIMIT) rounds_late++;
    if (latency > worst) begin
      worst = latency;
      worst_gap = gap;
    end
  end
  $display("METRIC release_hol_bf_latency_cycles %0d", worst);
  $display("METRIC release_hol_bf_decoded_wait_cycles %0d", held_most);
  $display("METRIC release_hol_bf_held_packet_delay_cycles %0d", held_delay_most);
  $display("METRIC release_hol_bf_rounds_reached %0d", rounds_reached);
  if (rounds_reached == 0)
    error($sformatf("the case was not reached: in no round did a decoded release wait %0d cycles or more at the release checker with a clean last sense beat inside the wait (longest decoded wait %0d cycles)",
                    HOLBF_REACHED_WAIT, held_most));
  if (worst > HOLBF_LATENCY_LIMIT)
    error($sformatf("%0d rounds with a clean codeword later than %0d cycles, worst %0d at gap %0d",
                    rounds_late, HOLBF_LATENCY_LIMIT, worst, worst_gap));
endtask
