// Unit testbench of the job tracker: random jobs, duplicate tags, completions, lookups, cell
// modes, codeword formats and reset.

`include "pls_defs.vh"

module tb_job_tracker;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic cfg_enable = 1'b1;
  logic [3:0] cfg_class_mode = '0;
  logic [31:0] cfg_ns_format = '0;
  logic s_job_valid = 1'b0, s_job_ready;
  logic [5:0] s_job_tag = '0;
  logic [4:0] s_job_die = '0;
  logic [15:0] s_job_block = '0;
  logic [11:0] s_job_page = '0;
  logic [2:0] s_job_cw = '0;
  logic [1:0] s_job_class = '0;
  logic [4:0] s_job_ns = '0;
  logic m_cpl_valid, m_cpl_ready = 1'b0;
  logic [5:0] m_cpl_tag;
  logic [1:0] m_cpl_status, m_cpl_step;
  logic [10:0] m_cpl_reads;
  logic [15:0] m_cpl_flips;
  logic m_new_valid, m_new_ready = 1'b0;
  logic [5:0] m_new_tag;
  logic [4:0] m_new_die;
  logic [1:0] m_new_class;
  logic m_new_mode;
  logic m_new_fmt;
  logic [5:0] lookup_tag = '0;
  logic [4:0] lookup_die;
  logic [15:0] lookup_block;
  logic [11:0] lookup_page;
  logic [2:0] lookup_cw;
  logic [1:0] lookup_class;
  logic lookup_mode;
  logic lookup_fmt;
  logic s_fin_valid = 1'b0, s_fin_ready;
  logic [5:0] s_fin_tag = '0;
  logic [1:0] s_fin_status = '0, s_fin_step = '0;
  logic [10:0] s_fin_reads = '0;
  logic [15:0] s_fin_flips = '0;
  logic err_dup_tag;
  logic [5:0] err_dup_tag_value;
  logic [6:0] active_jobs;
  logic [3:0] class_active;

  pls_job_tracker dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_enable(cfg_enable),
      .cfg_class_mode(cfg_class_mode),
      .cfg_ns_format(cfg_ns_format),
      .s_job_valid(s_job_valid),
      .s_job_ready(s_job_ready),
      .s_job_tag(s_job_tag),
      .s_job_die(s_job_die),
      .s_job_block(s_job_block),
      .s_job_page(s_job_page),
      .s_job_cw(s_job_cw),
      .s_job_class(s_job_class),
      .s_job_ns(s_job_ns),
      .m_cpl_valid(m_cpl_valid),
      .m_cpl_ready(m_cpl_ready),
      .m_cpl_tag(m_cpl_tag),
      .m_cpl_status(m_cpl_status),
      .m_cpl_step(m_cpl_step),
      .m_cpl_reads(m_cpl_reads),
      .m_cpl_flips(m_cpl_flips),
      .m_new_valid(m_new_valid),
      .m_new_ready(m_new_ready),
      .m_new_tag(m_new_tag),
      .m_new_die(m_new_die),
      .m_new_class(m_new_class),
      .m_new_mode(m_new_mode),
      .m_new_fmt(m_new_fmt),
      .lookup_tag(lookup_tag),
      .lookup_die(lookup_die),
      .lookup_block(lookup_block),
      .lookup_page(lookup_page),
      .lookup_cw(lookup_cw),
      .lookup_class(lookup_class),
      .lookup_mode(lookup_mode),
      .lookup_fmt(lookup_fmt),
      .s_fin_valid(s_fin_valid),
      .s_fin_ready(s_fin_ready),
      .s_fin_tag(s_fin_tag),
      .s_fin_status(s_fin_status),
      .s_fin_step(s_fin_step),
      .s_fin_reads(s_fin_reads),
      .s_fin_flips(s_fin_flips),
      .err_dup_tag(err_dup_tag),
      .err_dup_tag_value(err_dup_tag_value),
      .active_jobs(active_jobs),
      .class_active(class_active)
  );

  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("FAIL-DETAIL %0t %s", $time, what);
    end
  endtask

  // MODEL
  typedef struct packed {
    logic [4:0]  die;
    logic [15:0] block;
    logic [11:0] page;
    logic [2:0]  cw;
    logic [1:0]  class_index;
  } desc_t;

  typedef struct packed {
    logic [5:0]  tag;
    logic [1:0]  status;
    logic [1:0]  step;
    logic [10:0] reads;
    logic [15:0] flips;
  } cpl_t;

  bit active[64];  // accepted and not yet completed
  bit written[64];  // the store holds a descriptor
  desc_t store[64];
  desc_t new_queue_desc[$];
  bit new_queue_mode[$];
  bit job_mode[64];  // CLASS_MODE bit of the class in the cycle of the accepting handshake
  bit lookup_mode_checked;
  bit lookup_mode_expected;
  int qlc_jobs = 0;
  int mode_changes_seen = 0;  // CLASS_MODE bit flipped under an active job of the class
  bit new_queue_fmt[$];
  bit job_fmt[64];  // NS_FORMAT bit of the namespace in the cycle of the accepting handshake
  int job_ns[64];
  bit lookup_fmt_expected;
  int fmt_2k_jobs = 0;
  int fmt_changes_seen = 0;  // NS_FORMAT bit flipped under an active job of the namespace
  int new_queue_tag[$];
  cpl_t cpl_queue[$];
  int running_tags[$];  // jobs the sequencer holds
  int running_delay[$];
  int model_active = 0;

  bit expect_dup;
  int expect_dup_tag;
  bit lookup_checked;
  desc_t lookup_expected;
  int accepted = 0;
  int duplicates = 0;
  int completed = 0;

  // Test knobs
  int job_rate = 50;
  int dup_rate = 15;
  int new_ready_rate = 70;
  int cpl_ready_rate = 60;
  int fin_delay_max = 40;
  bit sequencer_holds = 0;
  int mode_rate = 0;  // chance per cycle in percent that CLASS_MODE is rewritten
  int fmt_rate = 0;  // chance per cycle in percent that NS_FORMAT is rewritten
  bit directed = 0;  // a directed test drives the descriptor port

  function automatic void model_reset();
    foreach (active[i]) active[i] = 0;
    new_queue_desc.delete();
    new_queue_tag.delete();
    cpl_queue.delete();
    running_tags.delete();
    running_delay.delete();
    model_active = 0;
    expect_dup = 0;
    lookup_checked = 0;
    lookup_mode_checked = 0;
    new_queue_mode.delete();
    new_queue_fmt.delete();
  endfunction

  function automatic int pick_tag();
    int tag = $urandom_range(0, 63);
    if ($urandom_range(0, 99) < dup_rate) return tag;
    for (int n = 0; n < 64; n++) begin
      if (!active[(tag+n)%64]) return (tag + n) % 64;
    end
    return tag;
  endfunction

  // CYCLE BY CYCLE
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!s_job_ready && !m_cpl_valid && !m_new_valid && !s_fin_ready, "quiet in reset");
    end else begin
      bit job_take;
      bit new_take;
      bit fin_take;
      bit cpl_take;
      job_take = s_job_valid && s_job_ready;
      new_take = m_new_valid && m_new_ready;
      fin_take = s_fin_valid && s_fin_ready;
      cpl_take = m_cpl_valid && m_cpl_ready;

      // Outputs that answer the previous cycle
      check(err_dup_tag == expect_dup, $sformatf("err_dup_tag %0b want %0b", err_dup_tag, expect_dup
            ));
      if (expect_dup) check(err_dup_tag_value == expect_dup_tag, "err_dup_tag_value");
      check(active_jobs == model_active, $sformatf("active_jobs %0d want %0d", active_jobs,
                                                   model_active));
      if (lookup_checked) begin
        check({lookup_die, lookup_block, lookup_page, lookup_cw, lookup_class} == lookup_expected,
              "lookup data");
      end
      if (lookup_mode_checked) begin
        check(lookup_mode == lookup_mode_expected, $sformatf("lookup mode %0b want %0b",
                                                             lookup_mode, lookup_mode_expected));
        check(lookup_fmt == lookup_fmt_expected, $sformatf("lookup format %0b want %0b",
                                                           lookup_fmt, lookup_fmt_expected));
      end
      begin
        logic [3:0] want_classes;
        want_classes = '0;
        for (int tag = 0; tag < 64; tag++) begin
          if (active[tag]) begin
            want_classes[store[tag].class_index] = 1'b1;
            if (cfg_class_mode[store[tag].class_index] != job_mode[tag]) mode_changes_seen++;
            if (cfg_ns_format[job_ns[tag]] != job_fmt[tag]) fmt_changes_seen++;
          end
        end
        check(class_active == want_classes, $sformatf("class_active %b want %b", class_active,
                                                      want_classes));
      end
      check(!cfg_enable ? !s_job_ready : 1'b1, "ready low while disabled");
      if (s_fin_valid) check(s_fin_ready, "finish refused");

      // New-job events leave in order of acceptance
      if (new_take) begin
        if (new_queue_tag.size() == 0) begin
          check(0, "new-job event with none expected");
        end else begin
          desc_t want;
          int want_tag;
          bit want_mode;
          bit want_fmt;
          want = new_queue_desc.pop_front();
          want_tag = new_queue_tag.pop_front();
          want_mode = new_queue_mode.pop_front();
          want_fmt = new_queue_fmt.pop_front();
          check(m_new_fmt == want_fmt, $sformatf("new-job event tag %0d format %0b want %0b",
                                                 m_new_tag, m_new_fmt, want_fmt));
          check(m_new_tag == want_tag && m_new_die == want.die && m_new_class == want.class_index,
                $sformatf("new-job event tag %0d want %0d", m_new_tag, want_tag));
          check(m_new_mode == want_mode, $sformatf("new-job event tag %0d mode %0b want %0b",
                                                   m_new_tag, m_new_mode, want_mode));
          running_tags.push_back(want_tag);
          running_delay.push_back($urandom_range(0, fin_delay_max));
        end
      end

      // Completions leave in order of finishing
      if (cpl_take) begin
        if (cpl_queue.size() == 0) begin
          check(0, "completion with none expected");
        end else begin
          cpl_t want;
          want = cpl_queue.pop_front();
          check({m_cpl_tag, m_cpl_status, m_cpl_step, m_cpl_reads, m_cpl_flips} == want,
                $sformatf("completion tag %0d want %0d", m_cpl_tag, want.tag));
          completed++;
        end
      end

      if (fin_take) begin
        cpl_queue.push_back({s_fin_tag, s_fin_status, s_fin_step, s_fin_reads, s_fin_flips});
      end

      // Descriptor acceptance, duplicate check against the tags active before this edge
      expect_dup = 0;
      if (job_take) begin
        desc_t d;
        d = {s_job_die, s_job_block, s_job_page, s_job_cw, s_job_class};
        if (active[s_job_tag]) begin
          expect_dup = 1;
          expect_dup_tag = s_job_tag;
          duplicates++;
        end else begin
          store[s_job_tag] = d;
          written[s_job_tag] = 1;
          job_mode[s_job_tag] = cfg_class_mode[s_job_class];
          if (job_mode[s_job_tag]) qlc_jobs++;
          job_fmt[s_job_tag] = cfg_ns_format[s_job_ns];
          job_ns[s_job_tag] = s_job_ns;
          if (job_fmt[s_job_tag]) fmt_2k_jobs++;
          new_queue_fmt.push_back(job_fmt[s_job_tag]);
          new_queue_desc.push_back(d);
          new_queue_tag.push_back(s_job_tag);
          new_queue_mode.push_back(job_mode[s_job_tag]);
          accepted++;
        end
      end
      lookup_checked = written[lookup_tag];
      lookup_expected = store[lookup_tag];
      lookup_mode_checked = active[lookup_tag] || (job_take && !expect_dup && s_job_tag == lookup_tag);
      lookup_mode_expected = job_mode[lookup_tag];
      lookup_fmt_expected = job_fmt[lookup_tag];

      if (job_take && !expect_dup) begin
        active[s_job_tag] = 1;
        model_active++;
      end
      if (cpl_take) begin
        active[m_cpl_tag] = 0;
        model_active--;
      end

      // DRIVE THE NEXT CYCLE
      if ($urandom_range(0, 99) < mode_rate) cfg_class_mode <= $urandom;
      if ($urandom_range(0, 99) < fmt_rate) begin
        // Whole words, single namespaces and the namespace being offered
        case ($urandom_range(0, 2))
          0: cfg_ns_format <= $urandom;
          1: begin
            int ns;
            ns = $urandom_range(0, 31);
            cfg_ns_format[ns] <= ~cfg_ns_format[ns];
          end
          default: cfg_ns_format[s_job_ns] <= ~cfg_ns_format[s_job_ns];
        endcase
      end
      if (!directed && (!s_job_valid || job_take)) begin
        if ($urandom_range(0, 99) < job_rate) begin
          s_job_valid <= 1'b1;
          s_job_tag <= 6'(pick_tag());
          s_job_die <= $urandom;
          s_job_block <= $urandom;
          s_job_page <= $urandom;
          s_job_cw <= $urandom;
          s_job_class <= $urandom;
          s_job_ns <= $urandom;
        end else begin
          s_job_valid <= 1'b0;
          s_job_tag   <= $urandom;
        end
      end
      m_new_ready <= ($urandom_range(0, 99) < new_ready_rate);
      m_cpl_ready <= ($urandom_range(0, 99) < cpl_ready_rate);
      if (!directed) lookup_tag <= $urandom;

      for (int i = 0; i < running_delay.size(); i++) begin
        if (running_delay[i] > 0) running_delay[i]--;
      end
      if (!s_fin_valid || fin_take) begin
        int chosen;
        chosen = -1;
        if (!sequencer_holds) begin
          for (int i = 0; i < running_tags.size(); i++) begin
            if (running_delay[i] == 0) begin
              chosen = i;
              break;
            end
          end
        end
        if (chosen >= 0 && $urandom_range(0, 3) != 0) begin
          s_fin_valid <= 1'b1;
          s_fin_tag <= 6'(running_tags[chosen]);
          s_fin_status <= $urandom;
          s_fin_step <= $urandom;
          s_fin_reads <= $urandom;
          s_fin_flips <= $urandom;
          running_tags.delete(chosen);
          running_delay.delete(chosen);
        end else begin
          s_fin_valid <= 1'b0;
        end
      end
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Reset in mid-traffic. The descriptor offered when reset ends must be taken in the first cycle.
  task automatic reset_in_traffic();
    rst_n <= 1'b0;
    cfg_class_mode <= '0;
    cfg_ns_format <= '0;
    idle(4);
    model_reset();
    s_fin_valid <= 1'b0;
    rst_n <= 1'b1;
    s_job_valid <= 1'b1;
    s_job_tag <= 6'd9;
    @(posedge clk);
    check(s_job_ready, "descriptor taken in the first cycle after reset");
  endtask

  // CLASS_MODE AROUND THE DESCRIPTOR HANDSHAKE
  // A write handshaken in cycle H shows on CLASS_MODE from cycle H+1. The descriptor is
  // handshaken in cycle D and takes the new mode if H < D.
  int mode_cases = 0;

  task automatic mode_case(input int offset);
    int tag;
    int class_index;
    bit old_mode;
    bit want_mode;
    bit got_event;
    tag = -1;
    for (int n = 0; n < 64; n++) if (!active[n] && tag < 0) tag = n;
    if (tag < 0) begin
      check(0, "no free tag for the mode case");
      return;
    end
    class_index = $urandom_range(0, 3);
    old_mode = cfg_class_mode[class_index];
    want_mode = (offset < 0) ? !old_mode : old_mode;

    // Cycle D is the cycle after the edge at step 0. The new-job event and a lookup of the tag
    // carry the mode.
    got_event = 0;
    for (int step = -3; step <= 20; step++) begin
      @(posedge clk);
      if (m_new_valid && m_new_ready && m_new_tag == tag && step > 0) begin
        check(m_new_mode == want_mode, $sformatf("mode case H-D %0d: event mode %0b", offset,
                                                 m_new_mode));
        got_event = 1;
      end
      if (step == 2) lookup_tag <= 6'(tag);
      if (step == offset + 1) cfg_class_mode[class_index] <= !old_mode;
      if (step == 0) begin
        check(s_job_ready, "descriptor port ready for the mode case");
        s_job_valid <= 1'b1;
        s_job_tag <= 6'(tag);
        s_job_die <= $urandom;
        s_job_block <= $urandom;
        s_job_page <= $urandom;
        s_job_cw <= $urandom;
        s_job_class <= 2'(class_index);
      end
      if (step == 1) s_job_valid <= 1'b0;
      if (step == 3) begin
        check(job_mode[tag] == want_mode && written[tag], $sformatf(
              "mode case H-D %0d: mode %0b, want %0b", offset, job_mode[tag], want_mode));
      end
    end

    check(got_event, "mode case: no new-job event");
    check(lookup_mode == want_mode, $sformatf("mode case H-D %0d: lookup mode %0b", offset,
                                              lookup_mode));
    mode_cases++;
  endtask

  // NS_FORMAT AROUND THE DESCRIPTOR HANDSHAKE
  // The same rule as for CLASS_MODE: a write handshaken in cycle H shows on NS_FORMAT from
  // cycle H+1, and the descriptor handshaken in cycle D takes the new format if H < D. After
  // the event, the bit is flipped back while the job is in flight, and the job keeps its format.
  int fmt_cases = 0;

  task automatic fmt_case(input int offset);
    int tag;
    int ns;
    bit old_fmt;
    bit want_fmt;
    bit got_event;
    tag = -1;
    for (int n = 0; n < 64; n++) if (!active[n] && tag < 0) tag = n;
    if (tag < 0) begin
      check(0, "no free tag for the format case");
      return;
    end
    ns = $urandom_range(0, 31);
    old_fmt = cfg_ns_format[ns];
    want_fmt = (offset < 0) ? !old_fmt : old_fmt;

    got_event = 0;
    sequencer_holds = 1;
    for (int step = -3; step <= 20; step++) begin
      @(posedge clk);
      if (m_new_valid && m_new_ready && m_new_tag == tag && step > 0) begin
        check(m_new_fmt == want_fmt, $sformatf("format case H-D %0d: event format %0b", offset,
                                               m_new_fmt));
        got_event = 1;
      end
      if (step == 2) lookup_tag <= 6'(tag);
      if (step == offset + 1) cfg_ns_format[ns] <= !old_fmt;
      if (step == 8) cfg_ns_format[ns] <= old_fmt;
      if (step == 12) cfg_ns_format <= ~cfg_ns_format;
      if (step == 0) begin
        check(s_job_ready, "descriptor port ready for the format case");
        s_job_valid <= 1'b1;
        s_job_tag <= 6'(tag);
        s_job_die <= $urandom;
        s_job_block <= $urandom;
        s_job_page <= $urandom;
        s_job_cw <= $urandom;
        s_job_class <= $urandom;
        s_job_ns <= 5'(ns);
      end
      if (step == 1) s_job_valid <= 1'b0;
      if (step == 3) begin
        check(job_fmt[tag] == want_fmt && written[tag], $sformatf(
              "format case H-D %0d: format %0b, want %0b", offset, job_fmt[tag], want_fmt));
      end
      if (step > 3) begin
        check(active[tag] && lookup_fmt == want_fmt, $sformatf(
              "format case H-D %0d: in-flight lookup format %0b at step %0d", offset, lookup_fmt,
              step));
      end
    end
    sequencer_holds = 0;

    check(got_event, "format case: no new-job event");
    fmt_cases++;
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    for (int i = 0; i < 64; i++) written[i] = 0;
    model_reset();
    idle(3);
    rst_n <= 1'b1;

    if (test_name == "random") begin
      idle(20000);
    end else if (test_name == "full") begin
      // Every tag active, all finished while completions are held back.
      dup_rate = 30;
      job_rate = 90;
      cpl_ready_rate = 0;
      fin_delay_max = 3;
      idle(3000);
      check(model_active == 64, $sformatf("table full, %0d active", model_active));
      check(cpl_queue.size() == 64, $sformatf("64 completions queued, %0d", cpl_queue.size()));
      cpl_ready_rate = 30;
      idle(6000);
      cpl_ready_rate = 100;
      new_ready_rate = 100;
      idle(6000);
    end else if (test_name == "enable") begin
      repeat (20) begin
        idle($urandom_range(50, 400));
        cfg_enable <= 1'b0;
        idle($urandom_range(5, 100));
        cfg_enable <= 1'b1;
      end
    end else if (test_name == "modes") begin
      // Random CLASS_MODE writes under random traffic, then the handshake cases.
      mode_rate = 5;
      idle(8000);
      mode_rate = 0;
      job_rate = 0;
      new_ready_rate = 100;
      idle(200);
      directed = 1;
      for (int round = 0; round < 8; round++) begin
        for (int offset = -2; offset <= 1; offset++) mode_case(offset);
      end
      directed = 0;
      check(mode_cases == 32, "mode cases run");
      job_rate = 50;
      mode_rate = 5;
      repeat (8) begin
        idle($urandom_range(300, 1200));
        reset_in_traffic();
      end
      idle(2000);
      mode_rate = 0;
      check(qlc_jobs > 100 && mode_changes_seen > 0, $sformatf(
            "modes exercised: %0d QLC jobs, %0d cycles with a changed mode", qlc_jobs,
            mode_changes_seen));
    end else if (test_name == "formats") begin
      // Random NS_FORMAT writes under random traffic, then the handshake cases.
      fmt_rate = 5;
      mode_rate = 2;
      idle(8000);
      fmt_rate = 0;
      mode_rate = 0;
      job_rate = 0;
      new_ready_rate = 100;
      idle(200);
      directed = 1;
      for (int round = 0; round < 8; round++) begin
        for (int offset = -2; offset <= 1; offset++) fmt_case(offset);
      end
      directed = 0;
      check(fmt_cases == 32, "format cases run");
      job_rate = 50;
      fmt_rate = 5;
      repeat (8) begin
        idle($urandom_range(300, 1200));
        reset_in_traffic();
      end
      idle(2000);
      fmt_rate = 0;
      check(fmt_2k_jobs > 100 && fmt_changes_seen > 0, $sformatf(
            "formats exercised: %0d 2 KiB jobs, %0d cycles with a changed format", fmt_2k_jobs,
            fmt_changes_seen));
    end else if (test_name == "reset") begin
      repeat (15) begin
        idle($urandom_range(100, 1500));
        reset_in_traffic();
      end
      idle(2000);
    end

    // Drain: stop new jobs and let every running job complete.
    job_rate = 0;
    sequencer_holds = 0;
    cpl_ready_rate = 100;
    new_ready_rate = 100;
    idle(3000);
    check(model_active == 0, $sformatf("%0d jobs never completed", model_active));
    check(cpl_queue.size() == 0 && new_queue_tag.size() == 0, "queues empty at the end");
    if (errors == 0 && checks > 0 && accepted > 0 && completed > 0)
      $display(
          "PASS tb_job_tracker %s: %0d jobs (%0d QLC, %0d 2 KiB), %0d duplicates, %0d completions, %0d checks",
          test_name, accepted, qlc_jobs, fmt_2k_jobs, duplicates, completed, checks);
    else
      $display("FAIL tb_job_tracker %s: %0d of %0d checks failed (%0d jobs, %0d completions)",
               test_name, errors, checks, accepted, completed);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_job_tracker time-out");
    $finish;
  end

endmodule
