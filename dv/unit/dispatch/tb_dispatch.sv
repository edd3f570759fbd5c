// Unit testbench of dispatch: request order, the reserved core, BF engines and fallbacks, sampled settings and result collection.

`include "pls_defs.vh"

module tb_dispatch #(
    parameter integer NUM_CORES  = 4,
    parameter integer BF_ENGINES = 2
);

  localparam integer RESERVED = NUM_CORES - 1;
  // Decodes given ahead of a waiting request (interface note, Bounded waits): to any core
  // ahead of a job request, to the reserved core ahead of a member.
  localparam int JOB_AHEAD_BOUND = 8;
  localparam int MEMBER_AHEAD_BOUND = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic [5:0] cfg_max_iter = 6'd20;
  logic [3:0] cfg_stall_iters = 4'd4;
  logic [1:0] cfg_offset = 2'd1;
  logic [159:0] cfg_llr_tables = '0;
  logic cfg_bf_enable = 1'b1;
  logic [15:0] cfg_bf_weight_limit = 16'd431;
  logic [4:0] cfg_bf_max_iter = 5'd8;
  logic [23:0] cfg_bf_threshold_w4 = 24'h6DB6DC;
  logic [23:0] cfg_bf_threshold_w3 = 24'h6DB6DB;
  logic [23:0] cfg_bf_threshold_w2 = 24'h499493;
  logic s_dec_valid = 1'b0, s_dec_ready;
  logic [5:0] s_dec_tag = '0;
  logic [2:0] s_dec_slot = '0;
  logic s_dec_soft = 1'b0, s_dec_set = 1'b0, s_dec_member = 1'b0;
  logic [1:0] s_dec_rclass = '0;
  logic [15:0] s_dec_weight = '0;
  logic s_dec_fmt = 1'b0;
  logic [NUM_CORES-1:0] m_creq_valid;
  logic [NUM_CORES-1:0] m_creq_ready = '0;
  logic [5:0] m_creq_tag;
  logic [2:0] m_creq_slot;
  logic m_creq_soft, m_creq_set;
  logic [39:0] m_creq_llr;
  logic [5:0] m_creq_max_iter;
  logic [3:0] m_creq_stall_iters;
  logic [1:0] m_creq_offset;
  logic m_creq_fmt;
  logic [NUM_CORES-1:0] s_cdone_valid = '0;
  logic [NUM_CORES-1:0] s_cdone_ready;
  logic [6*NUM_CORES-1:0] s_cdone_tag = '0;
  logic [NUM_CORES-1:0] s_cdone_half = '0;
  logic [2*NUM_CORES-1:0] s_cdone_reason = '0;
  logic [10*NUM_CORES-1:0] s_cdone_layers = '0;
  logic m_dd_valid, m_dd_ready = 1'b0;
  logic [5:0] m_dd_tag;
  logic [1:0] m_dd_core;
  logic m_dd_half;
  logic [1:0] m_dd_reason;
  logic [9:0] m_dd_layers;
  logic [BF_ENGINES-1:0] m_breq_valid;
  logic [BF_ENGINES-1:0] m_breq_ready = '0;
  logic [5:0] m_breq_tag;
  logic [2:0] m_breq_slot;
  logic [4:0] m_breq_max_iter;
  logic [23:0] m_breq_threshold_w4, m_breq_threshold_w3, m_breq_threshold_w2;
  logic m_breq_fmt;
  logic [  BF_ENGINES-1:0] s_bres_valid = '0;
  logic [6*BF_ENGINES-1:0] s_bres_tag = '0;
  logic [  BF_ENGINES-1:0] s_bres_converged = '0;
  logic [2*BF_ENGINES-1:0] s_bres_buffer = '0;
  logic m_brel_valid, m_brel_ready = 1'b0;
  logic [5:0] m_brel_tag;
  logic [2:0] m_brel_slot;
  logic m_brel_engine;
  logic [1:0] m_brel_buffer;
  logic m_brel_fmt;
  logic s_bver_valid = 1'b0;
  logic [5:0] s_bver_tag = '0;
  logic s_bver_pass = 1'b0;
  logic bf_decode_inc;
  logic [1:0] bf_fallback_inc;
  logic bf_waiting;

  pls_dispatch #(
      .NUM_CORES (NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_max_iter(cfg_max_iter),
      .cfg_stall_iters(cfg_stall_iters),
      .cfg_offset(cfg_offset),
      .cfg_llr_tables(cfg_llr_tables),
      .cfg_bf_enable(cfg_bf_enable),
      .cfg_bf_weight_limit(cfg_bf_weight_limit),
      .cfg_bf_max_iter(cfg_bf_max_iter),
      .cfg_bf_threshold_w4(cfg_bf_threshold_w4),
      .cfg_bf_threshold_w3(cfg_bf_threshold_w3),
      .cfg_bf_threshold_w2(cfg_bf_threshold_w2),
      .s_dec_valid(s_dec_valid),
      .s_dec_ready(s_dec_ready),
      .s_dec_tag(s_dec_tag),
      .s_dec_slot(s_dec_slot),
      .s_dec_soft(s_dec_soft),
      .s_dec_set(s_dec_set),
      .s_dec_rclass(s_dec_rclass),
      .s_dec_member(s_dec_member),
      .s_dec_weight(s_dec_weight),
      .s_dec_fmt(s_dec_fmt),
      .m_creq_valid(m_creq_valid),
      .m_creq_ready(m_creq_ready),
      .m_creq_tag(m_creq_tag),
      .m_creq_slot(m_creq_slot),
      .m_creq_soft(m_creq_soft),
      .m_creq_set(m_creq_set),
      .m_creq_llr(m_creq_llr),
      .m_creq_max_iter(m_creq_max_iter),
      .m_creq_stall_iters(m_creq_stall_iters),
      .m_creq_offset(m_creq_offset),
      .m_creq_fmt(m_creq_fmt),
      .s_cdone_valid(s_cdone_valid),
      .s_cdone_ready(s_cdone_ready),
      .s_cdone_tag(s_cdone_tag),
      .s_cdone_half(s_cdone_half),
      .s_cdone_reason(s_cdone_reason),
      .s_cdone_layers(s_cdone_layers),
      .m_dd_valid(m_dd_valid),
      .m_dd_ready(m_dd_ready),
      .m_dd_tag(m_dd_tag),
      .m_dd_core(m_dd_core),
      .m_dd_half(m_dd_half),
      .m_dd_reason(m_dd_reason),
      .m_dd_layers(m_dd_layers),
      .m_breq_valid(m_breq_valid),
      .m_breq_ready(m_breq_ready),
      .m_breq_tag(m_breq_tag),
      .m_breq_slot(m_breq_slot),
      .m_breq_max_iter(m_breq_max_iter),
      .m_breq_threshold_w4(m_breq_threshold_w4),
      .m_breq_threshold_w3(m_breq_threshold_w3),
      .m_breq_threshold_w2(m_breq_threshold_w2),
      .m_breq_fmt(m_breq_fmt),
      .s_bres_valid(s_bres_valid),
      .s_bres_tag(s_bres_tag),
      .s_bres_converged(s_bres_converged),
      .s_bres_buffer(s_bres_buffer),
      .m_brel_valid(m_brel_valid),
      .m_brel_ready(m_brel_ready),
      .m_brel_tag(m_brel_tag),
      .m_brel_slot(m_brel_slot),
      .m_brel_engine(m_brel_engine),
      .m_brel_buffer(m_brel_buffer),
      .m_brel_fmt(m_brel_fmt),
      .s_bver_valid(s_bver_valid),
      .s_bver_tag(s_bver_tag),
      .s_bver_pass(s_bver_pass),
      .bf_decode_inc(bf_decode_inc),
      .bf_fallback_inc(bf_fallback_inc),
      .bf_waiting(bf_waiting)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("FAIL-DETAIL %0t %s", $time, what);
    end
  endtask

  // MODEL
  typedef enum {
    WAIT_CORE,
    WAIT_ENGINE,
    ON_ENGINE,
    CONVERGED,
    CHECKING
  } state_t;

  typedef struct {
    int id;
    logic [5:0] tag;
    logic [2:0] slot;
    logic soft_read;
    logic set;
    logic member;
    logic [15:0] weight;
    logic fmt;  // 1 for a 2 KiB codeword
    logic [15:0] limit;  // weight limit of its format at the handshake
    bit eligible;
    bit at_limit;
    state_t state;
    longint since;  // cycle in which the request entered its state
    longint accepted;
    bit fell_back;
    bit passed_maybe;  // a member took the reserved core past it, perhaps before it was seen
    bit passed_sure;  // the same, while it was surely visible to the choice
    int ahead;  // decodes given ahead of it since it waits for a core
    bit engine;
    logic [1:0] buffer;
    // settings at the handshake
    logic [39:0] llr;
    logic [5:0] max_iter;
    logic [3:0] stall;
    logic [1:0] offset;
    logic [4:0] bf_max_iter;
    logic [71:0] thresholds;
  } request_t;

  typedef struct packed {
    logic [5:0] tag;
    logic [1:0] core;
    logic half;
    logic [1:0] reason;
    logic [9:0] layers;
  } result_t;

  request_t waiting[$];  // every request in the queue, in arrival order
  result_t results[$];
  int core_request[NUM_CORES];  // id of the request each core decodes
  logic [5:0] core_tag[NUM_CORES];
  int ended[int];  // results per request id
  int live_id[64];  // request of each tag in flight, -1 if none
  int next_id = 0;
  int offered = 0;  // request tags are numbered so that each waiting request is unique
  int issued = 0;
  int member_to_reserved = 0;
  int member_ahead = 0;  // members given to the reserved core past an older job
  int member_held = 0;  // reserved core given a passed job request while a member waited
  int max_job_ahead = 0;
  int max_member_ahead = 0;
  int all_busy_cycles = 0;  // cycles in which every core holds a request
  int collected = 0;
  int engine_given = 0;
  int engine_results = 0;
  int not_converged = 0;
  int verdict_fails = 0;
  int verdict_passes = 0;
  int fallback_ahead = 0;  // fallbacks given to a core while a later arrival waited for one
  int fallback_new_settings = 0;  // fallbacks given to a core after their settings were written
  int full_fallback_cycles = 0;  // cycles with a fallback from every engine and a failed verdict
  int limit_to_engine = 0;  // weight equal to the limit, given to an engine
  int above_limit_to_core = 0;  // weight one above the limit, given to a core
  int limit_to_engine_2k = 0;  // the same for 2 KiB requests, at the halved limit
  int above_limit_to_core_2k = 0;
  int fmt_to_core[2] = '{0, 0};  // requests of each format given to a core
  int fmt_to_engine[2] = '{0, 0};
  int fmt_released[2] = '{0, 0};
  int decode_count = 0;  // sum of bf_decode_inc
  int fallback_count = 0;  // sum of bf_fallback_inc
  int releases = 0;
  int engine_resets = 0;  // resets with an engine decoding

  // Core models
  int core_busy[NUM_CORES];  // cycles left in the decode, -1 when idle
  bit core_done[NUM_CORES];
  bit [NUM_CORES-1:0] creq_valid_last = '0;
  bit [NUM_CORES-1:0] creq_ready_last = '0;
  int waiting_grants[NUM_CORES];  // results collected from others while this core waits

  // Engine and release checker models
  int engine_busy[BF_ENGINES];
  int engine_request[BF_ENGINES];
  bit engine_done[BF_ENGINES];
  bit [BF_ENGINES-1:0] breq_valid_last = '0;
  bit brel_valid_last = 0;
  int verdict_due[$];  // ids whose check has started
  longint verdict_time[$];

  // Knobs
  int dec_rate = 40;
  int member_rate = 30;
  int soft_rate = 30;
  int busy_max = 60;
  int engine_busy_max = 30;
  int dd_ready_rate = 70;
  int core_block_rate = 40;
  int engine_block_rate = 30;
  int brel_ready_rate = 60;
  int converge_rate = 60;
  int pass_rate = 60;
  int check_max = 20;
  int config_rate = 200;  // cycles per register write, on average
  bit limit_weights = 0;  // weights at the limit and next to it
  int fmt_rate = 50;  // percent of requests for 2 KiB codewords
  bit align = 0;  // answers wait for every 32nd cycle, so they meet
  bit done_stream = 0;  // every core offers a result in every cycle
  bit track_ends = 1;
  bit [NUM_CORES-1:0] core_open = '1;  // a closed core never shows ready
  bit feed[$];  // directed requests, 1 for a member, ahead of the random ones

  function automatic void model_reset();
    waiting.delete();
    results.delete();
    verdict_due.delete();
    verdict_time.delete();
    foreach (live_id[i]) live_id[i] = -1;
    foreach (core_busy[i]) begin
      core_busy[i] = -1;
      core_done[i] = 0;
      waiting_grants[i] = 0;
      core_request[i] = -1;
    end
    foreach (engine_busy[i]) begin
      engine_busy[i] = -1;
      engine_done[i] = 0;
      engine_request[i] = -1;
    end
    creq_valid_last = '0;
    breq_valid_last = '0;
    brel_valid_last = 0;
  endfunction

  // BF_WEIGHT_LIMIT counts 4 KiB checks, and a 2 KiB codeword is held to half of it, rounded down.
  function automatic logic [15:0] limit_of(logic fmt);
    return fmt ? cfg_bf_weight_limit / 16'd2 : cfg_bf_weight_limit;
  endfunction

  function automatic int find_id(int id);
    foreach (waiting[i]) if (waiting[i].id == id) return i;
    return -1;
  endfunction

  function automatic int find_tag(logic [5:0] tag);
    if (live_id[tag] < 0) return -1;
    return find_id(live_id[tag]);
  endfunction

  task automatic end_request(int id, string how);
    if (ended.exists(id)) begin
      ended[id]++;
      check(0, $sformatf("request %0d ended twice, the second time by %s", id, how));
    end else begin
      ended[id] = 1;
    end
  endtask

  // Settings of the request as the DUT sampled them at the handshake
  function automatic bit core_settings_kept(int i);
    return m_creq_llr == waiting[i].llr && m_creq_max_iter == waiting[i].max_iter &&
        m_creq_stall_iters == waiting[i].stall && m_creq_offset == waiting[i].offset;
  endfunction

  function automatic bit core_settings_current(int i);
    return waiting[i].max_iter == cfg_max_iter && waiting[i].stall == cfg_stall_iters &&
        waiting[i].offset == cfg_offset && waiting[i].bf_max_iter == cfg_bf_max_iter;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      check(
          !s_dec_ready && m_creq_valid == '0 && s_cdone_ready == '0 && !m_dd_valid &&
                m_breq_valid == '0 && !m_brel_valid,
          "quiet in reset");
    end else begin
      bit dec_take;
      bit dd_take;
      int fallbacks_now;
      logic [5:0] next_tag;
      dec_take = s_dec_valid && s_dec_ready;
      dd_take  = m_dd_valid && m_dd_ready;
      decode_count += bf_decode_inc;
      fallback_count += bf_fallback_inc;

      // CORE REQUESTS
      for (int core = 0; core < NUM_CORES; core++) begin
        if (m_creq_valid[core] && !creq_valid_last[core]) begin
          int found;
          check(creq_ready_last[core], $sformatf("request offered to core %0d, which was busy", core
                ));
          // Order at the choice, one cycle earlier: a request that entered the core class
          // three or more cycles ago was visible to it.
          found = find_tag(m_creq_tag);
          check(found >= 0 && waiting[found].state == WAIT_CORE, $sformatf(
                "core %0d offered tag %0d, which waits for no core", core, m_creq_tag));
          if (found >= 0) begin
            bit member_on_reserved;
            member_on_reserved = core == RESERVED && waiting[found].member;
            for (int i = 0; i < found; i++) begin
              if (waiting[i].state == WAIT_CORE && waiting[i].since <= cycle - 3) begin
                check(member_on_reserved && !waiting[i].member, $sformatf(
                      "core %0d given request %0d ahead of older request %0d",
                      core,
                      waiting[found].id,
                      waiting[i].id
                      ));
              end
            end
            // A job request that a member passed goes ahead of the next member.
            if (core == RESERVED && !waiting[found].member) begin
              bit passed_waits;
              bit member_waits;
              passed_waits = waiting[found].passed_maybe;
              member_waits = 0;
              foreach (waiting[i]) begin
                if (waiting[i].state == WAIT_CORE && waiting[i].passed_maybe) passed_waits = 1;
                if (waiting[i].state == WAIT_CORE && waiting[i].member &&
                    waiting[i].since <= cycle - 3)
                  member_waits = 1;
              end
              check(!member_waits || passed_waits,
                    "reserved core given a job request while a member waited");
              if (member_waits) member_held++;
            end
            foreach (waiting[i]) begin
              if (i != found && waiting[i].state == WAIT_CORE && waiting[i].since <= cycle - 3) begin
                if (!waiting[i].member) begin
                  waiting[i].ahead++;
                  if (waiting[i].ahead > max_job_ahead) max_job_ahead = waiting[i].ahead;
                  check(waiting[i].ahead <= JOB_AHEAD_BOUND, $sformatf(
                        "%0d decodes given to cores ahead of request %0d", waiting[i].ahead,
                        waiting[i].id));
                end else if (core == RESERVED) begin
                  waiting[i].ahead++;
                  if (waiting[i].ahead > max_member_ahead) max_member_ahead = waiting[i].ahead;
                  check(waiting[i].ahead <= MEMBER_AHEAD_BOUND, $sformatf(
                        "%0d decodes given to the reserved core ahead of member %0d",
                        waiting[i].ahead, waiting[i].id));
                end
              end
            end
            if (member_on_reserved) begin
              for (int i = 0; i < found; i++) begin
                if (waiting[i].state == WAIT_CORE && !waiting[i].member &&
                    waiting[i].since <= cycle - 1) begin
                  if (waiting[i].since <= cycle - 3) begin
                    check(!waiting[i].passed_sure, $sformatf(
                          "request %0d passed by a second member", waiting[i].id));
                    waiting[i].passed_sure = 1;
                  end
                  waiting[i].passed_maybe = 1;
                end
              end
            end
            if (waiting[found].fell_back) begin
              for (int i = found + 1; i < waiting.size(); i++) begin
                if (waiting[i].state == WAIT_CORE) begin
                  fallback_ahead++;
                  break;
                end
              end
            end
            if (member_on_reserved) begin
              for (int i = 0; i < found; i++) begin
                if (waiting[i].state == WAIT_CORE && !waiting[i].member) begin
                  member_ahead++;
                  break;
                end
              end
            end
          end
        end
        if (m_creq_valid[core] && m_creq_ready[core]) begin
          int found;
          found = find_tag(m_creq_tag);
          check(found >= 0, $sformatf("core %0d given a request that was never queued", core));
          if (found >= 0) begin
            check(waiting[found].state == WAIT_CORE, $sformatf(
                  "core %0d given request %0d while it is with an engine", core, waiting[found].id
                  ));
            check(!waiting[found].eligible || waiting[found].fell_back, $sformatf(
                  "core %0d given eligible request %0d before a BF decode", core, waiting[found].id
                  ));
            check(
                m_creq_slot == waiting[found].slot && m_creq_soft == waiting[found].soft_read &&
                      m_creq_set == waiting[found].set && m_creq_fmt === waiting[found].fmt,
                $sformatf("core request %0d fields (format %b, expected %b)", waiting[found].id,
                          m_creq_fmt, waiting[found].fmt));
            fmt_to_core[waiting[found].fmt]++;
            check(core_settings_kept(found), $sformatf(
                  "core request %0d without the settings of its handshake", waiting[found].id));
            if (waiting[found].fell_back && !core_settings_current(found)) fallback_new_settings++;
            if (waiting[found].weight == waiting[found].limit + 16'd1 && waiting[found].at_limit &&
                !waiting[found].eligible && !waiting[found].soft_read && !waiting[found].member) begin
              if (waiting[found].fmt) above_limit_to_core_2k++;
              else above_limit_to_core++;
            end
            if (core == RESERVED && waiting[found].member) member_to_reserved++;
            core_request[core] = waiting[found].id;
            core_tag[core] = m_creq_tag;
            waiting.delete(found);
            issued++;
          end
          check(core_busy[core] < 0 && !core_done[core], "request to a core that is not idle");
          core_busy[core] = $urandom_range(1, busy_max);
        end
      end

      begin
        bit all_busy;
        all_busy = 1;
        foreach (core_busy[core]) if (core_busy[core] < 0) all_busy = 0;
        if (all_busy) all_busy_cycles++;
      end

      // ENGINE REQUESTS
      check($countones(m_breq_valid) <= 1, "one engine request at a time");
      for (int engine = 0; engine < BF_ENGINES; engine++) begin
        if (m_breq_valid[engine] && !breq_valid_last[engine]) begin
          int found;
          found = find_tag(m_breq_tag);
          check(found >= 0 && waiting[found].state == WAIT_ENGINE, $sformatf(
                "engine %0d offered tag %0d, which waits for no engine", engine, m_breq_tag));
          for (int i = 0; i < found; i++) begin
            check(!(waiting[i].state == WAIT_ENGINE && waiting[i].since <= cycle - 3), $sformatf(
                  "engine %0d given request %0d ahead of older eligible %0d",
                  engine,
                  waiting[found].id,
                  waiting[i].id
                  ));
          end
        end
        if (m_breq_valid[engine] && m_breq_ready[engine]) begin
          int found;
          found = find_tag(m_breq_tag);
          check(found >= 0 && waiting[found].state == WAIT_ENGINE, $sformatf(
                "engine %0d given tag %0d, which waits for no engine", engine, m_breq_tag));
          if (found >= 0) begin
            check(waiting[found].eligible, "engine given a request that is not eligible");
            check(
                m_breq_slot == waiting[found].slot && m_breq_fmt === waiting[found].fmt &&
                      m_breq_max_iter == waiting[found].bf_max_iter &&
                      {m_breq_threshold_w4, m_breq_threshold_w3, m_breq_threshold_w2} ==
                      waiting[found].thresholds,
                $sformatf(
                "engine request %0d without the fields and settings of its handshake",
                waiting[found].id
                ));
            if (waiting[found].at_limit && waiting[found].weight == waiting[found].limit) begin
              if (waiting[found].fmt) limit_to_engine_2k++;
              else limit_to_engine++;
            end
            fmt_to_engine[waiting[found].fmt]++;
            waiting[found].state   = ON_ENGINE;
            waiting[found].since   = cycle;
            waiting[found].engine  = engine[0];
            engine_request[engine] = waiting[found].id;
          end
          check(engine_busy[engine] < 0 && !engine_done[engine], "request to a busy engine");
          engine_busy[engine] = $urandom_range(1, engine_busy_max);
          engine_given++;
        end
      end

      // BF RELEASE REQUESTS
      if (m_brel_valid && !brel_valid_last) begin
        int found;
        found = find_tag(m_brel_tag);
        check(found >= 0 && waiting[found].state == CONVERGED, $sformatf(
              "release request for tag %0d, which has not converged", m_brel_tag));
        for (int i = 0; i < found; i++) begin
          check(!(waiting[i].state == CONVERGED && waiting[i].since <= cycle - 3), $sformatf(
                "release request %0d ahead of older %0d", waiting[found].id, waiting[i].id));
        end
      end
      if (m_brel_valid && m_brel_ready) begin
        int found;
        found = find_tag(m_brel_tag);
        check(found >= 0 && waiting[found].state == CONVERGED, $sformatf(
              "release request taken for tag %0d, which has not converged", m_brel_tag));
        if (found >= 0) begin
          check(
              m_brel_slot == waiting[found].slot && m_brel_engine == waiting[found].engine &&
                    m_brel_buffer == waiting[found].buffer && m_brel_fmt === waiting[found].fmt,
              "release request fields");
          fmt_released[waiting[found].fmt]++;
          waiting[found].state = CHECKING;
          waiting[found].since = cycle;
          verdict_due.push_back(waiting[found].id);
          verdict_time.push_back(cycle + $urandom_range(1, check_max));
          releases++;
        end
      end

      // CORE RESULTS
      if (dd_take) begin
        result_t got;
        got = {m_dd_tag, m_dd_core, m_dd_half, m_dd_reason, m_dd_layers};
        check(results.size() > 0, "result with none expected");
        if (results.size() > 0) begin
          int found;
          found = -1;
          foreach (results[i]) if (results[i] == got && found < 0) found = i;
          check(found >= 0, $sformatf("result of core %0d tag %0d not expected", m_dd_core, m_dd_tag
                ));
          if (found >= 0) results.delete(found);
          collected++;
        end
        if (track_ends) begin
          check(live_id[m_dd_tag] >= 0 && find_tag(m_dd_tag) < 0, $sformatf(
                "decode result for tag %0d, which no core decodes", m_dd_tag));
          if (live_id[m_dd_tag] >= 0) begin
            end_request(live_id[m_dd_tag], "a core result");
            live_id[m_dd_tag] = -1;
          end
        end
      end
      check($countones(s_cdone_ready) <= 1, "one result taken per cycle");
      for (int core = 0; core < NUM_CORES; core++) begin
        if (s_cdone_valid[core] && s_cdone_ready[core]) begin
          results.push_back({
                            s_cdone_tag[core*6+:6],
                            2'(core),
                            s_cdone_half[core],
                            s_cdone_reason[core*2+:2],
                            s_cdone_layers[core*10+:10]
                            });
          core_done[core] = 0;
          core_busy[core] = -1;
          core_request[core] = -1;
          waiting_grants[core] = 0;
          for (int other = 0; other < NUM_CORES; other++) begin
            if (other != core && s_cdone_valid[other]) begin
              waiting_grants[other]++;
              check(waiting_grants[other] < NUM_CORES, $sformatf(
                    "core %0d passed over %0d times", other, waiting_grants[other]));
            end
          end
        end
      end

      // ENGINE RESULTS AND VERDICTS, driven last cycle
      fallbacks_now = 0;
      for (int engine = 0; engine < BF_ENGINES; engine++) begin
        if (s_bres_valid[engine]) begin
          int found;
          found = find_tag(s_bres_tag[engine*6+:6]);
          engine_results++;
          if (found >= 0) begin
            waiting[found].since = cycle;
            if (s_bres_converged[engine]) begin
              waiting[found].state  = CONVERGED;
              waiting[found].buffer = s_bres_buffer[engine*2+:2];
            end else begin
              waiting[found].state = WAIT_CORE;
              waiting[found].fell_back = 1;
              not_converged++;
              fallbacks_now++;
            end
          end
        end
      end
      if (s_bver_valid) begin
        int found;
        found = find_tag(s_bver_tag);
        if (found >= 0) begin
          if (s_bver_pass) begin
            end_request(waiting[found].id, "a passing verdict");
            live_id[s_bver_tag] = -1;
            waiting.delete(found);
            verdict_passes++;
          end else begin
            waiting[found].state = WAIT_CORE;
            waiting[found].since = cycle;
            waiting[found].fell_back = 1;
            verdict_fails++;
            fallbacks_now++;
          end
        end
      end
      if (fallbacks_now == BF_ENGINES + 1) full_fallback_cycles++;

      if (dec_take) begin
        request_t r;
        r.id = next_id++;
        r.tag = s_dec_tag;
        r.slot = s_dec_slot;
        r.soft_read = s_dec_soft;
        r.set = s_dec_set;
        r.member = s_dec_member;
        r.weight = s_dec_weight;
        r.fmt = s_dec_fmt;
        r.limit = limit_of(s_dec_fmt);
        r.eligible = !s_dec_soft && !s_dec_member && cfg_bf_enable && s_dec_weight <= r.limit;
        r.at_limit = limit_weights;
        r.state = r.eligible ? WAIT_ENGINE : WAIT_CORE;
        r.since = cycle;
        r.accepted = cycle;
        r.fell_back = 0;
        r.passed_maybe = 0;
        r.passed_sure = 0;
        r.ahead = 0;
        r.engine = 0;
        r.buffer = 0;
        r.llr = cfg_llr_tables[s_dec_rclass*40+:40];
        r.max_iter = cfg_max_iter;
        r.stall = cfg_stall_iters;
        r.offset = cfg_offset;
        r.bf_max_iter = cfg_bf_max_iter;
        r.thresholds = {cfg_bf_threshold_w4, cfg_bf_threshold_w3, cfg_bf_threshold_w2};
        check(live_id[s_dec_tag] < 0, "testbench reused a tag in flight");
        live_id[s_dec_tag] = r.id;
        waiting.push_back(r);
      end
      check(waiting.size() <= 9, "queue deeper than its eight entries");

      // DRIVE THE NEXT CYCLE
      creq_valid_last = m_creq_valid;
      creq_ready_last = m_creq_ready;
      breq_valid_last = m_breq_valid;
      brel_valid_last = m_brel_valid;

      next_tag = offered[5:0];
      if ((!s_dec_valid || dec_take) && feed.size() > 0 && live_id[next_tag] < 0) begin
        // A directed job request is a soft read, so it is core class.
        s_dec_valid <= 1'b1;
        s_dec_tag <= next_tag;
        offered++;
        s_dec_slot <= $urandom;
        s_dec_member <= feed[0];
        s_dec_soft <= !feed[0];
        s_dec_set <= $urandom;
        s_dec_rclass <= $urandom;
        s_dec_weight <= 16'($urandom_range(0, 900));
        s_dec_fmt <= ($urandom_range(0, 99) < fmt_rate);
        void'(feed.pop_front());
      end else if (!s_dec_valid || dec_take) begin
        if ($urandom_range(0, 99) < dec_rate && live_id[next_tag] < 0) begin
          s_dec_valid <= 1'b1;
          s_dec_tag   <= next_tag;
          offered++;
          s_dec_slot <= $urandom;
          s_dec_soft <= ($urandom_range(0, 99) < soft_rate);
          s_dec_set <= $urandom;
          s_dec_rclass <= $urandom;
          s_dec_member <= ($urandom_range(0, 99) < member_rate);
          begin
            logic fmt;
            fmt = ($urandom_range(0, 99) < fmt_rate);
            s_dec_fmt <= fmt;
            if (limit_weights) s_dec_weight <= limit_of(fmt) + 16'($urandom_range(0, 1));
            else if ($urandom_range(0, 3) == 0)
              s_dec_weight <= limit_of(fmt) + 16'($urandom_range(0, 2)) - 16'd1;
            else s_dec_weight <= 16'($urandom_range(0, 900));
          end
        end else begin
          s_dec_valid <= 1'b0;
        end
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        bit take_done;
        take_done = s_cdone_valid[core] && s_cdone_ready[core];
        if (core_busy[core] > 0) begin
          core_busy[core]--;
          if (core_busy[core] == 0) core_done[core] = 1;
        end
        if (done_stream) core_done[core] = 1;
        // An idle core may wait for a free half before it shows ready, and once ready it
        // stays ready until it takes a request.
        if (m_creq_valid[core] && m_creq_ready[core]) m_creq_ready[core] <= 1'b0;
        else if (!m_creq_ready[core])
          m_creq_ready[core] <= core_open[core] && (core_busy[core] < 0) && !core_done[core] && ($urandom_range(
              0, 99
          ) >= core_block_rate);
        if (core_done[core] && (!s_cdone_valid[core] || take_done)) begin
          s_cdone_valid[core] <= 1'b1;
          s_cdone_tag[core*6+:6] <= (done_stream || core_request[core] < 0) ? 6'($urandom) :
              core_tag[core];
          s_cdone_half[core] <= $urandom;
          s_cdone_reason[core*2+:2] <= $urandom;
          s_cdone_layers[core*10+:10] <= $urandom;
        end else if (take_done) begin
          s_cdone_valid[core] <= 1'b0;
        end
      end

      // Engines: a result is one pulse, and with align set the answers wait for the next
      // 32nd cycle.
      s_bres_valid <= '0;
      for (int engine = 0; engine < BF_ENGINES; engine++) begin
        if (engine_busy[engine] > 0) begin
          engine_busy[engine]--;
          if (engine_busy[engine] == 0) engine_done[engine] = 1;
        end
        if (engine_done[engine] && (!align || cycle % 32 == 31)) begin
          int found;
          found = find_id(engine_request[engine]);
          s_bres_valid[engine] <= 1'b1;
          s_bres_tag[engine*6+:6] <= (found >= 0) ? waiting[found].tag : 6'd0;
          s_bres_converged[engine] <= ($urandom_range(0, 99) < converge_rate);
          s_bres_buffer[engine*2+:2] <= 2'($urandom_range(0, 2));
          engine_done[engine] = 0;
          engine_busy[engine] = -1;
          engine_request[engine] = -1;
        end
        if (m_breq_valid[engine] && m_breq_ready[engine]) m_breq_ready[engine] <= 1'b0;
        else if (!m_breq_ready[engine])
          m_breq_ready[engine] <= (engine_busy[engine] < 0) && !engine_done[engine] &&
              ($urandom_range(
              0, 99
          ) >= engine_block_rate);
      end
      s_bver_valid <= 1'b0;
      if (verdict_due.size() > 0 && verdict_time[0] <= cycle && (!align || cycle % 32 == 31)) begin
        int found;
        found = find_id(verdict_due[0]);
        s_bver_valid <= 1'b1;
        s_bver_tag   <= (found >= 0) ? waiting[found].tag : 6'd0;
        s_bver_pass  <= ($urandom_range(0, 99) < pass_rate);
        void'(verdict_due.pop_front());
        void'(verdict_time.pop_front());
      end
      m_brel_ready <= ($urandom_range(0, 99) < brel_ready_rate);
      m_dd_ready   <= ($urandom_range(0, 99) < dd_ready_rate);
      if (config_rate > 0 && $urandom_range(1, config_rate) == 1) begin
        cfg_max_iter <= $urandom;
        cfg_stall_iters <= $urandom;
        cfg_offset <= $urandom;
        cfg_llr_tables <= {$urandom, $urandom, $urandom, $urandom, $urandom};
        cfg_bf_max_iter <= $urandom;
        cfg_bf_threshold_w4 <= $urandom;
        cfg_bf_threshold_w3 <= $urandom;
        cfg_bf_threshold_w2 <= $urandom;
        if (!limit_weights) begin
          cfg_bf_enable <= ($urandom_range(0, 3) != 0);
          cfg_bf_weight_limit <= 16'($urandom_range(100, 800));
        end
      end
    end
  end

  function automatic bit core_busy_any();
    foreach (core_busy[core]) if (core_busy[core] >= 0) return 1;
    return 0;
  endfunction

  function automatic bit engine_busy_any();
    foreach (engine_busy[engine]) if (engine_busy[engine] >= 0) return 1;
    return 0;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  string test_name;
  int reset_cycles;  // cycles of rst_n low in the reset test

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    cfg_llr_tables = {$urandom, $urandom, $urandom, $urandom, $urandom};
    model_reset();
    idle(3);
    rst_n <= 1'b1;
    if (test_name == "random") begin
      idle(20000);
    end else if (test_name == "members") begin
      // Busy cores and a full queue, so that members must overtake job requests.
      dec_rate = 90;
      member_rate = 20;
      busy_max = 300;
      idle(30000);
      check(member_ahead > 0, "no member overtook an older job on the reserved core");
      check(all_busy_cycles > 0, "the cores were never all busy at once");
    end else if (test_name == "passes") begin
      // Seven job requests and a later one fill the queue while the cores are closed. The
      // reserved core then takes the oldest, a member passes the other seven, and a second
      // member waits for all seven on the reserved core. Heavy member traffic follows.
      dec_rate = 0;
      config_rate = 0;
      core_block_rate = 0;
      busy_max = 40;
      core_open = '0;
      idle(10);
      repeat (8) feed.push_back(1'b0);
      while (waiting.size() < 8) @(posedge clk);
      idle(5);
      core_open[RESERVED] = 1'b1;
      while (issued < 1) @(posedge clk);
      feed.push_back(1'b1);
      while (issued < 2) @(posedge clk);
      feed.push_back(1'b1);
      while (issued < 10) @(posedge clk);
      check(max_job_ahead == JOB_AHEAD_BOUND, $sformatf(
            "at most %0d decodes went ahead of a job request, %0d expected", max_job_ahead,
            JOB_AHEAD_BOUND));
      check(max_member_ahead == MEMBER_AHEAD_BOUND, $sformatf(
            "at most %0d decodes went to the reserved core ahead of a member, %0d expected",
            max_member_ahead, MEMBER_AHEAD_BOUND));
      check(member_held > 0, "no member waited for a job request that a member passed");
      core_open = '1;
      core_block_rate = 40;
      dec_rate = 90;
      member_rate = 50;
      busy_max = 300;
      idle(30000);
    end else if (test_name == "collect") begin
      // Results from every core at once; none may be passed over NUM_CORES times.
      dec_rate = 0;
      done_stream = 1;
      track_ends = 0;
      idle(5000);
      done_stream = 0;
    end else if (test_name == "reset") begin
      repeat (12) begin
        int waited;
        idle($urandom_range(200, 2000));
        // Reset comes with a request queued, a core decoding and an engine decoding.
        waited = 0;
        while (!(waiting.size() > 0 && core_busy_any() && engine_busy_any()) && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        check(waiting.size() > 0 && core_busy_any(),
              "reset with no request queued or no core decoding");
        if (engine_busy_any()) engine_resets++;
        rst_n <= 1'b0;
        idle(reset_cycles);
        model_reset();
        s_cdone_valid <= '0;
        s_bres_valid <= '0;
        s_bver_valid <= 1'b0;
        rst_n <= 1'b1;
        s_dec_valid <= 1'b1;
        @(posedge clk);
        check(s_dec_ready, "request taken in the first cycle after reset");
      end
      check(engine_resets > 0, "no reset came while an engine decoded");
    end else if (test_name == "fallback") begin
      // Few decodes converge or pass, cores are slow and answers meet on every 32nd cycle,
      // so fallbacks queue behind later arrivals and come three at a time.
      dec_rate = 60;
      soft_rate = 10;
      member_rate = 10;
      converge_rate = 40;
      pass_rate = 30;
      busy_max = 120;
      align = 1;
      idle(40000);
      check(fallback_ahead > 0, "no fallback went to a core ahead of a later arrival");
      check(full_fallback_cycles > 0,
            "never a fallback from every engine and a failed verdict in one cycle");
      check(not_converged > 0 && verdict_fails > 0 && verdict_passes > 0,
            "not every kind of engine outcome was seen");
    end else if (test_name == "settings") begin
      // Register writes every few cycles, so that requests reach a core or an engine, and
      // fallbacks a core, after their settings were written again.
      config_rate = 6;
      converge_rate = 40;
      pass_rate = 40;
      idle(20000);
      check(fallback_new_settings > 0,
            "no fallback reached a core after its settings were written again");
    end else if (test_name == "limit") begin
      // Weights equal to the limit of the request's format and one above it, with an odd and
      // then an even BF_WEIGHT_LIMIT, so that the halved limit is rounded down once.
      limit_weights = 1;
      soft_rate = 0;
      member_rate = 0;
      cfg_bf_enable = 1'b1;
      cfg_bf_weight_limit = 16'd431;
      idle(10000);
      cfg_bf_weight_limit = 16'd430;
      idle(10000);
      check(limit_to_engine > 0, "no request at the weight limit went to an engine");
      check(above_limit_to_core > 0, "no request one above the weight limit went to a core");
      check(limit_to_engine_2k > 0,
            "no 2 KiB request at the halved weight limit went to an engine");
      check(above_limit_to_core_2k > 0,
            "no 2 KiB request one above the halved weight limit went to a core");
    end
    dec_rate = 0;
    dd_ready_rate = 100;
    core_block_rate = 0;
    engine_block_rate = 0;
    brel_ready_rate = 100;
    align = 0;
    idle(busy_max * 12 + engine_busy_max * 24 + 600);
    check(waiting.size() == 0, $sformatf("%0d requests never ended", waiting.size()));
    check(results.size() == 0, $sformatf("%0d results never collected", results.size()));
    if (track_ends && test_name != "reset") begin
      int once;
      once = 0;
      foreach (ended[id]) if (ended[id] == 1) once++;
      check(once == next_id && ended.num() == next_id, $sformatf(
            "%0d of %0d requests ended with exactly one result", once, next_id));
    end
    if (test_name inside {"random", "fallback", "settings", "limit"}) begin
      check(fmt_to_core[0] > 0 && fmt_to_core[1] > 0 && fmt_to_engine[0] > 0 &&
                fmt_to_engine[1] > 0 && fmt_released[0] > 0 && fmt_released[1] > 0,
            $sformatf(
            "formats not carried both ways: %0d/%0d to cores, %0d/%0d to engines, %0d/%0d released (4 KiB/2 KiB)",
            fmt_to_core[0], fmt_to_core[1], fmt_to_engine[0], fmt_to_engine[1], fmt_released[0],
            fmt_released[1]));
    end
    if (test_name != "reset") begin
      check(decode_count == engine_given, $sformatf(
            "BF decode count %0d, engine requests %0d", decode_count, engine_given));
      check(fallback_count == not_converged + verdict_fails, $sformatf(
            "BF fallback count %0d, fallbacks %0d", fallback_count, not_converged + verdict_fails));
    end
    if (errors != 0)
      $display(
          "tb_dispatch %s: %0d requests, %0d engine decodes, %0d not converged, %0d failed and %0d passed verdicts, %0d fallbacks ahead, %0d with rewritten settings, %0d cycles with a fallback from every engine and a verdict, %0d at the limit to an engine, %0d above it to a core, %0d resets with an engine decoding",
          test_name,
          next_id,
          engine_given,
          not_converged,
          verdict_fails,
          verdict_passes,
          fallback_ahead,
          fallback_new_settings,
          full_fallback_cycles,
          limit_to_engine,
          above_limit_to_core,
          engine_resets
      );
    if (errors == 0 && checks > 0 && (issued > 0 || test_name == "collect") && collected > 0 &&
        (engine_given > 0 || test_name == "collect"))
      $display(
          "PASS tb_dispatch %s cores=%0d engines=%0d: %0d requests, %0d to cores, %0d members on the reserved core (%0d past an older job, %0d waits for a passed job), at most %0d decodes ahead of a job and %0d on the reserved core ahead of a member, %0d cycles with every core busy, %0d results, %0d engine decodes, %0d not converged, %0d releases, %0d failed and %0d passed verdicts, %0d fallbacks ahead of later arrivals, %0d with rewritten settings, %0d cycles with a fallback from every engine and a verdict, %0d at the limit to an engine, %0d above it to a core, 2 KiB %0d at the halved limit to an engine and %0d above it to a core, formats 4 KiB/2 KiB %0d/%0d to cores, %0d/%0d to engines, %0d/%0d released, %0d checks",
          test_name,
          NUM_CORES,
          BF_ENGINES,
          next_id,
          issued,
          member_to_reserved,
          member_ahead,
          member_held,
          max_job_ahead,
          max_member_ahead,
          all_busy_cycles,
          collected,
          engine_given,
          not_converged,
          releases,
          verdict_fails,
          verdict_passes,
          fallback_ahead,
          fallback_new_settings,
          full_fallback_cycles,
          limit_to_engine,
          above_limit_to_core,
          limit_to_engine_2k,
          above_limit_to_core_2k,
          fmt_to_core[0],
          fmt_to_core[1],
          fmt_to_engine[0],
          fmt_to_engine[1],
          fmt_released[0],
          fmt_released[1],
          checks
      );
    else $display("FAIL tb_dispatch %s: %0d of %0d checks failed", test_name, errors, checks);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_dispatch time-out");
    $finish;
  end

endmodule
