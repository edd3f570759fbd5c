// Unit testbench of dispatch: request order, the reserved core, request payload and result collection.

`include "pls_defs.vh"

module tb_dispatch #(
    parameter integer NUM_CORES = 4
);

  localparam integer RESERVED = NUM_CORES - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic [5:0] cfg_max_iter = 6'd20;
  logic [3:0] cfg_stall_iters = 4'd4;
  logic [1:0] cfg_offset = 2'd1;
  logic [159:0] cfg_llr_tables = '0;
  logic s_dec_valid = 1'b0, s_dec_ready;
  logic [5:0] s_dec_tag = '0;
  logic [2:0] s_dec_slot = '0;
  logic s_dec_soft = 1'b0, s_dec_set = 1'b0, s_dec_member = 1'b0;
  logic [1:0] s_dec_rclass = '0;
  logic [NUM_CORES-1:0] m_creq_valid;
  logic [NUM_CORES-1:0] m_creq_ready = '0;
  logic [5:0] m_creq_tag;
  logic [2:0] m_creq_slot;
  logic m_creq_soft, m_creq_set;
  logic [39:0] m_creq_llr;
  logic [5:0] m_creq_max_iter;
  logic [3:0] m_creq_stall_iters;
  logic [1:0] m_creq_offset;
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

  pls_dispatch #(
      .NUM_CORES(NUM_CORES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_max_iter(cfg_max_iter),
      .cfg_stall_iters(cfg_stall_iters),
      .cfg_offset(cfg_offset),
      .cfg_llr_tables(cfg_llr_tables),
      .s_dec_valid(s_dec_valid),
      .s_dec_ready(s_dec_ready),
      .s_dec_tag(s_dec_tag),
      .s_dec_slot(s_dec_slot),
      .s_dec_soft(s_dec_soft),
      .s_dec_set(s_dec_set),
      .s_dec_rclass(s_dec_rclass),
      .s_dec_member(s_dec_member),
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
      .m_dd_layers(m_dd_layers)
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
  typedef struct {
    int id;
    logic [5:0] tag;
    logic [2:0] slot;
    logic soft_read;
    logic set;
    logic [1:0] rclass;
    logic member;
    longint accepted;
  } request_t;

  typedef struct packed {
    logic [5:0] tag;
    logic [1:0] core;
    logic half;
    logic [1:0] reason;
    logic [9:0] layers;
  } result_t;

  request_t waiting[$];
  result_t results[$];
  int next_id = 0;
  int offered = 0;  // request tags are numbered so that each waiting request is unique
  int issued = 0;
  int member_to_reserved = 0;
  int member_ahead = 0;  // members given to the reserved core past an older job
  int all_busy_cycles = 0;  // cycles in which every core holds a request
  int collected = 0;

  // Core models
  int core_busy[NUM_CORES];  // cycles left in the decode, -1 when idle
  bit core_done[NUM_CORES];
  bit [NUM_CORES-1:0] creq_valid_last = '0;
  bit [NUM_CORES-1:0] creq_ready_last = '0;
  int waiting_grants[NUM_CORES];  // results collected from others while this core waits

  // Configuration as sampled at the previous edge
  logic [5:0] max_iter_last;
  logic [3:0] stall_last;
  logic [1:0] offset_last;
  logic [159:0] llr_last;

  // Knobs
  int dec_rate = 40;
  int member_rate = 30;
  int busy_max = 60;
  int dd_ready_rate = 70;
  int core_block_rate = 40;
  bit done_stream = 0;  // every core offers a result in every cycle

  function automatic void model_reset();
    waiting.delete();
    results.delete();
    foreach (core_busy[i]) begin
      core_busy[i] = -1;
      core_done[i] = 0;
      waiting_grants[i] = 0;
    end
    creq_valid_last = '0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      check(!s_dec_ready && m_creq_valid == '0 && s_cdone_ready == '0 && !m_dd_valid,
            "quiet in reset");
    end else begin
      bit dec_take;
      bit dd_take;
      dec_take = s_dec_valid && s_dec_ready;
      dd_take  = m_dd_valid && m_dd_ready;

      // CORE REQUESTS
      for (int core = 0; core < NUM_CORES; core++) begin
        if (m_creq_valid[core] && !creq_valid_last[core]) begin
          check(creq_ready_last[core], $sformatf("request offered to core %0d, which was busy", core
                ));
          // The reserved core takes a waiting member before anything else.
          if (core == RESERVED && !m_creq_member()) begin
            foreach (waiting[i]) begin
              check(!(waiting[i].member && waiting[i].accepted <= cycle - 2),
                    $sformatf("reserved core given a job request while member %0d waited",
                              waiting[i].id));
            end
          end
          check(m_creq_llr == llr_last[m_creq_rclass()*40+:40], "LLR table of the retry class");
          check(m_creq_max_iter == max_iter_last && m_creq_stall_iters == stall_last &&
                m_creq_offset == offset_last, "decoder settings at assignment");
        end
        if (m_creq_valid[core] && m_creq_ready[core]) begin
          int found;
          int oldest_member;
          found = -1;
          oldest_member = -1;
          foreach (waiting[i]) begin
            if (waiting[i].tag == m_creq_tag && waiting[i].slot == m_creq_slot &&
                waiting[i].soft_read == m_creq_soft && waiting[i].set == m_creq_set && found < 0)
              found = i;
            if (waiting[i].member && oldest_member < 0) oldest_member = i;
          end
          check(found >= 0, $sformatf("core %0d given a request that was never queued", core));
          if (found >= 0) begin
            check(found == 0 || (core == RESERVED && found == oldest_member),
                  $sformatf("core %0d given request %0d out of order", core, waiting[found].id));
            if (core == RESERVED && waiting[found].member) member_to_reserved++;
            if (core == RESERVED && waiting[found].member && found > 0) member_ahead++;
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
      end
      check($countones(s_cdone_ready) <= 1, "one result taken per cycle");
      for (int core = 0; core < NUM_CORES; core++) begin
        if (s_cdone_valid[core] && s_cdone_ready[core]) begin
          results.push_back({s_cdone_tag[core*6+:6], 2'(core), s_cdone_half[core],
                             s_cdone_reason[core*2+:2], s_cdone_layers[core*10+:10]});
          core_done[core] = 0;
          core_busy[core] = -1;
          waiting_grants[core] = 0;
          for (int other = 0; other < NUM_CORES; other++) begin
            if (other != core && s_cdone_valid[other]) begin
              waiting_grants[other]++;
              check(waiting_grants[other] < NUM_CORES,
                    $sformatf("core %0d passed over %0d times", other, waiting_grants[other]));
            end
          end
        end
      end

      if (dec_take) begin
        request_t r;
        r.id = next_id++;
        r.tag = s_dec_tag;
        r.slot = s_dec_slot;
        r.soft_read = s_dec_soft;
        r.set = s_dec_set;
        r.rclass = s_dec_rclass;
        r.member = s_dec_member;
        r.accepted = cycle;
        waiting.push_back(r);
      end
      check(waiting.size() <= 9, "queue deeper than its eight entries");

      // DRIVE THE NEXT CYCLE
      creq_valid_last = m_creq_valid;
      creq_ready_last = m_creq_ready;
      max_iter_last = cfg_max_iter;
      stall_last = cfg_stall_iters;
      offset_last = cfg_offset;
      llr_last = cfg_llr_tables;

      if (!s_dec_valid || dec_take) begin
        if ($urandom_range(0, 99) < dec_rate) begin
          s_dec_valid <= 1'b1;
          s_dec_tag <= 6'(offered);
          offered++;
          s_dec_slot <= $urandom;
          s_dec_soft <= $urandom;
          s_dec_set <= $urandom;
          s_dec_rclass <= $urandom;
          s_dec_member <= ($urandom_range(0, 99) < member_rate);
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
          m_creq_ready[core] <= (core_busy[core] < 0) && !core_done[core] &&
              ($urandom_range(0, 99) >= core_block_rate);
        if (core_done[core] && (!s_cdone_valid[core] || take_done)) begin
          s_cdone_valid[core] <= 1'b1;
          s_cdone_tag[core*6+:6] <= $urandom;
          s_cdone_half[core] <= $urandom;
          s_cdone_reason[core*2+:2] <= $urandom;
          s_cdone_layers[core*10+:10] <= $urandom;
        end else if (take_done) begin
          s_cdone_valid[core] <= 1'b0;
        end
      end
      m_dd_ready <= ($urandom_range(0, 99) < dd_ready_rate);
      if ($urandom_range(0, 199) == 0) begin
        cfg_max_iter <= $urandom;
        cfg_stall_iters <= $urandom;
        cfg_offset <= $urandom;
        cfg_llr_tables <= {$urandom, $urandom, $urandom, $urandom, $urandom};
      end
    end
  end

  // The request of the member flag is not on the core port; it is found from the queue.
  function automatic bit m_creq_member();
    foreach (waiting[i]) begin
      if (waiting[i].tag == m_creq_tag && waiting[i].slot == m_creq_slot &&
          waiting[i].soft_read == m_creq_soft && waiting[i].set == m_creq_set)
        return waiting[i].member;
    end
    return 0;
  endfunction

  function automatic logic [1:0] m_creq_rclass();
    foreach (waiting[i]) begin
      if (waiting[i].tag == m_creq_tag && waiting[i].slot == m_creq_slot &&
          waiting[i].soft_read == m_creq_soft && waiting[i].set == m_creq_set)
        return waiting[i].rclass;
    end
    return 0;
  endfunction

  function automatic bit core_busy_any();
    foreach (core_busy[core]) if (core_busy[core] >= 0) return 1;
    return 0;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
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
    end else if (test_name == "collect") begin
      // Results from every core at once; none may be passed over NUM_CORES times.
      dec_rate = 0;
      done_stream = 1;
      idle(5000);
      done_stream = 0;
    end else if (test_name == "reset") begin
      repeat (12) begin
        int waited;
        idle($urandom_range(200, 2000));
        // Reset comes with a request queued and a core decoding.
        waited = 0;
        while (!(waiting.size() > 0 && core_busy_any()) && waited < 5000) begin
          @(posedge clk);
          waited++;
        end
        check(waiting.size() > 0 && core_busy_any(),
              "reset with no request queued and no core decoding");
        rst_n <= 1'b0;
        idle(3);
        model_reset();
        s_cdone_valid <= '0;
        rst_n <= 1'b1;
        s_dec_valid <= 1'b1;
        @(posedge clk);
        check(s_dec_ready, "request taken in the first cycle after reset");
      end
    end
    dec_rate = 0;
    dd_ready_rate = 100;
    core_block_rate = 0;
    idle(busy_max * 12 + 200);
    check(waiting.size() == 0, $sformatf("%0d requests never given to a core", waiting.size()));
    check(results.size() == 0, $sformatf("%0d results never collected", results.size()));
    if (errors == 0 && checks > 0 && (issued > 0 || test_name == "collect") && collected > 0)
      $display("PASS tb_dispatch %s cores=%0d: %0d requests, %0d members on the reserved core (%0d past an older job), %0d cycles with every core busy, %0d results, %0d checks",
               test_name, NUM_CORES, issued, member_to_reserved, member_ahead, all_busy_cycles,
               collected, checks);
    else
      $display("FAIL tb_dispatch %s: %0d of %0d checks failed", test_name, errors, checks);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_dispatch time-out");
    $finish;
  end

endmodule
