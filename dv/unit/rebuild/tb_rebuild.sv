`include "pls_defs.vh"

module tb_rebuild #(
    parameter int Z = 256
);

  `include "pls_model_dpi.svh"

  localparam int Cols = `PLS_COLS;  // the longer format
  localparam int Cols2k = `PLS_COLS_2K;
  localparam int InfoCols2k = `PLS_INFO_COLS_2K;
  localparam int Tags = `PLS_TAGS;
  localparam int Dies = `PLS_DIES;
  localparam int FlipsMax = 16'hFFFF;
  localparam int RefuseLatency = 4;  // request handshake to its refusal on an idle done port
  localparam int DoneDepth = 4;  // done queue, interface note, Bounded waits
  localparam int TimeoutCycles = 2000000;

  localparam int StOk = `PLS_ST_OK;
  localparam int StErased = `PLS_ST_ERASED;
  localparam int StUncorrectable = `PLS_ST_UNCORRECTABLE;
  localparam int StReadError = `PLS_ST_READ_ERROR;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic                     s_rbreq_valid;
  logic                     s_rbreq_ready;
  logic [   `PLS_TAG_W-1:0] s_rbreq_tag;
  logic [   `PLS_DIE_W-1:0] s_rbreq_die;
  logic [    `PLS_DIES-1:0] s_rbreq_mask;
  logic                     s_rbreq_fmt;
  logic                     m_mstart_valid;
  logic                     m_mstart_ready;
  logic [   `PLS_TAG_W-1:0] m_mstart_tag;
  logic [   `PLS_DIE_W-1:0] m_mstart_die;
  logic                     s_mdone_valid;
  logic                     s_mdone_ready;
  logic [   `PLS_TAG_W-1:0] s_mdone_tag;
  logic [`PLS_STATUS_W-1:0] s_mdone_status;
  logic [ `PLS_FLIPS_W-1:0] s_mdone_flips;
  logic                     m_rbdone_valid;
  logic                     m_rbdone_ready;
  logic [   `PLS_TAG_W-1:0] m_rbdone_tag;
  logic [`PLS_STATUS_W-1:0] m_rbdone_status;
  logic [ `PLS_FLIPS_W-1:0] m_rbdone_flips;
  logic                     acc_start;
  logic                     acc_start_even;
  logic                     acc_start_fmt;
  logic                     m_frel_valid;
  logic                     m_frel_ready;
  logic [   `PLS_TAG_W-1:0] m_frel_tag;
  logic                     m_frel_fmt;
  logic                     s_fdone_valid;
  logic                     s_fdone_ready;
  logic                     s_fdone_pass;
  logic                     acc_xor_en;
  logic [   `PLS_COL_W-1:0] acc_xor_col;
  logic [            Z-1:0] acc_xor_data;
  logic                     acc_rd_en;
  logic [   `PLS_COL_W-1:0] acc_rd_col;
  logic [            Z-1:0] acc_rd_data;

  pls_rebuild dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_rbreq_valid(s_rbreq_valid),
      .s_rbreq_ready(s_rbreq_ready),
      .s_rbreq_tag(s_rbreq_tag),
      .s_rbreq_die(s_rbreq_die),
      .s_rbreq_mask(s_rbreq_mask),
      .s_rbreq_fmt(s_rbreq_fmt),
      .m_mstart_valid(m_mstart_valid),
      .m_mstart_ready(m_mstart_ready),
      .m_mstart_tag(m_mstart_tag),
      .m_mstart_die(m_mstart_die),
      .s_mdone_valid(s_mdone_valid),
      .s_mdone_ready(s_mdone_ready),
      .s_mdone_tag(s_mdone_tag),
      .s_mdone_status(s_mdone_status),
      .s_mdone_flips(s_mdone_flips),
      .m_rbdone_valid(m_rbdone_valid),
      .m_rbdone_ready(m_rbdone_ready),
      .m_rbdone_tag(m_rbdone_tag),
      .m_rbdone_status(m_rbdone_status),
      .m_rbdone_flips(m_rbdone_flips),
      .acc_start(acc_start),
      .acc_start_even(acc_start_even),
      .acc_start_fmt(acc_start_fmt),
      .m_frel_valid(m_frel_valid),
      .m_frel_ready(m_frel_ready),
      .m_frel_tag(m_frel_tag),
      .m_frel_fmt(m_frel_fmt),
      .s_fdone_valid(s_fdone_valid),
      .s_fdone_ready(s_fdone_ready),
      .s_fdone_pass(s_fdone_pass)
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
  // Expected outcomes follow the rebuild rules of the specification: the entry rule, members in
  // increasing die order, the status of the first failing member, the sum of the members'
  // flips saturating at 0xFFFF, and the release check of the rebuilt codeword by the model.
  typedef struct {
    bit active;  // request sent, done not yet seen
    bit allowed;
    int die;
    bit [Dies-1:0] mask;
    int member_status[Dies];
    int member_flips[Dies];
    bit member_corrupt[Dies];  // member codeword with one bit flipped
    int word[Dies];  // model handle of each member codeword
    bit [Cols-1:0] written[Dies];  // columns that each member adds to the accumulator
    int expect_status;
    int expect_flips;
    longint requested;
    bit fmt;  // 1 for a 2 KiB job, whose members are 2 KiB codewords of 73 columns
  } request_t;

  request_t requests[Tags];
  int accepted_order[$];  // tags of allowed requests in arrival order
  int started_order[$];  // tags of allowed requests in the order they started
  int sent_order[$];  // tags ready to be sent

  string test_name;
  int request_count;
  int ready_percent;
  int mdone_delay_max;
  int fmt_percent;  // share of 2 KiB jobs
  int reset_cycles;  // cycles of rst_n low in the reset test
  int errors = 0;
  int fmt_starts[2][2] = '{'{0, 0}, '{0, 0}};  // accumulator starts by format, odd and even
  int fmt_passes[2] = '{0, 0};  // final checks passed by format
  int done_count = 0;
  int refused_count = 0;
  int member_count = 0;
  int final_count = 0;
  int final_pass_count = 0;
  int saturated_count = 0;
  int resets_in_flight = 0;  // resets that hit a running rebuild
  int status_count[4] = '{0, 0, 0, 0};
  int even_count = 0;
  int odd_count = 0;
  int running_tag = -1;
  int next_member = 0;
  int acc_expect = -1;
  bit acc_even = 0;  // start value of the running rebuild
  bit acc_fmt = 0;
  bit [Cols-1:0] acc_touched;  // columns that a member of the running rebuild added
  int unwritten_reads[2] = '{0, 0};  // final reads of columns no member wrote, odd and even
  bit hold_mstart = 0;  // ready held low by a directed step
  bit hold_frel = 0;
  bit hold_rbdone = 0;
  longint held_until = 0;  // last cycle of a held report port
  int mstart_waits = 0;  // cycles a valid waited for its ready
  int frel_waits = 0;
  int fdone_queue_full = 0;  // final answers taken with the done queue full
  int end_tag = -1;  // rebuild whose last answer was given, report not yet seen
  longint end_cycle = 0;  // cycle of that answer's handshake
  int reports_ahead = 0;  // reports seen after that answer and before its own
  int bound_rounds = 0;
  int full_queue_rounds = 0;  // reports that left behind DoneDepth others

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("FAIL %s: %s (cycle %0d)", test_name, message, cycle);
    $error("%s", message);
  endtask

  function automatic int cols_of(input bit fmt);
    return fmt ? Cols2k : Cols;
  endfunction

  function automatic bit pick_fmt();
    return fmt_percent > 0 && $urandom_range(99) < fmt_percent;
  endfunction

  function automatic int expected_member(input int tag, input int after);
    for (int die = after + 1; die < Dies; die++) begin
      if (requests[tag].mask[die] && die != requests[tag].die) return die;
    end
    return -1;
  endfunction

  // The columns of src selected by the mask are added into dst.
  function automatic void xor_columns(input int dst, input int src, input bit [Cols-1:0] mask);
    bit [255:0] sum;
    bit [255:0] column;
    for (int col = 0; col < Cols; col++) begin
      if (!mask[col]) continue;
      void'(pls_cw_get_col(dst, col, sum));
      void'(pls_cw_get_col(src, col, column));
      void'(pls_cw_set_col(dst, col, sum ^ column));
    end
  endfunction

  // REQUEST BUILDING
  // Members pass unless the plan says otherwise. Statuses and flips are chosen here, and the
  // expected outcome is worked out from them and from the model's check of the sum.
  // Partial members add only some columns, and a few columns are left to no member at all, so
  // that the final release reads them as their start value. Empty members add none.
  localparam int AddAll = 0;
  localparam int AddPartial = 1;
  localparam int AddNone = 2;

  function automatic void plan_request(input int tag, input int die, input bit [Dies-1:0] mask,
                                       input int fail_die, input int fail_status,
                                       input int corrupt_die, input int flips_base,
                                       input int adds = AddAll, input bit fmt = 1'b0);
    int sum = 0;
    int count = 0;
    int check = pls_cw_alloc();
    int cols = cols_of(fmt);
    bit stop = 0;
    bit [Cols-1:0] left_out = '0;
    bit [Cols-1:0] in_format = '0;
    for (int col = 0; col < cols; col++) in_format[col] = 1'b1;
    if (adds == AddPartial) begin
      // Both ends of the information columns and of the parity columns, and a random few
      left_out[0] = 1'b1;
      left_out[1] = 1'b1;
      if (fmt) begin
        left_out[InfoCols2k-1] = 1'b1;
        left_out[InfoCols2k] = 1'b1;
      end else begin
        left_out[72] = 1'b1;
        left_out[73] = 1'b1;
        left_out[129] = 1'b1;
        left_out[130] = 1'b1;
      end
      left_out[cols-1] = 1'b1;
      for (int col = 0; col < cols; col++) if ($urandom_range(99) < 10) left_out[col] = 1'b1;
    end
    requests[tag].fmt = fmt;
    if (fmt) void'(pls_cw_set_format(check, PLS_FMT_2K));
    requests[tag].die = die;
    requests[tag].mask = mask;
    requests[tag].allowed = mask[die] && (mask & ~(Dies'(1) << die)) != '0;
    requests[tag].expect_status = requests[tag].allowed ? StOk : StUncorrectable;
    for (int member = 0; member < Dies; member++) begin
      requests[tag].member_status[member] = StOk;
      requests[tag].member_flips[member] = flips_base + $urandom_range(200);
      requests[tag].member_corrupt[member] = member == corrupt_die;
      requests[tag].word[member] = -1;
      requests[tag].written[member] = in_format;
      if (adds == AddNone) begin
        requests[tag].written[member] = '0;
      end else if (adds == AddPartial) begin
        for (int col = 0; col < cols; col++)
          requests[tag].written[member][col] = !left_out[col] && $urandom_range(99) < 70;
      end
      if (!requests[tag].allowed || !mask[member] || member == die) continue;
      count++;
      requests[tag].word[member] = pls_cw_alloc();
      if (fmt) void'(pls_cw_set_format(requests[tag].word[member], PLS_FMT_2K));
      void'(pls_cw_random(requests[tag].word[member], 1));
      if (member == corrupt_die) void'(pls_cw_flip_n(requests[tag].word[member], 1, 0, cols - 1));
      if (member == fail_die) requests[tag].member_status[member] = fail_status;
      if (stop) continue;
      if (requests[tag].member_status[member] != StOk) begin
        stop = 1;
        requests[tag].expect_status =
            requests[tag].member_status[member] == StReadError ? StReadError : StUncorrectable;
      end else begin
        sum += requests[tag].member_flips[member];
      end
    end
    if (requests[tag].allowed && !stop) begin
      if (count % 2 == 0) void'(pls_cw_rebuild_init(check));
      else void'(pls_cw_zero(check));
      for (int member = 0; member < Dies; member++)
        if (requests[tag].word[member] >= 0)
          xor_columns(check, requests[tag].word[member], requests[tag].written[member]);
      if (pls_cw_syndrome_weight(check) != 0 || pls_cw_crc_pass(check) != 1)
        requests[tag].expect_status = StUncorrectable;
    end
    requests[tag].expect_flips = requests[tag].expect_status != StOk ? 0
        : (sum > FlipsMax ? FlipsMax : sum);
    pls_cw_free(check);
  endfunction

  function automatic void free_words(input int tag);
    for (int member = 0; member < Dies; member++) begin
      if (requests[tag].word[member] >= 0) pls_cw_free(requests[tag].word[member]);
      requests[tag].word[member] = -1;
    end
  endfunction

  // REQUEST DRIVER
  // Every driver drops its valid or enable at the handshake edge or before an idle cycle, never
  // at the falling edge at which the next transfer may set it again. In a process that waits,
  // the nonblocking assignments are applied by Verilator in the order of their source lines
  // rather than the order in which they ran, so the later set would be lost there.
  task automatic send_request(input int tag);
    requests[tag].active = 1;
    s_rbreq_valid <= 1'b1;
    s_rbreq_tag <= tag[`PLS_TAG_W-1:0];
    s_rbreq_die <= requests[tag].die[`PLS_DIE_W-1:0];
    s_rbreq_mask <= requests[tag].mask;
    s_rbreq_fmt <= requests[tag].fmt;
    do @(posedge clk); while (!(s_rbreq_valid && s_rbreq_ready));
    s_rbreq_valid <= 1'b0;
    requests[tag].requested = cycle;
    if (requests[tag].allowed) accepted_order.push_back(tag);
    @(negedge clk);
  endtask

  // SEQUENCER MEMBER MODEL
  // A member that passes is added to the accumulator column by column with random gaps, as the
  // release checker would, before its done is sent.
  task automatic run_member(input int tag, input int die);
    bit [255:0] column;
    repeat ($urandom_range(mdone_delay_max)) @(negedge clk);
    if (requests[tag].member_status[die] == StOk) begin
      for (int col = 0; col < Cols; col++) begin
        if (!requests[tag].written[die][col]) continue;
        void'(pls_cw_get_col(requests[tag].word[die], col, column));
        acc_xor_en   <= 1'b1;
        acc_xor_col  <= col[`PLS_COL_W-1:0];
        acc_xor_data <= column[Z-1:0];
        @(negedge clk);
        if ($urandom_range(99) < 10) begin
          acc_xor_en <= 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk);
        end
      end
      acc_xor_en <= 1'b0;
      xor_columns(acc_expect, requests[tag].word[die], requests[tag].written[die]);
      acc_touched |= requests[tag].written[die];
    end
    s_mdone_valid  <= 1'b1;
    s_mdone_tag    <= tag[`PLS_TAG_W-1:0];
    s_mdone_status <= requests[tag].member_status[die][`PLS_STATUS_W-1:0];
    s_mdone_flips  <= requests[tag].member_flips[die][`PLS_FLIPS_W-1:0];
    do @(posedge clk); while (!(s_mdone_valid && s_mdone_ready));
    s_mdone_valid <= 1'b0;
    if (requests[tag].member_status[die] != StOk) mark_end(tag);
    @(negedge clk);
  endtask

  task automatic member_responder();
    forever begin
      @(posedge clk);
      if (rst_n && acc_start) begin
        if (accepted_order.size() == 0) begin
          fail("accumulator start with no request accepted");
        end else begin
          running_tag = accepted_order.pop_front();
          started_order.push_back(running_tag);
          next_member = expected_member(running_tag, -1);
          if (acc_start_even) even_count++;
          else odd_count++;
          if (acc_start_even != ($countones(
                  requests[running_tag].mask & ~(Dies'(1) << requests[running_tag].die)
              ) % 2 == 0))
            fail($sformatf("tag %0d started the accumulator with the wrong parity", running_tag));
          if (acc_start_fmt != requests[running_tag].fmt)
            fail($sformatf("tag %0d started the accumulator in format %0d", running_tag,
                           acc_start_fmt));
          fmt_starts[requests[running_tag].fmt][acc_start_even]++;
          void'(pls_cw_set_format(acc_expect, requests[running_tag].fmt ? PLS_FMT_2K : PLS_FMT_4K));
          if (acc_start_even) void'(pls_cw_rebuild_init(acc_expect));
          else void'(pls_cw_zero(acc_expect));
          acc_even = acc_start_even;
          acc_fmt = requests[running_tag].fmt;
          acc_touched = '0;
        end
      end
      if (rst_n && m_mstart_valid && m_mstart_ready) begin
        member_count++;
        if (m_mstart_tag != running_tag || m_mstart_die != next_member) begin
          fail($sformatf("member start tag %0d die %0d, expected tag %0d die %0d", m_mstart_tag,
                         m_mstart_die, running_tag, next_member));
        end else begin
          @(negedge clk);
          fork
            begin
              fork
                run_member(running_tag, next_member);
                @(negedge rst_n);
              join_any
              disable fork;
            end
          join
          next_member = expected_member(running_tag, next_member);
        end
      end
    end
  endtask

  // RELEASE MODEL
  // The final release reads the accumulator and compares it with the model's sum, then answers
  // with the model's check of that sum.
  task automatic final_responder();
    forever begin
      @(posedge clk);
      if (rst_n && m_frel_valid && m_frel_ready) begin
        final_count++;
        if (m_frel_tag != running_tag || next_member >= 0)
          fail($sformatf("final release of tag %0d before its members ended", m_frel_tag));
        if (m_frel_fmt != acc_fmt)
          fail($sformatf("final release of tag %0d in format %0d", m_frel_tag, m_frel_fmt));
        @(negedge clk);
        fork
          begin
            fork
              answer_final();
              @(negedge rst_n);
            join_any
            disable fork;
          end
        join
      end
    end
  endtask

  task automatic answer_final();
    bit [255:0] column;
    bit pass;
    // Data comes back two cycles after the request, so it is sampled one falling edge later.
    // A 2 KiB job reads its 73 columns, as the release checker does.
    int cols = cols_of(acc_fmt);
    for (int col = 0; col <= cols; col++) begin
      acc_rd_en  <= col < cols;
      acc_rd_col <= col[`PLS_COL_W-1:0];
      @(negedge clk);
      if (col >= 1) begin
        void'(pls_cw_get_col(acc_expect, col - 1, column));
        if (acc_rd_data !== column[Z-1:0])
          fail($sformatf("tag %0d accumulator column %0d differs", running_tag, col - 1));
        if (!acc_touched[col-1]) unwritten_reads[acc_even]++;
      end
    end
    acc_rd_en <= 1'b0;
    pass = pls_cw_syndrome_weight(acc_expect) == 0 && pls_cw_crc_pass(acc_expect) == 1;
    if (pass) final_pass_count++;
    if (pass) fmt_passes[acc_fmt]++;
    repeat ($urandom_range(20)) @(negedge clk);
    s_fdone_valid <= 1'b1;
    s_fdone_pass  <= pass;
    do @(posedge clk); while (!(s_fdone_valid && s_fdone_ready));
    s_fdone_valid <= 1'b0;
    mark_end(running_tag);
    @(negedge clk);
  endtask

  // The last answer of a rebuild was handshaken at this edge.
  function automatic void mark_end(input int tag);
    end_tag = tag;
    end_cycle = cycle;
    reports_ahead = 0;
  endfunction

  // DONE SCOREBOARD
  always @(posedge clk) begin
    int tag;
    if (rst_n && m_rbdone_valid && m_rbdone_ready) begin
      tag = m_rbdone_tag;
      done_count++;
      if (!requests[tag].active) begin
        fail($sformatf("rebuild done for tag %0d, which has no request open", tag));
      end else begin
        if (m_rbdone_status != requests[tag].expect_status)
          fail($sformatf("tag %0d status %0d, expected %0d", tag, m_rbdone_status,
                         requests[tag].expect_status));
        if (m_rbdone_flips != requests[tag].expect_flips)
          fail($sformatf("tag %0d flips %0d, expected %0d", tag, m_rbdone_flips,
                         requests[tag].expect_flips));
        if (!requests[tag].allowed) begin
          refused_count++;
          if (ready_percent == 100 && requests[tag].requested > held_until
              && cycle - requests[tag].requested > RefuseLatency)
            fail($sformatf("refusal of tag %0d took %0d cycles", tag,
                           cycle - requests[tag].requested));
        end else if (started_order.size() == 0 || started_order[0] != tag) begin
          fail($sformatf("done of tag %0d out of start order", tag));
        end else begin
          void'(started_order.pop_front());
        end
        // A finished report has the done queue ahead of refusals, so it leaves behind at most
        // the reports queued when its rebuild ended.
        if (end_tag >= 0 && cycle > end_cycle) begin
          if (tag == end_tag) begin
            if (reports_ahead > DoneDepth)
              fail($sformatf("tag %0d report left behind %0d others", tag, reports_ahead));
            if (reports_ahead == DoneDepth) full_queue_rounds++;
            bound_rounds++;
            end_tag = -1;
          end else begin
            reports_ahead++;
            if (requests[tag].requested > end_cycle)
              fail($sformatf("tag %0d, requested after tag %0d ended, was reported ahead of it",
                             tag, end_tag));
          end
        end
        if (m_rbdone_flips == FlipsMax) saturated_count++;
        status_count[m_rbdone_status]++;
        requests[tag].active = 0;
        free_words(tag);
      end
    end
  end

  always @(negedge clk) begin
    m_rbdone_ready <= $urandom_range(99) < ready_percent && !hold_rbdone;
    m_mstart_ready <= $urandom_range(99) < ready_percent && !hold_mstart;
    m_frel_ready   <= $urandom_range(99) < ready_percent && !hold_frel;
  end

  always @(posedge clk) begin
    if (rst_n && m_mstart_valid && !m_mstart_ready) mstart_waits++;
    if (rst_n && m_frel_valid && !m_frel_ready) frel_waits++;
    if (rst_n && s_fdone_valid && s_fdone_ready && !s_rbreq_ready) fdone_queue_full++;
  end

  function automatic int free_tag();
    int start = $urandom_range(Tags - 1);
    for (int step = 0; step < Tags; step++) begin
      if (!requests[(start+step)%Tags].active) return (start + step) % Tags;
    end
    return -1;
  endfunction

  function automatic bit all_done();
    for (int tag = 0; tag < Tags; tag++) if (requests[tag].active) return 0;
    return 1;
  endfunction

  task automatic wait_drained();
    int waited = 0;
    while (!all_done() && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (!all_done()) fail("requests still open at the end");
  endtask


  // One request, planned and sent; the caller is at a falling edge.
  task automatic request(input int die, input bit [Dies-1:0] mask, input int fail_die = -1,
                         input int fail_status = StOk, input int corrupt_die = -1,
                         input int flips_base = 0, input int adds = AddAll,
                         input bit fmt = pick_fmt());
    int tag;
    do begin
      tag = free_tag();
      if (tag < 0) @(negedge clk);
    end while (tag < 0);
    plan_request(tag, die, mask, fail_die, fail_status, corrupt_die, flips_base, adds, fmt);
    send_request(tag);
  endtask

  // TEST SEQUENCES
  task automatic run_directed();
    // Even and odd member counts
    request(3, 32'h0000_000C);
    wait_drained();
    request(0, 32'h0000_000F);
    wait_drained();
    request(31, 32'hFFFF_FFFF);
    wait_drained();
    request(5, 32'h0000_0120);
    wait_drained();

    // Refused: job die absent, only the job die, empty mask
    request(4, 32'h0000_000F);
    request(2, 32'h0000_0004);
    request(7, 32'h0000_0000);
    wait_drained();

    // A member failing with each status, early and late in the stripe
    request(1, 32'h0000_00FF, 3, StErased);
    wait_drained();
    request(1, 32'h0000_00FF, 7, StUncorrectable);
    wait_drained();
    request(6, 32'h0000_00FF, 0, StReadError);
    wait_drained();

    // Two and then three requests queued behind a running one, with a refusal among them
    request(0, 32'h0000_00F0 | 32'h1);
    request(9, 32'h0000_0300);
    request(12, 32'h0000_1000);
    wait_drained();
    request(16, 32'h000F_0000);
    request(20, 32'h00F0_0000);
    request(24, 32'h0F00_0000, 26, StUncorrectable);
    request(28, 32'hF000_0000);
    wait_drained();

    // Flips saturate
    request(0, 32'h0000_001F, -1, StOk, -1, 16'h5000);
    wait_drained();

    // A rebuilt codeword that fails its release check
    request(10, 32'h0000_0F00, -1, StOk, 9);
    wait_drained();

    run_held();

    if (refused_count < 4) fail("fewer refusals than planned");
    if (saturated_count == 0) fail("no flips sum saturated");
    if (final_pass_count == final_count) fail("no final check failed");
  endtask

  // The member start and the final release wait for their ready, and the finished rebuild waits
  // for room in the done queue, which four refusals fill while the report port is held.
  task automatic run_held();
    int waited;
    mstart_waits = 0;
    frel_waits = 0;
    fdone_queue_full = 0;
    hold_mstart = 1;
    hold_frel   = 1;
    hold_rbdone = 1;
    request(13, 32'h0000_6000);
    for (int refusal = 0; refusal < 4; refusal++) request(2, 32'h0000_0004);
    while (!m_mstart_valid) @(negedge clk);
    repeat (8) @(negedge clk);
    hold_mstart = 0;
    while (!m_frel_valid) @(negedge clk);
    repeat (8) @(negedge clk);
    hold_frel = 0;
    waited = 0;
    while (fdone_queue_full == 0 && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    held_until  = cycle;
    hold_rbdone = 0;
    wait_drained();
    if (mstart_waits == 0 || frel_waits == 0 || fdone_queue_full == 0)
      fail($sformatf("held handshakes: %0d member start waits, %0d final release waits, %0d final answers with the done queue full",
                     mstart_waits, frel_waits, fdone_queue_full));
  endtask

  // Refusals come back to back while rebuilds end, by a final release or a failing member, and
  // the slow report port keeps the done queue full of them. One process drives the request
  // port and sends each round's rebuild between two refusals.
  // Shared with the forked request driver, so kept at module scope: a simulator may give a
  // forked process its own copy of a task's automatic variables.
  bit flood;
  bit flood_ended;
  bit round_due;
  int round_die;
  bit [Dies-1:0] round_mask;
  int round_fail;

  task automatic run_done_bound();
    flood = 1;
    flood_ended = 0;
    round_due = 0;
    fork
      begin
        while (flood) begin
          if (round_due) begin
            round_due = 0;
            request(round_die, round_mask, round_fail, StUncorrectable);
          end else begin
            request(2, 32'h0000_0004);
          end
        end
        flood_ended = 1;
      end
    join_none
    repeat (50) @(negedge clk);
    for (int round = 0; round < request_count; round++) begin
      round_die = $urandom_range(Dies - 1);
      round_mask = ($urandom() & $urandom() & $urandom()) | Dies'(1) << round_die
          | Dies'(1) << ((round_die + 1) % Dies);
      round_fail = round % 3 == 2 ? (round_die + 1) % Dies : -1;
      round_due = 1;
      while (bound_rounds <= round) @(negedge clk);
    end
    flood = 0;
    while (!flood_ended) @(negedge clk);
    if (bound_rounds != request_count || full_queue_rounds == 0)
      fail($sformatf("%0d of %0d reports measured, %0d behind a full done queue", bound_rounds,
                     request_count, full_queue_rounds));
  endtask

  // Final reads of columns that no member wrote, with either start value. Each partial rebuild
  // follows one that wrote every column with other data, so a stale column would show. With
  // both formats, the rebuild that writes every column alternates with the partial ones in
  // format, so a 4 KiB job also reads columns that a 2 KiB job left behind.
  task automatic run_unwritten();
    bit [Dies-1:0] odd_masks[3] = '{32'h0000_0030, 32'h0000_0F00, 32'h000F_0000};
    bit [Dies-1:0] even_masks[3] = '{32'h0000_0007, 32'h0000_7000, 32'h0F80_0000};
    int dies[2][3] = '{'{4, 8, 16}, '{0, 12, 23}};
    bit mixed = fmt_percent > 0 && fmt_percent < 100;
    bit all_2k = fmt_percent >= 100;
    for (int round = 0; round < 3; round++) begin
      bit partial_fmt = all_2k || (mixed && round % 2 == 0);
      bit full_fmt = all_2k || (mixed && !partial_fmt);
      request(31, 32'hC000_0000, -1, StOk, -1, 0, AddAll, full_fmt);
      wait_drained();
      request(dies[1][round], even_masks[round], -1, StOk, -1, 0, AddPartial, partial_fmt);
      wait_drained();
      request(dies[0][round], odd_masks[round], -1, StOk, -1, 0, AddPartial, partial_fmt);
      wait_drained();
    end
    // Nothing written: the even start is the constant codeword and passes, the odd one fails.
    for (int fmt = 0; fmt < 2; fmt++) begin
      if ((fmt == 0 && all_2k) || (fmt == 1 && !mixed && !all_2k)) continue;
      request(3, 32'h0000_001C, -1, StOk, -1, 0, AddNone, 1'(fmt));
      wait_drained();
      request(3, 32'h0000_0018, -1, StOk, -1, 0, AddNone, 1'(fmt));
      wait_drained();
    end
    if (unwritten_reads[0] == 0 || unwritten_reads[1] == 0)
      fail($sformatf("unwritten columns read %0d times from zero, %0d from the constant codeword",
                     unwritten_reads[0], unwritten_reads[1]));
    if (final_pass_count == 0 || final_pass_count == final_count)
      fail("the final checks did not both pass and fail");
  endtask

  task automatic run_random();
    for (int index = 0; index < request_count; index++) begin
      int die = $urandom_range(Dies - 1);
      bit [Dies-1:0] mask = $urandom();
      int roll = $urandom_range(99);
      if (roll < 60) mask = mask & $urandom() & $urandom();  // fewer members, shorter runs
      if (roll < 50) mask[die] = 1'b1;
      request(die, mask, $urandom_range(99) < 20 ? $urandom_range(Dies - 1) : -1,
              $urandom_range(3, 1), $urandom_range(99) < 10 ? $urandom_range(Dies - 1) : -1,
              $urandom_range(99) < 5 ? 16'h4000 : 0);
      repeat ($urandom_range(400)) @(negedge clk);
    end
  endtask

  // Reset while members and the final release are in flight; every output is checked while reset
  // is held, and a request waits at the port in the first cycle after reset.
  task automatic run_reset();
    for (int round = 0; round < 4; round++) begin
      fork
        begin
          fork
            begin
              forever begin
                int die = $urandom_range(Dies - 1);
                request(die, $urandom() | Dies'(1) << die | Dies'(1) << ((die + 1) % Dies));
              end
            end
            begin
              repeat (200 + $urandom_range(1500)) @(negedge clk);
            end
          join_any
          disable fork;
        end
      join
      if (running_tag >= 0 && started_order.size() > 0) resets_in_flight++;
      rst_n <= 1'b0;
      s_rbreq_valid <= 1'b0;
      s_mdone_valid <= 1'b0;
      s_fdone_valid <= 1'b0;
      acc_xor_en <= 1'b0;
      acc_rd_en <= 1'b0;
      for (int hold = 0; hold < reset_cycles; hold++) begin
        @(posedge clk);
        if (s_rbreq_ready || m_mstart_valid || s_mdone_ready || m_rbdone_valid || m_frel_valid
            || s_fdone_ready || acc_start)
          fail("an output is active in reset");
      end
      clear_state();
      @(negedge clk);
      rst_n <= 1'b1;
      request(5, 32'h0000_0060);
      wait_drained();
    end
    if (resets_in_flight == 0) fail("no reset hit a running rebuild");
  endtask

  // Reset in the cycle after a member's column was added, then every column of the accumulator
  // read from the first cycle after reset.
  task automatic run_reset_xor();
    for (int round = 0; round < 4; round++) begin
      fork
        begin
          fork
            begin
              forever begin
                int die = $urandom_range(Dies - 1);
                request(die, $urandom() | Dies'(1) << die | Dies'(1) << ((die + 1) % Dies));
              end
            end
            begin
              @(negedge clk);
              while (!acc_xor_en) @(negedge clk);
            end
          join_any
          disable fork;
        end
      join
      rst_n <= 1'b0;
      s_rbreq_valid <= 1'b0;
      s_mdone_valid <= 1'b0;
      s_fdone_valid <= 1'b0;
      acc_xor_en <= 1'b0;
      acc_rd_en <= 1'b0;
      repeat (reset_cycles) @(posedge clk);
      // The member model ends at the fall of rst_n and may have raised its enable once more
      acc_xor_en <= 1'b0;
      clear_state();
      @(negedge clk);
      rst_n <= 1'b1;
      read_empty();
    end
  endtask

  // A reset empties the accumulator, so a read in the first cycle after reset, before any start,
  // returns zero in every column. Each round first leaves the start value of one format and
  // member-count parity behind.
  task automatic run_reset_read();
    for (int round = 0; round < 5; round++) begin
      case (round)
        1: request(3, 32'h0000_001C, -1, StOk, -1, 0, AddAll, 1'b0);
        2: request(3, 32'h0000_001C, -1, StOk, -1, 0, AddAll, 1'b1);
        3: request(9, 32'h0000_0300, -1, StOk, -1, 0, AddAll, 1'b0);
        4: request(9, 32'h0000_0300, -1, StOk, -1, 0, AddAll, 1'b1);
        default: ;
      endcase
      wait_drained();
      rst_n <= 1'b0;
      repeat (4) @(negedge clk);
      clear_state();
      rst_n <= 1'b1;
      read_empty();
    end
    if (fmt_starts[0][1] == 0 || fmt_starts[1][1] == 0)
      fail("no even start of each format before a reset");
  endtask

  task automatic read_empty();
    for (int col = 0; col <= Cols; col++) begin
      acc_rd_en  <= col < Cols;
      acc_rd_col <= col[`PLS_COL_W-1:0];
      @(negedge clk);
      if (col >= 1 && acc_rd_data !== '0)
        fail($sformatf("accumulator column %0d is not zero after reset", col - 1));
    end
    acc_rd_en <= 1'b0;
  endtask

  function automatic void clear_state();
    for (int tag = 0; tag < Tags; tag++) begin
      if (requests[tag].active) free_words(tag);
      requests[tag].active = 0;
    end
    accepted_order.delete();
    started_order.delete();
    running_tag = -1;
    next_member = -1;
  endfunction

  initial begin
    int seed;
    seed = int'($urandom_range(32767));
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("requests=%d", request_count)) request_count = 30;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("mdone_delay=%d", mdone_delay_max)) mdone_delay_max = 40;
    if (!$value$plusargs("fmt2k=%d", fmt_percent)) fmt_percent = 0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 4;
    void'(pls_model_init(Z, seed));
    acc_expect = pls_cw_alloc();
    for (int tag = 0; tag < Tags; tag++) begin
      requests[tag].active = 0;
      for (int member = 0; member < Dies; member++) requests[tag].word[member] = -1;
    end
    s_rbreq_valid = 1'b0;
    s_rbreq_tag = '0;
    s_rbreq_die = '0;
    s_rbreq_mask = '0;
    s_rbreq_fmt = 1'b0;
    s_mdone_valid = 1'b0;
    s_mdone_tag = '0;
    s_mdone_status = '0;
    s_mdone_flips = '0;
    s_fdone_valid = 1'b0;
    s_fdone_pass = 1'b0;
    acc_xor_en = 1'b0;
    acc_xor_col = '0;
    acc_xor_data = '0;
    acc_rd_en = 1'b0;
    acc_rd_col = '0;
    m_rbdone_ready = 1'b1;
    m_mstart_ready = 1'b1;
    m_frel_ready = 1'b1;
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;

    fork
      begin
        fork
          member_responder();
          final_responder();
        join_none
        case (test_name)
          "random": run_random();
          "reset": run_reset();
          "reset_read": run_reset_read();
          "reset_xor": run_reset_xor();
          "unwritten": run_unwritten();
          "done_bound": run_done_bound();
          default: run_directed();
        endcase
        wait_drained();
      end
      begin
        repeat (TimeoutCycles) @(posedge clk);
        fail("time-out");
      end
    join_any
    disable fork;

    // Both start values of 2 KiB jobs, and a 2 KiB rebuilt codeword that passed the model's
    // check, which it does only from the right start codeword for an even member count.
    if (fmt_percent > 0 && test_name != "reset" && test_name != "reset_read" && (fmt_starts[1][0] == 0 || fmt_starts[1][1] == 0
        || fmt_passes[1] == 0))
      fail($sformatf("2 KiB jobs: %0d odd and %0d even starts, %0d final checks passed",
                     fmt_starts[1][0], fmt_starts[1][1], fmt_passes[1]));
    if (fmt_percent > 0 && fmt_percent < 100 && fmt_starts[0][0] + fmt_starts[0][1] == 0)
      fail("no 4 KiB job ran");
    if (errors == 0) begin
      $display("PASS rebuild %s Z %0d formats: 4 KiB %0d odd %0d even %0d passed, 2 KiB %0d odd %0d even %0d passed",
               test_name, Z, fmt_starts[0][0], fmt_starts[0][1], fmt_passes[0], fmt_starts[1][0],
               fmt_starts[1][1], fmt_passes[1]);
      $display(
          "PASS rebuild %s Z %0d: %0d done (%0d OK, %0d ERASED, %0d UNCORRECTABLE, %0d READ_ERROR), %0d refused, %0d members, %0d final releases (%0d pass), %0d even and %0d odd starts, %0d saturated, %0d resets in a rebuild, %0d and %0d unwritten columns read after odd and even starts, %0d reports after a full done queue",
          test_name, Z, done_count, status_count[0], status_count[1], status_count[2],
          status_count[3], refused_count, member_count, final_count, final_pass_count,
          even_count, odd_count, saturated_count, resets_in_flight, unwritten_reads[0],
          unwritten_reads[1], full_queue_rounds);
    end else begin
      $display("FAIL rebuild %s Z %0d: %0d errors", test_name, Z, errors);
    end
    $finish;
  end

endmodule

module tb_rebuild_small;
  tb_rebuild #(.Z(64)) tb ();
endmodule
