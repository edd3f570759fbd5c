// Unit testbench of the statistics unit behind the register file, against a reference model.

`include "pls_defs.vh"

module tb_stats;

  localparam [1:0] OKAY = 2'b00;
  localparam [11:0] A_CONTROL = 12'h800;
  localparam [11:0] A_SEQUENCE = 12'h804;
  localparam [11:0] A_COUNT = 12'h808;
  localparam [11:0] A_MIN = 12'h80C;
  localparam [11:0] A_MAX = 12'h810;
  localparam [11:0] A_SUM = 12'h814;
  localparam [11:0] A_MEAN = 12'h818;
  localparam [11:0] A_RAW_BER = 12'h81C;
  localparam [11:0] A_HIST = 12'h840;
  localparam [31:0] CONTROL_RESET = 32'h0000_0A02;
  localparam [31:0] CONTROL_FIELDS = 32'h0000_1F0F;
  // The snapshot of an interval is read by an AR handshake from the sixth cycle after the
  // counted codeword on, and the cycle before still reads the old snapshot.
  localparam integer SNAPSHOT_DELAY = 6;
  // The unit behind the register file is built for Z = 256, and a second unit for Z = 64 sees
  // the same codewords, writes and read words.
  localparam longint unsigned Z_MAIN = 256;
  localparam longint unsigned Z_SMALL = 64;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic awvalid = 1'b0, awready;
  logic [12:0] awaddr = '0;
  logic wvalid = 1'b0, wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid, bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0, arready;
  logic [12:0] araddr = '0;
  logic rvalid, rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic st_valid = 1'b0;
  logic [15:0] st_weight = '0;
  logic st_fmt = 1'b0;  // 0 for 4 KiB, 1 for 2 KiB

  /* verilator lint_off UNUSEDSIGNAL */
  logic irq, cfg_enable, cfg_soft_en, cfg_rebuild_en, cfg_crc_insert;
  logic [5:0] cfg_max_iter;
  logic [3:0] cfg_stall_iters;
  logic [1:0] cfg_offset;
  logic [15:0] cfg_syn_ceiling, cfg_erased_threshold;
  logic [4:0] cfg_retry_limit;
  logic [7:0] cfg_soft_delta;
  logic [31:0] cfg_read_timeout, cfg_stripe_mask;
  logic [159:0] cfg_llr_tables;
  logic [119:0] rt_rd_offsets;
  logic [1:0] rt_rd_rclass;
  logic [159:0] sticky_table, sticky_qlc_table;
  logic [3:0] cfg_class_mode;
  logic retire_valid;
  logic [5:0] retire_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  logic stats_ctl_wr_en;
  logic [3:0] stats_ctl_wr_bin_shift;
  logic [4:0] stats_ctl_wr_interval_shift;
  logic [31:0] stats_ctl_value;
  logic stats_rd_en;
  logic [8:0] stats_rd_word;
  logic [31:0] stats_rd_data;

  pls_stats #(
      .Z(256)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .s_st_valid(st_valid),
      .s_st_weight(st_weight),
      .s_st_fmt(st_fmt),
      .ctl_wr_en(stats_ctl_wr_en),
      .ctl_wr_bin_shift(stats_ctl_wr_bin_shift),
      .ctl_wr_interval_shift(stats_ctl_wr_interval_shift),
      .ctl_value(stats_ctl_value),
      .rd_en(stats_rd_en),
      .rd_word(stats_rd_word),
      .rd_data(stats_rd_data)
  );

  logic [31:0] small_ctl_value;
  logic [31:0] small_rd_data;

  pls_stats #(
      .Z(64)
  ) u_stats_small (
      .clk(clk),
      .rst_n(rst_n),
      .s_st_valid(st_valid),
      .s_st_weight(st_weight),
      .s_st_fmt(st_fmt),
      .ctl_wr_en(stats_ctl_wr_en),
      .ctl_wr_bin_shift(stats_ctl_wr_bin_shift),
      .ctl_wr_interval_shift(stats_ctl_wr_interval_shift),
      .ctl_value(small_ctl_value),
      .rd_en(stats_rd_en),
      .rd_word(stats_rd_word),
      .rd_data(small_rd_data)
  );

  pls_regs #(
      .Z(256),
      .NUM_CORES(4)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr(awaddr),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_bresp(bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr(araddr),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .irq(irq),
      .cfg_enable(cfg_enable),
      .cfg_soft_en(cfg_soft_en),
      .cfg_rebuild_en(cfg_rebuild_en),
      .cfg_crc_insert(cfg_crc_insert),
      .cfg_max_iter(cfg_max_iter),
      .cfg_stall_iters(cfg_stall_iters),
      .cfg_offset(cfg_offset),
      .cfg_syn_ceiling(cfg_syn_ceiling),
      .cfg_erased_threshold(cfg_erased_threshold),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_soft_delta(cfg_soft_delta),
      .cfg_read_timeout(cfg_read_timeout),
      .cfg_stripe_mask(cfg_stripe_mask),
      .cfg_llr_tables(cfg_llr_tables),
      .cfg_class_mode(cfg_class_mode),
      .rt_rd_en(1'b0),
      .rt_rd_class(2'd0),
      .rt_rd_entry(5'd0),
      .rt_rd_offsets(rt_rd_offsets),
      .rt_rd_rclass(rt_rd_rclass),
      .sticky_table(sticky_table),
      .sticky_qlc_table(sticky_qlc_table),
      .sticky_wr_mode(1'b0),
      .sticky_wr_en(1'b0),
      .sticky_wr_die(5'd0),
      .sticky_wr_entry(5'd0),
      .retire_valid(retire_valid),
      .retire_tag(retire_tag),
      .err_dup_tag(1'b0),
      .err_dup_tag_value(6'd0),
      .err_stray(1'b0),
      .err_write_framing(1'b0),
      .err_no_read_id(1'b0),
      .active_jobs(7'd0),
      .class_active(4'd0),
      .bf_decode_inc(1'b0),
      .bf_fallback_inc(2'd0),
      .stats_ctl_wr_en(stats_ctl_wr_en),
      .stats_ctl_wr_bin_shift(stats_ctl_wr_bin_shift),
      .stats_ctl_wr_interval_shift(stats_ctl_wr_interval_shift),
      .stats_ctl_value(stats_ctl_value),
      .stats_rd_en(stats_rd_en),
      .stats_rd_word(stats_rd_word),
      .stats_rd_data(stats_rd_data)
  );

  // RESULT COUNTING
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $display("FAIL-DETAIL %0t %s", $time, what);
    end
  endtask

  // REFERENCE MODEL
  // Written from the statistics section of the interface note: intervals of 2^INTERVAL_SHIFT
  // codewords, bin min(weight >> BIN_SHIFT, 15), sum stopping at 0xFFFFFFFF, and the raw BER
  // from a sum of its own to which a 2 KiB codeword adds its weight twice.
  typedef struct {
    longint unsigned count;
    longint unsigned sum;
    longint unsigned ber_sum;
    int unsigned min;
    int unsigned max;
    longint unsigned hist[16];
  } figures_t;

  typedef struct {
    longint visible;  // first AR handshake cycle that reads it
    int unsigned seq_number;
    figures_t figures;
  } snapshot_t;

  figures_t running;
  snapshot_t snapshots[$];
  bit [31:0] model_control;
  int unsigned model_sequence;
  int unsigned snapshots_taken;

  function automatic figures_t empty_figures();
    figures_t f;
    f.count = 0;
    f.sum = 0;
    f.ber_sum = 0;
    f.min = 32'hffff_ffff;
    f.max = 0;
    foreach (f.hist[b]) f.hist[b] = 0;
    return f;
  endfunction

  function automatic void model_reset();
    figures_t zero;
    zero = empty_figures();
    zero.min = 0;
    running = empty_figures();
    model_control = CONTROL_RESET;
    model_sequence = 0;
    snapshots.delete();
    snapshots.push_back('{visible: 0, seq_number: 0, figures: zero});
  endfunction

  int codewords_2k = 0;
  int intervals_mixed = 0;
  bit running_has_2k = 0;
  bit running_has_4k = 0;

  function automatic void model_codeword(longint now, int unsigned weight, bit fmt);
    int unsigned bin_shift = model_control[3:0];
    int unsigned interval_shift = model_control[12:8];
    int unsigned bin = weight >> bin_shift;
    if (bin > 15) bin = 15;
    running.count++;
    running.sum += weight;
    if (running.sum > 64'hffff_ffff) running.sum = 64'hffff_ffff;
    running.ber_sum += fmt ? 2 * weight : weight;
    if (running.ber_sum > 64'hffff_ffff) running.ber_sum = 64'hffff_ffff;
    if (fmt) codewords_2k++;
    if (fmt) running_has_2k = 1;
    else running_has_4k = 1;
    if (weight < running.min) running.min = weight;
    if (weight > running.max) running.max = weight;
    running.hist[bin]++;
    if (running.count == (64'd1 << interval_shift)) begin
      model_sequence++;
      snapshots_taken++;
      snapshots.push_back('{visible: now + SNAPSHOT_DELAY, seq_number: model_sequence,
                            figures: running});
      if (running_has_2k && running_has_4k) intervals_mixed++;
      running = empty_figures();
      running_has_2k = 0;
      running_has_4k = 0;
      while (snapshots.size() > 2 && snapshots[1].visible <= now) void'(snapshots.pop_front());
    end
  endfunction

  // STATS_MEAN and STATS_RAW_BER of a snapshot, by exact integer division. The sum is below
  // 2^32 and the divisor below 2^47, so 64 bits hold every operand.
  function automatic bit [31:0] reference_mean(longint unsigned sum, longint unsigned count);
    longint unsigned quotient;
    if (count == 0) return 32'd0;
    quotient = (sum << 8) / count;
    return (quotient > 64'hffff_ffff) ? 32'hffff_ffff : 32'(quotient);
  endfunction

  function automatic bit [31:0] reference_raw_ber(longint unsigned sum, longint unsigned count,
                                                  longint unsigned z);
    longint unsigned quotient;
    if (count == 0) return 32'd0;
    quotient = (sum << 32) / (count * 146 * z);
    return (quotient > 64'hffff_ffff) ? 32'hffff_ffff : 32'(quotient);
  endfunction

  int figure_reads = 0;
  int figure_reads_saturated_sum = 0;
  int figure_reads_held = 0;

  function automatic bit [31:0] model_read(longint ar_cycle, bit [11:0] addr, longint unsigned z);
    snapshot_t s;
    int index = 0;
    for (int i = 0; i < snapshots.size(); i++) begin
      if (snapshots[i].visible <= ar_cycle) index = i;
    end
    s = snapshots[index];
    if (addr == A_CONTROL) return model_control;
    if (addr == A_SEQUENCE) return s.seq_number;
    if (addr == A_COUNT) return 32'(s.figures.count);
    if (addr == A_MIN) return s.figures.min;
    if (addr == A_MAX) return s.figures.max;
    if (addr == A_SUM) return 32'(s.figures.sum);
    if (addr == A_MEAN || addr == A_RAW_BER) begin
      bit [31:0] value;
      value = (addr == A_MEAN) ? reference_mean(s.figures.sum, s.figures.count) :
          reference_raw_ber(s.figures.ber_sum, s.figures.count, z);
      figure_reads++;
      if (s.figures.sum == 64'hffff_ffff) figure_reads_saturated_sum++;
      if (value == 32'hffff_ffff) figure_reads_held++;
      return value;
    end
    if (addr >= A_HIST && addr < A_HIST + 64) return 32'(s.figures.hist[(addr-A_HIST)>>2]);
    return 32'd0;
  endfunction

  // PORT MONITOR
  // Takes every event from the pins in cycle order. A write takes effect in the cycle after
  // the later of its handshakes, ahead of a codeword counted in that cycle.
  longint cycle = 0;
  bit aw_seen = 0;
  bit w_seen = 0;
  bit [11:0] aw_seen_addr;
  bit [31:0] w_seen_data;
  bit [3:0] w_seen_strb;
  bit ctl_pending = 0;
  bit [31:0] ctl_pending_data;
  bit [3:0] ctl_pending_strb;
  bit [31:0] expected_reads[$];
  bit small_check_due = 0;
  bit [31:0] small_expected;
  bit [11:0] small_address;
  int small_checks = 0;
  longint update_cycles[$];
  longint st_cycles[$];
  int reads_in_update = 0;
  int writes_meet_codeword = 0;
  int saturated_sums = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      aw_seen <= 0;
      w_seen <= 0;
      ctl_pending <= 0;
      expected_reads.delete();
      model_reset();
    end else begin
      bit aw_now;
      bit w_now;
      bit [11:0] aw_addr_now;
      bit [31:0] w_data_now;
      bit [3:0] w_strb_now;
      aw_now = aw_seen;
      w_now = w_seen;
      aw_addr_now = aw_seen_addr;
      w_data_now = w_seen_data;
      w_strb_now = w_seen_strb;

      if (ctl_pending) begin
        bit [31:0] mask;
        mask = {{8{ctl_pending_strb[3]}}, {8{ctl_pending_strb[2]}}, {8{ctl_pending_strb[1]}},
                {8{ctl_pending_strb[0]}}} & CONTROL_FIELDS;
        model_control = (model_control & ~mask) | (ctl_pending_data & mask);
        running = empty_figures();
        running_has_2k = 0;
        running_has_4k = 0;
        if (st_valid) writes_meet_codeword++;
      end
      ctl_pending <= 0;

      if (st_valid) begin
        int unsigned taken_before;
        taken_before = snapshots_taken;
        model_codeword(cycle, st_weight, st_fmt);
        if (snapshots_taken != taken_before) begin
          update_cycles.push_back(cycle + SNAPSHOT_DELAY - 1);
          if (snapshots[$].figures.sum == 64'hffff_ffff) saturated_sums++;
        end
      end
      while (update_cycles.size() > 0 && update_cycles[0] < cycle) void'(update_cycles.pop_front());

      // The Z = 64 unit's value is checked at its port in the cycle that RDATA is loaded.
      if (small_check_due) begin
        small_checks++;
        check(small_rd_data == small_expected, $sformatf(
              "cycle %0d Z = 64 unit reads %08h at %03h, want %08h", cycle, small_rd_data,
              small_address, small_expected));
      end
      small_check_due <= 0;

      if (arvalid && arready) begin
        expected_reads.push_back(model_read(cycle, araddr, Z_MAIN));
        if (araddr != A_CONTROL && araddr[11]) begin
          small_check_due <= 1;
          small_expected <= model_read(cycle, araddr, Z_SMALL);
          small_address <= araddr;
        end
        if (update_cycles.size() > 0 && update_cycles[0] == cycle && araddr != A_CONTROL)
          reads_in_update++;
      end
      if (rvalid && rready) begin
        check(expected_reads.size() > 0, "read data without a read");
        if (expected_reads.size() > 0) begin
          bit [31:0] want;
          want = expected_reads.pop_front();
          check(rdata == want && rresp == OKAY, $sformatf(
                "cycle %0d read data %08h resp %0d want %08h", cycle, rdata, rresp, want));
        end
      end

      if (awvalid && awready) begin
        aw_now = 1;
        aw_addr_now = awaddr;
      end
      if (wvalid && wready) begin
        w_now = 1;
        w_data_now = wdata;
        w_strb_now = wstrb;
      end
      if (aw_now && w_now) begin
        if (aw_addr_now[11:2] == A_CONTROL[11:2]) begin
          ctl_pending <= 1;
          ctl_pending_data <= w_data_now;
          ctl_pending_strb <= w_strb_now;
        end
        aw_now = 0;
        w_now  = 0;
      end
      aw_seen <= aw_now;
      w_seen <= w_now;
      aw_seen_addr <= aw_addr_now;
      w_seen_data <= w_data_now;
      w_seen_strb <= w_strb_now;
      if (bvalid && bready) check(bresp == OKAY, "write response");
    end
  end

  // AXI4-LITE MASTER
  int max_delay = 3;

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic axi_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    fork
      begin
        idle($urandom_range(0, max_delay));
        awvalid <= 1'b1;
        awaddr  <= addr;
        do @(posedge clk); while (!(awvalid && awready));
        awvalid <= 1'b0;
      end
      begin
        idle($urandom_range(0, max_delay));
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!(wvalid && wready));
        wvalid <= 1'b0;
      end
    join
    bready <= ($urandom_range(0, 1) == 1);
    forever begin
      @(posedge clk);
      if (bvalid && bready) break;
      if (bvalid && $urandom_range(0, 2) == 0) bready <= 1'b1;
    end
    bready <= 1'b0;
  endtask

  // Reads are checked by the monitor; the task only runs the handshakes.
  task automatic axi_read(bit [11:0] addr, int delay);
    idle(delay);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!(arvalid && arready));
    arvalid <= 1'b0;
    rready  <= ($urandom_range(0, 3) != 0);
    forever begin
      @(posedge clk);
      if (rvalid && rready) break;
      if (rvalid && $urandom_range(0, 2) == 0) rready <= 1'b1;
    end
    rready <= 1'b0;
  endtask

  function automatic bit [11:0] random_stats_address();
    case ($urandom_range(0, 9))
      0: return A_CONTROL;
      1: return ($urandom_range(0, 1) == 0) ? A_SEQUENCE : A_MEAN;
      2: return A_COUNT;
      3: return A_MIN;
      4: return A_MAX;
      5: return A_SUM;
      6: return 12'(12'h800 + 4 * $urandom_range(0, 511));
      7: return A_RAW_BER;
      default: return 12'(A_HIST + 4 * $urandom_range(0, 15));
    endcase
  endfunction

  task automatic read_all();
    axi_read(A_CONTROL, 0);
    for (bit [11:0] addr = A_SEQUENCE; addr <= A_RAW_BER; addr += 4) axi_read(addr, 0);
    for (int b = 0; b < 16; b++) axi_read(12'(A_HIST + 4 * b), 0);
  endtask

  // CODEWORD SOURCE
  // mode 0 random weights, 1 small weights, 2 the largest weight, 3 weights spread over bins
  int weight_mode = 0;
  int gap_percent = 0;
  int fmt_2k_pct = 0;  // share of 2 KiB codewords from the source
  bit source_on = 0;

  function automatic int unsigned next_weight();
    case (weight_mode)
      1: return $urandom_range(0, 80);
      2: return 16'hffff;
      3: return $urandom_range(0, 1) ? $urandom_range(0, 63) : (1 << $urandom_range(0, 15)) +
          $urandom_range(0, 3);
      default: return 16'($urandom);
    endcase
  endfunction

  // Directed codewords and writes are driven at the falling edge by the tests below, and the
  // source takes the signals back at the next rising edge.
  always @(posedge clk) begin
    if (source_on && rst_n && $urandom_range(0, 99) >= gap_percent) begin
      st_valid  <= 1'b1;
      st_weight <= 16'(next_weight());
      st_fmt    <= ($urandom_range(0, 99) < fmt_2k_pct);
    end else begin
      st_valid  <= 1'b0;
      st_weight <= 16'($urandom);
      st_fmt    <= 1'($urandom);
    end
  end

  task automatic codewords(int cycles_on, int mode, int gaps);
    weight_mode = mode;
    gap_percent = gaps;
    source_on = 1;
    idle(cycles_on);
    source_on = 0;
    idle(2);
  endtask

  task automatic set_control(int bin_shift, int interval_shift);
    axi_write(A_CONTROL, {19'd0, 5'(interval_shift), 4'd0, 4'(bin_shift)}, 4'hf);
  endtask

  // Reads of random statistics addresses for a number of cycles.
  task automatic reader(int cycles);
    longint stop = cycle + cycles;
    while (cycle < stop) axi_read(random_stats_address(), $urandom_range(0, max_delay));
  endtask

  // TESTS
  task automatic test_intervals();
    int shifts[] = '{0, 1, 2, 3, 5, 7, 10};
    foreach (shifts[i]) begin
      set_control($urandom_range(0, 6), shifts[i]);
      fork
        codewords(1500, (i % 2 == 0) ? 0 : 3, (i % 3 == 0) ? 0 : 40);
        reader(1500);
      join
      read_all();
    end
  endtask

  task automatic test_bins();
    int bin_shifts[] = '{0, 15, 1, 4, 8};
    foreach (bin_shifts[i]) begin
      set_control(bin_shifts[i], 6);
      fork
        codewords(700, 3, 0);
        reader(700);
      join
      read_all();
      set_control(bin_shifts[i], 6);
      codewords(640, 0, 0);
      read_all();
    end
  endtask

  // Reads placed in the cycle of a snapshot update, with one-codeword intervals in a burst.
  task automatic test_update_read();
    set_control(2, 0);
    fork
      codewords(600, 0, 0);
      reader(600);
    join
    set_control(3, 2);
    fork
      codewords(600, 1, 30);
      repeat (60) begin
        axi_read(random_stats_address(), $urandom_range(0, 6));
      end
    join
    read_all();
    check(reads_in_update > 20, $sformatf("reads in an update cycle: %0d", reads_in_update));
  endtask

  // STATS_CONTROL writes, some with partial strobes, while codewords arrive every cycle.
  task automatic test_control_race();
    fork
      codewords(6000, 0, 0);
      repeat (60) begin
        idle($urandom_range(10, 60));
        axi_write(A_CONTROL, $urandom, ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hf);
        axi_read(random_stats_address(), 0);
        if ($urandom_range(0, 1)) axi_read(A_CONTROL, 0);
      end
    join
    read_all();
    check(writes_meet_codeword > 20, $sformatf("writes meeting a codeword: %0d",
                                               writes_meet_codeword));
  endtask

  // 2^17 codewords of the largest weight take the sum past 0xFFFFFFFF after 65,537 of them.
  task automatic test_saturation();
    set_control(15, 17);
    codewords(140000, 2, 0);
    read_all();
    set_control(15, 17);
    codewords(150000, 0, 0);
    read_all();
    check(saturated_sums >= 1, $sformatf("saturated snapshots: %0d", saturated_sums));
  endtask

  // Reset in mid-interval with codewords still arriving, then a read in the first cycle after
  // reset.
  task automatic test_reset();
    for (int n = 0; n < 6; n++) begin
      set_control($urandom_range(0, 4), 3 + n);
      weight_mode = n % 4;
      gap_percent = 10 * (n % 3);
      source_on = 1;
      reader(100 + 37 * n);
      idle($urandom_range(0, 5));
      rst_n <= 1'b0;
      idle($urandom_range(1, 4));
      arvalid <= 1'b1;
      araddr <= (n % 2 == 0) ? A_CONTROL : 12'(A_SEQUENCE + 4 * (n % 5));
      rst_n <= 1'b1;
      @(negedge clk);
      check(arready, "read taken in the first cycle after reset");
      @(posedge clk);
      arvalid <= 1'b0;
      rready  <= 1'b1;
      do @(posedge clk); while (!rvalid);
      rready <= 1'b0;
      reader(200);
      source_on = 0;
      idle(2);
      read_all();
    end
  endtask

  // A read whose data the test checks itself, besides the monitor.
  task automatic axi_read_value(bit [11:0] addr, output bit [31:0] value);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!(arvalid && arready));
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!(rvalid && rready));
    value  = rdata;
    rready <= 1'b0;
  endtask

  // Running count and sum put straight into both units and the reference, in a quiet cycle
  // after a STATS_CONTROL write, so that long intervals and large sums close within the test.
  task automatic preload(longint unsigned count, longint unsigned sum);
    preload_both(count, sum, sum);
  endtask

  task automatic preload_both(longint unsigned count, longint unsigned sum,
                              longint unsigned ber_sum);
    idle(SNAPSHOT_DELAY + 2);
    // The deposit breaks the rule that the sum changes only with a codeword.
    $assertoff(0, u_stats.u_checker.a_sum_held, u_stats_small.u_checker.a_sum_held);
    $assertoff(0, u_stats.u_checker.a_ber_sum_held, u_stats_small.u_checker.a_ber_sum_held);
    @(negedge clk);
    u_stats.count_low_reg = 16'(count);
    u_stats.count_high_reg = 16'(count >> 16);
    u_stats.count_low_full_reg = (16'(count) == 16'hffff);
    u_stats.count_at_last_reg = (count == (64'd1 << model_control[12:8]) - 1);
    u_stats.sum_reg = 32'(sum);
    u_stats.ber_sum_reg = 32'(ber_sum);
    u_stats_small.count_low_reg = 16'(count);
    u_stats_small.count_high_reg = 16'(count >> 16);
    u_stats_small.count_low_full_reg = (16'(count) == 16'hffff);
    u_stats_small.count_at_last_reg = (count == (64'd1 << model_control[12:8]) - 1);
    u_stats_small.sum_reg = 32'(sum);
    u_stats_small.ber_sum_reg = 32'(ber_sum);
    running.count = count;
    running.sum = sum;
    running.ber_sum = ber_sum;
    idle(2);
    $asserton(0, u_stats.u_checker.a_sum_held, u_stats_small.u_checker.a_sum_held);
    $asserton(0, u_stats.u_checker.a_ber_sum_held, u_stats_small.u_checker.a_ber_sum_held);
  endtask

  // A sum that the interval could have reached with `count` codewords, often near the top.
  function automatic longint unsigned reachable_sum(longint unsigned count);
    longint unsigned top;
    top = count * 64'hffff;
    if (top > 64'hffff_ffff) top = 64'hffff_ffff;
    case ($urandom_range(0, 4))
      0: return top;
      1: return top - ((top > 64'hfffff) ? $urandom_range(0, 'hfffff) : 0);
      2: return $urandom_range(0, 'hffff);
      default: return {$urandom, $urandom} % (top + 1);
    endcase
  endfunction

  // STATS_MEAN and STATS_RAW_BER at both Z over the interval lengths around the mean's eight
  // fraction bits and the longest one, natural intervals first, then preloaded random sums.
  task automatic test_figures();
    int natural_shifts[] = '{0, 7, 8, 9};
    int preload_shifts[] = '{0, 7, 8, 9, 16, 17, 31};
    foreach (natural_shifts[i]) begin
      set_control($urandom_range(0, 15), natural_shifts[i]);
      fork
        codewords((natural_shifts[i] == 0) ? 300 : 1100, (i % 2 == 0) ? 0 : 2, 10 * i);
        reader((natural_shifts[i] == 0) ? 300 : 1100);
      join
      read_all();
    end
    foreach (preload_shifts[i]) begin
      for (int round = 0; round < 12; round++) begin
        longint unsigned length;
        longint unsigned count;
        length = 64'd1 << preload_shifts[i];
        set_control($urandom_range(0, 15), preload_shifts[i]);
        count = length - ((length > 4) ? $urandom_range(1, 4) : length);
        // Round 0 starts at the top, so that every simulator's draws reach a saturated sum.
        if (count > 0 && round == 0) preload(count, (count * 64'hffff > 64'hffff_ffff) ? 64'hffff_ffff : count * 64'hffff);
        else if (count > 0) preload(count, reachable_sum(count));
        codewords($urandom_range(1, 6), (round % 3 == 0) ? 2 : 0, 0);
        read_all();
      end
    end
    check(figure_reads_saturated_sum > 0, $sformatf("figure reads of a saturated sum: %0d",
                                                    figure_reads_saturated_sum));
    check(figure_reads_held > 0, $sformatf("figure reads held at 0xFFFFFFFF: %0d",
                                           figure_reads_held));
    check(small_checks > 0, "Z = 64 unit checked");
  endtask

  // Three codewords into an interval of four, then the fourth in cycle W + offset of a
  // STATS_CONTROL write that takes effect in cycle W. A codeword in W or later belongs to the
  // interval that the write starts, so only an earlier one closes the old interval.
  task automatic test_control_close();
    int offsets[] = '{-3, -2, -1, 0, 1, 2};
    int new_shifts[] = '{2, 0};
    foreach (new_shifts[n]) begin
      foreach (offsets[i]) begin
        bit [31:0] sequence_before;
        bit [31:0] value;
        int unsigned weights[4];
        longint handshake;
        longint fourth;
        bit response_seen;
        int unsigned old_sum;
        set_control(1, 2);
        old_sum = 0;
        foreach (weights[w]) begin
          weights[w] = $urandom_range(0, 2000);
          if (w < 3) old_sum += weights[w];
        end
        for (int w = 0; w < 3; w++) begin
          @(negedge clk);
          st_valid  = 1'b1;
          st_weight = 16'(weights[w]);
          idle($urandom_range(1, 3));
        end
        idle(SNAPSHOT_DELAY + 2);
        axi_read_value(A_SEQUENCE, sequence_before);

        @(negedge clk);
        handshake = cycle + 4;
        fourth = handshake + 1 + offsets[i];
        response_seen = 0;
        while (cycle <= handshake + 1 || cycle <= fourth || !response_seen) begin
          if (bvalid && bready) response_seen = 1;
          if (cycle == handshake) begin
            check(awready && wready, "directed write taken at once");
            awvalid = 1'b1;
            awaddr  = A_CONTROL;
            wvalid  = 1'b1;
            wdata   = {19'd0, 5'(new_shifts[n]), 8'd1};
            wstrb   = 4'hf;
            bready  = 1'b1;
          end else if (cycle == handshake + 1) begin
            awvalid = 1'b0;
            wvalid  = 1'b0;
          end
          if (cycle == fourth) begin
            st_valid  = 1'b1;
            st_weight = 16'(weights[3]);
          end
          @(negedge clk);
        end
        bready = 1'b0;
        idle(SNAPSHOT_DELAY + 2);

        axi_read_value(A_SEQUENCE, value);
        if (offsets[i] < 0) begin
          check(value == sequence_before + 1, $sformatf(
                "offset %0d: the fourth codeword did not close the old interval", offsets[i]));
          axi_read_value(A_COUNT, value);
          check(value == 4, $sformatf("offset %0d: STATS_COUNT %0d, want 4", offsets[i], value));
          axi_read_value(A_SUM, value);
          check(value == old_sum + weights[3], $sformatf("offset %0d: STATS_SUM %0d", offsets[i],
                                                         value));
        end else if (new_shifts[n] == 0) begin
          check(value == sequence_before + 1, $sformatf(
                "offset %0d: one-codeword interval did not close", offsets[i]));
          axi_read_value(A_COUNT, value);
          check(value == 1, $sformatf("offset %0d: STATS_COUNT %0d, want 1", offsets[i], value));
          axi_read_value(A_SUM, value);
          check(value == weights[3], $sformatf("offset %0d: STATS_SUM %0d", offsets[i], value));
        end else begin
          check(value == sequence_before, $sformatf(
                "offset %0d: a snapshot was taken of the emptied interval", offsets[i]));
        end
        read_all();
      end
    end
  endtask

  // One-codeword intervals with a codeword in every cycle, so that STATS_SEQUENCE carries from
  // its low half to its high half after 65,536 snapshots. STATS_SEQUENCE is read back to back
  // around the carry.
  task automatic test_sequence_carry();
    bit [31:0] value;
    set_control($urandom_range(0, 15), 0);
    fork
      codewords(65536 + 400, $urandom_range(0, 3), 0);
      begin
        reader(65536 - 300);
        while (model_sequence < 65536 + 100) axi_read(A_SEQUENCE, 0);
      end
    join
    read_all();
    axi_read_value(A_SEQUENCE, value);
    check(value == model_sequence && value > 32'h0001_0000, $sformatf(
          "STATS_SEQUENCE %08h after %0d snapshots", value, model_sequence));
  endtask

  // CODEWORD FORMATS
  // Intervals of both sizes mixed: the histogram, minimum, maximum, sum and mean take every
  // weight once, and the raw BER sum takes a 2 KiB weight twice. An interval of 2 KiB
  // codewords alone gives floor(sum x 2^32 / (count x 73 x Z)), the mean of corrected bits per
  // bit read, which is checked here from the registers read back.
  task automatic check_one_size_rule(input bit fmt);
    bit [31:0] count;
    bit [31:0] sum;
    bit [31:0] ber;
    longint unsigned want;
    axi_read_value(A_COUNT, count);
    axi_read_value(A_SUM, sum);
    axi_read_value(A_RAW_BER, ber);
    want = ({32'd0, sum} << 32) / (longint'(count) * (fmt ? 73 : 146) * Z_MAIN);
    if (want > 64'hffff_ffff) want = 64'hffff_ffff;
    check(count != 0 && ber == 32'(want), $sformatf(
          "%s interval of %0d codewords, sum %0d: STATS_RAW_BER %0d, want %0d",
          fmt ? "2 KiB" : "4 KiB", count, sum, ber, want));
  endtask

  task automatic test_formats();
    int shifts[] = '{0, 1, 3, 6, 9};
    // Mixed intervals under reads and control writes
    foreach (shifts[i]) begin
      set_control($urandom_range(0, 6), shifts[i]);
      fmt_2k_pct = (i % 2 == 0) ? 50 : 20;
      fork
        codewords(1500, (i % 2 == 0) ? 0 : 3, (i % 3 == 0) ? 0 : 30);
        reader(1500);
      join
      read_all();
    end
    // One size per interval, against the rule stated for it
    for (int fmt = 0; fmt < 2; fmt++) begin
      for (int round = 0; round < 3; round++) begin
        set_control(2, 4 + round);
        fmt_2k_pct = 100 * fmt;
        codewords(200, round, 0);
        read_all();
        check_one_size_rule(fmt[0]);
      end
    end
    // The raw BER sum saturates at 0xFFFFFFFF before the sum does.
    for (int round = 0; round < 4; round++) begin
      longint unsigned count;
      longint unsigned sum;
      set_control(15, 17);
      count = (64'd1 << 17) - 2;
      sum = 64'h8000_0000 - 64'(round) * 64'h1_0000;
      preload_both(count, sum, (2 * sum > 64'hffff_ffff) ? 64'hffff_ffff : 2 * sum);
      fmt_2k_pct = 100 - 30 * round;
      codewords($urandom_range(1, 4), 2, 0);
      read_all();
    end
    fmt_2k_pct = 0;
    check(codewords_2k > 1000 && intervals_mixed > 20, $sformatf(
          "%0d 2 KiB codewords, %0d mixed intervals", codewords_2k, intervals_mixed));
  endtask

  // MAIN
  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    model_reset();
    idle(3);
    rst_n <= 1'b1;
    @(posedge clk);
    read_all();
    if (test_name == "intervals" || test_name == "all") test_intervals();
    if (test_name == "bins" || test_name == "all") test_bins();
    if (test_name == "update_read" || test_name == "all") test_update_read();
    if (test_name == "control_race" || test_name == "all") test_control_race();
    if (test_name == "saturation" || test_name == "all") test_saturation();
    if (test_name == "reset" || test_name == "all") test_reset();
    if (test_name == "figures" || test_name == "all") test_figures();
    if (test_name == "control_close" || test_name == "all") test_control_close();
    if (test_name == "sequence_carry" || test_name == "all") test_sequence_carry();
    if (test_name == "formats" || test_name == "all") test_formats();
    idle(10);
    check(expected_reads.size() == 0, "every read answered");
    $display("METRIC stats_snapshots %0d", snapshots_taken);
    if (errors == 0 && checks > 0) $display("PASS tb_stats %s: %0d checks", test_name, checks);
    else $display("FAIL tb_stats %s: %0d of %0d checks failed", test_name, errors, checks);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_stats time-out");
    $finish;
  end

endmodule
