// Shared state, register mirror and expected-value helpers of the top-level testbench.

`include "pls_defs.vh"

package pls_tb_pkg;

  `include "pls_model_dpi.svh"
  `include "pls_stats_dpi.svh"

  // REGISTER FIELDS
  // Mirror of the firmware register header.
  localparam int PLS_DECODE_MAX_ITER_SHIFT = 0;
  localparam int PLS_DECODE_STALL_ITERS_SHIFT = 8;
  localparam int PLS_DECODE_OFFSET_SHIFT = 16;
  localparam int PLS_RETRY_LIMIT_SHIFT = 0;
  localparam int PLS_RETRY_SOFT_DELTA_SHIFT = 8;
  localparam int PLS_STATUS_ACTIVE_JOBS_SHIFT = 0;
  localparam int PLS_STATUS_ACTIVE_JOBS_MASK = 32'h0000_007F;
  localparam int PLS_ERR_ALL_MASK = 32'h0000_000F;
  localparam int PLS_STRAY_COUNT_MASK = 32'h0000_FFFF;
  localparam int PLS_DUP_TAG_MASK = 32'h0000_003F;
  localparam int PLS_ID_RETIRE_TAG_MASK = 32'h0000_003F;
  localparam int PLS_DECODE_RESET = 32'h0001_0314;
  localparam int PLS_RETRY_RESET = 32'h0000_061F;
  localparam int PLS_READ_TIMEOUT_RESET = 32'h0010_0000;
  localparam int PLS_SYN_CEILING_RESET = 32'h0000_0400;
  localparam int PLS_ERASED_THRESHOLD_RESET = 32'h0000_0100;
  localparam int PLS_LLR_VALUE_MASK = 32'h0000_001F;
  localparam bit [4:0] PLS_LLR_RESET[8] = '{5'h08, 5'h05, 5'h03, 5'h01, 5'h1F, 5'h1D, 5'h1B, 5'h18};
  localparam int PLS_CONTROL_CRC_INSERT_MASK = 32'h0000_0008;
  localparam int PLS_CAPABILITY_SOFT_MASK = 32'h0000_0001;
  localparam int PLS_CAPABILITY_REBUILD_MASK = 32'h0000_0002;
  localparam int PLS_CAPABILITY_NUM_CORES_SHIFT = 4;
  localparam int PLS_CAPABILITY_NUM_CORES_MASK = 32'h0000_00F0;
  localparam int PLS_CAPABILITY_Z_SHIFT = 8;
  localparam int PLS_CAPABILITY_Z_MASK = 32'h0003_FF00;
  localparam int PLS_CAPABILITY_BF_ENGINES_SHIFT = 18;
  localparam int PLS_CAPABILITY_BF_ENGINES_MASK = 32'h003C_0000;
  localparam int PLS_CAPABILITY_SOFT_QLC_MASK = 32'h0040_0000;
  localparam int PLS_CAPABILITY_FORMAT_2K_MASK = 32'h0080_0000;
  localparam int PLS_SOFT_QLC_DELTA_MASK = 32'h0000_00FF;
  localparam int PLS_SOFT_QLC_RESET = 32'h0000_0002;
  localparam int PLS_BF_CONFIG_ENABLE_MASK = 32'h0000_0001;
  localparam int PLS_BF_CONFIG_MAX_ITER_SHIFT = 8;
  localparam int PLS_BF_CONFIG_MAX_ITER_MASK = 32'h0000_1F00;
  localparam int PLS_BF_CONFIG_WEIGHT_LIMIT_SHIFT = 16;
  localparam int PLS_BF_CONFIG_WEIGHT_LIMIT_MASK = 32'hFFFF_0000;
  localparam int PLS_BF_CONFIG_RESET = 32'h01AF_0801;
  localparam int PLS_BF_THRESHOLD_MASK = 32'h00FF_FFFF;
  localparam int PLS_BF_THRESHOLD_RESET[3] = '{32'h006D_B6DC, 32'h006D_B6DB, 32'h0049_9493};

  // FAULTS ON ONE READ
  localparam int FAULT_NONE = 0;
  localparam int FAULT_LOST = 1;  // no packet at all
  localparam int FAULT_LATE = 2;  // packet held back by late_delay cycles
  localparam int FAULT_SHORT = 3;  // 145 beats
  localparam int FAULT_LONG = 4;  // 147 beats
  localparam int FAULT_SENSE = 5;  // wrong sense index
  localparam int FAULT_DUPLICATE = 6;  // packet sent again, by default 2000 cycles later
  localparam int FAULT_SLOW = 7;  // packet held back but due before the timeout
  localparam int FAULT_SENSE_LATE = 8;  // wrong sense index, then the right packet late
  localparam int FAULT_STALL = 9;  // TVALID low for fault_delay cycles in the middle of a packet
  localparam int FAULT_OTHER_LENGTH = 10;  // the length of the other format, 73 or 146 beats

  // EXPECTED COMPLETION
  typedef struct {
    int  status;
    int  step;
    int  reads;
    int  flips;
    int  data_handle;  // codeword whose columns 0..129 must come out, -1 for none
    bit  bypass;
    bit  check_reads;
    bit  check_details;  // step and corrected bits
    bit  check_step;  // step also when the status is not OK
    bit  owned;  // data_handle belongs to this job and is freed at its completion
    bit  alt_read_error;  // READ_ERROR with nothing released is also accepted
    int  die;
    int  weight;  // syndrome weight of the hard read
    int  layers;  // layers run by the model's decoder, 0 when not decoded
    int  stop_reason;
    int  raw_handle;  // hard read of a one-read job, -1 when the ladder gives the result
    bit  check_bf;  // the job's BF results and verdicts must match bf_trail
    string bf_trail;  // per decode: c<iterations> p or f, or n<iterations> for a fallback
    int  bf_cycles;  // engine cycles of the model's last BF decode, 0 for none
    longint page_key;  // location of the job's page, -1 when kept after completion
    longint location;
    int  mode;  // cell mode the model ran the job in, -1 when either is accepted
    int  fmt;  // codeword format the model ran the job in, 0 for 4 KiB and 1 for 2 KiB
    int  ns;  // namespace of the descriptor
  } expect_t;

  typedef struct {
    bit [`PLS_TAG_W-1:0]   tag;
    bit [`PLS_DIE_W-1:0]   die;
    bit [`PLS_BLOCK_W-1:0] block;
    bit [`PLS_PAGE_W-1:0]  page;
    bit [`PLS_CW_W-1:0]    cw;
    bit [`PLS_CLASS_W-1:0] block_class;
    bit [`PLS_NS_W-1:0]    ns;
    bit                    duplicate;  // sent while its tag is active on purpose
    expect_t               expected;
  } job_t;

  typedef struct {
    bit [`PLS_RID_W-1:0]     rid;
    int                      die;
    int                      block;
    int                      page;
    int                      cw;
    bit                      is_soft;
    bit [`PLS_OFFSET_W-1:0]  soft_delta;
    bit [`PLS_OFFSETS_W-1:0] offsets;
    bit                      mode;
    bit                      fmt;
    longint                  issued;
    longint                  rose;  // cycle in which m_rd_valid rose with the request
  } read_t;

  // One read of the model's ladder, checked against the read request
  typedef struct {
    int die;
    int entry;
    int kind;
    int block_class;
    int mode;
    int fmt;
    int cw;
  } ladder_read_t;

  // SIMULATION STATE
  longint cycle;
  bit     trace;  // one line per read, packet and completion
  int     z;
  int     errors;
  bit     use_nand;  // pages come from the model's TLC channel, not from stored codewords

  // Configuration mirror, as written to the block
  int cfg_max_iter;
  int cfg_stall_iters;
  int cfg_offset;
  int cfg_syn_ceiling;
  int cfg_erased_threshold;
  int cfg_retry_limit;
  int cfg_soft_delta;
  int cfg_soft_delta_qlc;
  int cfg_read_timeout;
  int cfg_llr[4][8];
  int cfg_sticky[32];
  bit [`PLS_OFFSETS_W-1:0] cfg_retry_offsets[4][32];
  int cfg_retry_class[4][32];
  bit cfg_class_mode[4];
  int cfg_sticky_qlc[32];
  bit [31:0] cfg_retry_stage;  // word 0 of RETRY_ENTRY, shared by the table
  bit [63:0] cfg_retry_ext_stage;  // both RETRY_EXT words, cleared by each word-1 write
  bit cfg_soft_en;
  bit cfg_rebuild_en;
  int cfg_stripe_mask;
  bit cfg_bf_enable;
  int cfg_bf_weight_limit;
  int cfg_bf_max_iter;
  int cfg_bf_threshold[3];  // weight 4, 3 and 2

  // Register writes reach the model's mirror in the cycle they take effect in the block, and
  // each one-read job's expected result is sampled when the dispatcher takes its request.
  bit mirror_at_port;
  bit sample_at_dispatch;

  // CLASS_MODE as the descriptor port sees it: the value before the last write and the cycle of
  // that write's later handshake, so a descriptor in the same cycle still takes the old mode.
  bit     class_mode_before[4];
  longint class_mode_written_at = -1;

  // Cell mode of every active job, taken at its descriptor handshake
  int     job_mode[int];
  int     reads_by_mode[2];
  int     completions_by_mode[2][4];  // by mode and status
  int     die_mode_active[2 * `PLS_DIES];  // jobs queued or active per die and mode

  // Stored pages, keyed by location, and the format each was written in
  int page_handle[longint];
  int page_fmt[longint];

  // CODEWORD FORMATS
  // NS_FORMAT as the ports see it: every write since the last reset with the cycle of its later
  // handshake. A descriptor or a write-path first beat in cycle C sees the writes before C.
  typedef struct {
    longint at;
    bit [31:0] value;
  } ns_write_t;

  bit [31:0] cfg_ns_format;  // as last written
  ns_write_t ns_format_writes[$];
  int        ns_format_write_count;
  int        job_fmt[int];  // format of every active job, taken at its descriptor handshake
  int        reads_by_fmt[2];
  int        completions_by_fmt[2][4];  // by format and status
  int        packets_by_length[int];  // sense packets sent, by length
  int        submit_namespaces[$];  // namespaces that submit_on picks from, 0 when empty

  // Cases that the 2 KiB tests aim at, counted where the testbench sees them. The cover
  // points of the port checker follow these counts.
  localparam int FMT_CASE_MEMBER_READ = 0;  // a rebuild member read of a 2 KiB job
  localparam int FMT_CASE_SOFT_READ = 1;  // a soft read of a 2 KiB job
  localparam int FMT_CASE_LONG_FOR_2K = 2;  // a 146-beat packet for a 2 KiB read
  localparam int FMT_CASE_SHORT_FOR_4K = 3;  // a 73-beat packet for a 4 KiB read
  localparam int FMT_CASE_NS_WRITE_ACTIVE = 4;  // NS_FORMAT changes a namespace with jobs active
  localparam int FMT_CASE_NS_WRITE_WRITE_PATH = 5;  // NS_FORMAT written inside a write codeword
  localparam int FMT_CASE_BYPASS_OVER_BYPASS = 6;  // a bypass packet opens inside another bypass
  localparam int FMT_CASE_THREE_OPEN = 7;  // two bypass packets and a decoded one open
  localparam int FMT_CASE_MIXED_INTERVAL = 8;  // a statistics interval closes with both sizes
  localparam int FMT_CASE_RESET_MIXED = 9;  // reset with jobs of both sizes in flight
  localparam int FMT_CASES = 10;
  int        fmt_cases[FMT_CASES];

  // Job traffic
  bit     reset_request;  // drivers go quiet and the block is held in reset
  bit     tag_in_use[`PLS_TAGS];
  job_t   job_queue[$];
  expect_t expected[int];  // active jobs by tag
  expect_t expected_alt[int];  // tag -> a second completion that the test accepts as well
  int      outcome_alt[int];  // tag -> 1 when the last completion matched the second one
  int     jobs_accepted;
  int     jobs_completed;
  int     status_count[4];  // completions by status
  int     reads_by_tag[int];  // read requests seen since the job was accepted
  int     duplicates_sent;
  longint last_cpl_cycle[int];  // cycle of the last completion by tag
  int     die_active[`PLS_DIES];  // jobs queued or active per die
  int     walk_entries[int][$];  // tag -> retry entries the model read, in order
  int     walk_class[int];  // tag -> block class of the job
  int     last_status[int];  // status of the last completion by tag
  ladder_read_t ladder_reads[int][$];  // tag -> reads of the model's ladder not yet issued

  // Channel controls
  int     fault_plan[int];  // tag -> fault for the next read of that tag
  int     fault_delay[int];  // tag -> extra cycles of a late packet
  int     fault_sense[int];  // tag -> sense that carries the fault, else the default one
  int     fault_sense_value[int];  // tag -> sense index sent by FAULT_SENSE, else 1
  int     fault_die[int];  // tag -> the fault waits for a read of this die
  bit     fault_soft[int];  // tag -> the fault waits for a soft read
  int     due_by_rid[int];  // packets of abandoned reads not yet sent, lost ones included
  int     tr_min;
  int     tr_max;
  int     gap_max;
  int     rd_ready_pct;
  bit     channel_in_order;  // due packets go in the order of their requests, else shuffled
  bit [`PLS_SENSE_USER_W-1:0] stray_queue[$];
  int     stray_length[$];
  read_t  read_log[$];
  int     reads_issued;
  int     packets_sent;
  int     packets_dropped_by_plan;
  bit     channel_idle;  // nothing pending or in flight

  // Buffer manager controls
  int     data_ready_pct;
  int     axil_ready_pct = 100;  // RREADY and BREADY while a response is due
  int     cpl_ready_pct;
  bit     data_hold;  // data-out held not ready

  // Write-path source and sink
  int     wr_valid_pct = 100;
  int     wr_ready_pct = 100;

  // Measurements
  longint last_in_cycle[int];  // last beat of sense 0, by tag
  bit     measure_latency;
  int     latency_max;
  int     latency_count;
  int     bypass_preemptions;
  int     most_open_packets;
  int     decoded_packet_longest;
  longint first_in_cycle;
  longint last_out_cycle;
  int     packets_out;
  int     slot_full_cycles;

  // SENSE PORT MEASUREMENTS
  // Busy cycles carry a beat handshake. The gap of a packet runs from the previous packet's TLAST
  // handshake to its own first beat's handshake, and the wait is the part of that gap in which
  // its first beat was presented and not taken.
  longint sense_busy_cycles;
  longint sense_gap_sum;
  int     sense_gap_max;
  longint sense_wait_sum;
  int     sense_gap_count;
  longint sense_last_tlast;
  int     sense_first_wait;
  bit     sense_measure;

  function automatic void sense_measure_start();
    sense_busy_cycles = 0;
    sense_gap_sum = 0;
    sense_gap_max = 0;
    sense_wait_sum = 0;
    sense_gap_count = 0;
    sense_last_tlast = -1;
    sense_first_wait = 0;
    sense_measure = 1;
  endfunction

  longint user_bytes_out;  // user data of the released packets, 4,096 or 2,048 bytes each

  // Bit-flipping engines, seen through the block's hierarchy
  bit     bf_observed;  // the engines can be seen, so every BF trail is checked
  string  bf_trail_seen[int];  // tag -> results and verdicts since the job was accepted
  string  bf_trail_done[int];  // tag -> those of its last completed job
  int     bf_sampled[3];  // requests sampled at the dispatcher: by BF, fallback, core alone
  longint dispatch_cycle[int];  // tag -> cycle in which the dispatcher took its last request
  longint write_effect_cycle;  // cycle in which the last register write took effect
  int     bf_requests_seen;  // engine request handshakes
  int     bf_fallbacks_seen;  // results not converged and failed verdicts
  longint bf_request_cycles[$];  // cycle of every engine request since reset
  longint bf_fallback_cycles[$];  // cycle of every fallback since reset, once per fallback
  longint bf_decode_counted[$];  // cycles of the dispatcher's counts, once per event
  longint bf_fallback_counted[$];
  longint bf_decodes_cleared_at;  // cycle in which the last clearing write took effect
  longint bf_fallbacks_cleared_at;
  int     bf_results_seen;
  int     bf_converged_seen;
  int     bf_check_fails_seen;
  longint bf_busy_cycles;  // summed over the engines
  longint bf_request_to_result;  // summed over the results
  int     bf_offset_least;  // request to result less the model's cycles
  int     bf_offset_most;
  int     bf_offset_count;
  longint bf_all_busy_cycles;
  longint bf_waiting_cycles;
  longint bf_no_buffer_waiting_cycles;  // an engine idle for want of a buffer while a request waits
  longint bf_all_full_waiting_cycles;  // every engine so
  int     bf_trail_checked;  // jobs whose BF trail was compared
  int     bf_dispatch_samples;  // expected results sampled at the dispatcher

  function automatic longint location_key(int die, int block, int page, int cw);
    return (longint'(die) << 40) | (longint'(block) << 20) | (longint'(page) << 4) | longint'(cw);
  endfunction

  function automatic int fmt_cols(int fmt);
    return (fmt != 0) ? `PLS_COLS_2K : `PLS_COLS;
  endfunction

  function automatic int fmt_info_cols(int fmt);
    return (fmt != 0) ? `PLS_INFO_COLS_2K : `PLS_INFO_COLS;
  endfunction

  function automatic string fmt_name(int fmt);
    return (fmt != 0) ? "2K" : "4K";
  endfunction

  // The format of a namespace for a descriptor or write-path first beat in cycle `at`
  function automatic int ns_format_at(int ns, longint at);
    bit [31:0] value;
    value = '0;
    foreach (ns_format_writes[index]) if (ns_format_writes[index].at < at) value = ns_format_writes[index].value;
    return int'(value[ns]);
  endfunction

  // An NS_FORMAT write whose later handshake is in cycle `at`
  function automatic void ns_format_port_write(bit [31:0] value, longint at);
    ns_write_t write;
    write.at = at;
    write.value = value;
    foreach (job_fmt[tag])
      if (expected.exists(tag) && value[expected[tag].ns] != cfg_ns_format[expected[tag].ns])
        fmt_cases[FMT_CASE_NS_WRITE_ACTIVE]++;
    cfg_ns_format = value;
    ns_format_write_count++;
    ns_format_writes.push_back(write);
    while (ns_format_writes.size() > 64) void'(ns_format_writes.pop_front());
  endfunction

  // The bytes of a register that a write with this strobe leaves
  function automatic bit [31:0] strobe_merge(bit [31:0] old_value, bit [31:0] value, bit [3:0] strobe);
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) old_value[8*lane+:8] = value[8*lane+:8];
    return old_value;
  endfunction

  // A namespace of the given format in NS_FORMAT as last written, -1 when there is none
  function automatic int ns_of_format(int fmt);
    int candidates[$];
    for (int ns = 0; ns < `PLS_NAMESPACES; ns++) if (int'(cfg_ns_format[ns]) == fmt) candidates.push_back(ns);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  function automatic void error(string text);
    errors++;
    $display("ERROR %0d: %s", cycle, text);
  endfunction

  // The bench runs with the model's tuned configuration and writes all of it.
  function automatic void config_defaults();
    cfg_max_iter = pls_model_default(PLS_CFG_MAX_ITER);
    cfg_stall_iters = pls_model_default(PLS_CFG_STALL_ITERS);
    cfg_offset = pls_model_default(PLS_CFG_OFFSET);
    cfg_syn_ceiling = pls_model_default(PLS_CFG_SYN_CEILING);
    cfg_erased_threshold = pls_model_default(PLS_CFG_ERASED_THRESHOLD);
    cfg_retry_limit = pls_model_default(PLS_CFG_RETRY_LIMIT);
    cfg_soft_delta = pls_model_default(PLS_CFG_SOFT_DELTA);
    cfg_soft_delta_qlc = pls_model_default(PLS_CFG_SOFT_DELTA_QLC);
    cfg_read_timeout = PLS_READ_TIMEOUT_RESET;
    for (int t = 0; t < 4; t++) begin
      for (int b = 0; b < 8; b++) begin
        cfg_llr[t][b] = pls_model_default_llr(t, b);
      end
    end
    for (int d = 0; d < 32; d++) cfg_sticky[d] = 0;
    for (int d = 0; d < 32; d++) cfg_sticky_qlc[d] = 0;
    for (int c = 0; c < 4; c++) cfg_class_mode[c] = 0;
    cfg_retry_stage = '0;
    cfg_retry_ext_stage = '0;
    cfg_soft_en = 0;
    cfg_rebuild_en = 0;
    cfg_stripe_mask = -1;
    cfg_bf_enable = pls_bf_default(PLS_BF_CFG_ENABLE) != 0;
    cfg_bf_weight_limit = pls_bf_default(PLS_BF_CFG_WEIGHT_LIMIT);
    cfg_bf_max_iter = pls_bf_default(PLS_BF_CFG_MAX_ITER);
    for (int w = 0; w < 3; w++) cfg_bf_threshold[w] = pls_bf_default(PLS_BF_CFG_THRESHOLD_W4 + w);
    for (int c = 0; c < 4; c++) begin
      for (int e = 0; e < 32; e++) begin
        cfg_retry_offsets[c][e] = '0;
        cfg_retry_class[c][e] = 0;
      end
    end
  endfunction

  // The decode settings alone, for a request sampled from the testbench's configuration
  function automatic void mirror_decode_config();
    void'(pls_cfg_set(PLS_CFG_MAX_ITER, cfg_max_iter));
    void'(pls_cfg_set(PLS_CFG_STALL_ITERS, cfg_stall_iters));
    void'(pls_cfg_set(PLS_CFG_OFFSET, cfg_offset));
    for (int b = 0; b < 8; b++) void'(pls_cfg_set_llr(0, b, cfg_llr[0][b]));
    void'(pls_bf_cfg_set(PLS_BF_CFG_ENABLE, int'(cfg_bf_enable)));
    void'(pls_bf_cfg_set(PLS_BF_CFG_WEIGHT_LIMIT, cfg_bf_weight_limit));
    void'(pls_bf_cfg_set(PLS_BF_CFG_MAX_ITER, cfg_bf_max_iter));
    for (int w = 0; w < 3; w++) void'(pls_bf_cfg_set(PLS_BF_CFG_THRESHOLD_W4 + w, cfg_bf_threshold[w]));
  endfunction

  // The model keeps its own copy of the configuration for its ladder.
  function automatic void mirror_config();
    void'(pls_cfg_set(PLS_CFG_MAX_ITER, cfg_max_iter));
    void'(pls_cfg_set(PLS_CFG_STALL_ITERS, cfg_stall_iters));
    void'(pls_cfg_set(PLS_CFG_OFFSET, cfg_offset));
    void'(pls_cfg_set(PLS_CFG_SYN_CEILING, cfg_syn_ceiling));
    void'(pls_cfg_set(PLS_CFG_ERASED_THRESHOLD, cfg_erased_threshold));
    void'(pls_cfg_set(PLS_CFG_RETRY_LIMIT, cfg_retry_limit));
    void'(pls_cfg_set(PLS_CFG_SOFT_DELTA, cfg_soft_delta));
    void'(pls_cfg_set(PLS_CFG_SOFT_DELTA_QLC, cfg_soft_delta_qlc));
    void'(pls_cfg_set(PLS_CFG_SOFT_EN, int'(cfg_soft_en)));
    void'(pls_cfg_set(PLS_CFG_REBUILD_EN, int'(cfg_rebuild_en)));
    void'(pls_cfg_set(PLS_CFG_STRIPE_MASK, cfg_stripe_mask));
    mirror_decode_config();
    for (int t = 0; t < 4; t++) begin
      for (int b = 0; b < 8; b++) void'(pls_cfg_set_llr(t, b, cfg_llr[t][b]));
    end
    for (int d = 0; d < 32; d++) void'(pls_cfg_set_sticky(d, cfg_sticky[d]));
    for (int d = 0; d < 32; d++) void'(pls_cfg_set_sticky_mode(d, 1, cfg_sticky_qlc[d]));
    for (int c = 0; c < 4; c++) begin
      for (int e = 0; e < 32; e++)
        void'(pls_cfg_set_retry(c, e, cfg_retry_offsets[c][e], cfg_retry_class[c][e]));
    end
  endfunction

  // SOFT STEPS AT THE REQUEST PORT
  // SOFT_DELTA and SOFT_DELTA_QLC as the block holds them, with the cycle of each write's later
  // handshake, so that every soft request can be checked against the step it samples in R-2.
  typedef struct {
    longint at;
    int     value;
  } step_write_t;

  step_write_t soft_step_writes[2][$];  // by mode: TLC SOFT_DELTA, QLC SOFT_DELTA_QLC
  int          soft_steps_checked[2];

  function automatic int soft_step_reset_value(int mode);
    if (mode != 0) return PLS_SOFT_QLC_RESET & PLS_SOFT_QLC_DELTA_MASK;
    return (PLS_RETRY_RESET >> PLS_RETRY_SOFT_DELTA_SHIFT) & 32'hFF;
  endfunction

  function automatic void soft_step_reset();
    for (int mode = 0; mode < 2; mode++) soft_step_writes[mode].delete();
  endfunction

  // WSTRB selects the bytes written: SOFT_DELTA is byte 1 of RETRY, SOFT_DELTA_QLC byte 0 of
  // SOFT_QLC.
  function automatic void soft_step_port_write(bit [`PLS_AXIL_ADDR_W-1:0] word, bit [31:0] value,
                                               bit [3:0] strobe, longint at);
    step_write_t write;
    write.at = at;
    if (word == `PLS_REG_RETRY && strobe[1]) begin
      write.value = int'(value[15:8]);
      soft_step_writes[0].push_back(write);
    end
    if (word == `PLS_REG_SOFT_QLC && strobe[0]) begin
      write.value = int'(value[7:0]);
      soft_step_writes[1].push_back(write);
    end
    for (int mode = 0; mode < 2; mode++)
      while (soft_step_writes[mode].size() > 256) void'(soft_step_writes[mode].pop_front());
  endfunction

  // The step of the mode sampled in cycle R-2: the last write handshaken in R-3 or earlier
  function automatic int soft_step_at(int mode, longint rose);
    int value;
    value = soft_step_reset_value(mode);
    for (int index = 0; index < soft_step_writes[mode].size(); index++)
      if (soft_step_writes[mode][index].at <= rose - 3) value = soft_step_writes[mode][index].value;
    return value;
  endfunction

  // CELL MODES
  // The mode of a class for a descriptor handshaken in cycle `at`: a CLASS_MODE write is seen
  // when its later handshake came before that cycle.
  function automatic int class_mode_at(int block_class, longint at);
    if (at > class_mode_written_at) return int'(cfg_class_mode[block_class]);
    return int'(class_mode_before[block_class]);
  endfunction

  // A CLASS_MODE write whose later handshake is in cycle `at`
  function automatic void class_mode_port_write(bit [31:0] value, longint at);
    for (int c = 0; c < 4; c++) class_mode_before[c] = cfg_class_mode[c];
    for (int c = 0; c < 4; c++) cfg_class_mode[c] = value[c];
    class_mode_written_at = at;
  endfunction

  // What the block resets: CLASS_MODE and both staging registers
  function automatic void mirror_block_reset();
    for (int c = 0; c < 4; c++) begin
      cfg_class_mode[c] = 0;
      class_mode_before[c] = 0;
    end
    class_mode_written_at = -1;
    cfg_retry_stage = '0;
    cfg_retry_ext_stage = '0;
    cfg_ns_format = '0;
    ns_format_writes.delete();
  endfunction

  // The offsets that a request of this mode carries for an entry: levels 8 to 15 are zero for
  // a TLC job.
  function automatic bit [`PLS_OFFSETS_W-1:0] offsets_in_mode(bit [`PLS_OFFSETS_W-1:0] offsets,
                                                             int mode);
    if (mode == 0) offsets[`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W] = '0;
    return offsets;
  endfunction

  // A register write as the block takes it, for the decode settings that a request samples,
  // the cell modes, the sticky tables and the retry table with its two staging registers
  function automatic void mirror_register_write(bit [`PLS_AXIL_ADDR_W-1:0] address, bit [31:0] value);
    address = address & ~`PLS_AXIL_ADDR_W'(3);
    if (address == `PLS_REG_CLASS_MODE) begin
      for (int c = 0; c < 4; c++) cfg_class_mode[c] = value[c];
    end else if (address >= `PLS_REG_STICKY_BASE && address < `PLS_REG_STICKY_QLC_BASE) begin
      cfg_sticky[int'(address - `PLS_REG_STICKY_BASE) / 4] = int'(value[4:0]);
      void'(pls_cfg_set_sticky_mode(int'(address - `PLS_REG_STICKY_BASE) / 4, 0, int'(value[4:0])));
    end else if (address >= `PLS_REG_STICKY_QLC_BASE && address < `PLS_REG_LLR_BASE) begin
      cfg_sticky_qlc[int'(address - `PLS_REG_STICKY_QLC_BASE) / 4] = int'(value[4:0]);
      void'(pls_cfg_set_sticky_mode(int'(address - `PLS_REG_STICKY_QLC_BASE) / 4, 1,
                                    int'(value[4:0])));
    end else if (address >= `PLS_REG_RETRY_BASE && address < `PLS_REG_STATS_BASE) begin
      int index;
      index = int'(address - `PLS_REG_RETRY_BASE) / 8;
      if (address[2] == 1'b0) begin
        cfg_retry_stage = value;
      end else begin
        // word 1 stores the entry with the staged words and empties the extension staging
        bit [`PLS_OFFSETS_W-1:0] offsets;
        offsets = {cfg_retry_ext_stage, value[23:0], cfg_retry_stage};
        cfg_retry_offsets[index / 32][index % 32] = offsets;
        cfg_retry_class[index / 32][index % 32] = int'(value[25:24]);
        void'(pls_cfg_set_retry(index / 32, index % 32, offsets, int'(value[25:24])));
        cfg_retry_ext_stage = '0;
      end
    end else if (address >= `PLS_REG_RETRY_EXT_BASE &&
                 address < `PLS_REG_RETRY_EXT_BASE + `PLS_AXIL_ADDR_W'(8 * 4 * 32)) begin
      if (address[2] == 1'b0) cfg_retry_ext_stage[31:0] = value;
      else cfg_retry_ext_stage[63:32] = value;
    end else if (address == `PLS_REG_SOFT_QLC) begin
      void'(pls_cfg_set(PLS_CFG_SOFT_DELTA_QLC, int'(value[7:0])));
    end else if (address == `PLS_REG_DECODE) begin
      void'(pls_cfg_set(PLS_CFG_MAX_ITER, int'(value[5:0])));
      void'(pls_cfg_set(PLS_CFG_STALL_ITERS, int'(value[11:8])));
      void'(pls_cfg_set(PLS_CFG_OFFSET, int'(value[17:16])));
    end else if (address == `PLS_REG_BF_CONFIG) begin
      void'(pls_bf_cfg_set(PLS_BF_CFG_ENABLE, int'(value[0])));
      void'(pls_bf_cfg_set(PLS_BF_CFG_MAX_ITER, int'(value[12:8])));
      void'(pls_bf_cfg_set(PLS_BF_CFG_WEIGHT_LIMIT, int'(value[31:16])));
    end else if (address == `PLS_REG_BF_THRESHOLD_W4) begin
      void'(pls_bf_cfg_set(PLS_BF_CFG_THRESHOLD_W4, int'(value[23:0])));
    end else if (address == `PLS_REG_BF_THRESHOLD_W3) begin
      void'(pls_bf_cfg_set(PLS_BF_CFG_THRESHOLD_W3, int'(value[23:0])));
    end else if (address == `PLS_REG_BF_THRESHOLD_W2) begin
      void'(pls_bf_cfg_set(PLS_BF_CFG_THRESHOLD_W2, int'(value[23:0])));
    end else if (address >= `PLS_REG_LLR_BASE && address < `PLS_REG_LLR_BASE + 12'h080) begin
      int llr;
      llr = int'($signed(value[4:0]));
      // -16 is stored as -15
      if (llr < -15) llr = -15;
      void'(pls_cfg_set_llr(int'(address - `PLS_REG_LLR_BASE) / 32,
                            (int'(address - `PLS_REG_LLR_BASE) % 32) / 4, llr));
    end
  endfunction

  // Events from a clearing write's cycle on are counted after the clear.
  function automatic int bf_events_since(ref longint events[$], input longint from);
    int count;
    count = 0;
    foreach (events[index]) if (events[index] >= from) count++;
    return count;
  endfunction

  // MODEL CALLS BY FORMAT
  // Codeword handles carry their format in the model, so every call on a handle follows it.
  function automatic int cw_alloc_fmt(int fmt);
    int handle;
    handle = pls_cw_alloc();
    if (fmt != 0 && handle >= 0) void'(pls_cw_set_format(handle, fmt));
    return handle;
  endfunction

  function automatic int policy_run(int tag, int die, int block, int page, int cw, int block_class,
                                    int mode, int fmt, int out, output int status,
                                    output int final_step, output int reads, output int corrected);
    return pls_policy_run_format(tag, die, block, page, cw, block_class, mode, fmt, out, status,
                                 final_step, reads, corrected);
  endfunction

  function automatic int nand_program(int die, int block, int page, int cw, int handle);
    return pls_nand_program(die, block, page, cw, handle);
  endfunction

  // One sense of a read from the model's channel into `out`, in the read's mode and format
  function automatic int nand_read(int out, read_t read, int sense);
    if (read.fmt != 0)
      return pls_nand_read_format(out, read.die, read.block, read.page, read.cw, read.offsets, sense,
                                  int'(read.soft_delta), int'(read.mode), 1);
    if (read.mode)
      return pls_nand_read_mode(out, read.die, read.block, read.page, read.cw, read.offsets, sense,
                                int'(read.soft_delta), 1);
    return pls_nand_read(out, read.die, read.block, read.page, read.cw,
                         read.offsets[`PLS_TLC_OFFSETS_W-1:0], sense, int'(read.soft_delta));
  endfunction

  // EXPECTED RESULT OF ONE JOB
  // With the retry walk, soft read and rebuild switched off the ladder is one hard read
  // at the sticky entry. The retry table reads as zero offsets and retry class 0 after
  // reset, so the LLR table is table 0.
  function automatic expect_t expect_hard_step(int raw, int die);
    return expect_hard_step_fmt(raw, die, 0);
  endfunction

  // SYN_CEILING and ERASED_THRESHOLD are compared shifted right by one for a 2 KiB codeword.
  function automatic expect_t expect_hard_step_fmt(int raw, int die, int fmt);
    expect_t result;
    int weight;
    int erased_threshold;
    int syn_ceiling;
    result.status = PLS_STATUS_UNCORRECTABLE;
    result.step = PLS_STEP_STICKY;
    result.reads = 1;
    result.flips = 0;
    result.data_handle = -1;
    result.bypass = 0;
    result.check_reads = 1;
    result.check_details = 0;
    result.owned = 0;
    result.alt_read_error = 0;
    result.die = die;
    result.weight = -1;
    result.layers = 0;
    result.stop_reason = -1;
    result.raw_handle = -1;
    result.check_bf = 1;
    result.bf_trail = "";
    result.bf_cycles = 0;
    result.mode = -1;
    result.fmt = fmt;
    erased_threshold = (fmt != 0) ? cfg_erased_threshold >> 1 : cfg_erased_threshold;
    syn_ceiling = (fmt != 0) ? cfg_syn_ceiling >> 1 : cfg_syn_ceiling;

    if (pls_cw_zero_count(raw) <= erased_threshold) begin
      result.status = PLS_STATUS_ERASED;
      return result;
    end

    weight = pls_cw_syndrome_weight(raw);
    result.weight = weight;
    if (weight == 0) begin
      if (pls_cw_crc_pass(raw) != 0) begin
        result.status = PLS_STATUS_OK;
        result.data_handle = raw;
        result.bypass = 1;
        result.check_details = 1;
      end
      return result;
    end
    if (weight > syn_ceiling) return result;

    result.raw_handle = raw;
    expect_decode(raw, weight, result);
    return result;
  endfunction

  // The decode request of a hard read through the model: eligibility, the BF engine, its
  // release check and the fallback to min-sum, with the settings in the model's mirror now.
  // Unless the mirror follows the register port, it is first set from the configuration that
  // the testbench wrote. The read is in retry class 0, so the LLR table is table 0.
  function automatic void expect_decode(int raw, int weight, inout expect_t result);
    int bin_handle;
    int decoded;
    int request;
    int engine;
    int fallback;
    int bf_iterations;
    int bf_cycles;
    int layers;
    int stop_reason;
    int outcome;
    int corrected;
    if (result.owned && result.data_handle >= 0) pls_cw_free(result.data_handle);
    result.status = PLS_STATUS_UNCORRECTABLE;
    result.flips = 0;
    result.data_handle = -1;
    result.check_details = 0;
    result.owned = 0;
    result.bf_trail = "";
    result.bf_cycles = 0;
    if (!mirror_at_port) mirror_decode_config();
    bin_handle = pls_bins_alloc();
    decoded = cw_alloc_fmt(result.fmt);
    request = pls_request_sample(0);
    if (bin_handle < 0 || decoded < 0 || request < 0) begin
      error("model handle pool empty");
      return;
    end
    void'(pls_bins_from_hard(bin_handle, raw));
    void'(pls_request_decode(request, bin_handle, decoded, PLS_READ_HARD, 0, weight, engine,
                             fallback, bf_iterations, bf_cycles, layers, stop_reason, outcome,
                             corrected));
    pls_request_free(request);
    pls_bins_free(bin_handle);
    result.layers = layers;
    result.stop_reason = stop_reason;
    result.bf_trail = bf_step(engine, fallback, bf_iterations);
    result.bf_cycles = (engine == PLS_ENGINE_BF || fallback != PLS_FALLBACK_NONE) ? bf_cycles : 0;
    if (outcome == PLS_OUTCOME_DECODED) begin
      result.status = PLS_STATUS_OK;
      result.flips = pls_cw_diff(decoded, raw);
      result.data_handle = decoded;
      result.check_details = 1;
      result.owned = 1;
    end else begin
      pls_cw_free(decoded);
    end
  endfunction

  // What the engines show for one decode request, in the form the monitor writes it
  function automatic string bf_step(int engine, int fallback, int bf_iterations);
    if (engine == PLS_ENGINE_BF) return $sformatf("c%0dp ", bf_iterations);
    if (fallback == PLS_FALLBACK_CHECK_FAIL) return $sformatf("c%0df ", bf_iterations);
    if (fallback == PLS_FALLBACK_NOT_CONVERGED) return $sformatf("n%0d ", bf_iterations);
    return "";
  endfunction

  // Same job through the model's own escalation ladder and channel, in the mode that the mirror
  // holds for the class.
  function automatic expect_t expect_policy(int tag, int die, int block, int page, int cw,
                                            int block_class);
    return expect_policy_mode(tag, die, block, page, cw, block_class,
                              int'(cfg_class_mode[block_class]));
  endfunction

  function automatic expect_t expect_policy_mode(int tag, int die, int block, int page, int cw,
                                                 int block_class, int mode);
    return expect_policy_fmt(tag, die, block, page, cw, block_class, mode, 0);
  endfunction

  function automatic expect_t expect_policy_fmt(int tag, int die, int block, int page, int cw,
                                                int block_class, int mode, int fmt);
    expect_t result;
    int out;
    int status;
    int final_step;
    int reads;
    int corrected;
    out = cw_alloc_fmt(fmt);
    void'(policy_run(tag, die, block, page, cw, block_class, mode, fmt, out, status, final_step,
                     reads, corrected));
    result.mode = mode;
    result.fmt = fmt;
    result.status = status;
    result.step = final_step;
    result.reads = reads;
    result.flips = corrected;
    result.bypass = 0;
    result.check_reads = 1;
    result.check_details = (status == PLS_STATUS_OK);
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
    for (int index = 0; index < pls_policy_read_count(); index++) begin
      int engine, fallback, bf_iterations;
      void'(pls_policy_get_read_engine(index, engine, fallback, bf_iterations));
      result.bf_trail = {result.bf_trail, bf_step(engine, fallback, bf_iterations)};
    end
    if (status == PLS_STATUS_OK) begin
      result.data_handle = out;
      // only the released read decides whether the data bypasses the decoder
      if (pls_policy_read_count() > 0) begin
        int read_die, entry, kind, weight, outcome;
        void'(pls_policy_get_read(pls_policy_read_count() - 1, read_die, entry, kind, weight,
                                  outcome));
        result.bypass = (outcome == PLS_OUTCOME_BYPASS);
      end
    end else begin
      result.data_handle = -1;
      pls_cw_free(out);
    end
    return result;
  endfunction

  function automatic string status_name(int status);
    case (status)
      PLS_STATUS_OK: return "OK";
      PLS_STATUS_ERASED: return "ERASED";
      PLS_STATUS_UNCORRECTABLE: return "UNCORRECTABLE";
      default: return "READ_ERROR";
    endcase
  endfunction

endpackage
