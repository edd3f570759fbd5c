`include "pls_defs.vh"

module tb_release #(
    parameter int Z = 256,
    parameter int NUM_CORES = 4,
    parameter int BF_ENGINES = 2
);

  `include "pls_model_dpi.svh"

  localparam int Cols = `PLS_COLS;
  localparam int InfoCols = `PLS_INFO_COLS;
  localparam int Tags = `PLS_TAGS;
  localparam int Slots = `PLS_SLOTS;
  localparam int Halves = 2 * NUM_CORES;
  localparam int BfBuffers = `PLS_BF_BUFFERS;
  localparam int Buffers = BF_ENGINES * BfBuffers;  // index engine * BfBuffers + buffer
  localparam int BypassLatency = 6;  // release request to first beat, the architecture's Budgets
  localparam int BypassFirstBeat = 4;  // s_byp handshake to first beat, the architecture's Release checker
  localparam int ReadLatency = 2;
  localparam int OutputAhead = 4;  // issued beats not yet out, the architecture's Release checker
  localparam int CheckLatency = 160;  // idle check engine, 157 in the same section, 3 spare
  // A check-engine pass, its start cycle and one per column, and the waits of the interface's
  // Release check order in passes
  localparam int Pass = Cols + 1;
  localparam int FinalPasses = 1;
  localparam int BfPasses = 3;
  localparam int DecodedPasses = 3;
  localparam int TimeoutCycles = 400000;
  // Bypass packets inside an open decoded packet with data out always ready, of one size and
  // of both, and the fewest decoded beats between two of them that the bound assumes
  // (interface note, Bounded waits)
  localparam int OpenBypassBound = 19;
  localparam int OpenBypassBoundMixed = 28;
  localparam int OpenGapBeats = 7;

  localparam longint NotTaken = 64'h0000_0100_0000_0000;  // request cycle before the handshake

  localparam int KindBypass = 0;
  localparam int KindDecoded = 1;
  localparam int KindMemberBypass = 2;  // stripe member released as read
  localparam int KindMemberDecoded = 3;
  localparam int KindFinal = 4;  // rebuilt codeword from the accumulator
  localparam int KindBf = 5;  // converged result in a BF engine's buffer

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic                    s_rel_valid;
  logic                    s_rel_ready;
  logic [  `PLS_TAG_W-1:0] s_rel_tag;
  logic [ `PLS_SLOT_W-1:0] s_rel_slot;
  logic [ `PLS_CORE_W-1:0] s_rel_core;
  logic                    s_rel_half;
  logic                    s_rel_member;
  logic                    s_rel_fmt;
  logic                    s_byp_valid;
  logic                    s_byp_ready;
  logic [  `PLS_TAG_W-1:0] s_byp_tag;
  logic [ `PLS_SLOT_W-1:0] s_byp_slot;
  logic                    s_byp_member;
  logic                    s_byp_fmt;
  logic                          s_brel_valid;
  logic                          s_brel_ready;
  logic [        `PLS_TAG_W-1:0] s_brel_tag;
  logic [       `PLS_SLOT_W-1:0] s_brel_slot;
  logic [  `PLS_BF_ENGINE_W-1:0] s_brel_engine;
  logic [     `PLS_BF_BUF_W-1:0] s_brel_buffer;
  logic                          s_brel_fmt;
  logic                          m_bver_valid;
  logic [        `PLS_TAG_W-1:0] m_bver_tag;
  logic                          m_bver_pass;
  logic                          bf_free_valid;
  logic [  `PLS_BF_ENGINE_W-1:0] bf_free_engine;
  logic [     `PLS_BF_BUF_W-1:0] bf_free_buffer;
  logic [        BF_ENGINES-1:0] chk_bf_rd_en;
  logic [     `PLS_BF_BUF_W-1:0] chk_bf_rd_buffer;
  logic [        `PLS_COL_W-1:0] chk_bf_rd_col;
  logic [      Z*BF_ENGINES-1:0] chk_bf_rd_data;
  logic [        BF_ENGINES-1:0] out_bf_rd_en;
  logic [     `PLS_BF_BUF_W-1:0] out_bf_rd_buffer;
  logic [        `PLS_COL_W-1:0] out_bf_rd_col;
  logic [      Z*BF_ENGINES-1:0] out_bf_rd_data;
  logic                    s_frel_valid;
  logic                    s_frel_ready;
  logic [  `PLS_TAG_W-1:0] s_frel_tag;
  logic                    s_frel_fmt;
  logic                    m_fdone_valid;
  logic                    m_fdone_ready;
  logic                    m_fdone_pass;
  logic                    acc_start;
  logic                    acc_start_even;
  logic                    acc_start_fmt;
  logic                    acc_rd_en;
  logic [  `PLS_COL_W-1:0] acc_rd_col;
  logic [           Z-1:0] acc_rd_data;
  logic                    acc_xor_en;
  logic [  `PLS_COL_W-1:0] acc_xor_col;
  logic [           Z-1:0] acc_xor_data;
  logic                    m_rdone_valid;
  logic                    m_rdone_ready;
  logic [  `PLS_TAG_W-1:0] m_rdone_tag;
  logic                    m_rdone_pass;
  logic [`PLS_FLIPS_W-1:0] m_rdone_flips;
  logic                    m_rdone_fmt;
  logic                    hd_free_valid;
  logic [ `PLS_CORE_W-1:0] hd_free_core;
  logic                    hd_free_half;
  logic                    chk_raw_rd_en;
  logic [ `PLS_SLOT_W-1:0] chk_raw_rd_slot;
  logic [  `PLS_COL_W-1:0] chk_raw_rd_col;
  logic [           Z-1:0] chk_raw_rd_data;
  logic                    out_raw_rd_en;
  logic [ `PLS_SLOT_W-1:0] out_raw_rd_slot;
  logic [  `PLS_COL_W-1:0] out_raw_rd_col;
  logic [           Z-1:0] out_raw_rd_data;
  logic [   NUM_CORES-1:0] chk_hd_rd_en;
  logic                    chk_hd_rd_half;
  logic [  `PLS_COL_W-1:0] chk_hd_rd_col;
  logic [ Z*NUM_CORES-1:0] chk_hd_rd_data;
  logic [   NUM_CORES-1:0] out_hd_rd_en;
  logic                    out_hd_rd_half;
  logic [  `PLS_COL_W-1:0] out_hd_rd_col;
  logic [ Z*NUM_CORES-1:0] out_hd_rd_data;
  logic                    m_data_tvalid;
  logic                    m_data_tready;
  logic [           Z-1:0] m_data_tdata;
  logic                    m_data_tlast;
  logic [  `PLS_TAG_W-1:0] m_data_tid;
  logic [  `PLS_TAG_W-1:0] m_data_tuser;

  pls_release #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_rel_valid(s_rel_valid),
      .s_rel_ready(s_rel_ready),
      .s_rel_tag(s_rel_tag),
      .s_rel_slot(s_rel_slot),
      .s_rel_core(s_rel_core),
      .s_rel_half(s_rel_half),
      .s_rel_member(s_rel_member),
      .s_rel_fmt(s_rel_fmt),
      .s_byp_valid(s_byp_valid),
      .s_byp_ready(s_byp_ready),
      .s_byp_tag(s_byp_tag),
      .s_byp_slot(s_byp_slot),
      .s_byp_member(s_byp_member),
      .s_byp_fmt(s_byp_fmt),
      .s_brel_valid(s_brel_valid),
      .s_brel_ready(s_brel_ready),
      .s_brel_tag(s_brel_tag),
      .s_brel_slot(s_brel_slot),
      .s_brel_engine(s_brel_engine),
      .s_brel_buffer(s_brel_buffer),
      .s_brel_fmt(s_brel_fmt),
      .m_bver_valid(m_bver_valid),
      .m_bver_tag(m_bver_tag),
      .m_bver_pass(m_bver_pass),
      .s_frel_valid(s_frel_valid),
      .s_frel_ready(s_frel_ready),
      .s_frel_tag(s_frel_tag),
      .s_frel_fmt(s_frel_fmt),
      .m_fdone_valid(m_fdone_valid),
      .m_fdone_ready(m_fdone_ready),
      .m_fdone_pass(m_fdone_pass),
      .m_rdone_valid(m_rdone_valid),
      .m_rdone_ready(m_rdone_ready),
      .m_rdone_tag(m_rdone_tag),
      .m_rdone_pass(m_rdone_pass),
      .m_rdone_flips(m_rdone_flips),
      .m_rdone_fmt(m_rdone_fmt),
      .hd_free_valid(hd_free_valid),
      .hd_free_core(hd_free_core),
      .hd_free_half(hd_free_half),
      .bf_free_valid(bf_free_valid),
      .bf_free_engine(bf_free_engine),
      .bf_free_buffer(bf_free_buffer),
      .chk_raw_rd_en(chk_raw_rd_en),
      .chk_raw_rd_slot(chk_raw_rd_slot),
      .chk_raw_rd_col(chk_raw_rd_col),
      .chk_raw_rd_data(chk_raw_rd_data),
      .out_raw_rd_en(out_raw_rd_en),
      .out_raw_rd_slot(out_raw_rd_slot),
      .out_raw_rd_col(out_raw_rd_col),
      .out_raw_rd_data(out_raw_rd_data),
      .chk_hd_rd_en(chk_hd_rd_en),
      .chk_hd_rd_half(chk_hd_rd_half),
      .chk_hd_rd_col(chk_hd_rd_col),
      .chk_hd_rd_data(chk_hd_rd_data),
      .out_hd_rd_en(out_hd_rd_en),
      .out_hd_rd_half(out_hd_rd_half),
      .out_hd_rd_col(out_hd_rd_col),
      .out_hd_rd_data(out_hd_rd_data),
      .chk_bf_rd_en(chk_bf_rd_en),
      .chk_bf_rd_buffer(chk_bf_rd_buffer),
      .chk_bf_rd_col(chk_bf_rd_col),
      .chk_bf_rd_data(chk_bf_rd_data),
      .out_bf_rd_en(out_bf_rd_en),
      .out_bf_rd_buffer(out_bf_rd_buffer),
      .out_bf_rd_col(out_bf_rd_col),
      .out_bf_rd_data(out_bf_rd_data),
      .acc_rd_en(acc_rd_en),
      .acc_rd_col(acc_rd_col),
      .acc_rd_data(acc_rd_data),
      .acc_xor_en(acc_xor_en),
      .acc_xor_col(acc_xor_col),
      .acc_xor_data(acc_xor_data),
      .m_data_tvalid(m_data_tvalid),
      .m_data_tready(m_data_tready),
      .m_data_tdata(m_data_tdata),
      .m_data_tlast(m_data_tlast),
      .m_data_tid(m_data_tid),
      .m_data_tuser(m_data_tuser)
  );

  pls_rebuild_acc #(
      .Z(Z)
  ) acc (
      .clk(clk),
      .rst_n(rst_n),
      .start(acc_start),
      .start_even(acc_start_even),
      .start_fmt(acc_start_fmt),
      .xor_en(acc_xor_en),
      .xor_col(acc_xor_col),
      .xor_data(acc_xor_data),
      .rd_en(acc_rd_en),
      .rd_col(acc_rd_col),
      .rd_data(acc_rd_data)
  );

  // TEST STATE
  typedef struct {
    bit active;
    int kind;
    int slot;
    int core;
    int half;
    bit pass;  // from the model
    int flips;  // from the model
    int beats;  // data beats seen
    bit freed;  // hard-decision half or BF buffer released
    bit verdict;  // BF verdict seen
    bit fallback;  // failed BF result waiting to go to a core, slot still held
    bit was_bf;  // a core decode after a failed BF check
    longint offered;  // cycle in which the request was first offered
    longint requested;  // cycle of the request handshake
    int offer_edges;  // clock edges from the offer to the handshake, one if taken at once
    bit exact;  // the first beat must follow the handshake by BypassFirstBeat cycles
    longint first_beat;  // cycle of the first data-out beat
    bit timed;  // first-beat latency is checked
    int word;  // model handle of a member's codeword as it is added
    bit fmt;  // codeword format
  } release_t;

  release_t jobs[Tags];
  bit [Z-1:0] slot_mem[Slots][Cols];
  bit [Z-1:0] hd_mem[Halves][Cols];  // index 2 * core + half
  int slot_owner[Slots];  // tag, or -1
  int half_owner[Halves];  // tag, or -1
  bit [Z-1:0] bf_mem[Buffers][Cols];
  int bf_owner[Buffers];  // tag, or -1

  string test_name;
  int requests;
  int data_ready_percent;
  int rdone_ready_percent;
  int bypass_percent;
  int fail_percent;
  bit parity_only;  // the raw read differs from a decoded codeword in parity columns only
  int parity_only_passes = 0;  // passed decoded releases whose every flipped bit is a parity bit
  int errors = 0;
  int done_count = 0;
  int pass_count = 0;
  int fail_count = 0;
  int beat_count = 0;
  int bypass_open = 0;  // bypass requests whose last beat is not out yet
  int latency_max = 0;
  int latency_checked = 0;
  int preempt_max = 0;
  int preempt_checked = 0;
  bit decoded_streaming = 0;
  int preemptions = 0;  // bypass first beats sent inside an open decoded packet
  int fairness_events = 0;  // decoded packets finished ahead of a waiting bypass
  int finish_tag = -1;  // decoded packet that must end before another bypass beat
  int due_tag = -1;  // queued or open decoded packet that must end before another bypass beat
  int due_events = 0;  // bypass TLASTs that made a queued or open decoded packet due
  int due_started = 0;  // of those, decoded packets that had not started
  longint out_cycles[OutputAhead];  // data-out cycles of the last beats, oldest first
  int stripe_tag = -1;  // tag kept for the rebuild rounds
  bit port_busy = 1'b0;  // a request thread owns the decoded release port
  bit byp_port_busy = 1'b0;  // a request thread owns the port of releases as read
  int slots_kept = 0;  // slots that decoded and BF requests leave to releases as read
  int acc_expect = -1;  // model handle of the accumulator contents
  bit [Z-1:0] final_mem[Cols];  // rebuilt codeword expected on data out
  int member_count = 0;
  int member_added = 0;
  int final_count = 0;
  int final_pass_count = 0;
  int resets_in_rebuild = 0;  // resets with a member or final release open
  int bf_percent;  // BF requests per sequencer request, in percent
  int fallback_percent;  // failed BF results that go on to a core
  bit bf_port_busy = 1'b0;
  int bf_requests = 0;
  int bf_pass_count = 0;  // BF verdicts
  int bf_fail_count = 0;
  int bf_done_count = 0;  // release done of a BF result
  int fallback_count = 0;  // core releases of a tag whose BF result failed
  int fallback_pass_count = 0;
  int bf_reads_shared = 0;  // cycles in which both engines read one BF engine
  int final_over_bf = 0;  // final release taken while a BF request waits
  int bf_over_decoded = 0;  // BF request taken while a decoded request waits
  int final_over_decoded = 0;
  int decoded_over_bf = 0;  // decoded request taken while a BF request waits
  int final_over_both = 0;
  bit bf_turn = 1'b1;  // reference of the check queue order: BF goes first when both wait
  bit wait_checked = 1'b0;  // check each wait in cycles against the bound
  bit members_decoded = 1'b0;  // rebuild members are all decoded ones
  int bf_wait = 0;  // cycles the request at the port has waited
  int bf_decoded_ahead = 0;  // requests taken ahead of it
  int bf_final_ahead = 0;
  int decoded_wait = 0;
  int decoded_bf_ahead = 0;
  int decoded_final_ahead = 0;
  int final_wait = 0;
  int bf_wait_max = 0;
  int decoded_wait_max = 0;
  int final_wait_max = 0;
  int waits_checked = 0;
  int resets_in_bf = 0;  // resets with a BF result held
  bit crowd_final = 1'b0;  // BF and decoded releases arrive with each final release
  int open_tag = -1;  // decoded packet open on data out
  int open_bypasses = 0;  // bypass packets started inside it
  bit open_ready = 1'b0;  // data out ready in every cycle since its first beat
  bit [1:0] open_sizes = 2'b00;  // formats of the decoded packet and the bypass packets in it
  int open_bypass_max = 0;  // of the packets with data out always ready
  int open_checked = 0;
  int last_tag = -1;  // tag of the last release request taken
  int last_byp_tag = -1;  // tag of the last release as read taken
  bit fmt_bypass_only = 1'b0;  // fmt_forced applies to releases as read only
  int exact_checked = 0;  // first beats checked against BypassFirstBeat
  int exact_latency_max = 0;
  int byp_offers = 0;  // releases as read offered by byp_check_queue_full
  int byp_at_once_checked = 0;  // of those, offered with at most one other bypass packet open
  int byp_beside_held = 0;  // of those, offered while a decoded release was held at its port
  int byp_beside_full = 0;  // offered while a decoded or BF release was refused in its turn
  int fmt2k_percent;  // requests of 2 KiB codewords
  int reset_cycles;  // cycles of rst_n low in the reset tests
  bit next_fmt = 1'b0;  // format of the next request when fmt_forced
  bit fmt_forced = 1'b0;
  bit stripe_fmt = 1'b0;
  int packets_2k = 0;  // 2 KiB packets sent whole
  int done_2k = 0;  // 2 KiB release reports
  int pass_2k = 0;
  int fail_2k = 0;
  longint held_cycles[$];  // cycles with data out valid and not ready since the last bypass TLAST
  longint bypass_last_out = -1;  // output cycle of the last bypass TLAST
  int finish_old = -1;  // bypass packet that must end before any newer bypass beat
  int finish_old_events = 0;
  int two_bypass_open = 0;  // bypass first beats sent while another bypass packet was open
  int dr22_checked = 0;  // clean 2 KiB first beats timed behind a 4 KiB bypass packet
  int dr22_latency_max = 0;
  bit newest_timed = 1'b0;  // a bypass is timed also while another one is open
  int refused = 0;  // bypass requests that waited at the port
  bit data_hold = 1'b0;  // data out not ready while set
  int trace_tags[$];  // tag of every data-out beat of a held_order round
  int held_rounds = 0;  // held_order rounds that gave the release 1.1 order

  function automatic int info_cols_of(input bit fmt);
    return fmt ? `PLS_INFO_COLS_2K : InfoCols;
  endfunction

  function automatic int cols_of(input bit fmt);
    return fmt ? `PLS_COLS_2K : Cols;
  endfunction

  function automatic int job_info_cols(input int tag);
    return info_cols_of(jobs[tag].fmt);
  endfunction

  function automatic bit pick_fmt(input int kind);
    if (fmt_forced && (!fmt_bypass_only || from_slot(kind))) return next_fmt;
    return $urandom_range(99) < fmt2k_percent;
  endfunction

  function automatic bit is_member(input int kind);
    return kind == KindMemberBypass || kind == KindMemberDecoded;
  endfunction

  function automatic bit from_slot(input int kind);
    return kind == KindBypass || kind == KindMemberBypass;
  endfunction

  function automatic int open_decoded();
    for (int tag = 0; tag < Tags; tag++) begin
      if (jobs[tag].active && (jobs[tag].kind == KindDecoded || jobs[tag].kind == KindBf)
          && jobs[tag].beats > 0
          && jobs[tag].beats < job_info_cols(tag))
        return tag;
    end
    return -1;
  endfunction

  // A bypass counts as waiting once it has been queued long enough to be seen at issue.
  function automatic bit bypass_waiting();
    for (int tag = 0; tag < Tags; tag++) begin
      if (jobs[tag].active && jobs[tag].kind == KindBypass && jobs[tag].beats == 0
          && jobs[tag].requested + 8 <= cycle)
        return 1;
    end
    return 0;
  endfunction

  // In fairness_start the check engine is idle at each decoded request, so a decoded release is
  // queued for output once CheckLatency cycles have passed. Returns the tag of one that was
  // queued, open or not started, before the given cycle.
  function automatic int queued_decoded(input longint cutoff);
    if (test_name != "fairness_start") return -1;
    for (int tag = 0; tag < Tags; tag++) begin
      if (jobs[tag].active && jobs[tag].kind == KindDecoded && jobs[tag].pass
          && jobs[tag].beats < job_info_cols(tag) && jobs[tag].requested + CheckLatency <= cutoff)
        return tag;
    end
    return -1;
  endfunction

  // Back-pressure held a bypass packet before the issue of the given bypass packet's TLAST:
  // data out was valid and not ready in a cycle after that packet was taken, after the previous
  // bypass TLAST left and before the cutoff, a cycle in which that TLAST had surely not been
  // issued yet.
  function automatic bit held_before(input int tag, input longint cutoff);
    foreach (held_cycles[index]) begin
      if (held_cycles[index] > jobs[tag].requested && held_cycles[index] > bypass_last_out
          && held_cycles[index] < cutoff)
        return 1;
    end
    return 0;
  endfunction

  // The other bypass packet taken before the given one and still open
  function automatic int older_bypass(input int tag, input longint cutoff);
    for (int other = 0; other < Tags; other++) begin
      if (other != tag && jobs[other].active && jobs[other].kind == KindBypass
          && jobs[other].requested < jobs[tag].requested && jobs[other].requested < cutoff
          && jobs[other].beats < job_info_cols(other))
        return other;
    end
    return -1;
  endfunction

  // Another bypass packet for data out was taken before the cutoff and has not ended.
  function automatic bit other_bypass_open(input int tag, input longint cutoff);
    for (int other = 0; other < Tags; other++) begin
      if (other != tag && jobs[other].active && jobs[other].kind == KindBypass
          && jobs[other].requested < cutoff && jobs[other].beats < job_info_cols(other))
        return 1;
    end
    return 0;
  endfunction

  // An older bypass packet for data out has not started although back-pressure held data out
  // after it was taken and before the cutoff, a cycle before the given packet's first issue.
  // The bypass queue has not been empty since, so the release 1.1 order was in force.
  function automatic int older_held_waiting(input int tag, input longint cutoff);
    for (int other = 0; other < Tags; other++) begin
      if (other != tag && jobs[other].active && jobs[other].kind == KindBypass
          && jobs[other].beats == 0 && jobs[other].requested < jobs[tag].requested) begin
        foreach (held_cycles[index]) begin
          if (held_cycles[index] > jobs[other].requested && held_cycles[index] < cutoff)
            return other;
        end
      end
    end
    return -1;
  endfunction

  // A bypass other than the given one was taken before the given cycle and has not started.
  function automatic bit bypass_taken_before(input int sending, input longint cutoff);
    for (int tag = 0; tag < Tags; tag++) begin
      if (tag != sending && jobs[tag].active && jobs[tag].kind == KindBypass && jobs[tag].beats == 0
          && jobs[tag].requested <= cutoff)
        return 1;
    end
    return 0;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("FAIL %s: %s (cycle %0d)", test_name, message, cycle);
    $error("%s", message);
  endtask

  // CHECK QUEUE ORDER
  task automatic clear_waits();
    bf_turn = 1'b1;
    bf_wait = 0;
    bf_decoded_ahead = 0;
    bf_final_ahead = 0;
    decoded_wait = 0;
    decoded_bf_ahead = 0;
    decoded_final_ahead = 0;
    final_wait = 0;
  endtask

  // A finished wait: at most one final release and one request of the other class ahead, and
  // with wait_checked, the engine never held, so the bound in passes holds in cycles.
  task automatic end_wait(input string kind, input int waited, input int other_ahead,
                         input int final_ahead, input int passes, inout int wait_max);
    if (other_ahead > 1 || final_ahead > 1)
      fail($sformatf("%s request waited for %0d requests of the other class and %0d finals",
                     kind, other_ahead, final_ahead));
    if (waited > wait_max) wait_max = waited;
    if (wait_checked) begin
      waits_checked++;
      if (waited >= passes * Pass)
        fail($sformatf("%s request waited %0d cycles, bound %0d", kind, waited, passes * Pass - 1));
    end
  endtask

  task automatic check_order();
    bit final_take = s_frel_valid && s_frel_ready;
    bit bf_take = s_brel_valid && s_brel_ready;
    bit decoded_valid = s_rel_valid;
    bit decoded_take = decoded_valid && s_rel_ready;

    if (s_frel_valid && (bf_take || decoded_take))
      fail("BF or decoded release taken while a final release waits");
    if (bf_take && decoded_take) fail("BF and decoded releases taken in one cycle");
    if (bf_take && decoded_valid && !bf_turn) fail("BF release taken out of turn");
    if (decoded_take && s_brel_valid && bf_turn) fail("decoded release taken out of turn");
    if (final_take && s_brel_valid) final_over_bf++;
    if (final_take && decoded_valid) final_over_decoded++;
    if (final_take && s_brel_valid && decoded_valid) final_over_both++;
    if (bf_take && decoded_valid) bf_over_decoded++;
    if (decoded_take && s_brel_valid) decoded_over_bf++;

    if (s_brel_valid && !bf_take) begin
      bf_wait++;
      if (decoded_take) bf_decoded_ahead++;
      if (final_take) bf_final_ahead++;
    end else if (bf_take) begin
      end_wait("BF", bf_wait, bf_decoded_ahead, bf_final_ahead, BfPasses, bf_wait_max);
      bf_wait = 0;
      bf_decoded_ahead = 0;
      bf_final_ahead = 0;
    end
    if (decoded_valid && !decoded_take) begin
      decoded_wait++;
      if (bf_take) decoded_bf_ahead++;
      if (final_take) decoded_final_ahead++;
    end else if (decoded_take) begin
      end_wait("decoded", decoded_wait, decoded_bf_ahead, decoded_final_ahead, DecodedPasses,
               decoded_wait_max);
      decoded_wait = 0;
      decoded_bf_ahead = 0;
      decoded_final_ahead = 0;
    end
    if (s_frel_valid && !final_take) begin
      final_wait++;
    end else if (final_take) begin
      end_wait("final", final_wait, 0, 0, FinalPasses, final_wait_max);
      final_wait = 0;
    end

    if (bf_take) bf_turn = 1'b0;
    else if (decoded_take) bf_turn = 1'b1;
  endtask

  // BYPASS PACKETS INSIDE AN OPEN DECODED PACKET
  // At most OpenBypassBound bypass packets start between a decoded packet's first beat and its
  // TLAST, or OpenBypassBoundMixed where the packets are not all of one size, when data out is
  // ready in every cycle between them. A packet with a cycle of data out not ready is not
  // checked.
  task automatic check_open_packet(input int tag);
    int bound;
    if (jobs[tag].beats == 0) begin
      jobs[tag].first_beat = cycle;
      if (jobs[tag].kind != KindBypass) begin
        open_tag = tag;
        open_bypasses = 0;
        open_ready = 1'b1;
        open_sizes = 2'b01 << jobs[tag].fmt;
      end else if (open_tag >= 0) begin
        open_bypasses++;
        open_sizes[jobs[tag].fmt] = 1'b1;
        bound = open_sizes == 2'b11 ? OpenBypassBoundMixed : OpenBypassBound;
        if (open_ready && open_bypasses > bound)
          fail($sformatf("%0d bypass packets inside decoded tag %0d, bound %0d", open_bypasses,
                         open_tag, bound));
      end
    end
    if (tag == open_tag && m_data_tlast) begin
      if (open_ready) begin
        open_checked++;
        if (open_bypasses > open_bypass_max) open_bypass_max = open_bypasses;
      end
      open_tag = -1;
    end
  endtask

  // CODEWORD BUFFER AND CORE MODELS
  logic [Z-1:0] chk_raw_stage;
  logic [Z-1:0] out_raw_stage;
  logic [Z-1:0] chk_raw_out;
  logic [Z-1:0] out_raw_out;
  logic [Z*NUM_CORES-1:0] chk_hd_stage;
  logic [Z*NUM_CORES-1:0] out_hd_stage;
  logic [Z*NUM_CORES-1:0] chk_hd_out;
  logic [Z*NUM_CORES-1:0] out_hd_out;

  assign chk_raw_rd_data = chk_raw_out;
  assign out_raw_rd_data = out_raw_out;
  assign chk_hd_rd_data  = chk_hd_out;
  assign out_hd_rd_data  = out_hd_out;

  // BF engine result buffers, read with the cores' latency
  logic [Z*BF_ENGINES-1:0] chk_bf_stage;
  logic [Z*BF_ENGINES-1:0] out_bf_stage;
  logic [Z*BF_ENGINES-1:0] chk_bf_out;
  logic [Z*BF_ENGINES-1:0] out_bf_out;

  assign chk_bf_rd_data = chk_bf_out;
  assign out_bf_rd_data = out_bf_out;

  always @(posedge clk) begin
    int index;
    chk_bf_out <= chk_bf_stage;
    out_bf_out <= out_bf_stage;
    for (int engine = 0; engine < BF_ENGINES; engine++) begin
      if (rst_n && chk_bf_rd_en[engine]) begin
        index = engine * BfBuffers + chk_bf_rd_buffer;
        if (chk_bf_rd_buffer >= BfBuffers || bf_owner[index] < 0
            || chk_bf_rd_col >= cols_of(jobs[bf_owner[index]].fmt)
            || jobs[bf_owner[index]].verdict) begin
          fail($sformatf("check read of BF buffer %0d/%0d not held for a check", engine,
                         chk_bf_rd_buffer));
        end else begin
          chk_bf_stage[engine*Z+:Z] <= bf_mem[index][chk_bf_rd_col];
        end
      end
      if (rst_n && out_bf_rd_en[engine]) begin
        index = engine * BfBuffers + out_bf_rd_buffer;
        if (out_bf_rd_buffer >= BfBuffers || bf_owner[index] < 0
            || out_bf_rd_col >= job_info_cols(bf_owner[index]) || !jobs[bf_owner[index]].pass) begin
          fail($sformatf("output read of BF buffer %0d/%0d not passed", engine,
                         out_bf_rd_buffer));
        end else begin
          out_bf_stage[engine*Z+:Z] <= bf_mem[index][out_bf_rd_col];
        end
      end
      if (rst_n && chk_bf_rd_en[engine] && out_bf_rd_en[engine]) begin
        bf_reads_shared++;
        if (chk_bf_rd_buffer == out_bf_rd_buffer)
          fail($sformatf("both engines read BF buffer %0d/%0d", engine, chk_bf_rd_buffer));
      end
    end
    if (rst_n && (chk_bf_rd_en & (chk_bf_rd_en - 1'b1)) != 0) fail("check reads two BF engines");
    if (rst_n && (out_bf_rd_en & (out_bf_rd_en - 1'b1)) != 0) fail("output reads two BF engines");
    if (rst_n && chk_bf_rd_en != 0 && chk_hd_rd_en != 0) fail("check reads a core and an engine");
    if (rst_n && out_bf_rd_en != 0 && out_hd_rd_en != 0) fail("output reads a core and an engine");
  end

  function automatic bit owns_slot(input int slot, input int kind);
    int tag = slot_owner[slot];
    return tag >= 0 && jobs[tag].active && jobs[tag].kind == kind;
  endfunction

  function automatic int slot_info_cols(input int slot);
    return slot_owner[slot] >= 0 ? job_info_cols(slot_owner[slot]) : 0;
  endfunction

  function automatic int slot_cols(input int slot);
    return slot_owner[slot] >= 0 ? cols_of(jobs[slot_owner[slot]].fmt) : 0;
  endfunction

  always @(posedge clk) begin
    chk_raw_out <= chk_raw_stage;
    out_raw_out <= out_raw_stage;
    chk_hd_out  <= chk_hd_stage;
    out_hd_out  <= out_hd_stage;
    if (rst_n && chk_raw_rd_en) begin
      if (chk_raw_rd_col >= slot_cols(chk_raw_rd_slot) || !(owns_slot(chk_raw_rd_slot, KindDecoded)
          || owns_slot(chk_raw_rd_slot, KindMemberDecoded) || owns_slot(chk_raw_rd_slot, KindBf)))
      begin
        fail($sformatf(
             "check read of slot %0d column %0d not held for a check",
             chk_raw_rd_slot,
             chk_raw_rd_col
             ));
      end
      chk_raw_stage <= slot_mem[chk_raw_rd_slot][chk_raw_rd_col];
    end
    if (rst_n && out_raw_rd_en) begin
      if (!(out_raw_rd_col < slot_info_cols(out_raw_rd_slot) && owns_slot(out_raw_rd_slot, KindBypass))
          && !(out_raw_rd_col < slot_cols(out_raw_rd_slot)
               && owns_slot(out_raw_rd_slot, KindMemberBypass))) begin
        fail($sformatf(
             "output read of slot %0d column %0d not held for a bypass",
             out_raw_rd_slot,
             out_raw_rd_col
             ));
      end
      out_raw_stage <= slot_mem[out_raw_rd_slot][out_raw_rd_col];
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      if (rst_n && chk_hd_rd_en[core]) begin
        if (half_owner[2*core+chk_hd_rd_half] < 0
            || chk_hd_rd_col >= cols_of(jobs[half_owner[2*core+chk_hd_rd_half]].fmt)) begin
          fail($sformatf("check read of free half %0d/%0d", core, chk_hd_rd_half));
        end
        chk_hd_stage[core*Z+:Z] <= hd_mem[2*core+chk_hd_rd_half][chk_hd_rd_col];
      end
      if (rst_n && out_hd_rd_en[core]) begin
        if (half_owner[2*core+out_hd_rd_half] < 0
            || out_hd_rd_col >= cols_of(jobs[half_owner[2*core+out_hd_rd_half]].fmt)
            || (out_hd_rd_col >= job_info_cols(half_owner[2*core+out_hd_rd_half])
                && jobs[half_owner[2*core+out_hd_rd_half]].kind != KindMemberDecoded)) begin
          fail($sformatf("output read of free half %0d/%0d", core, out_hd_rd_half));
        end
        out_hd_stage[core*Z+:Z] <= hd_mem[2*core+out_hd_rd_half][out_hd_rd_col];
      end
      if (rst_n && chk_hd_rd_en[core] && out_hd_rd_en[core] && chk_hd_rd_half == out_hd_rd_half) begin
        fail($sformatf("both engines read half %0d/%0d", core, chk_hd_rd_half));
      end
    end
  end

  // A failed BF result either goes on to a core with its slot, or its job ends here.
  function automatic void end_failed_bf(input int tag);
    if ($urandom_range(99) < fallback_percent) begin
      jobs[tag].fallback = 1;
    end else begin
      jobs[tag].active = 0;
      slot_owner[jobs[tag].slot] = -1;
    end
  endfunction

  // SCOREBOARD
  always @(posedge clk) begin
    int tag;
    int half;
    int index;
    int latency;

    // Check queue order, seen at the ports: a final release first, then between a BF result
    // and a decoded codeword of the sequencer the class not taken last
    if (rst_n) check_order();
    else clear_waits();

    if (rst_n && m_bver_valid) begin
      tag = m_bver_tag;
      if (!jobs[tag].active || jobs[tag].kind != KindBf || jobs[tag].verdict) begin
        fail($sformatf("BF verdict for tag %0d, which has no BF check open", tag));
      end else begin
        jobs[tag].verdict = 1;
        if (m_bver_pass != jobs[tag].pass)
          fail($sformatf("tag %0d BF verdict %0d, model %0d", tag, m_bver_pass, jobs[tag].pass));
        if (jobs[tag].beats != 0) fail($sformatf("tag %0d BF verdict after its data", tag));
        if (m_bver_pass) bf_pass_count++;
        else bf_fail_count++;
      end
    end

    if (rst_n && open_tag >= 0 && !m_data_tready) open_ready = 1'b0;
    if (rst_n && m_data_tvalid && !m_data_tready) held_cycles.push_back(cycle);

    if (rst_n && m_data_tvalid && m_data_tready) begin
      tag = m_data_tid;
      beat_count++;
      if (!jobs[tag].active || jobs[tag].beats >= job_info_cols(tag) || is_member(jobs[tag].kind)
          || (jobs[tag].kind != KindBypass && !jobs[tag].pass) || jobs[tag].fallback
          || (jobs[tag].kind == KindBf && !jobs[tag].verdict)) begin
        fail($sformatf("data beat for tag %0d not due", tag));
      end else begin
        // The newest open packet goes first: no beat of an open packet while a packet opened
        // after it is still open.
        if (jobs[tag].beats > 0) begin
          for (int other = 0; other < Tags; other++) begin
            if (other != tag && jobs[other].active && jobs[other].beats > 0
                && jobs[other].beats < job_info_cols(other) && !is_member(jobs[other].kind)
                && jobs[other].first_beat > jobs[tag].first_beat) begin
              fail($sformatf("beat of tag %0d while the newer packet of tag %0d is open", tag,
                             other));
              break;
            end
          end
        end

        // Stream order is issue order, and a TLAST is issued only after the beat OutputAhead
        // places ahead of it has left, so anything seen by that beat's cycle came before the
        // TLAST's issue. Where back-pressure surely held a bypass packet before a bypass TLAST
        // and another bypass packet waits, no bypass packet may start until the decoded packet
        // then open, or queued in fairness_start, and the older bypass packet have ended. Under
        // back-pressure a bypass packet never starts ahead of an older one.
        if (finish_tag >= 0 && tag != finish_tag && jobs[tag].beats == 0) begin
          fail($sformatf("tag %0d started before decoded tag %0d finished", tag, finish_tag));
          finish_tag = -1;
        end
        if (tag == finish_tag && m_data_tlast) finish_tag = -1;
        if (due_tag >= 0 && tag != due_tag && jobs[tag].beats == 0) begin
          fail($sformatf("tag %0d started before due decoded tag %0d finished", tag, due_tag));
          due_tag = -1;
        end
        if (tag == due_tag && m_data_tlast) due_tag = -1;
        if (finish_old >= 0 && tag != finish_old && jobs[tag].kind == KindBypass
            && jobs[tag].beats == 0) begin
          fail($sformatf("bypass tag %0d started before older bypass tag %0d finished", tag,
                         finish_old));
          finish_old = -1;
        end
        if (tag == finish_old && m_data_tlast) finish_old = -1;
        if (jobs[tag].kind == KindBypass && jobs[tag].beats == 0 && out_cycles[0] >= 0
            && older_held_waiting(tag, out_cycles[0]) >= 0) begin
          fail($sformatf("bypass tag %0d started under back-pressure before older tag %0d", tag,
                         older_held_waiting(tag, out_cycles[0])));
        end
        if (jobs[tag].kind == KindBypass && jobs[tag].beats == 0 && open_decoded() >= 0)
          preemptions++;
        if (jobs[tag].kind == KindBypass && jobs[tag].beats == 0) begin
          for (int other = 0; other < Tags; other++) begin
            if (other != tag && jobs[other].active && jobs[other].kind == KindBypass
                && jobs[other].beats > 0) begin
              two_bypass_open++;
              break;
            end
          end
        end
        if (jobs[tag].kind == KindBypass && m_data_tlast && out_cycles[0] >= 0
            && held_before(tag, out_cycles[0]) && other_bypass_open(tag, out_cycles[0])) begin
          if (open_decoded() >= 0) begin
            finish_tag = open_decoded();
            fairness_events++;
          end else if (queued_decoded(out_cycles[0]) >= 0) begin
            due_tag = queued_decoded(out_cycles[0]);
            due_events++;
            if (jobs[due_tag].beats == 0) due_started++;
          end
          if (finish_old < 0 && older_bypass(tag, out_cycles[0]) >= 0) begin
            finish_old = older_bypass(tag, out_cycles[0]);
            finish_old_events++;
          end
        end
        if (jobs[tag].kind == KindBypass && m_data_tlast) begin
          bypass_last_out = cycle;
          held_cycles.delete();
        end
        for (int index = 0; index < OutputAhead - 1; index++)
          out_cycles[index] = out_cycles[index+1];
        out_cycles[OutputAhead-1] = cycle;
        if (jobs[tag].beats == 0 && jobs[tag].exact) begin
          latency = int'(cycle - jobs[tag].requested);
          exact_checked++;
          if (latency > exact_latency_max) exact_latency_max = latency;
          if (latency != BypassFirstBeat)
            fail($sformatf("bypass tag %0d first beat %0d cycles after its handshake, expected %0d",
                           tag, latency, BypassFirstBeat));
        end
        if (jobs[tag].beats == 0 && jobs[tag].timed) begin
          latency = int'(cycle - jobs[tag].requested);
          for (int other = 0; other < Tags; other++) begin
            if (other != tag && jobs[other].active && jobs[other].kind == KindBypass
                && jobs[other].beats > 0 && jobs[other].beats < job_info_cols(other)) begin
              dr22_checked++;
              if (latency > dr22_latency_max) dr22_latency_max = latency;
              break;
            end
          end
          if (decoded_streaming) begin
            preempt_checked++;
            if (latency > preempt_max) preempt_max = latency;
          end else begin
            latency_checked++;
            if (latency > latency_max) latency_max = latency;
          end
          if (latency > BypassLatency)
            fail($sformatf("bypass tag %0d first beat after %0d cycles", tag, latency));
        end
        if (m_data_tdata != (jobs[tag].kind == KindBypass ? slot_mem[jobs[tag].slot][jobs[tag].beats]
                             : jobs[tag].kind == KindFinal ? final_mem[jobs[tag].beats]
                             : jobs[tag].kind == KindBf
                             ? bf_mem[jobs[tag].core*BfBuffers+jobs[tag].half][jobs[tag].beats]
                             : hd_mem[2*jobs[tag].core+jobs[tag].half][jobs[tag].beats])) begin
          fail($sformatf("tag %0d beat %0d data differs", tag, jobs[tag].beats));
        end
        if (m_data_tlast != (jobs[tag].beats == job_info_cols(tag) - 1))
          fail($sformatf("tag %0d TLAST on beat %0d", tag, jobs[tag].beats));
        if (m_data_tlast && jobs[tag].fmt) packets_2k++;
        if (m_data_tuser != m_data_tid) fail("TUSER differs from TID");
        check_open_packet(tag);
        trace_tags.push_back(tag);
        jobs[tag].beats++;
        if (m_data_tlast && jobs[tag].kind == KindBypass) bypass_open--;
      end
    end

    if (rst_n && hd_free_valid) begin
      half = 2 * hd_free_core + hd_free_half;
      tag  = half_owner[half];
      if (tag < 0) begin
        fail($sformatf("free of half %0d/%0d not held", hd_free_core, hd_free_half));
      end else if (jobs[tag].pass && !is_member(jobs[tag].kind)
                   && jobs[tag].beats != job_info_cols(tag)) begin
        fail($sformatf("half of tag %0d freed before its last beat", tag));
      end else begin
        jobs[tag].freed  = 1;
        half_owner[half] = -1;
      end
    end

    if (rst_n && bf_free_valid) begin
      index = bf_free_engine * BfBuffers + bf_free_buffer;
      if (bf_free_engine >= BF_ENGINES || bf_free_buffer >= BfBuffers || bf_owner[index] < 0) begin
        fail($sformatf("free of BF buffer %0d/%0d not held", bf_free_engine, bf_free_buffer));
      end else begin
        tag = bf_owner[index];
        if (!jobs[tag].verdict) begin
          fail($sformatf("BF buffer of tag %0d freed before its verdict", tag));
        end else if (jobs[tag].pass && jobs[tag].beats != job_info_cols(tag)) begin
          fail($sformatf("BF buffer of tag %0d freed before its last beat", tag));
        end
        jobs[tag].freed = 1;
        bf_owner[index] = -1;
        if (!jobs[tag].pass) end_failed_bf(tag);
      end
    end

    if (rst_n && m_rdone_valid && m_rdone_ready) begin
      tag = m_rdone_tag;
      done_count++;
      if (!jobs[tag].active || jobs[tag].kind == KindFinal || jobs[tag].fallback
          || (jobs[tag].kind == KindBf && !jobs[tag].pass)) begin
        fail($sformatf("release done for tag %0d, which has no release open", tag));
      end else if (jobs[tag].kind == KindBf && !(jobs[tag].verdict && jobs[tag].freed)) begin
        fail($sformatf("BF release done for tag %0d before its verdict and buffer free", tag));
        jobs[tag].active = 0;
      end else begin
        if (m_rdone_pass != jobs[tag].pass)
          fail($sformatf("tag %0d pass %0d, model %0d", tag, m_rdone_pass, jobs[tag].pass));
        if (m_rdone_flips != jobs[tag].flips)
          fail($sformatf("tag %0d flips %0d, model %0d", tag, m_rdone_flips, jobs[tag].flips));
        if (jobs[tag].pass && !is_member(jobs[tag].kind) && jobs[tag].beats != job_info_cols(tag))
          fail($sformatf("tag %0d done after %0d beats", tag, jobs[tag].beats));
        if (m_rdone_fmt != jobs[tag].fmt)
          fail($sformatf("tag %0d release done format %0d, %0d requested", tag, m_rdone_fmt,
                         jobs[tag].fmt));
        if (jobs[tag].fmt) begin
          done_2k++;
          if (m_rdone_pass) pass_2k++;
          else fail_2k++;
        end
        if (is_member(jobs[tag].kind) && jobs[tag].pass) begin
          void'(pls_cw_xor(acc_expect, jobs[tag].word));
          member_added++;
        end
        if (is_member(jobs[tag].kind)) pls_cw_free(jobs[tag].word);
        if (m_rdone_pass && parity_only && jobs[tag].kind == KindDecoded && m_rdone_flips != 0)
          parity_only_passes++;
        if (m_rdone_pass) pass_count++;
        else fail_count++;
        if (jobs[tag].kind == KindBf) bf_done_count++;
        if (jobs[tag].was_bf && m_rdone_pass) fallback_pass_count++;
        jobs[tag].active = 0;
        slot_owner[jobs[tag].slot] = -1;
      end
    end

    if (rst_n && m_fdone_valid && m_fdone_ready) begin
      tag = stripe_tag;
      final_count++;
      if (tag < 0 || !jobs[tag].active || jobs[tag].kind != KindFinal) begin
        fail("final done with no final release open");
      end else begin
        if (m_fdone_pass != jobs[tag].pass)
          fail($sformatf("final pass %0d, model %0d", m_fdone_pass, jobs[tag].pass));
        if (jobs[tag].pass && jobs[tag].beats != job_info_cols(tag))
          fail($sformatf("final done after %0d beats", jobs[tag].beats));
        if (m_fdone_pass) final_pass_count++;
        jobs[tag].active = 0;
      end
    end
  end

  always @(negedge clk) begin
    m_data_tready <= !data_hold && $urandom_range(99) < data_ready_percent;
    m_rdone_ready <= $urandom_range(99) < rdone_ready_percent;
    m_fdone_ready <= $urandom_range(99) < rdone_ready_percent;
  end

  // REQUEST BUILDING
  localparam int ToHalf = 0;
  localparam int ToSlot = 1;
  localparam int ToBuffer = 2;

  function automatic void load_word(input int handle, input int target, input int index);
    bit [255:0] column;
    for (int col = 0; col < Cols; col++) begin
      column = '0;
      if (col < cols_of(pls_cw_get_format(handle))) void'(pls_cw_get_col(handle, col, column));
      case (target)
        ToSlot: slot_mem[index][col] = column[Z-1:0];
        ToBuffer: bf_mem[index][col] = column[Z-1:0];
        default: hd_mem[index][col] = column[Z-1:0];
      endcase
    end
  endfunction

  // The raw read as it stands in a slot, for a core decode after a failed BF check
  function automatic void read_slot(input int handle, input int slot);
    bit [255:0] column;
    for (int col = 0; col < cols_of(pls_cw_get_format(handle)); col++) begin
      column = '0;
      column[Z-1:0] = slot_mem[slot][col];
      void'(pls_cw_set_col(handle, col, column));
    end
  endfunction

  function automatic int free_tag();
    int start = $urandom_range(Tags - 1);
    for (int step = 0; step < Tags; step++) begin
      int tag = (start + step) % Tags;
      if (!jobs[tag].active && tag != stripe_tag && (from_slot(jobs[tag].kind) || jobs[tag].freed))
        return tag;
    end
    return -1;
  endfunction

  function automatic int free_buffer();
    int start = $urandom_range(Buffers - 1);
    for (int step = 0; step < Buffers; step++) begin
      if (bf_owner[(start+step)%Buffers] < 0) return (start + step) % Buffers;
    end
    return -1;
  endfunction

  function automatic int fallback_tag();
    for (int tag = 0; tag < Tags; tag++) if (jobs[tag].active && jobs[tag].fallback) return tag;
    return -1;
  endfunction

  function automatic int free_slot();
    int start = $urandom_range(Slots - 1);
    for (int step = 0; step < Slots; step++) begin
      if (slot_owner[(start+step)%Slots] < 0) return (start + step) % Slots;
    end
    return -1;
  endfunction

  // Slots held by releases that go through the check engine
  function automatic int checked_slots();
    int count = 0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_owner[slot] >= 0 && !from_slot(jobs[slot_owner[slot]].kind)) count++;
    end
    return count;
  endfunction

  function automatic int free_half();
    int start = $urandom_range(Halves - 1);
    for (int step = 0; step < Halves; step++) begin
      if (half_owner[(start+step)%Halves] < 0) return (start + step) % Halves;
    end
    return -1;
  endfunction

  // A decoded codeword is the raw read with errors removed (passes), one with residual
  // errors, or a wrong codeword whose CRC fails. Pass and flips come from the model.
  // A BF result takes the place of the half, with its buffer index. A fallback keeps the raw
  // read in its slot and gets a new decoded codeword from the core.
  task automatic build_request(input int kind, input int tag, input int slot, input int half,
                               input bit fallback = 1'b0);
    int decoded = pls_cw_alloc();
    int raw = pls_cw_alloc();
    int cols;
    int info_cols;
    bit fmt;
    fmt = fallback ? jobs[tag].fmt : is_member(kind) ? stripe_fmt : pick_fmt(kind);
    cols = cols_of(fmt);
    info_cols = info_cols_of(fmt);
    void'(pls_cw_set_format(decoded, int'(fmt)));
    void'(pls_cw_set_format(raw, int'(fmt)));
    void'(pls_cw_random(decoded, 1));
    jobs[tag].fmt = fmt;
    jobs[tag].requested = NotTaken;
    jobs[tag].was_bf = fallback;
    jobs[tag].active = 1;
    jobs[tag].kind = kind;
    jobs[tag].slot = slot;
    jobs[tag].beats = 0;
    jobs[tag].timed = 0;
    jobs[tag].exact = 0;
    jobs[tag].verdict = 0;
    jobs[tag].fallback = 0;
    slot_owner[slot] = tag;
    if (from_slot(kind)) begin
      // A member read as read can still be wrong, because nothing checks it on the way in.
      if (kind == KindMemberBypass && $urandom_range(99) < fail_percent / 3)
        void'(pls_cw_flip_n(decoded, 1, 0, cols - 1));
      load_word(decoded, ToSlot, slot);
      jobs[tag].pass  = 1;
      jobs[tag].flips = 0;
      jobs[tag].freed = 0;
    end else begin
      if ($urandom_range(99) < fail_percent) begin
        if ($urandom_range(1) == 0)
          void'(pls_cw_flip_n(decoded, $urandom_range(8, 1), 0, cols - 1));
        else void'(pls_cw_random(decoded, 0));
      end
      if (fallback) begin
        read_slot(raw, slot);
      end else begin
        void'(pls_cw_copy(raw, decoded));
        if (parity_only) void'(pls_cw_flip_n(raw, $urandom_range(1, 40), info_cols, cols - 1));
        else void'(pls_cw_flip_n(raw, $urandom_range(fmt ? 200 : 400), 0, cols - 1));
        load_word(raw, ToSlot, slot);
      end
      jobs[tag].pass  = pls_cw_syndrome_weight(decoded) == 0 && pls_cw_crc_pass(decoded) == 1;
      jobs[tag].flips = pls_cw_diff(decoded, raw);
      jobs[tag].freed = 0;
      if (kind == KindBf) begin
        load_word(decoded, ToBuffer, half);
        jobs[tag].core = half / BfBuffers;
        jobs[tag].half = half % BfBuffers;
        bf_owner[half] = tag;
      end else begin
        load_word(decoded, ToHalf, half);
        jobs[tag].core   = half / 2;
        jobs[tag].half   = half % 2;
        half_owner[half] = tag;
      end
    end
    if (is_member(kind)) begin
      jobs[tag].word = pls_cw_alloc();
      void'(pls_cw_copy(jobs[tag].word, decoded));
    end
    pls_cw_free(decoded);
    pls_cw_free(raw);
  endtask

  // REQUEST DRIVER
  // Releases as read go to s_byp and every other release to s_rel, each port with its own
  // thread at a time. With now set, the caller is at a falling edge and the request goes out
  // at once. A fallback names the tag whose BF result failed, and keeps its slot.
  task automatic send_request(input int kind, input bit timed, input bit now = 1'b0,
                              input int fallback = -1);
    int tag;
    int slot;
    int half;
    int edges = 0;
    bit first = 1'b1;
    bit bypass = from_slot(kind);
    do begin
      if (!(now && first)) @(negedge clk);
      first = 1'b0;
      tag   = is_member(kind) ? (jobs[stripe_tag].active ? -1 : stripe_tag) : free_tag();
      slot  = free_slot();
      if (fallback >= 0) begin
        tag  = fallback;
        slot = jobs[fallback].slot;
      end
      half = bypass ? 0 : free_half();
    end while (tag < 0 || slot < 0 || half < 0 || (bypass ? byp_port_busy : port_busy)
               || (!bypass && fallback < 0 && checked_slots() >= Slots - slots_kept));
    if (bypass) byp_port_busy = 1'b1;
    else port_busy = 1'b1;
    build_request(kind, tag, slot, half, fallback >= 0);
    if (fallback >= 0) fallback_count++;
    jobs[tag].offered = cycle;
    // Valid is cleared and the port freed at the handshake edge, so that a request waiting for
    // the port sets valid with the only assignment of its falling edge. Verilator applies the
    // nonblocking assignments of waiting processes in source order and would lose that set.
    if (bypass) begin
      s_byp_valid <= 1'b1;
      s_byp_tag <= tag[`PLS_TAG_W-1:0];
      s_byp_member <= is_member(kind);
      s_byp_fmt <= jobs[tag].fmt;
      s_byp_slot <= slot[`PLS_SLOT_W-1:0];
      do begin
        @(posedge clk);
        edges++;
      end while (!(s_byp_valid && s_byp_ready));
      s_byp_valid <= 1'b0;
      byp_port_busy = 1'b0;
      last_byp_tag = tag;
    end else begin
      s_rel_valid <= 1'b1;
      s_rel_tag <= tag[`PLS_TAG_W-1:0];
      s_rel_member <= is_member(kind);
      s_rel_fmt <= jobs[tag].fmt;
      s_rel_slot <= slot[`PLS_SLOT_W-1:0];
      s_rel_core <= jobs[tag].core[`PLS_CORE_W-1:0];
      s_rel_half <= jobs[tag].half[0];
      do begin
        @(posedge clk);
        edges++;
      end while (!(s_rel_valid && s_rel_ready));
      s_rel_valid <= 1'b0;
      port_busy = 1'b0;
    end
    last_tag = tag;
    jobs[tag].requested = cycle;
    jobs[tag].offer_edges = edges;
    jobs[tag].timed = timed && kind == KindBypass && (bypass_open == 0 || newest_timed)
        && data_ready_percent == 100;
    if (kind == KindBypass) bypass_open++;
    @(negedge clk);
  endtask

  // BF REQUEST DRIVER
  task automatic send_bf_request(input bit now = 1'b0);
    int tag;
    int slot;
    int index;
    bit first = 1'b1;
    do begin
      if (!(now && first)) @(negedge clk);
      first = 1'b0;
      tag   = free_tag();
      slot  = free_slot();
      index = free_buffer();
    end while (tag < 0 || slot < 0 || index < 0 || bf_port_busy
             || checked_slots() >= Slots - slots_kept);
    bf_port_busy = 1'b1;
    build_request(KindBf, tag, slot, index);
    bf_requests++;
    s_brel_valid <= 1'b1;
    s_brel_tag <= tag[`PLS_TAG_W-1:0];
    s_brel_slot <= slot[`PLS_SLOT_W-1:0];
    s_brel_engine <= jobs[tag].core[`PLS_BF_ENGINE_W-1:0];
    s_brel_buffer <= jobs[tag].half[`PLS_BF_BUF_W-1:0];
    s_brel_fmt <= jobs[tag].fmt;
    do @(posedge clk); while (!(s_brel_valid && s_brel_ready));
    s_brel_valid <= 1'b0;
    bf_port_busy = 1'b0;
    jobs[tag].requested = cycle;
    @(negedge clk);
  endtask

  task automatic run_bf_requests(input int count);
    for (int index = 0; index < count; index++) begin
      send_bf_request();
      repeat ($urandom_range(40)) @(negedge clk);
    end
  endtask

  // Failed BF results go on to a core under their own tag and slot.
  task automatic run_fallbacks();
    forever begin
      int tag;
      @(negedge clk);
      tag = fallback_tag();
      if (tag >= 0) send_request(KindDecoded, 1'b0, 1'b1, tag);
    end
  endtask

  // REBUILD ROUNDS
  // Each round starts the accumulator, adds members one after the other and asks for the final
  // release. The start follows the number of members that should pass, and now and then the
  // other one, so that a final check fails on its CRC.
  task automatic run_rebuild_round();
    int members = $urandom_range(4, 1);
    bit even;
    int tag = stripe_tag;
    wait (!jobs[tag].active);
    @(negedge clk);
    stripe_fmt = pick_fmt(KindMemberDecoded);
    even = (members % 2 == 0) ^ ($urandom_range(99) < 15);
    if (acc_expect < 0) acc_expect = pls_cw_alloc();
    void'(pls_cw_set_format(acc_expect, int'(stripe_fmt)));
    if (even) void'(pls_cw_rebuild_init(acc_expect));
    else void'(pls_cw_zero(acc_expect));
    acc_start <= 1'b1;
    acc_start_even <= even;
    acc_start_fmt <= stripe_fmt;
    @(negedge clk);
    acc_start <= 1'b0;
    for (int index = 0; index < members; index++) begin
      member_count++;
      send_request((members_decoded || $urandom_range(1)) ? KindMemberDecoded : KindMemberBypass,
                   1'b0);
      wait (!jobs[tag].active);
    end
    @(negedge clk);
    for (int col = 0; col < cols_of(stripe_fmt); col++) begin
      bit [255:0] column;
      void'(pls_cw_get_col(acc_expect, col, column));
      final_mem[col] = column[Z-1:0];
    end
    jobs[tag].active = 1;
    jobs[tag].fmt = stripe_fmt;
    jobs[tag].kind = KindFinal;
    jobs[tag].beats = 0;
    jobs[tag].timed = 0;
    jobs[tag].exact = 0;
    jobs[tag].pass = pls_cw_syndrome_weight(acc_expect) == 0 && pls_cw_crc_pass(acc_expect) == 1;
    jobs[tag].flips = 0;
    jobs[tag].freed = 1;
    jobs[tag].verdict = 0;
    jobs[tag].fallback = 0;
    // A BF and a decoded release arrive in the cycle of the final release.
    if (crowd_final) begin
      fork
        send_bf_request(1'b1);
        send_request(KindDecoded, 1'b0, 1'b1);
      join_none
    end
    s_frel_valid <= 1'b1;
    s_frel_tag <= tag[`PLS_TAG_W-1:0];
    s_frel_fmt <= stripe_fmt;
    do @(posedge clk); while (!(s_frel_valid && s_frel_ready));
    s_frel_valid <= 1'b0;
    @(negedge clk);
    wait (!jobs[tag].active);
  endtask

  // Rebuild rounds beside ordinary releases, which share both engines with them.
  task automatic run_rebuild();
    stripe_tag = Tags - 1;
    fork
      begin
        for (int round = 0; round < requests / 6; round++) run_rebuild_round();
      end
      begin
        for (int index = 0; index < requests; index++) begin
          send_request($urandom_range(99) < bypass_percent ? KindBypass : KindDecoded, 1'b0);
          repeat ($urandom_range(60)) @(negedge clk);
        end
      end
      run_bf_requests(requests * bf_percent / 100);
    join
    if (final_pass_count == 0 || final_pass_count == final_count)
      fail("the final checks did not both pass and fail");
  endtask

  function automatic bit all_done();
    for (int tag = 0; tag < Tags; tag++) if (jobs[tag].active) return 0;
    for (int half = 0; half < Halves; half++) if (half_owner[half] >= 0) return 0;
    for (int index = 0; index < Buffers; index++) if (bf_owner[index] >= 0) return 0;
    return 1;
  endfunction

  task automatic wait_drained();
    int waited = 0;
    while (!all_done() && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (!all_done()) fail("releases still open at the end");
  endtask

  function automatic void clear_state();
    for (int tag = 0; tag < Tags; tag++) begin
      jobs[tag].active = 0;
      jobs[tag].kind   = KindBypass;
      jobs[tag].freed  = 1;
      jobs[tag].core   = 0;
      jobs[tag].half   = 0;
      jobs[tag].verdict = 0;
      jobs[tag].fallback = 0;
      jobs[tag].was_bf = 0;
    end
    for (int slot = 0; slot < Slots; slot++) slot_owner[slot] = -1;
    for (int half = 0; half < Halves; half++) half_owner[half] = -1;
    for (int index = 0; index < Buffers; index++) bf_owner[index] = -1;
    bf_port_busy = 1'b0;
    byp_port_busy = 1'b0;
    bypass_open = 0;
    finish_tag  = -1;
    finish_old  = -1;
    due_tag     = -1;
    bypass_last_out = -1;
    held_cycles.delete();
    port_busy   = 1'b0;
    open_tag    = -1;
    for (int index = 0; index < OutputAhead; index++) out_cycles[index] = -1;
  endfunction

  // TEST SEQUENCES
  task automatic run_mixed();
    fork
      begin
        for (int index = 0; index < requests; index++) begin
          send_request($urandom_range(99) < bypass_percent ? KindBypass : KindDecoded, 1'b0);
          repeat ($urandom_range(40)) @(negedge clk);
        end
      end
      run_bf_requests(requests * bf_percent / 100);
    join
  endtask

  // Final, BF and decoded releases presented in one cycle, and BF beside decoded ones.
  task automatic run_bf_priority();
    stripe_tag  = Tags - 1;
    crowd_final = 1'b1;
    for (int round = 0; round < requests; round++) begin
      run_rebuild_round();
      wait_drained();
      @(negedge clk);
      fork
        send_bf_request(1'b1);
        send_request(KindDecoded, 1'b0, 1'b1);
      join
      wait_drained();
    end
    if (final_over_bf == 0 || final_over_decoded == 0 || bf_over_decoded == 0)
      fail($sformatf(
           "priority cases not reached: final over BF %0d, final over decoded %0d, BF over decoded %0d",
           final_over_bf,
           final_over_decoded,
           bf_over_decoded
           ));
  endtask

  // BF requests back to back, decoded releases among them and rebuild rounds whose final
  // release comes with a BF and a decoded one. No packet is released as read, so with data out
  // and the reports always ready the check engine never holds a verdict, and every wait is then
  // checked in cycles against its bound.
  task automatic run_bf_stream();
    stripe_tag = Tags - 1;
    crowd_final = 1'b1;
    members_decoded = 1'b1;
    wait_checked = data_ready_percent == 100 && rdone_ready_percent == 100;
    fork
      begin
        for (int index = 0; index < requests; index++) send_bf_request();
      end
      begin
        for (int index = 0; index < requests / 8; index++) begin
          repeat (100 + $urandom_range(400)) @(negedge clk);
          send_request(KindDecoded, 1'b0);
        end
      end
      begin
        for (int round = 0; round < requests / 40; round++) begin
          repeat ($urandom_range(300)) @(negedge clk);
          run_rebuild_round();
        end
      end
    join
    if (decoded_over_bf == 0 || bf_over_decoded == 0 || final_over_both == 0)
      fail($sformatf(
           "order cases not reached: decoded over BF %0d, BF over decoded %0d, final over both %0d",
           decoded_over_bf,
           bf_over_decoded,
           final_over_both
           ));
  endtask

  // Bypass latency with the output idle, then with decoded packets streaming out.
  task automatic run_latency();
    for (int index = 0; index < requests / 2; index++) begin
      wait_drained();
      repeat (3) @(negedge clk);
      send_request(KindBypass, 1'b1);
    end
    wait_drained();
    decoded_streaming = 1;
    fail_percent = 0;
    for (int index = 0; index < requests / 2; index++) begin
      send_request(KindDecoded, 1'b0);
      send_request(KindDecoded, 1'b0);
      repeat (180 + $urandom_range(60)) @(negedge clk);
      send_request(KindBypass, 1'b1);
      wait_drained();
    end
    if (preemptions == 0) fail("no bypass packet preempted a decoded one");
  endtask

  // A clean 2 KiB codeword right behind a clean 4 KiB one, with a decoded packet open and data
  // out always ready. The 2 KiB release comes a 2 KiB sense packet and the ingest's gap after
  // the 4 KiB one, and now and then a third release follows as closely, so that two bypass
  // packets and a decoded one are open. Every bypass first beat is timed.
  // A decoded packet is open when data out stops, and two bypass releases come while it is held.
  // The release 1.1 order must follow: the older bypass packet between two decoded beats, then
  // the decoded packet to its TLAST because the newer one waits, then the newer one.
  task automatic run_held_order();
    fail_percent = 0;
    fmt_forced = 1'b1;
    for (int round = 0; round < requests; round++) begin
      int decoded_tag;
      int first_tag;
      int second_tag;
      int run_tags[$];
      int run_beats[$];
      wait_drained();
      trace_tags.delete();
      @(negedge clk);
      next_fmt = round % 4 == 3;
      send_request(KindDecoded, 1'b0, 1'b1);
      decoded_tag = last_tag;
      while (jobs[decoded_tag].beats < 1 + round % 6) @(negedge clk);
      data_hold = 1'b1;
      next_fmt = round % 4 == 2;
      send_request(KindBypass, 1'b0, 1'b1);
      first_tag = last_tag;
      repeat (round % 5) @(negedge clk);
      next_fmt = round % 4 == 1;
      send_request(KindBypass, 1'b0);
      second_tag = last_tag;
      repeat (20) @(negedge clk);
      data_hold = 1'b0;
      wait_drained();
      foreach (trace_tags[index]) begin
        if (run_tags.size() == 0 || run_tags[$] != trace_tags[index]) begin
          run_tags.push_back(trace_tags[index]);
          run_beats.push_back(0);
        end
        run_beats[$]++;
      end
      if (run_tags.size() != 4 || run_tags[0] != decoded_tag || run_tags[1] != first_tag
          || run_tags[2] != decoded_tag || run_tags[3] != second_tag)
        fail($sformatf("round %0d: data-out runs of tags %p (%p beats), expected %0d, %0d, %0d, %0d",
                       round, run_tags, run_beats, decoded_tag, first_tag, decoded_tag,
                       second_tag));
      else held_rounds++;
    end
  endtask

  task automatic run_dr22();
    fail_percent = 0;
    newest_timed = 1'b1;
    fmt_forced = 1'b1;
    for (int round = 0; round < requests; round++) begin
      int decoded_tag;
      wait_drained();
      @(negedge clk);
      next_fmt = round % 3 == 2;
      send_request(KindDecoded, 1'b0, 1'b1);
      decoded_tag = last_tag;
      while (jobs[decoded_tag].beats < 2 + round % 20) @(negedge clk);
      next_fmt = `PLS_FMT_4K;
      send_request(KindBypass, 1'b1, 1'b1);
      repeat (`PLS_COLS_2K + OpenGapBeats - 1 + $urandom_range(20)) @(negedge clk);
      next_fmt = `PLS_FMT_2K;
      send_request(KindBypass, 1'b1, 1'b1);
      if (round % 4 == 3) begin
        repeat (`PLS_COLS_2K + OpenGapBeats - 1) @(negedge clk);
        send_request(KindBypass, 1'b1, 1'b1);
      end
    end
    wait_drained();
    if (dr22_checked == 0) fail("no bypass first beat timed while another bypass packet was open");
  endtask

  // Releases as read offered as the ingest delivers clean codewords, one sense packet apart
  // (Cols cycles before a 4 KiB codeword, `PLS_COLS_2K before a 2 KiB one), while decoded
  // releases, and BF releases where the build has few halves, keep the check queue full and
  // wait at s_rel. One slot stays free for the releases as read, two with 2 KiB ones among
  // them, because a 2 KiB packet can start inside an open 4 KiB one. Each one offered with at most
  // one other bypass packet open must be taken at once, and its first beat follows the
  // handshake by BypassFirstBeat cycles where the interface's latency rule applies: no other
  // bypass packet waiting to start, and for a 4 KiB codeword none open.
  function automatic bit bypass_not_started();
    for (int tag = 0; tag < Tags; tag++) begin
      if (jobs[tag].active && jobs[tag].kind == KindBypass && jobs[tag].beats == 0) return 1;
    end
    return 0;
  endfunction

  task automatic run_byp_check_queue_full();
    bit feeding = 1'b1;
    longint offer;
    fmt_forced = 1'b1;
    fmt_bypass_only = 1'b1;
    slots_kept = fmt2k_percent > 0 ? 2 : 1;
    fork
      while (feeding) send_request(KindDecoded, 1'b0);
      while (feeding && bf_percent > 0) send_bf_request();
      begin
        // Full: a decoded release is refused in its turn with no final release ahead
        while (!(s_rel_valid && !s_rel_ready && !s_frel_valid && !(s_brel_valid && bf_turn)))
          @(negedge clk);
        offer = cycle;
        for (int index = 0; index < requests; index++) begin
          int tag;
          int open_before;
          bit waiting_before;
          bit fmt = $urandom_range(99) < fmt2k_percent;
          if (index > 0) offer += fmt ? `PLS_COLS_2K : Cols;
          while (cycle < offer) @(negedge clk);
          open_before = bypass_open;
          waiting_before = bypass_not_started();
          if (s_rel_valid && !s_rel_ready && !s_frel_valid && !(s_brel_valid && bf_turn))
            byp_beside_held++;
          if (!s_frel_valid && ((s_rel_valid && !s_rel_ready && !(s_brel_valid && bf_turn))
              || (s_brel_valid && !s_brel_ready && !(s_rel_valid && !bf_turn))))
            byp_beside_full++;
          next_fmt = fmt;
          send_request(KindBypass, 1'b0, 1'b1);
          tag = last_byp_tag;
          byp_offers++;
          if (jobs[tag].offered != offer)
            fail($sformatf("release as read %0d offered in cycle %0d, due in %0d", index,
                           jobs[tag].offered, offer));
          if (open_before <= 1) begin
            byp_at_once_checked++;
            if (jobs[tag].offer_edges != 1)
              fail($sformatf("tag %0d taken %0d cycles after its offer with %0d bypass open", tag,
                             jobs[tag].offer_edges - 1, open_before));
          end
          if (!waiting_before && (fmt ? open_before <= 1 : open_before == 0)) jobs[tag].exact = 1;
        end
        feeding = 1'b0;
        slots_kept = 0;
      end
    join
    wait_drained();
    if (byp_at_once_checked != byp_offers)
      fail($sformatf("%0d of %0d releases as read offered with two bypass packets open",
                     byp_offers - byp_at_once_checked, byp_offers));
    if (exact_checked != byp_offers)
      fail($sformatf("%0d of %0d first beats under the latency rule", exact_checked, byp_offers));
    if (byp_beside_full < byp_offers / 2 || byp_beside_held == 0)
      fail($sformatf("%0d of %0d releases as read offered beside a full check queue, %0d beside a held decoded release",
                     byp_beside_full, byp_offers, byp_beside_held));
  endtask

  // Decoded releases whose corrections all lie in the 16 parity columns, beside bypass packets.
  task automatic run_parity_only();
    fail_percent = 0;
    parity_only = 1'b1;
    run_mixed();
    wait_drained();
    if (parity_only_passes == 0) fail("no decoded release passed with parity corrections only");
  endtask

  // Bursts of bypass packets while decoded packets stream out.
  task automatic run_fairness();
    fail_percent = 0;
    for (int index = 0; index < requests / 5; index++) begin
      send_request(KindDecoded, 1'b0);
      send_request(KindDecoded, 1'b0);
      repeat (170 + $urandom_range(40)) @(negedge clk);
      repeat (3) send_request(KindBypass, 1'b0);
      wait_drained();
    end
    if (fairness_events == 0)
      fail("no bypass ended with another one waiting inside a decoded packet");
  endtask

  // Bypass packets back to back under data-out back-pressure, with one decoded release queued
  // behind them at a different point of the stream in each round.
  task automatic run_fairness_start();
    fail_percent = 0;
    for (int round = 0; round < 4; round++) begin
      fork
        begin
          for (int index = 0; index < requests; index++) send_request(KindBypass, 1'b0);
        end
        begin
          repeat (20 + $urandom_range(500)) @(negedge clk);
          send_request(KindDecoded, 1'b0);
        end
      join
      wait_drained();
    end
    if (due_started == 0)
      fail("no bypass ended with another one waiting while a decoded packet was queued to start");
  endtask

  // One decoded packet at a time on an idle port, met by bypass releases every InfoCols +
  // OpenGapBeats cycles, so that it sends OpenGapBeats beats between two bypass packets, the
  // fewest that the bound assumes. A first pass takes the lags from a request to its first beat
  // on the idle port, and each round then starts the bypass packets one beat later into the
  // decoded packet, so that the rounds with one to three beats ahead of the first bypass packet
  // can reach the bound.
  task automatic wait_first_beat(input int tag, output int lag);
    while (jobs[tag].beats == 0) @(negedge clk);
    lag = int'(jobs[tag].first_beat - jobs[tag].requested);
  endtask

  task automatic run_open_wait();
    int decoded_lag;
    int bypass_lag;
    int tag;
    int lag;
    longint start;
    fail_percent = 0;

    // Lags on the idle port
    send_request(KindDecoded, 1'b0);
    wait_first_beat(last_tag, decoded_lag);
    wait_drained();
    send_request(KindBypass, 1'b0);
    wait_first_beat(last_tag, bypass_lag);
    wait_drained();

    // Bypass trains
    for (int round = 0; round <= OpenGapBeats; round++) begin
      @(negedge clk);
      send_request(KindDecoded, 1'b0, 1'b1);
      tag   = last_tag;
      start = jobs[tag].requested + decoded_lag - bypass_lag + round;
      for (int index = 0; index <= OpenBypassBound + 1; index++) begin
        while (cycle < start + index * (InfoCols + OpenGapBeats)) @(negedge clk);
        if (jobs[tag].kind != KindDecoded || jobs[tag].beats == InfoCols) break;
        send_request(KindBypass, 1'b0, 1'b1);
      end
      wait_drained();
    end
    if (open_bypass_max < OpenBypassBound)
      fail($sformatf("at most %0d bypass packets came inside a decoded packet, bound %0d not reached",
                     open_bypass_max, OpenBypassBound));
  endtask

  // Reset with checks, decodes and output in flight; every output is checked while reset is
  // held, and a request waits at the port in the first cycle after reset.
  // With rebuild set, rebuild rounds run beside the requests, and a round follows each reset.
  task automatic run_reset(input bit rebuild);
    bit bf_held = 1'b0;
    if (rebuild) stripe_tag = Tags - 1;
    for (int round = 0; round < 3; round++) begin
      fork
        begin
          for (int index = 0; index < requests / 3; index++) begin
            send_request($urandom_range(99) < bypass_percent ? KindBypass : KindDecoded, 1'b0);
          end
          if (rebuild) wait (0);
        end
        begin
          if (rebuild) forever run_rebuild_round();
          else wait (0);
        end
        begin
          if (bf_percent > 0) run_bf_requests(requests);
          wait (0);
        end
        run_fallbacks();
        begin
          repeat (100 + $urandom_range(300)) @(negedge clk);
          // With rebuild rounds, reset waits for a member or final release to be open.
          while (rebuild && !jobs[stripe_tag].active) @(negedge clk);
        end
      join_any
      disable fork;
      if (!rebuild) @(negedge clk);
      if (rebuild && jobs[stripe_tag].active) resets_in_rebuild++;
      if (all_done()) fail("reset with no release in flight");
      for (int index = 0; index < Buffers; index++) if (bf_owner[index] >= 0) bf_held = 1'b1;
      if (bf_held) resets_in_bf++;
      bf_held = 1'b0;
      rst_n <= 1'b0;
      s_rel_valid <= 1'b0;
      s_byp_valid <= 1'b0;
      s_brel_valid <= 1'b0;
      s_frel_valid <= 1'b0;
      acc_start <= 1'b0;
      for (int hold = 0; hold < reset_cycles; hold++) begin
        @(posedge clk);
        if (s_rel_ready || s_byp_ready || m_rdone_valid || hd_free_valid || m_data_tvalid || s_frel_ready
            || m_fdone_valid || acc_rd_en || acc_xor_en || s_brel_ready || m_bver_valid
            || bf_free_valid)
          fail("an output is active in reset");
      end
      clear_state();
      @(negedge clk);
      rst_n <= 1'b1;
      fork
        send_request(KindBypass, 1'b0, 1'b1);
        send_request(KindDecoded, 1'b0, 1'b1);
      join
      fork
        run_fallbacks();
      join_none
      if (rebuild) run_rebuild_round();
      if (bf_percent > 0) send_bf_request();
      wait_drained();
      disable fork;
    end
    if (bf_percent > 0 && resets_in_bf == 0) fail("no reset hit a held BF result");
    if (rebuild && resets_in_rebuild != 3)
      fail($sformatf("%0d of 3 resets hit a rebuild round", resets_in_rebuild));
  endtask

  initial begin
    int seed;
    seed = int'($urandom_range(32767));
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    if (!$value$plusargs("requests=%d", requests)) requests = 30;
    if (!$value$plusargs("data_ready=%d", data_ready_percent)) data_ready_percent = 100;
    if (!$value$plusargs("rdone_ready=%d", rdone_ready_percent)) rdone_ready_percent = 100;
    if (!$value$plusargs("bypass=%d", bypass_percent)) bypass_percent = 40;
    if (!$value$plusargs("fail=%d", fail_percent)) fail_percent = 30;
    if (!$value$plusargs("bf=%d", bf_percent)) bf_percent = 0;
    if (!$value$plusargs("fallback=%d", fallback_percent)) fallback_percent = 60;
    if (!$value$plusargs("fmt2k=%d", fmt2k_percent)) fmt2k_percent = 0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 4;
    void'(pls_model_init(Z, seed));
    clear_state();
    s_rel_valid = 1'b0;
    s_rel_tag = '0;
    s_rel_slot = '0;
    s_rel_core = '0;
    s_rel_half = 1'b0;
    s_rel_member = 1'b0;
    s_rel_fmt = 1'b0;
    s_byp_valid = 1'b0;
    s_byp_tag = '0;
    s_byp_slot = '0;
    s_byp_member = 1'b0;
    s_byp_fmt = 1'b0;
    s_frel_valid = 1'b0;
    s_frel_tag = '0;
    s_frel_fmt = 1'b0;
    s_brel_fmt = 1'b0;
    s_brel_valid = 1'b0;
    s_brel_tag = '0;
    s_brel_slot = '0;
    s_brel_engine = '0;
    s_brel_buffer = '0;
    m_fdone_ready = 1'b1;
    acc_start = 1'b0;
    acc_start_even = 1'b0;
    acc_start_fmt = 1'b0;
    m_data_tready = 1'b1;
    m_rdone_ready = 1'b1;
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;

    fork
      begin
        case (test_name)
          "latency": run_latency();
          "reset": run_reset(1'b0);
          "rebuild_reset": run_reset(1'b1);
          "fairness": run_fairness();
          "fairness_start": run_fairness_start();
          "parity_only": run_parity_only();
          "rebuild": run_rebuild();
          "bf_priority": run_bf_priority();
          "bf_stream": run_bf_stream();
          "open_wait": run_open_wait();
          "dr22": run_dr22();
          "held_order": run_held_order();
          "byp_check_queue_full": run_byp_check_queue_full();
          default: run_mixed();
        endcase
        wait_drained();
      end
      begin
        if (test_name != "reset" && test_name != "rebuild_reset") run_fallbacks();
        else wait (0);
      end
      begin
        repeat (TimeoutCycles) @(posedge clk);
        fail("time-out");
      end
    join_any
    disable fork;

    // Every BF outcome must have been reached, except where reset cuts the traffic.
    if (bf_requests > 0 && test_name != "reset" && test_name != "rebuild_reset") begin
      if (bf_pass_count == 0 || bf_fail_count == 0 || bf_done_count != bf_pass_count)
        fail($sformatf("BF verdicts %0d pass, %0d fail, %0d release done", bf_pass_count,
                       bf_fail_count, bf_done_count));
      if (fallback_percent > 0 && fallback_pass_count == 0)
        fail("no core release passed after a failed BF check");
    end

    if (latency_checked > 0) $display("METRIC release_bypass_latency_idle_max %0d", latency_max);
    if (test_name == "bf_stream") begin
      $display("METRIC release_check_wait_bf_max %0d", bf_wait_max);
      $display("METRIC release_check_wait_decoded_max %0d", decoded_wait_max);
      $display("METRIC release_check_wait_final_max %0d", final_wait_max);
      if (wait_checked && waits_checked == 0) fail("no wait checked");
    end
    if (test_name == "open_wait") begin
      $display("METRIC release_open_packet_bypass_max %0d", open_bypass_max);
      if (open_checked == 0) fail("no decoded packet was checked against the bound");
    end
    if (preempt_checked > 0)
      $display("METRIC release_bypass_latency_streaming_max %0d", preempt_max);
    if (dr22_checked > 0) $display("METRIC release_bypass_latency_behind_bypass_max %0d", dr22_latency_max);
    if (test_name == "held_order") $display("INFO %0d rounds in the release 1.1 order", held_rounds);
    if (test_name == "byp_check_queue_full") begin
      $display("METRIC release_byp_first_beat_max %0d", exact_latency_max);
      $display("INFO %0d releases as read offered, %0d checked to be taken at once, %0d beside a full check queue, %0d beside a held decoded release, %0d first beats checked",
               byp_offers, byp_at_once_checked, byp_beside_full, byp_beside_held, exact_checked);
    end
    if (errors == 0) begin
      $display(
          "PASS release %s formats: %0d packets of 2 KiB sent whole, %0d 2 KiB reports (%0d pass, %0d fail), %0d bypass packets started beside another open one, %0d timed behind an open bypass packet (worst %0d cycles), %0d older bypass packets finished first",
          test_name, packets_2k, done_2k, pass_2k, fail_2k, two_bypass_open, dr22_checked,
          dr22_latency_max, finish_old_events);
      $display(
          "PASS release %s Z %0d cores %0d BF engines %0d: %0d done (%0d pass, %0d fail, %0d parity only), %0d beats, bypass first beat worst %0d cycles idle (%0d timed), %0d with decoded streaming (%0d timed), %0d preemptions, %0d decoded finished first, %0d decoded due (%0d not started), %0d members (%0d added), %0d final releases (%0d pass), %0d BF requests (%0d pass, %0d fail, %0d released, %0d both engines on one BF engine), %0d fallbacks (%0d pass), order final over BF %0d, final over decoded %0d, final over both %0d, BF over decoded %0d, decoded over BF %0d, longest wait BF %0d, decoded %0d, final %0d cycles, %0d resets with a BF result held",
          test_name, Z, NUM_CORES, BF_ENGINES, done_count, pass_count, fail_count,
          parity_only_passes,
          beat_count, latency_max,
          latency_checked, preempt_max, preempt_checked, preemptions, fairness_events, due_events,
          due_started,
          member_count, member_added, final_count, final_pass_count, bf_requests, bf_pass_count,
          bf_fail_count, bf_done_count, bf_reads_shared, fallback_count, fallback_pass_count,
          final_over_bf, final_over_decoded, final_over_both, bf_over_decoded, decoded_over_bf,
          bf_wait_max, decoded_wait_max, final_wait_max, resets_in_bf);
    end else begin
      $display("FAIL release %s Z %0d cores %0d BF engines %0d: %0d errors", test_name, Z,
               NUM_CORES, BF_ENGINES, errors);
    end
    $finish;
  end

endmodule

module tb_release_small;
  tb_release #(
      .Z(64),
      .NUM_CORES(1),
      .BF_ENGINES(1)
  ) tb ();
endmodule
