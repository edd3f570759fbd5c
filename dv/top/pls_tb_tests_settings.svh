// SETTINGS ACROSS THEIR SAMPLING CYCLE
// A probe job runs among clean background jobs while one setting is written, with the write's
// later handshake H swept across the point at which the probe samples it. The model gives the
// probe's completion for the old and for the new value. At an exact sampling point B (the last
// H that is seen), k = H - B <= 0 must give the new value and k > 0 the old one. A window from
// S0 to S1 must give the new value for H <= S0 and the old one for H >= S1, and either in
// between, where both are counted. Every k from -3 to +3 around each point must be reached.

localparam int SWEEP_SPAN = 3;
localparam int SWEEP_BINS = 2 * SWEEP_SPAN + 1;
localparam int PROBE_DIE = 30;
localparam int MEMBER_DIE = 31;
localparam int BACKGROUND_DIES = 28;
localparam int MARK_BEAT = 130;  // beat of a probe packet from which a write is timed
localparam int PROBE_ENTRY = 20;  // retry entry of the probe die in the entry sweep
localparam int BAD_ENTRY = 24;  // retry entry whose offsets spoil the read
localparam bit [`PLS_OFFSETS_W-1:0] BAD_OFFSETS = {7{8'd90}};
localparam int SLOW_DELAY = 3000;  // extra cycles of the probe packet in the timeout sweep
localparam int SHORT_TIMEOUT = 1500;
localparam int SWEEP_QLC_CLASS = 2;  // class of the probe in the SOFT_DELTA_QLC sweep, made QLC

typedef enum int {
  SWEEP_SYN_CEILING,
  SWEEP_ERASED_THRESHOLD,
  SWEEP_RETRY_LIMIT,
  SWEEP_SOFT_EN,
  SWEEP_REBUILD_EN,
  SWEEP_STRIPE_MASK,
  SWEEP_STICKY,
  SWEEP_RETRY_ENTRY,
  SWEEP_SOFT_DELTA,
  SWEEP_READ_TIMEOUT,
  SWEEP_LLR,
  SWEEP_SOFT_DELTA_QLC
} sweep_kind_t;

// PROBE LOCATION
// The same page serves every probe of one sweep.
bit sweep_location_valid;
int sweep_block;
int sweep_page;
int sweep_cw;
int sweep_figure;

// PROBE MONITOR
int     probe_tag = -1;
bit     probe_job_seen;
longint probe_valid_first;  // first cycle the probe descriptor is valid
longint probe_accept;  // its handshake, -1 before
longint probe_rise[$];  // m_rd_valid rises with each probe read request
longint probe_issue[$];  // handshake of each probe read request
bit [`PLS_OFFSETS_W-1:0] probe_offsets[$];
int     probe_delta[$];
longint probe_mark[$];  // beat MARK_BEAT of each probe sense packet
longint probe_tlast[$];  // TLAST handshake of each probe sense packet
longint probe_shown[$];  // probe read request rises and the first cycle of its completion
longint probe_shown_data;  // first cycle of a probe data beat, -1 for none
bit     probe_cpl_seen;
bit     probe_back_to_back;  // a probe request rose in the cycle after a handshake
bit     rd_valid_before;
bit     rd_taken_before;
bit     sense_open;
int     sense_beat;
int     sense_tag;
longint last_job_taken;  // latest descriptor handshake

function automatic void probe_clear(input int tag);
  probe_tag = tag;
  probe_job_seen = 0;
  probe_valid_first = -1;
  probe_accept = -1;
  probe_rise.delete();
  probe_issue.delete();
  probe_offsets.delete();
  probe_delta.delete();
  probe_mark.delete();
  probe_tlast.delete();
  probe_shown.delete();
  probe_shown_data = -1;
  probe_cpl_seen = 0;
  probe_back_to_back = 0;
endfunction

