// Unit testbench of the codeword buffer: random writes and reads on every port, latency and bins.

`include "pls_defs.vh"

module tb_cw_buffer #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4
);

  localparam integer LATENCY = 2;
  // A request driven at one edge is seen by the DUT in the next cycle, so its data is sampled
  // LATENCY + 1 edges later.
  localparam integer DEPTH = LATENCY + 1;
  localparam integer COLS = 146;
  localparam integer BANK_COLS = 73;
  localparam integer SLOTS = 8;

  // Only the column banks are taken from the table; the addresses are ranked here.
`include "pls_code_table.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic wr_en = 1'b0;
  logic [2:0] wr_slot = '0;
  logic [7:0] wr_col = '0;
  logic [Z-1:0] wr_data = '0;
  logic [NUM_CORES-1:0] core_rd_en = '0;
  logic [3*NUM_CORES-1:0] core_rd_slot = '0;
  logic [NUM_CORES-1:0] core_rd_soft = '0;
  logic [NUM_CORES-1:0] core_rd_set = '0;
  logic [7*NUM_CORES-1:0] core_rd_addr_a = '0;
  logic [7*NUM_CORES-1:0] core_rd_addr_b = '0;
  logic [3*Z*NUM_CORES-1:0] core_rd_bins_a;
  logic [3*Z*NUM_CORES-1:0] core_rd_bins_b;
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
      .NUM_CORES(NUM_CORES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_en),
      .wr_slot(wr_slot),
      .wr_col(wr_col),
      .wr_data(wr_data),
      .core_rd_en(core_rd_en),
      .core_rd_slot(core_rd_slot),
      .core_rd_soft(core_rd_soft),
      .core_rd_set(core_rd_set),
      .core_rd_addr_a(core_rd_addr_a),
      .core_rd_addr_b(core_rd_addr_b),
      .core_rd_bins_a(core_rd_bins_a),
      .core_rd_bins_b(core_rd_bins_b),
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
  } expect_t;

  expect_t core_a_pipe[DEPTH][NUM_CORES];
  expect_t core_b_pipe[DEPTH][NUM_CORES];
  expect_t chk_pipe[DEPTH];
  expect_t out_pipe[DEPTH];

  function automatic expect_t expect_of(int slot, int col);
    expect_t e;
    e.valid = 1;
    e.known = written[slot][col];
    e.data  = memory[slot][col];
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
    end
  endfunction

  function automatic bit bins_match(logic [3*Z-1:0] bin_word, logic [Z-1:0] bits);
    for (int j = 0; j < Z; j++) begin
      if (bin_word[3*j+:3] != (bits[j] ? 3'd7 : 3'd0)) return 0;
    end
    return 1;
  endfunction

  // Knobs
  int write_rate = 60;
  int core_rate = 50;
  int check_rate = 50;
  int out_rate = 50;
  bit running = 0;

  always @(posedge clk) begin
    if (rst_n && running) begin
      bit busy[SLOTS][2];
      int order[4];
      expect_t new_core_a[NUM_CORES];
      expect_t new_core_b[NUM_CORES];
      expect_t new_chk;
      expect_t new_out;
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
          check(bins_match(core_rd_bins_a[core*3*Z+:3*Z], core_a_pipe[DEPTH-1][core].data),
                $sformatf("core %0d bank A bins", core));
          reads_checked++;
        end
        if (core_b_pipe[DEPTH-1][core].valid && core_b_pipe[DEPTH-1][core].known) begin
          check(bins_match(core_rd_bins_b[core*3*Z+:3*Z], core_b_pipe[DEPTH-1][core].data),
                $sformatf("core %0d bank B bins", core));
          reads_checked++;
        end
      end

      // New requests, one agent per slot bank
      foreach (busy[s, b]) busy[s][b] = 0;
      for (int i = 0; i < 4; i++) order[i] = i;
      order.shuffle();
      new_chk.valid = 0;
      new_out.valid = 0;
      do_write = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        new_core_a[core].valid = 0;
        new_core_b[core].valid = 0;
      end
      core_rd_en <= '0;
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
              wr_en <= 1'b1;
              wr_slot <= 3'(slot);
              wr_col <= 8'(col);
              wr_data <= write_data;
            end
          end
          1: begin
            for (int core = 0; core < NUM_CORES; core++) begin
              automatic int slot = $urandom_range(0, SLOTS - 1);
              if ($urandom_range(0, 99) < core_rate && !busy[slot][0] && !busy[slot][1]) begin
                automatic int addr_a = $urandom_range(0, BANK_COLS - 1);
                automatic int addr_b = $urandom_range(0, BANK_COLS - 1);
                busy[slot][0] = 1;
                busy[slot][1] = 1;
                core_rd_en[core] <= 1'b1;
                core_rd_slot[core*3+:3] <= 3'(slot);
                core_rd_addr_a[core*7+:7] <= 7'(addr_a);
                core_rd_addr_b[core*7+:7] <= 7'(addr_b);
                core_rd_soft[core] <= $urandom;
                core_rd_set[core] <= $urandom;
                new_core_a[core] = expect_of(slot, col_of[0][addr_a]);
                new_core_b[core] = expect_of(slot, col_of[1][addr_b]);
              end
            end
          end
          2: begin
            automatic int slot = $urandom_range(0, SLOTS - 1);
            automatic int col = $urandom_range(0, COLS - 1);
            if ($urandom_range(0, 99) < check_rate && !busy[slot][bank_of[col]]) begin
              busy[slot][bank_of[col]] = 1;
              chk_rd_en <= 1'b1;
              chk_rd_slot <= 3'(slot);
              chk_rd_col <= 8'(col);
              new_chk = expect_of(slot, col);
            end
          end
          default: begin
            automatic int slot = $urandom_range(0, SLOTS - 1);
            automatic int col = $urandom_range(0, COLS - 1);
            if ($urandom_range(0, 99) < out_rate && !busy[slot][bank_of[col]]) begin
              busy[slot][bank_of[col]] = 1;
              out_rd_en <= 1'b1;
              out_rd_slot <= 3'(slot);
              out_rd_col <= 8'(col);
              new_out = expect_of(slot, col);
            end
          end
        endcase
      end

      // Requests made now are seen by the DUT in the next cycle
      for (int stage = DEPTH - 1; stage > 0; stage--) begin
        chk_pipe[stage] = chk_pipe[stage-1];
        out_pipe[stage] = out_pipe[stage-1];
        for (int core = 0; core < NUM_CORES; core++) begin
          core_a_pipe[stage][core] = core_a_pipe[stage-1][core];
          core_b_pipe[stage][core] = core_b_pipe[stage-1][core];
        end
      end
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

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Fill every slot in column order, as the ingest does, before reading.
  task automatic fill_all();
    write_rate = 100;
    core_rate = 0;
    check_rate = 0;
    out_rate = 0;
    idle(SLOTS * COLS * 6);
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    build_map();
    foreach (written[s, c]) written[s][c] = 0;
    flush();
    idle(3);
    rst_n <= 1'b1;
    @(posedge clk);
    running = 1;
    fill_all();
    write_rate = 40;
    core_rate = 60;
    check_rate = 60;
    out_rate = 60;
    if (test_name == "random") begin
      idle(20000);
    end else if (test_name == "reset") begin
      repeat (10) begin
        idle($urandom_range(200, 2000));
        running = 0;
        rst_n <= 1'b0;
        wr_en <= 1'b0;
        core_rd_en <= '0;
        chk_rd_en <= 1'b0;
        out_rd_en <= 1'b0;
        idle(3);
        flush();
        foreach (written[s, c]) written[s][c] = 0;
        rst_n   <= 1'b1;
        running <= 1;
        @(posedge clk);
      end
      idle(2000);
    end
    running = 0;
    idle(DEPTH + 2);
    if (errors == 0 && checks > 0 && reads_checked > 1000)
      $display("PASS tb_cw_buffer %s Z=%0d cores=%0d: %0d reads checked, %0d checks", test_name,
               Z, NUM_CORES, reads_checked, checks);
    else
      $display("FAIL tb_cw_buffer %s: %0d of %0d checks failed, %0d reads checked", test_name,
               errors, checks, reads_checked);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_cw_buffer time-out");
    $finish;
  end

endmodule
