// Unit testbench of the codeword buffer: random writes and reads on every port, latency and bins.
// Soft-plane sets are loaded sense by sense and the expected bins come from the C model.

`include "pls_defs.vh"

module tb_cw_buffer #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4,
    parameter integer BF_ENGINES = 2
);

  localparam integer LATENCY = 2;
  // A request driven at one edge is seen by the DUT in the next cycle, so its data is sampled
  // LATENCY + 1 edges later.
  localparam integer DEPTH = LATENCY + 1;
  localparam integer COLS = 146;
  localparam integer COLS_2K = 73;  // a 2 KiB codeword's columns, the first 73 of the map
  localparam integer BANK_COLS = 73;
  localparam integer SLOTS = 8;
  localparam integer SETS = 2;
  localparam integer SENSES = 7;
  localparam integer DRAIN = 3;  // last plane beat to a core read of the set, the checker's rule

  // Only the column banks are taken from the table; the addresses are ranked here.
  `include "pls_code_table.vh"
  `include "pls_model_dpi.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic wr_en = 1'b0;
  logic [2:0] wr_slot = '0;
  logic [7:0] wr_col = '0;
  logic [Z-1:0] wr_data = '0;
  logic plane_wr_en = 1'b0;
  logic plane_wr_set = 1'b0;
  logic [2:0] plane_wr_sense = '0;
  logic [7:0] plane_wr_col = '0;
  logic [Z-1:0] plane_wr_data = '0;
  logic [NUM_CORES-1:0] core_rd_en = '0;
  logic [3*NUM_CORES-1:0] core_rd_slot = '0;
  logic [NUM_CORES-1:0] core_rd_soft = '0;
  logic [NUM_CORES-1:0] core_rd_set = '0;
  logic [7*NUM_CORES-1:0] core_rd_addr_a = '0;
  logic [7*NUM_CORES-1:0] core_rd_addr_b = '0;
  logic [3*Z*NUM_CORES-1:0] core_rd_bins_a;
  logic [3*Z*NUM_CORES-1:0] core_rd_bins_b;
  logic [BF_ENGINES-1:0] bf_rd_en = '0;
  logic [3*BF_ENGINES-1:0] bf_rd_slot = '0;
  logic [7*BF_ENGINES-1:0] bf_rd_addr = '0;
  logic [Z*BF_ENGINES-1:0] bf_rd_bits_a;
  logic [Z*BF_ENGINES-1:0] bf_rd_bits_b;
  logic chk_rd_en = 1'b0;
  logic [2:0] chk_rd_slot = '0;
  logic [7:0] chk_rd_col = '0;
  logic [Z-1:0] chk_rd_data;
  logic out_rd_en = 1'b0;
  logic [2:0] out_rd_slot = '0;
  logic [7:0] out_rd_col = '0;
  logic [Z-1:0] out_rd_data;

  pls_cw_buffer #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_en),
      .wr_slot(wr_slot),
      .wr_col(wr_col),
      .wr_data(wr_data),
      .plane_wr_en(plane_wr_en),
      .plane_wr_set(plane_wr_set),
      .plane_wr_sense(plane_wr_sense),
      .plane_wr_col(plane_wr_col),
      .plane_wr_data(plane_wr_data),
      .core_rd_en(core_rd_en),
      .core_rd_slot(core_rd_slot),
      .core_rd_soft(core_rd_soft),
      .core_rd_set(core_rd_set),
      .core_rd_addr_a(core_rd_addr_a),
      .core_rd_addr_b(core_rd_addr_b),
      .core_rd_bins_a(core_rd_bins_a),
      .core_rd_bins_b(core_rd_bins_b),
      .bf_rd_en(bf_rd_en),
      .bf_rd_slot(bf_rd_slot),
      .bf_rd_addr(bf_rd_addr),
      .bf_rd_bits_a(bf_rd_bits_a),
      .bf_rd_bits_b(bf_rd_bits_b),
      .chk_rd_en(chk_rd_en),
      .chk_rd_slot(chk_rd_slot),
      .chk_rd_col(chk_rd_col),
      .chk_rd_data(chk_rd_data),
      .out_rd_en(out_rd_en),
      .out_rd_slot(out_rd_slot),
      .out_rd_col(out_rd_col),
      .out_rd_data(out_rd_data)
  );

  int errors = 0;
  int checks = 0;
  int reads_checked = 0;
  int bf_reads_checked = 0;
  int bf_beside_cores = 0;  // BF reads checked in a cycle with a core read of another slot

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("FAIL-DETAIL %0t %s", $time, what);
    end
  endtask

  // COLUMN MAP
  int bank_of[COLS];
  int col_of[2][BANK_COLS];

  task automatic build_map();
    int count[2] = '{0, 0};
    for (int col = 0; col < COLS; col++) begin
      bank_of[col] = pls_col_bank(8'(col));
      col_of[bank_of[col]][count[bank_of[col]]] = col;
      count[bank_of[col]]++;
    end
    check(count[0] == BANK_COLS && count[1] == BANK_COLS, "73 columns in each bank");
  endtask

  // REFERENCE MEMORY
  logic [Z-1:0] memory[SLOTS][COLS];
  bit written[SLOTS][COLS];

  // Expected read data by port, in flight for LATENCY cycles
  typedef struct {
    bit valid;
    bit known;
    logic [Z-1:0] data;
    bit from_planes;
    bit fmt_2k;  // a soft read of a set holding a 2 KiB load
    logic [3*Z-1:0] bin_word;
  } expect_t;

  expect_t core_a_pipe[DEPTH][NUM_CORES];
  expect_t core_b_pipe[DEPTH][NUM_CORES];
  expect_t bf_a_pipe[DEPTH][BF_ENGINES];
  expect_t bf_b_pipe[DEPTH][BF_ENGINES];
  bit bf_with_core_pipe[DEPTH];
  expect_t chk_pipe[DEPTH];
  expect_t out_pipe[DEPTH];

  function automatic expect_t expect_of(int slot, int col);
    expect_t e;
    e.valid = 1;
    e.known = written[slot][col];
    e.data = memory[slot][col];
    e.from_planes = 0;
    for (int j = 0; j < Z; j++) e.bin_word[3*j+:3] = e.data[j] ? 3'd7 : 3'd0;
    return e;
  endfunction

  // SOFT PLANE MODEL
  int bins_handle[SETS];
  int sense_handle;
  bit loaded[SETS];
  bit loading[SETS];
  bit set_fmt[SETS];  // 1 while the set holds a 2 KiB load
  int fmt_percent = 0;  // share of soft loads of 2 KiB codewords
  int loads_2k = 0;
  int soft_2k_reads_checked = 0;
  int loads_done = 0;
  int loads_cut = 0;
  int soft_reads_checked = 0;
  int reads_during_load = 0;
  int epoch = 0;  // counts resets, so that a load cut by reset is abandoned

  function automatic expect_t expect_soft(int set, int col);
    expect_t e;
    bit [767:0] bin_bits;
    void'(pls_bins_get_col(bins_handle[set], col, bin_bits));
    e.valid = 1;
    // Columns past a 2 KiB load hold older bins, which no decode reads.
    e.known = !set_fmt[set] || col < COLS_2K;
    e.fmt_2k = set_fmt[set];
    e.data = '0;
    e.from_planes = 1;
    e.bin_word = bin_bits[3*Z-1:0];
    return e;
  endfunction

  function automatic void flush();
    for (int stage = 0; stage < DEPTH; stage++) begin
      chk_pipe[stage].valid = 0;
      out_pipe[stage].valid = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        core_a_pipe[stage][core].valid = 0;
        core_b_pipe[stage][core].valid = 0;
      end
      for (int engine = 0; engine < BF_ENGINES; engine++) begin
        bf_a_pipe[stage][engine].valid = 0;
        bf_b_pipe[stage][engine].valid = 0;
      end
      bf_with_core_pipe[stage] = 0;
    end
  endfunction

  function automatic bit bins_match(logic [3*Z-1:0] bin_word, logic [3*Z-1:0] expected);
    return bin_word === expected;
  endfunction

  // Knobs
  int write_rate = 60;
  int core_rate = 50;
  int check_rate = 50;
  int out_rate = 50;
  int bf_rate = 50;
  int soft_rate = 0;
  int plane_gap = 20;  // percent of cycles without a plane beat inside a packet
  bit running = 0;

  always @(posedge clk) begin
    if (rst_n && running) begin
      bit busy[SLOTS][2];
      bit set_busy[SETS];
      int order[5];
      expect_t new_bf_a[BF_ENGINES];
      expect_t new_bf_b[BF_ENGINES];
      logic [BF_ENGINES-1:0] bf_en;
      logic [3*BF_ENGINES-1:0] bf_slot;
      logic [7*BF_ENGINES-1:0] bf_addr;
      bit core_read;
      bit bf_read;
      expect_t new_core_a[NUM_CORES];
      expect_t new_core_b[NUM_CORES];
      expect_t new_chk;
      expect_t new_out;
      logic [NUM_CORES-1:0] core_en;
      logic [3*NUM_CORES-1:0] core_slot;
      logic [NUM_CORES-1:0] core_soft;
      logic [NUM_CORES-1:0] core_set;
      logic [7*NUM_CORES-1:0] core_addr_a;
      logic [7*NUM_CORES-1:0] core_addr_b;
      bit do_write;
      int write_slot;
      int write_col;
      logic [Z-1:0] write_data;

      // Results due this cycle
      if (chk_pipe[DEPTH-1].valid && chk_pipe[DEPTH-1].known) begin
        check(chk_rd_data == chk_pipe[DEPTH-1].data, "check engine read data");
        reads_checked++;
      end
      if (out_pipe[DEPTH-1].valid && out_pipe[DEPTH-1].known) begin
        check(out_rd_data == out_pipe[DEPTH-1].data, "output engine read data");
        reads_checked++;
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (core_a_pipe[DEPTH-1][core].valid && core_a_pipe[DEPTH-1][core].known) begin
          check(bins_match(core_rd_bins_a[core*3*Z+:3*Z], core_a_pipe[DEPTH-1][core].bin_word),
                $sformatf(
                "core %0d bank A bins, soft %0d", core, core_a_pipe[DEPTH-1][core].from_planes));
          reads_checked++;
          if (core_a_pipe[DEPTH-1][core].from_planes) soft_reads_checked++;
          if (core_a_pipe[DEPTH-1][core].from_planes && core_a_pipe[DEPTH-1][core].fmt_2k)
            soft_2k_reads_checked++;
        end
        if (core_b_pipe[DEPTH-1][core].valid && core_b_pipe[DEPTH-1][core].known) begin
          check(bins_match(core_rd_bins_b[core*3*Z+:3*Z], core_b_pipe[DEPTH-1][core].bin_word),
                $sformatf(
                "core %0d bank B bins, soft %0d", core, core_b_pipe[DEPTH-1][core].from_planes));
          reads_checked++;
        end
      end
      for (int engine = 0; engine < BF_ENGINES; engine++) begin
        if (bf_a_pipe[DEPTH-1][engine].valid && bf_a_pipe[DEPTH-1][engine].known) begin
          check(bf_rd_bits_a[engine*Z+:Z] == bf_a_pipe[DEPTH-1][engine].data,
                $sformatf("BF engine %0d bank A bits", engine));
          reads_checked++;
          bf_reads_checked++;
          if (bf_with_core_pipe[DEPTH-1]) bf_beside_cores++;
        end
        if (bf_b_pipe[DEPTH-1][engine].valid && bf_b_pipe[DEPTH-1][engine].known) begin
          check(bf_rd_bits_b[engine*Z+:Z] == bf_b_pipe[DEPTH-1][engine].data,
                $sformatf("BF engine %0d bank B bits", engine));
          reads_checked++;
          bf_reads_checked++;
        end
      end

      // New requests, one agent per slot bank
      foreach (busy[s, b]) busy[s][b] = 0;
      foreach (set_busy[s]) set_busy[s] = 0;
      for (int i = 0; i < 5; i++) order[i] = i;
      order.shuffle();
      new_chk.valid = 0;
      new_out.valid = 0;
      do_write = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        new_core_a[core].valid = 0;
        new_core_b[core].valid = 0;
      end
      for (int engine = 0; engine < BF_ENGINES; engine++) begin
        new_bf_a[engine].valid = 0;
        new_bf_b[engine].valid = 0;
      end
      bf_en = '0;
      bf_slot = bf_rd_slot;
      bf_addr = bf_rd_addr;
      core_read = 0;
      bf_read = 0;
      // Core requests are gathered here and driven once. Verilator keeps one pending bit per
      // nonblocking assignment to a bit of core_rd_en, so in a loop only the last core's
      // request reached the buffer.
      core_en = '0;
      core_slot = core_rd_slot;
      core_soft = core_rd_soft;
      core_set = core_rd_set;
      core_addr_a = core_rd_addr_a;
      core_addr_b = core_rd_addr_b;
      chk_rd_en <= 1'b0;
      out_rd_en <= 1'b0;
      wr_en <= 1'b0;
      foreach (order[i]) begin
        case (order[i])
          0: begin
            automatic int slot = $urandom_range(0, SLOTS - 1);
            automatic int col = $urandom_range(0, COLS - 1);
            if ($urandom_range(0, 99) < write_rate && !busy[slot][bank_of[col]]) begin
              busy[slot][bank_of[col]] = 1;
              do_write = 1;
              write_slot = slot;
              write_col = col;
              for (int w = 0; w < Z; w += 32) write_data[w+:32] = $urandom;
              wr_en   <= 1'b1;
              wr_slot <= 3'(slot);
              wr_col  <= 8'(col);
              wr_data <= write_data;
            end
          end
          1: begin
            for (int core = 0; core < NUM_CORES; core++) begin
              automatic int slot = $urandom_range(0, SLOTS - 1);
              automatic int set = $urandom_range(0, SETS - 1);
              automatic int addr_a = $urandom_range(0, BANK_COLS - 1);
              automatic int addr_b = $urandom_range(0, BANK_COLS - 1);
              automatic bit want_soft = $urandom_range(0, 99) < soft_rate;
              if ($urandom_range(0, 99) >= core_rate) begin
                // no read from this core
              end else if (want_soft && loaded[set] && !loading[set] && !set_busy[set]) begin
                // A soft read uses one plane set and no slot bank.
                set_busy[set] = 1;
                if (loading[1-set]) reads_during_load++;
                core_en[core] = 1'b1;
                core_slot[core*3+:3] = 3'(slot);
                core_addr_a[core*7+:7] = 7'(addr_a);
                core_addr_b[core*7+:7] = 7'(addr_b);
                core_soft[core] = 1'b1;
                core_set[core] = 1'(set);
                new_core_a[core] = expect_soft(set, col_of[0][addr_a]);
                new_core_b[core] = expect_soft(set, col_of[1][addr_b]);
              end else if (!want_soft && !busy[slot][0] && !busy[slot][1]) begin
                busy[slot][0] = 1;
                busy[slot][1] = 1;
                core_en[core] = 1'b1;
                core_slot[core*3+:3] = 3'(slot);
                core_addr_a[core*7+:7] = 7'(addr_a);
                core_addr_b[core*7+:7] = 7'(addr_b);
                core_soft[core] = 1'b0;
                core_set[core] = 1'($urandom);
                new_core_a[core] = expect_of(slot, col_of[0][addr_a]);
                new_core_b[core] = expect_of(slot, col_of[1][addr_b]);
                core_read = 1;
              end
            end
          end
          3: begin
            // A BF engine reads one address of both banks of a slot, hard bits only.
            for (int engine = 0; engine < BF_ENGINES; engine++) begin
              automatic int slot = $urandom_range(0, SLOTS - 1);
              automatic int addr = $urandom_range(0, BANK_COLS - 1);
              if ($urandom_range(0, 99) < bf_rate && !busy[slot][0] && !busy[slot][1]) begin
                busy[slot][0] = 1;
                busy[slot][1] = 1;
                bf_en[engine] = 1'b1;
                bf_slot[engine*3+:3] = 3'(slot);
                bf_addr[engine*7+:7] = 7'(addr);
                new_bf_a[engine] = expect_of(slot, col_of[0][addr]);
                new_bf_b[engine] = expect_of(slot, col_of[1][addr]);
                bf_read = 1;
              end
            end
          end
          2: begin
            automatic int slot = $urandom_range(0, SLOTS - 1);
            automatic int col = $urandom_range(0, COLS - 1);
            if ($urandom_range(0, 99) < check_rate && !busy[slot][bank_of[col]]) begin
              busy[slot][bank_of[col]] = 1;
              chk_rd_en   <= 1'b1;
              chk_rd_slot <= 3'(slot);
              chk_rd_col  <= 8'(col);
              new_chk = expect_of(slot, col);
            end
          end
          default: begin
            automatic int slot = $urandom_range(0, SLOTS - 1);
            automatic int col = $urandom_range(0, COLS - 1);
            if ($urandom_range(0, 99) < out_rate && !busy[slot][bank_of[col]]) begin
              busy[slot][bank_of[col]] = 1;
              out_rd_en   <= 1'b1;
              out_rd_slot <= 3'(slot);
              out_rd_col  <= 8'(col);
              new_out = expect_of(slot, col);
            end
          end
        endcase
      end

      core_rd_en <= core_en;
      core_rd_slot <= core_slot;
      core_rd_soft <= core_soft;
      core_rd_set <= core_set;
      core_rd_addr_a <= core_addr_a;
      core_rd_addr_b <= core_addr_b;
      bf_rd_en <= bf_en;
      bf_rd_slot <= bf_slot;
      bf_rd_addr <= bf_addr;

      // Requests made now are seen by the DUT in the next cycle
      for (int stage = DEPTH - 1; stage > 0; stage--) begin
        chk_pipe[stage] = chk_pipe[stage-1];
        out_pipe[stage] = out_pipe[stage-1];
        for (int core = 0; core < NUM_CORES; core++) begin
          core_a_pipe[stage][core] = core_a_pipe[stage-1][core];
          core_b_pipe[stage][core] = core_b_pipe[stage-1][core];
        end
        for (int engine = 0; engine < BF_ENGINES; engine++) begin
          bf_a_pipe[stage][engine] = bf_a_pipe[stage-1][engine];
          bf_b_pipe[stage][engine] = bf_b_pipe[stage-1][engine];
        end
        bf_with_core_pipe[stage] = bf_with_core_pipe[stage-1];
      end
      for (int engine = 0; engine < BF_ENGINES; engine++) begin
        bf_a_pipe[0][engine] = new_bf_a[engine];
        bf_b_pipe[0][engine] = new_bf_b[engine];
      end
      bf_with_core_pipe[0] = bf_read && core_read;
      chk_pipe[0] = new_chk;
      out_pipe[0] = new_out;
      for (int core = 0; core < NUM_CORES; core++) begin
        core_a_pipe[0][core] = new_core_a[core];
        core_b_pipe[0][core] = new_core_b[core];
      end
      if (do_write) begin
        memory[write_slot][write_col]  = write_data;
        written[write_slot][write_col] = 1;
      end
    end
  end

  // PLANE LOADER
  // One voltage per bit against the seven sense levels gives a thermometer code, and
  // independent random senses give bubbled codes. Both must count alike.
  localparam int SenseLevel[SENSES] = '{0, -1, 1, -2, 2, -3, 3};

  logic [Z-1:0] sense_bits[SENSES][COLS];

  function automatic void make_senses(input int mode);
    for (int col = 0; col < COLS; col++) begin
      for (int j = 0; j < Z; j++) begin
        int voltage = $urandom_range(0, 7) - 4;
        for (int sense = 0; sense < SENSES; sense++) begin
          case (mode)
            0: sense_bits[sense][col][j] = voltage < SenseLevel[sense];
            1: sense_bits[sense][col][j] = $urandom_range(0, 1);
            default: sense_bits[sense][col][j] = mode == 2;
          endcase
        end
      end
    end
  endfunction

  function automatic void model_senses(input int set);
    for (int sense = 0; sense < SENSES; sense++) begin
      for (int col = 0; col < COLS; col++) begin
        bit [255:0] column = '0;
        column[Z-1:0] = sense_bits[sense][col];
        void'(pls_cw_set_col(sense_handle, col, column));
      end
      void'(pls_bins_set_sense(bins_handle[set], sense, sense_handle));
    end
  endfunction

  // Drives one packet of 146 beats, or 73 of a 2 KiB load, or stops early when a reset cuts it.
  task automatic drive_plane_packet(input int set, input int sense, input int start_epoch);
    for (int col = 0; col < (set_fmt[set] ? COLS_2K : COLS) && epoch == start_epoch; col++) begin
      while ($urandom_range(
          0, 99
      ) < plane_gap && epoch == start_epoch) begin
        plane_wr_en <= 1'b0;
        @(posedge clk);
      end
      if (epoch != start_epoch) break;
      plane_wr_en <= 1'b1;
      plane_wr_set <= 1'(set);
      plane_wr_sense <= 3'(sense);
      plane_wr_col <= 8'(col);
      plane_wr_data <= sense_bits[sense][col];
      @(posedge clk);
    end
  endtask

  // The enable is dropped here, before an idle cycle, and not at the end of a packet, so that a
  // packet that follows at once sets it with the only assignment of that time step. In a
  // process that waits, Verilator applies nonblocking assignments in the order of their source
  // lines, and the first beat of the next packet would be lost.
  task automatic plane_idle(input int cycles);
    if (cycles > 0) begin
      plane_wr_en <= 1'b0;
      repeat (cycles) @(posedge clk);
    end
  endtask

  task automatic load_set(input int set, input int mode);
    int start_epoch = epoch;
    loading[set] = 1;
    loaded[set]  = 0;
    set_fmt[set] = fmt_percent > 0 && $urandom_range(0, 99) < fmt_percent;
    // Reads of the set already issued must reach the RAM before the first plane write.
    repeat (2) @(posedge clk);
    make_senses(mode);
    for (int sense = 0; sense < SENSES && epoch == start_epoch; sense++) begin
      drive_plane_packet(set, sense, start_epoch);
      plane_idle($urandom_range(0, 4));
    end
    plane_idle(1);
    if (epoch == start_epoch) begin
      model_senses(set);
      plane_idle(DRAIN - 1);
    end
    if (epoch == start_epoch) begin
      loading[set] = 0;
      loaded[set]  = 1;
      loads_done++;
      if (set_fmt[set]) loads_2k++;
    end else begin
      loads_cut++;
    end
  endtask

  task automatic loader(input int loads);
    for (int load = 0; load < loads; load++) begin
      while (!running) @(posedge clk);
      load_set(load % SETS, load % 4);
      repeat ($urandom_range(0, 200)) @(posedge clk);
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Fill every slot in column order, as the ingest does, before reading.
  task automatic fill_all();
    write_rate = 100;
    core_rate  = 0;
    bf_rate    = 0;
    check_rate = 0;
    out_rate   = 0;
    idle(SLOTS * COLS * 6);
  endtask

  string test_name;
  int reset_cycles;  // cycles of rst_n low in the reset test

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($value$plusargs("fmt2k=%d", fmt_percent));
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    void'(pls_model_init(Z, 1));
    bins_handle[0] = pls_bins_alloc();
    bins_handle[1] = pls_bins_alloc();
    sense_handle   = pls_cw_alloc();
    foreach (loaded[set]) begin
      loaded[set]  = 0;
      loading[set] = 0;
      set_fmt[set] = 0;
    end
    build_map();
    foreach (written[s, c]) written[s][c] = 0;
    flush();
    idle(3);
    rst_n <= 1'b1;
    @(posedge clk);
    running = 1;
    fill_all();
    write_rate = 40;
    core_rate  = 60;
    bf_rate    = 50;
    check_rate = 60;
    out_rate   = 60;
    soft_rate  = test_name == "soft" || test_name == "reset" ? 50 : 0;
    if (test_name == "random") begin
      idle(20000);
    end else if (test_name == "soft") begin
      // Back-to-back sets: gaps inside packets, then none.
      loader(8);
      plane_gap = 0;
      loader(8);
      idle(200);
    end else if (test_name == "reset") begin
      fork
        loader(1000);
      join_none
      repeat (10) begin
        idle($urandom_range(200, 2000));
        running = 0;
        epoch++;
        foreach (loaded[set]) begin
          loaded[set]  = 0;
          loading[set] = 0;
        end
        rst_n <= 1'b0;
        plane_wr_en <= 1'b0;
        wr_en <= 1'b0;
        core_rd_en <= '0;
        bf_rd_en <= '0;
        chk_rd_en <= 1'b0;
        out_rd_en <= 1'b0;
        idle(reset_cycles);
        flush();
        foreach (written[s, c]) written[s][c] = 0;
        rst_n   <= 1'b1;
        running <= 1;
        @(posedge clk);
      end
      idle(8000);
      disable fork;
      plane_wr_en <= 1'b0;
    end
    running = 0;
    idle(DEPTH + 2);
    if (soft_rate > 0 && (soft_reads_checked < 1000 || reads_during_load < 100)) begin
      errors++;
      $display("FAIL-DETAIL %0d soft reads checked, %0d while the other set loaded",
               soft_reads_checked, reads_during_load);
    end
    if (fmt_percent > 0 && (loads_2k == 0 || soft_2k_reads_checked < 100)) begin
      errors++;
      $display("FAIL-DETAIL %0d 2 KiB loads, %0d soft reads of them checked", loads_2k,
               soft_2k_reads_checked);
    end
    if (bf_reads_checked < 1000 || bf_beside_cores < 100) begin
      errors++;
      $display("FAIL-DETAIL %0d BF reads checked, %0d beside a core read", bf_reads_checked,
               bf_beside_cores);
    end
    if (errors == 0 && checks > 0 && reads_checked > 1000)
      $display(
          "PASS tb_cw_buffer %s Z=%0d cores=%0d BF engines=%0d: %0d reads checked (%0d BF, %0d of them beside a core read, %0d soft, %0d of 2 KiB loads, %0d while the other set loaded), %0d loads (%0d of 2 KiB), %0d cut by reset, %0d checks",
          test_name,
          Z,
          NUM_CORES,
          BF_ENGINES,
          reads_checked,
          bf_reads_checked,
          bf_beside_cores,
          soft_reads_checked,
          soft_2k_reads_checked,
          reads_during_load,
          loads_done,
          loads_2k,
          loads_cut,
          checks
      );
    else
      $display(
          "FAIL tb_cw_buffer %s: %0d of %0d checks failed, %0d reads checked",
          test_name,
          errors,
          checks,
          reads_checked
      );
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_cw_buffer time-out");
    $finish;
  end

endmodule