always @(posedge clk) begin
  if (block_reset) begin
    rd_valid_before = 0;
    rd_taken_before = 0;
    sense_open = 0;
  end else begin
    if (job_valid && job_ready) last_job_taken = cycle;
    if (probe_tag >= 0) begin
      if (job_valid && int'(job_tag) == probe_tag && !probe_job_seen) begin
        probe_job_seen = 1;
        probe_valid_first = cycle;
      end
      if (job_valid && job_ready && int'(job_tag) == probe_tag) probe_accept = cycle;
      if (rd_valid && int'(rd_id[`PLS_TAG_W-1:0]) == probe_tag &&
          (!rd_valid_before || rd_taken_before)) begin
        probe_rise.push_back(cycle);
        probe_shown.push_back(cycle);
        probe_offsets.push_back(rd_offsets);
        probe_delta.push_back(int'(rd_soft_delta));
        if (rd_valid_before) probe_back_to_back = 1;
      end
      if (rd_valid && rd_ready && int'(rd_id[`PLS_TAG_W-1:0]) == probe_tag)
        probe_issue.push_back(cycle);
      if (data_tvalid && int'(data_tid) == probe_tag && probe_shown_data < 0)
        probe_shown_data = cycle;
      if (cpl_valid && int'(cpl_tag) == probe_tag && !probe_cpl_seen) begin
        probe_cpl_seen = 1;
        probe_shown.push_back(cycle);
      end
    end
    if (sense_tvalid && sense_tready) begin
      if (!sense_open) begin
        sense_open = 1;
        sense_beat = 0;
        sense_tag = int'(sense_tuser[`PLS_TAG_W-1:0]);
      end
      if (sense_tag == probe_tag && sense_beat == MARK_BEAT) probe_mark.push_back(cycle);
      if (sense_tlast) begin
        if (sense_tag == probe_tag) probe_tlast.push_back(cycle);
        sense_open = 0;
      end
      sense_beat++;
    end
    rd_valid_before = rd_valid;
    rd_taken_before = rd_valid && rd_ready;
  end
end

// First cycle after `from` in which the probe shows an outcome at a port
function automatic longint probe_shown_after(input longint from, input bit with_data);
  longint first;
  first = -1;
  foreach (probe_shown[index]) if (probe_shown[index] > from && (first < 0 || probe_shown[index] < first)) first = probe_shown[index];
  if (with_data && probe_shown_data > from && (first < 0 || probe_shown_data < first)) first = probe_shown_data;
  return first;
endfunction

// COUNTS
localparam int SWEEP_KINDS = 12;
string sweep_names[SWEEP_KINDS];
int    exact_hits[SWEEP_KINDS][SWEEP_BINS];  // exact point, by k
int    start_hits[SWEEP_KINDS][SWEEP_BINS];  // window start, by H - S0
int    end_hits[SWEEP_KINDS][SWEEP_BINS];  // window end, by H - S1
int    inside_new[SWEEP_KINDS];  // writes inside a window that the probe saw
int    inside_old[SWEEP_KINDS];  // and did not see
int    sweep_mismatch;
int    quiet_probes[SWEEP_KINDS];  // probes run with the background paused

function automatic void sweep_names_init();
  sweep_names[SWEEP_SYN_CEILING] = "SYN_CEILING";
  sweep_names[SWEEP_ERASED_THRESHOLD] = "ERASED_THRESHOLD";
  sweep_names[SWEEP_RETRY_LIMIT] = "RETRY_LIMIT";
  sweep_names[SWEEP_SOFT_EN] = "SOFT_EN";
  sweep_names[SWEEP_REBUILD_EN] = "REBUILD_EN";
  sweep_names[SWEEP_STRIPE_MASK] = "STRIPE_MASK";
  sweep_names[SWEEP_STICKY] = "STICKY";
  sweep_names[SWEEP_RETRY_ENTRY] = "retry entry";
  sweep_names[SWEEP_SOFT_DELTA] = "SOFT_DELTA";
  sweep_names[SWEEP_READ_TIMEOUT] = "READ_TIMEOUT";
  sweep_names[SWEEP_LLR] = "LLR";
  sweep_names[SWEEP_SOFT_DELTA_QLC] = "SOFT_DELTA_QLC";
endfunction

// The soft step sweeps read the step from the probe's soft request.
function automatic bit sweep_soft_step(input sweep_kind_t kind);
  return kind == SWEEP_SOFT_DELTA || kind == SWEEP_SOFT_DELTA_QLC;
endfunction

// The probe of the SOFT_DELTA_QLC sweep is a QLC job, every other probe a TLC job of class 0.
function automatic int sweep_probe_class(input sweep_kind_t kind);
  return (kind == SWEEP_SOFT_DELTA_QLC) ? SWEEP_QLC_CLASS : 0;
endfunction

function automatic bit sweep_decodes(input sweep_kind_t kind);
  return kind == SWEEP_SYN_CEILING || kind == SWEEP_ERASED_THRESHOLD || kind == SWEEP_LLR;
endfunction

function automatic bit sweep_by_descriptor(input sweep_kind_t kind);
  return kind == SWEEP_STICKY || kind == SWEEP_RETRY_ENTRY || kind == SWEEP_READ_TIMEOUT;
endfunction

function automatic bit sweep_window(input sweep_kind_t kind);
  return !(kind == SWEEP_RETRY_ENTRY || sweep_soft_step(kind) || kind == SWEEP_READ_TIMEOUT);
endfunction

function automatic bit sweep_bins_full(input sweep_kind_t kind);
  for (int bin = 0; bin < SWEEP_BINS; bin++) begin
    if (sweep_window(kind)) begin
      if (start_hits[kind][bin] == 0 || end_hits[kind][bin] == 0) return 0;
    end else if (exact_hits[kind][bin] == 0) begin
      return 0;
    end
  end
  return 1;
endfunction

// BACKGROUND TRAFFIC
// Clean pages read at entry 0 of class 0 on dies 0 to 27, which no swept value reaches: they
// pass at the sticky read with a zero syndrome.
bit sweep_running;
bit sweep_background_hold;
int sweep_background_jobs;

task automatic sweep_background();
  while (sweep_running) begin
    int active;
    active = 0;
    foreach (expected[tag]) if (tag != probe_tag) active++;
    if (!sweep_background_hold && job_queue.size() == 0 && active < 8) begin
      int tag;
      int die;
      int block;
      int page;
      int cw;
      wait_free_tag(tag);
      die = $urandom_range(BACKGROUND_DIES - 1, 0);
      block = next_block++;
      page = middle_page();
      cw = $urandom_range(3, 0);
      void'(make_page(die, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
      submit_on(tag, die, block, page, cw, FAULT_NONE, 0, 0);
      sweep_background_jobs++;
    end
    wait_cycles($urandom_range(20, 1));
  end
endtask

// BLOCK STATE OF THE SWEEP
bit ctl_soft;
bit ctl_rebuild;
int sweep_retry_limit;
int sweep_soft_delta;
int sweep_mask;
int decode_noise;
int default_ceiling;

task automatic write_control();
  axil_write(`PLS_REG_CONTROL, (32'd1 << `PLS_CTRL_ENABLE) | (32'(ctl_soft) << `PLS_CTRL_SOFT_EN) |
                                   (32'(ctl_rebuild) << `PLS_CTRL_REBUILD_EN) |
                                   PLS_CONTROL_CRC_INSERT_MASK);
endtask

task automatic write_retry_entry(input int entry, input bit [`PLS_OFFSETS_W-1:0] offsets,
                                 input bit word_one);
  if (!word_one) axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_RETRY_BASE + 8 * entry), offsets[31:0]);
  else axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_RETRY_BASE + 8 * entry + 4), {8'd0, offsets[55:32]});
endtask

// The old (0) or new (1) value of a sweep, as written and as the model takes it
function automatic int sweep_value(input sweep_kind_t kind, input bit new_value, input int handle);
  case (kind)
    SWEEP_SYN_CEILING: return new_value ? handle : cfg_syn_ceiling;
    SWEEP_ERASED_THRESHOLD: return new_value ? handle : handle - 1;
    SWEEP_RETRY_LIMIT: return new_value ? 1 : 2;
    SWEEP_SOFT_EN: return new_value ? 0 : 1;
    SWEEP_REBUILD_EN: return new_value ? 1 : 0;
    SWEEP_STRIPE_MASK: return new_value ? (1 << PROBE_DIE) : ((1 << PROBE_DIE) | (1 << MEMBER_DIE));
    SWEEP_STICKY: return new_value ? BAD_ENTRY : 0;
    SWEEP_RETRY_ENTRY: return int'(new_value);
    SWEEP_SOFT_DELTA: return new_value ? 60 : cfg_soft_delta;
    SWEEP_SOFT_DELTA_QLC: return new_value ? 40 : cfg_soft_delta_qlc;
    SWEEP_READ_TIMEOUT: return new_value ? SHORT_TIMEOUT : cfg_read_timeout;
    default: return new_value ? 1 : pls_model_default_llr(0, 0);
  endcase
endfunction

function automatic void sweep_model(input sweep_kind_t kind, input int value);
  case (kind)
    SWEEP_SYN_CEILING: void'(pls_cfg_set(PLS_CFG_SYN_CEILING, value));
    SWEEP_ERASED_THRESHOLD: void'(pls_cfg_set(PLS_CFG_ERASED_THRESHOLD, value));
    SWEEP_RETRY_LIMIT: void'(pls_cfg_set(PLS_CFG_RETRY_LIMIT, value));
    SWEEP_SOFT_EN: void'(pls_cfg_set(PLS_CFG_SOFT_EN, value));
    SWEEP_REBUILD_EN: void'(pls_cfg_set(PLS_CFG_REBUILD_EN, value));
    SWEEP_STRIPE_MASK: void'(pls_cfg_set(PLS_CFG_STRIPE_MASK, value));
    SWEEP_STICKY: void'(pls_cfg_set_sticky(PROBE_DIE, value));
    SWEEP_RETRY_ENTRY: void'(pls_cfg_set_retry(0, PROBE_ENTRY, value ? BAD_OFFSETS : '0, 0));
    SWEEP_SOFT_DELTA: void'(pls_cfg_set(PLS_CFG_SOFT_DELTA, value));
    SWEEP_SOFT_DELTA_QLC: void'(pls_cfg_set(PLS_CFG_SOFT_DELTA_QLC, value));
    SWEEP_LLR: void'(pls_cfg_set_llr(0, 0, value));
    default: ;
  endcase
endfunction

task automatic sweep_write(input sweep_kind_t kind, input int value);
  case (kind)
    SWEEP_SYN_CEILING: axil_write(`PLS_REG_SYN_CEILING, value);
    SWEEP_ERASED_THRESHOLD: axil_write(`PLS_REG_ERASED_THRESHOLD, value);
    SWEEP_RETRY_LIMIT: axil_write(`PLS_REG_RETRY, (value << PLS_RETRY_LIMIT_SHIFT) |
                                                     (sweep_soft_delta << PLS_RETRY_SOFT_DELTA_SHIFT));
    SWEEP_SOFT_DELTA: axil_write(`PLS_REG_RETRY, (sweep_retry_limit << PLS_RETRY_LIMIT_SHIFT) |
                                                    (value << PLS_RETRY_SOFT_DELTA_SHIFT));
    SWEEP_SOFT_DELTA_QLC: axil_write(`PLS_REG_SOFT_QLC, value);
    SWEEP_SOFT_EN: begin
      ctl_soft = value != 0;
      write_control();
    end
    SWEEP_REBUILD_EN: begin
      ctl_rebuild = value != 0;
      write_control();
    end
    SWEEP_STRIPE_MASK: axil_write(`PLS_REG_STRIPE_MASK, value);
    SWEEP_STICKY: axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_STICKY_BASE + 4 * PROBE_DIE), value);
    SWEEP_RETRY_ENTRY: write_retry_entry(PROBE_ENTRY, value ? BAD_OFFSETS : '0, 1);
    SWEEP_READ_TIMEOUT: axil_write(`PLS_REG_READ_TIMEOUT, value);
    default: axil_write(`PLS_REG_LLR_BASE, 32'(value) & 32'h1F);
  endcase
endtask

// The swept register read back after a probe, with RREADY and BREADY held low at random. The
// sticky entry is left out, because hardware writes it.
task automatic sweep_readback(input sweep_kind_t kind, input int value);
  bit [31:0] seen;
  bit [31:0] want;
  bit [`PLS_AXIL_ADDR_W-1:0] address;
  case (kind)
    SWEEP_SYN_CEILING: begin
      address = `PLS_REG_SYN_CEILING;
      want = value;
    end
    SWEEP_ERASED_THRESHOLD: begin
      address = `PLS_REG_ERASED_THRESHOLD;
      want = value;
    end
    SWEEP_RETRY_LIMIT: begin
      address = `PLS_REG_RETRY;
      want = (value << PLS_RETRY_LIMIT_SHIFT) | (sweep_soft_delta << PLS_RETRY_SOFT_DELTA_SHIFT);
    end
    SWEEP_SOFT_DELTA: begin
      address = `PLS_REG_RETRY;
      want = (sweep_retry_limit << PLS_RETRY_LIMIT_SHIFT) | (value << PLS_RETRY_SOFT_DELTA_SHIFT);
    end
    SWEEP_SOFT_DELTA_QLC: begin
      address = `PLS_REG_SOFT_QLC;
      want = value;
    end
    SWEEP_SOFT_EN, SWEEP_REBUILD_EN: begin
      address = `PLS_REG_CONTROL;
      want = (32'd1 << `PLS_CTRL_ENABLE) | (32'(ctl_soft) << `PLS_CTRL_SOFT_EN) |
          (32'(ctl_rebuild) << `PLS_CTRL_REBUILD_EN) | PLS_CONTROL_CRC_INSERT_MASK;
    end
    SWEEP_STRIPE_MASK: begin
      address = `PLS_REG_STRIPE_MASK;
      want = value;
    end
    SWEEP_RETRY_ENTRY: begin
      address = `PLS_AXIL_ADDR_W'(`PLS_REG_RETRY_BASE + 8 * PROBE_ENTRY + 4);
      want = 0;
    end
    SWEEP_READ_TIMEOUT: begin
      address = `PLS_REG_READ_TIMEOUT;
      want = value;
    end
    SWEEP_LLR: begin
      address = `PLS_REG_LLR_BASE;
      want = value & 32'h1F;
    end
    default: return;
  endcase
  axil_read(address, seen);
  if (kind == SWEEP_LLR) seen = seen & 32'h1F;
  if (seen != want)
    error($sformatf("%s: register 0x%03h reads 0x%08h after the probe, written 0x%08h",
                    sweep_names[kind], address, seen, want));
endtask

// The block's settings before every probe of one sweep: the old value of the swept setting,
// and the ladder that lets the probe reach it.
task automatic sweep_setup(input sweep_kind_t kind);
  ctl_soft = kind == SWEEP_SOFT_EN || sweep_soft_step(kind);
  ctl_rebuild = kind == SWEEP_STRIPE_MASK;
  sweep_retry_limit = (kind == SWEEP_RETRY_LIMIT) ? 2 : 0;
  sweep_soft_delta = cfg_soft_delta;
  sweep_mask = (1 << PROBE_DIE) | (1 << MEMBER_DIE);
  write_control();
  axil_write(`PLS_REG_RETRY, (sweep_retry_limit << PLS_RETRY_LIMIT_SHIFT) |
                                 (sweep_soft_delta << PLS_RETRY_SOFT_DELTA_SHIFT));
  axil_write(`PLS_REG_STRIPE_MASK, sweep_mask);
  // the hard reads of the ladder sweeps fail at their result, without a decode
  cfg_syn_ceiling = (kind == SWEEP_RETRY_LIMIT || kind == SWEEP_SOFT_EN || kind == SWEEP_REBUILD_EN ||
                     kind == SWEEP_STRIPE_MASK || sweep_soft_step(kind)) ? 1 : default_ceiling;
  axil_write(`PLS_REG_SYN_CEILING, cfg_syn_ceiling);
  cfg_sticky[PROBE_DIE] = (kind == SWEEP_RETRY_ENTRY) ? PROBE_ENTRY : 0;
  // the testbench's own bounds take the larger ladder of the two values
  cfg_soft_en = ctl_soft;
  cfg_rebuild_en = kind == SWEEP_REBUILD_EN || kind == SWEEP_STRIPE_MASK;
  cfg_stripe_mask = sweep_mask;
  cfg_retry_limit = sweep_retry_limit;
  // the QLC probe's class in its mode, its entries unwritten
  if (sweep_probe_class(kind) != 0) set_class_mode(4'(1 << sweep_probe_class(kind)));
  mirror_config();
  void'(pls_cfg_set(PLS_CFG_REBUILD_EN, int'(ctl_rebuild)));
endtask

// PROBE
// A fresh page for the probe, and the model's completion for the old and the new value. The
// outcome that releases data is the primary one, because data beats are checked as they come.
function automatic int nand_sense_handle(input int die, input int block, input int page, input int cw,
                                         input bit [`PLS_OFFSETS_W-1:0] offsets);
  int handle;
  handle = pls_cw_alloc();
  void'(pls_nand_read(handle, die, block, page, cw, offsets, 0, 0));
  return handle;
endfunction

function automatic expect_t sweep_expect(input sweep_kind_t kind, input int tag, input int block,
                                        input int page, input int cw, input int value,
                                        input bit new_value);
  expect_t want;
  int sticky;
  sticky = pls_cfg_get_sticky(PROBE_DIE);
  sweep_model(kind, value);
  want = expect_policy(tag, PROBE_DIE, block, page, cw, sweep_probe_class(kind));
  void'(pls_cfg_set_sticky(PROBE_DIE, sticky));
  mirror_config();
  void'(pls_cfg_set(PLS_CFG_REBUILD_EN, int'(ctl_rebuild)));
  want.check_step = 1;
  if (want.step == PLS_STEP_REBUILD) want.bypass = 0;
  if (kind == SWEEP_READ_TIMEOUT && new_value) begin
    if (want.owned && want.data_handle >= 0) pls_cw_free(want.data_handle);
    want.status = PLS_STATUS_READ_ERROR;
    want.step = PLS_STEP_STICKY;
    want.reads = 1;
    want.flips = 0;
    want.check_bf = 0;
    want.check_details = 0;
    want.data_handle = -1;
    want.owned = 0;
    want.bypass = 0;
  end
  return want;
endfunction

function automatic bit same_outcome(input expect_t first, input expect_t second);
  return first.status == second.status && first.reads == second.reads && first.step == second.step;
endfunction

// Builds the probe page and returns the job, or 0 when no page gives two outcomes. `value`
// carries the page's figure that the new value is made from (a weight or a zero count).
function automatic bit sweep_probe(input sweep_kind_t kind, input int tag, output job_t job,
                                  output int old_value, output int new_value, output bit new_is_alt,
                                  output bit outcomes_differ);
  expect_t want_old;
  expect_t want_new;
  for (int attempt = 0; attempt < 60; attempt++) begin
    int block;
    int page;
    int cw;
    int noise;
    int figure;
    int kind_page;
    if (sweep_location_valid) begin
      block = sweep_block;
      page = sweep_page;
      cw = sweep_cw;
      figure = sweep_figure;
    end else begin
      block = next_block++;
      page = middle_page();
      cw = $urandom_range(3, 0);
      kind_page = (kind == SWEEP_ERASED_THRESHOLD) ? PAGE_ERASED : PAGE_CLEAN;
      if (sweep_probe_class(kind) != 0) nand_qlc_block(PROBE_DIE, block, 0);
      void'(make_page(PROBE_DIE, block, page, cw, kind_page, 0.0, $urandom_range(60, 10), 0, 0));
      case (kind)
        SWEEP_SYN_CEILING, SWEEP_LLR: noise = decode_noise;
        SWEEP_ERASED_THRESHOLD, SWEEP_STICKY, SWEEP_RETRY_ENTRY, SWEEP_READ_TIMEOUT: noise = 0;
        default: noise = 400;
      endcase
      void'(pls_nand_set_noise(PROBE_DIE, block, noise));
      if (kind == SWEEP_REBUILD_EN || kind == SWEEP_STRIPE_MASK) begin
        void'(make_page(MEMBER_DIE, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
        void'(pls_nand_set_noise(MEMBER_DIE, block, 0));
      end
      figure = 0;
      if (kind == SWEEP_SYN_CEILING || kind == SWEEP_ERASED_THRESHOLD) begin
        int sensed;
        sensed = nand_sense_handle(PROBE_DIE, block, page, cw, '0);
        figure = (kind == SWEEP_SYN_CEILING) ? pls_cw_syndrome_weight(sensed) - 1 :
            pls_cw_zero_count(sensed);
        pls_cw_free(sensed);
        if (figure < 1) continue;
      end
    end
    old_value = sweep_value(kind, 0, figure);
    new_value = sweep_value(kind, 1, figure);
    want_old = sweep_expect(kind, tag, block, page, cw, old_value, 0);
    want_new = sweep_expect(kind, tag, block, page, cw, new_value, 1);
    // the entry and SOFT_DELTA sweeps read their outcome from the request itself
    if (same_outcome(want_old, want_new) && kind != SWEEP_RETRY_ENTRY && !sweep_soft_step(kind) ||
        want_old.data_handle >= 0 && want_new.data_handle >= 0 &&
        pls_cw_diff(want_old.data_handle, want_new.data_handle) != 0) begin
      if (want_old.owned && want_old.data_handle >= 0) pls_cw_free(want_old.data_handle);
      if (want_new.owned && want_new.data_handle >= 0) pls_cw_free(want_new.data_handle);
      sweep_location_valid = 0;
      continue;
    end
    // the same page serves every probe of the sweep, so that its decode time stays the same
    sweep_location_valid = 1;
    sweep_block = block;
    sweep_page = page;
    sweep_cw = cw;
    sweep_figure = figure;
    new_is_alt = want_old.data_handle >= 0 || want_new.data_handle < 0;
    outcomes_differ = !same_outcome(want_old, want_new);
    job.tag = `PLS_TAG_W'(tag);
    job.die = `PLS_DIE_W'(PROBE_DIE);
    job.block = `PLS_BLOCK_W'(block);
    job.page = `PLS_PAGE_W'(page);
    job.cw = `PLS_CW_W'(cw);
    job.block_class = `PLS_CLASS_W'(sweep_probe_class(kind));
    job.duplicate = 0;
    job.expected = new_is_alt ? want_old : want_new;
    job.expected.location = location_key(PROBE_DIE, block, page, cw);
    job.expected.page_key = -1;
    expected_alt[tag] = new_is_alt ? want_new : want_old;
    if (trace)
      $display("TRACE %0d probe tag %0d %s: old %0d gives %s after %0d reads, new %0d gives %s after %0d reads",
               cycle, tag, sweep_names[kind], old_value, status_name(want_old.status), want_old.reads,
               new_value, status_name(want_new.status), want_new.reads);
    return 1;
  end
  return 0;
endfunction

// ONE PROBE
// The write is timed from the probe's descriptor, `lead` cycles after it is queued (negative
// for before), or from beat MARK_BEAT of the probe's packet `packet`.
int write_lead;  // cycles from a write's start to its later handshake, measured

task automatic timed_write(input sweep_kind_t kind, input int value, output longint handshake);
  longint started;
  started = cycle;
  sweep_write(kind, value);
  handshake = write_effect_cycle - 1;
  write_lead = int'(handshake - started);
  count_traffic();
endtask

// Swept writes made while background jobs were active
int swept_writes;
int swept_writes_in_traffic;

function automatic void count_traffic();
  int active;
  active = 0;
  foreach (expected[tag]) if (tag != probe_tag) active++;
  swept_writes++;
  if (active > 0) swept_writes_in_traffic++;
endfunction

task automatic sweep_once(input sweep_kind_t kind, input int offset, input bit quiet,
                          output bit done, output int at_start, output int at_end);
  job_t job;
  int tag;
  int old_value;
  int new_value;
  bit new_is_alt;
  bit outcomes_differ;
  longint handshake;
  longint start;
  longint finish;
  bit window;
  bit seen;
  bit decided;
  int packet;
  int read;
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
  if (!sweep_probe(kind, tag, job, old_value, new_value, new_is_alt, outcomes_differ)) begin
    error($sformatf("%s: no page whose outcome the two values change", sweep_names[kind]));
    tag_in_use[tag] = 0;
    return;
  end

  // old value, probe die at its entry, staged word 0 of the entry sweep
  if (kind == SWEEP_RETRY_ENTRY) write_retry_entry(PROBE_ENTRY, '0, 0);
  sweep_write(kind, old_value);
  axil_write(`PLS_AXIL_ADDR_W'(`PLS_REG_STICKY_BASE + 4 * PROBE_DIE), (kind == SWEEP_RETRY_ENTRY) ? PROBE_ENTRY : 0);
  if (kind == SWEEP_RETRY_ENTRY) write_retry_entry(PROBE_ENTRY, BAD_OFFSETS, 0);
  if (kind == SWEEP_READ_TIMEOUT) begin
    fault_plan[tag] = FAULT_SLOW;
    fault_delay[tag] = SLOW_DELAY;
  end
  probe_clear(tag);

  // the packet whose mark times the write: the failed read's for the ladder steps
  packet = (kind == SWEEP_RETRY_LIMIT) ? 1 : 0;
  // the request whose fields or handshake are sampled
  read = sweep_soft_step(kind) ? 1 : 0;
  if (sweep_by_descriptor(kind)) begin
    if (offset >= 0) begin
      job_queue.push_back(job);
      wait_cycles(offset);
      timed_write(kind, new_value, handshake);
    end else begin
      fork
        timed_write(kind, new_value, handshake);
        begin
          wait_cycles(-offset);
          job_queue.push_back(job);
        end
      join
    end
  end else begin
    job_queue.push_back(job);
    while (probe_mark.size() <= packet && !probe_cpl_seen) @(posedge clk);
    if (probe_cpl_seen) error($sformatf("%s: probe completed before its packet %0d", sweep_names[kind], packet));
    wait_cycles(offset);
    timed_write(kind, new_value, handshake);
  end

  // the probe's completion, then the old value back
  start = cycle;
  while (!(probe_cpl_seen && !tag_in_use[tag]) && cycle - start < 200000) @(posedge clk);
  probe_tag = -1;
  sweep_background_hold = 0;
  data_ready_pct = 70;
  if (!probe_cpl_seen || tag_in_use[tag]) begin
    error($sformatf("%s: probe tag %0d did not complete", sweep_names[kind], tag));
    return;
  end
  if (kind == SWEEP_RETRY_ENTRY) write_retry_entry(PROBE_ENTRY, '0, 0);
  sweep_write(kind, old_value);
  sweep_readback(kind, old_value);
  if (probe_back_to_back) error($sformatf("%s: a probe read request rose in the cycle after a handshake",
                                          sweep_names[kind]));

  // what the probe took
  seen = outcome_alt[tag] == int'(new_is_alt);
  if (kind == SWEEP_RETRY_ENTRY || sweep_soft_step(kind)) begin
    bit by_port;
    if (probe_rise.size() <= read) begin
      error($sformatf("%s: probe request %0d not seen", sweep_names[kind], read));
      return;
    end
    by_port = (kind == SWEEP_RETRY_ENTRY) ? probe_offsets[read] == BAD_OFFSETS :
        probe_delta[read] == new_value;
    if (kind == SWEEP_RETRY_ENTRY && probe_offsets[read] != BAD_OFFSETS && probe_offsets[read] != '0 ||
        sweep_soft_step(kind) && probe_delta[read] != new_value && probe_delta[read] != old_value)
      error($sformatf("%s: probe request carries offsets 0x%014h and soft step %0d, never written",
                      sweep_names[kind], probe_offsets[read], probe_delta[read]));
    if (outcomes_differ && by_port != seen)
      error($sformatf("%s: the request carries the %s value and the completion the other",
                      sweep_names[kind], by_port ? "new" : "old"));
    seen = by_port;
  end

  // the rule
  window = sweep_window(kind);
  if (!window) begin
    longint last_seen;
    int k;
    if (kind == SWEEP_READ_TIMEOUT) begin
      if (probe_issue.size() <= read) begin
        error($sformatf("%s: probe request %0d not taken", sweep_names[kind], read));
        return;
      end
      last_seen = probe_issue[read] - 4;
    end else begin
      last_seen = probe_rise[read] - 3;
    end
    k = int'(handshake - last_seen);
    at_start = k;
    if (k >= -SWEEP_SPAN && k <= SWEEP_SPAN) exact_hits[kind][k + SWEEP_SPAN]++;
    $display("INFO %s: write handshaken at H = B%s%0d, probe took the %s value", sweep_names[kind],
             (k < 0) ? "" : "+", k, seen ? "new" : "old");
    if (seen != (k <= 0)) begin
      sweep_mismatch++;
      error($sformatf("%s: write handshaken at H = B%s%0d (B = %0d is the last cycle seen), probe took the %s value, expected the %s one",
                      sweep_names[kind], (k < 0) ? "" : "+", k, last_seen, seen ? "new" : "old",
                      (k <= 0) ? "new" : "old"));
    end
  end else begin
    longint window_start;
    longint window_end;
    int from_start;
    int from_end;
    if (kind == SWEEP_STICKY) begin
      window_start = probe_accept;
      window_end = (probe_rise.size() > 0) ? probe_rise[0] : -1;
    end else begin
      if (probe_tlast.size() <= packet) begin
        error($sformatf("%s: probe packet %0d not seen", sweep_names[kind], packet));
        return;
      end
      window_start = probe_tlast[packet];
      window_end = probe_shown_after(window_start, kind == SWEEP_SYN_CEILING ||
                                     kind == SWEEP_ERASED_THRESHOLD || kind == SWEEP_LLR);
    end
    if (window_start < 0 || window_end < 0) begin
      error($sformatf("%s: window of the probe not seen", sweep_names[kind]));
      return;
    end
    from_start = int'(handshake - window_start);
    from_end = int'(handshake - window_end);
    at_start = from_start;
    at_end = from_end;
    if (from_start >= -SWEEP_SPAN && from_start <= SWEEP_SPAN) start_hits[kind][from_start + SWEEP_SPAN]++;
    if (from_end >= -SWEEP_SPAN && from_end <= SWEEP_SPAN) end_hits[kind][from_end + SWEEP_SPAN]++;
    if (from_start > 0 && from_end < 0) begin
      if (seen) inside_new[kind]++;
      else inside_old[kind]++;
    end
    $display("INFO %s: write handshaken at S0%s%0d, S1%s%0d (window of %0d cycles), probe took the %s value",
             sweep_names[kind], (from_start < 0) ? "" : "+", from_start, (from_end < 0) ? "" : "+",
             from_end, int'(window_end - window_start), seen ? "new" : "old");
    if (from_start <= 0 && !seen || from_end >= 0 && seen) begin
      sweep_mismatch++;
      error($sformatf("%s: write handshaken at S0%s%0d, S1%s%0d (S0 = %0d, S1 = %0d), probe took the %s value, expected the %s one",
                      sweep_names[kind], (from_start < 0) ? "" : "+", from_start,
                      (from_end < 0) ? "" : "+", from_end, window_start, window_end,
                      seen ? "new" : "old", (from_start <= 0) ? "new" : "old"));
    end
  end
  done = 1;
endtask

// ONE SWEEP
// Each probe aims at the next point not yet reached, from the offset and the point of the last
// probe, because the lag from the timing event to the sampling point is about the same from one
// probe to the next.
task automatic sweep_sweep(input sweep_kind_t kind);
  int last_offset[2];
  int last_at[2];
  bit known[2];
  int last_target;
  int last_aim;
  int repeats;
  sweep_setup(kind);
  known = '{0, 0};
  last_target = 1 << 20;
  last_aim = -1;
  repeats = 0;
  for (int attempt = 0; attempt < 80 && !sweep_bins_full(kind); attempt++) begin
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
      if (sweep_window(kind) && start_hits[kind][bin] == 0) begin
        found = 1;
        target = bin - SWEEP_SPAN;
        aim = 0;
      end else if (!sweep_window(kind) && exact_hits[kind][bin] == 0) begin
        found = 1;
        target = bin - SWEEP_SPAN;
        aim = 0;
      end
    end
    for (int bin = 0; bin < SWEEP_BINS && !found; bin++) begin
      if (sweep_window(kind) && end_hits[kind][bin] == 0) begin
        found = 1;
        target = bin - SWEEP_SPAN;
        aim = 1;
      end
    end
    if (!known[aim]) offset = (aim == 0) ? 6 : ((known[0] ? last_offset[0] - last_at[0] : 6) +
                                                (known[1] ? 0 : 20));
    else offset = last_offset[aim] + target - last_at[aim];
    // a point missed twice in a row is aimed at with some spread
    if (target == last_target && aim == last_aim) repeats++;
    else repeats = 0;
    if (repeats > 1) offset += $urandom_range(2, 0) - 1;
    last_target = target;
    last_aim = aim;
    if (!sweep_by_descriptor(kind) && offset < 0) offset = 0;
    // The end of a decode window is the probe's first data beat, which bypass packets of the
    // background delay by up to a packet, so the background pauses while that end is aimed at.
    sweep_once(kind, offset, aim == 1 && sweep_decodes(kind), done, at[0], at[1]);
    if (aim == 1 && sweep_decodes(kind)) quiet_probes[kind]++;
    if (!done) continue;
    for (int side = 0; side < 2; side++) begin
      if (at[side] < (1 << 20)) begin
        known[side] = 1;
        last_offset[side] = offset;
        last_at[side] = at[side];
      end
    end
  end
  // the testbench's own value back
  cfg_syn_ceiling = default_ceiling;
  cfg_sticky[PROBE_DIE] = 0;
  axil_write(`PLS_REG_SYN_CEILING, cfg_syn_ceiling);
  if (kind == SWEEP_ERASED_THRESHOLD) axil_write(`PLS_REG_ERASED_THRESHOLD, cfg_erased_threshold);
  mirror_config();
  report_sweep(kind);
  sweep_location_valid = 0;
endtask

function automatic void report_sweep(input sweep_kind_t kind);
  string line;
  if (sweep_window(kind)) begin
    line = "";
    for (int bin = 0; bin < SWEEP_BINS; bin++) line = {line, $sformatf(" %0d", start_hits[kind][bin])};
    $display("INFO %s window start, H - S0 from -3 to +3:%s", sweep_names[kind], line);
    line = "";
    for (int bin = 0; bin < SWEEP_BINS; bin++) line = {line, $sformatf(" %0d", end_hits[kind][bin])};
    $display("INFO %s window end, H - S1 from -3 to +3:%s", sweep_names[kind], line);
    $display("INFO %s inside the window: %0d probes took the new value, %0d the old one",
             sweep_names[kind], inside_new[kind], inside_old[kind]);
    if (quiet_probes[kind] > 0)
      $display("INFO %s: %0d probes aimed at the window end ran with the background paused",
               sweep_names[kind], quiet_probes[kind]);
  end else begin
    line = "";
    for (int bin = 0; bin < SWEEP_BINS; bin++) line = {line, $sformatf(" %0d", exact_hits[kind][bin])};
    $display("INFO %s exact point, H - B from -3 to +3:%s", sweep_names[kind], line);
  end
  if (!sweep_bins_full(kind)) error($sformatf("%s: not every point from -3 to +3 was reached", sweep_names[kind]));
endfunction

// ENABLE
// A descriptor first presented at V is taken at V while ENABLE is 1. The write of ENABLE
// handshaken at H reaches s_job_ready from H+1, so with k = V - (H+1) a descriptor with k < 0
// is taken at V before a clearing write and at H+1 after a setting write, and one with k >= 0
// waits after a clearing write and is taken at V after a setting write.
int enable_hits[2][SWEEP_BINS];  // clearing and setting writes, by k

task automatic enable_once(input bit set_enable, input int offset);
  job_t job;
  int tag;
  int die;
  int block;
  int page;
  int cw;
  longint handshake;
  longint started;
  longint quiet_since;
  int k;
  // background jobs in flight, every one taken before the probe's descriptor is queued
  sweep_background_hold = 0;
  started = cycle;
  while (expected.size() < 4 && cycle - started < 2000) @(posedge clk);
  wait_cycles($urandom_range(40, 0));
  sweep_background_hold = 1;
  while (job_queue.size() > 0 || job_valid) @(posedge clk);
  ctl_soft = 0;
  ctl_rebuild = 0;
  axil_write(`PLS_REG_CONTROL, (32'(!set_enable) << `PLS_CTRL_ENABLE) | PLS_CONTROL_CRC_INSERT_MASK);
  wait_free_tag(tag);
  die = $urandom_range(BACKGROUND_DIES - 1, 0);
  block = next_block++;
  page = middle_page();
  cw = $urandom_range(3, 0);
  void'(make_page(die, block, page, cw, PAGE_CLEAN, 0.0, 0, 0, 0));
  submit_on(tag, die, block, page, cw, FAULT_NONE, 0, 0);
  job = job_queue.pop_back();
  probe_clear(tag);
  quiet_since = last_job_taken;
  if (offset >= 0) begin
    job_queue.push_back(job);
    wait_cycles(offset);
    started = cycle;
    axil_write(`PLS_REG_CONTROL, (32'(set_enable) << `PLS_CTRL_ENABLE) | PLS_CONTROL_CRC_INSERT_MASK);
  end else begin
    fork
      begin
        started = cycle;
        axil_write(`PLS_REG_CONTROL, (32'(set_enable) << `PLS_CTRL_ENABLE) |
                                         PLS_CONTROL_CRC_INSERT_MASK);
      end
      begin
        wait_cycles(-offset);
        job_queue.push_back(job);
      end
    join
  end
  handshake = write_effect_cycle - 1;
  write_lead = int'(handshake - started);
  count_traffic();
  // a clearing write: wait, then let the descriptor in
  wait_cycles(30);
  if (!set_enable) begin
    if (probe_accept < 0) begin
      write_control();
      wait_cycles(10);
    end else begin
      write_control();
    end
  end
  while (probe_accept < 0 && cycle - started < 20000) @(posedge clk);
  sweep_background_hold = 0;
  k = int'(probe_valid_first - (handshake + 1));
  if (probe_valid_first < 0 || probe_accept < 0) begin
    error("ENABLE: the probe descriptor was not presented or not taken");
  end else if (!set_enable) begin
    // a clearing write
    if (k >= 0 && probe_accept <= handshake + 30)
      error($sformatf("ENABLE cleared by a write handshaken at %0d: descriptor presented at %0d taken at %0d",
                      handshake, probe_valid_first, probe_accept));
    if (k < 0 && probe_accept != probe_valid_first && probe_valid_first - quiet_since > 20)
      error($sformatf("ENABLE cleared by a write handshaken at %0d: descriptor presented at %0d while ENABLE was 1, taken at %0d",
                      handshake, probe_valid_first, probe_accept));
  end else begin
    longint want;
    want = (k < 0) ? handshake + 1 : probe_valid_first;
    if (probe_accept != want)
      error($sformatf("ENABLE set by a write handshaken at %0d: descriptor presented at %0d taken at %0d, expected %0d",
                      handshake, probe_valid_first, probe_accept, want));
  end
  begin
    bit [31:0] value;
    axil_read(`PLS_REG_CONTROL, value);
    if (value != ((32'd1 << `PLS_CTRL_ENABLE) | PLS_CONTROL_CRC_INSERT_MASK))
      error($sformatf("ENABLE: CONTROL reads 0x%08h after the probe", value));
  end
  if (probe_valid_first >= 0 && k >= -SWEEP_SPAN && k <= SWEEP_SPAN) enable_hits[set_enable][k + SWEEP_SPAN]++;
  $display("INFO ENABLE %s by a write handshaken at H: descriptor presented at H+1%s%0d, taken %0d cycles later",
           set_enable ? "set" : "cleared", (k < 0) ? "" : "+", k, int'(probe_accept - probe_valid_first));
  probe_tag = -1;
endtask

task automatic test_settings_edge_enable();
  sweep_prepare();
  sweep_running = 1;
  write_lead = 2;
  fork
    sweep_background();
    begin
      for (int pass = 0; pass < 3; pass++) begin
        for (int set_enable = 0; set_enable < 2; set_enable++) begin
          for (int target = -SWEEP_SPAN; target <= SWEEP_SPAN; target++) begin
            // a descriptor is presented in the cycle after it is queued
            if (enable_hits[set_enable][target + SWEEP_SPAN] == 0)
              enable_once(set_enable != 0, -(target + write_lead));
          end
        end
      end
      sweep_running = 0;
    end
  join
  for (int set_enable = 0; set_enable < 2; set_enable++) begin
    string line;
    line = "";
    for (int bin = 0; bin < SWEEP_BINS; bin++) begin
      line = {line, $sformatf(" %0d", enable_hits[set_enable][bin])};
      if (enable_hits[set_enable][bin] == 0)
        error($sformatf("ENABLE %s: k = %0d not reached", set_enable ? "set" : "cleared", bin - SWEEP_SPAN));
    end
    $display("INFO ENABLE %s, k = V - (H+1) from -3 to +3:%s", set_enable ? "set" : "cleared", line);
  end
  $display("INFO %0d background jobs, %0d of %0d swept writes with background jobs active, %0d RREADY and %0d BREADY stalls",
           sweep_background_jobs, swept_writes_in_traffic, swept_writes,
           u_port_checker.axil_read_stalls, u_port_checker.axil_write_stalls);
  if (u_port_checker.axil_read_stalls == 0) error("RVALID never met RREADY low");
  if (swept_writes_in_traffic * 2 < swept_writes) error("fewer than half the swept writes met background jobs");
endtask

// THE SWEEPS
task automatic sweep_prepare();
  sweep_names_init();
  use_nand = 1;
  tr_min = 20;
  tr_max = 120;
  gap_max = 4;
  rd_ready_pct = 80;
  data_ready_pct = 70;
  cpl_ready_pct = 80;
  job_valid_pct = 100;
  axil_ready_pct = 60;
  for (int die = 0; die < `PLS_DIES; die++) void'(pls_nand_set_noise(die, -1, 0));
  // a spoiling entry for the sticky sweep, kept in the model's copy
  cfg_retry_offsets[0][BAD_ENTRY] = BAD_OFFSETS;
  write_retry_entry(BAD_ENTRY, BAD_OFFSETS, 0);
  write_retry_entry(BAD_ENTRY, BAD_OFFSETS, 1);
  // decodes of the LLR sweep go to the cores
  cfg_bf_enable = 0;
  write_bf_config();
  mirror_config();
  decode_noise = noise_for_ber(3.0e-3);
  default_ceiling = cfg_syn_ceiling;
endtask

task automatic sweep_run(input sweep_kind_t kinds[$]);
  bit idle;
  sweep_prepare();
  sweep_running = 1;
  write_lead = 2;
  fork
    sweep_background();
    begin
      foreach (kinds[index]) sweep_sweep(kinds[index]);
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

task automatic test_settings_edge_result();
  sweep_kind_t kinds[$];
  kinds.push_back(SWEEP_SYN_CEILING);
  kinds.push_back(SWEEP_ERASED_THRESHOLD);
  sweep_run(kinds);
endtask

task automatic test_settings_edge_request();
  sweep_kind_t kinds[$];
  kinds.push_back(SWEEP_RETRY_ENTRY);
  kinds.push_back(SWEEP_SOFT_DELTA);
  kinds.push_back(SWEEP_READ_TIMEOUT);
  kinds.push_back(SWEEP_STICKY);
  sweep_run(kinds);
endtask

task automatic test_settings_edge_ladder();
  sweep_kind_t kinds[$];
  kinds.push_back(SWEEP_RETRY_LIMIT);
  kinds.push_back(SWEEP_SOFT_EN);
  kinds.push_back(SWEEP_REBUILD_EN);
  kinds.push_back(SWEEP_STRIPE_MASK);
  sweep_run(kinds);
endtask

task automatic test_settings_edge_llr();
  sweep_kind_t kinds[$];
  kinds.push_back(SWEEP_LLR);
  sweep_run(kinds);
endtask
