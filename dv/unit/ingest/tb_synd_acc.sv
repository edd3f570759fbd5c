`include "pls_defs.vh"

module tb_synd_acc #(
    parameter int Z = 256
);

  `include "pls_model_dpi.svh"

  localparam int Cols = `PLS_COLS;
  localparam int Cols2k = `PLS_COLS_2K;
  localparam int ResultWait = 64;  // cycles from the last column to the weight, with margin

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // UNIT UNDER TEST
  logic                         in_valid;
  logic                         in_first;
  logic                         in_fmt;
  logic                         in_last;
  logic [`PLS_NIBBLE_HOT_W-1:0] in_col_low;
  logic [`PLS_NIBBLE_HOT_W-1:0] in_col_high;
  logic [                Z-1:0] in_data;
  logic                         out_valid;
  logic [    `PLS_WEIGHT_W-1:0] out_weight;

  pls_synd_acc #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_fmt(in_fmt),
      .in_last(in_last),
      .in_col_low(in_col_low),
      .in_col_high(in_col_high),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_weight(out_weight)
  );

  // TEST STATE
  string test_name;
  int    codewords;
  int    gap_percent;
  int    errors = 0;
  int    results = 0;
  int    format_count[2] = '{0, 0};
  int    format_changes = 0;  // later columns given with the other format
  int    expected[$];

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("FAIL %s: %s (cycle %0d)", test_name, message, cycle);
    $error("%s", message);
  endtask

  // RESULT CHECK
  // Every weight is the model's syndrome weight of the codeword in its own format.
  always @(posedge clk) begin
    int weight;
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        fail("weight with no codeword sent");
      end else begin
        weight = expected.pop_front();
        if (int'(out_weight) != weight) fail($sformatf("weight %0d, expected %0d", out_weight, weight));
        results++;
      end
    end
  end

  // The format is given with the first column only. On every later column and in idle cycles
  // the format input carries the other format or a random one, which the contract allows.
  task automatic send_codeword(input bit fmt);
    bit [255:0] column;
    int handle = pls_cw_alloc();
    int cols = fmt ? Cols2k : Cols;
    void'(pls_cw_set_format(handle, fmt ? PLS_FMT_2K : PLS_FMT_4K));
    void'(pls_cw_random(handle, 1));
    case ($urandom_range(2))
      0: ;
      1: void'(pls_cw_flip_n(handle, $urandom_range(40, 1), 0, cols - 1));
      default: void'(pls_cw_flip_n(handle, $urandom_range(3000, 200), 0, cols - 1));
    endcase
    expected.push_back(pls_cw_syndrome_weight(handle));
    format_count[fmt]++;
    for (int col = 0; col < cols; col++) begin
      while ($urandom_range(99) < gap_percent) begin
        in_valid <= 1'b0;
        in_first <= 1'b0;
        in_last  <= 1'b0;
        in_fmt   <= 1'($urandom);
        @(negedge clk);
      end
      void'(pls_cw_get_col(handle, col, column));
      in_valid    <= 1'b1;
      in_first    <= col == 0;
      in_last     <= col == cols - 1;
      in_fmt      <= col == 0 ? fmt : !fmt;
      in_col_low  <= `PLS_NIBBLE_HOT_W'(1) << col[3:0];
      in_col_high <= `PLS_NIBBLE_HOT_W'(1) << col[7:4];
      in_data     <= column[Z-1:0];
      if (col != 0) format_changes++;
      @(negedge clk);
    end
    in_valid <= 1'b0;
    in_first <= 1'b0;
    in_last  <= 1'b0;
    in_fmt   <= !fmt;
    pls_cw_free(handle);

    // The ingest starts a codeword only after the previous weight has left, and so does this test.
    for (int wait_cycles = 0; expected.size() != 0; wait_cycles++) begin
      if (wait_cycles == ResultWait) begin
        fail("no weight after the last column");
        expected.delete();
      end else begin
        @(negedge clk);
      end
    end
  endtask

  initial begin
    int seed;
    int fmt_percent;
    seed = int'($urandom_range(32767));
    if (!$value$plusargs("test=%s", test_name)) test_name = "fmt_first";
    if (!$value$plusargs("codewords=%d", codewords)) codewords = 40;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 10;
    if (!$value$plusargs("fmt2k=%d", fmt_percent)) fmt_percent = 50;
    void'($value$plusargs("seed=%d", seed));
    void'(pls_model_init(Z, seed));
    in_valid = 1'b0;
    in_first = 1'b0;
    in_fmt = 1'b0;
    in_last = 1'b0;
    in_col_low = `PLS_NIBBLE_HOT_W'(1);
    in_col_high = `PLS_NIBBLE_HOT_W'(1);
    in_data = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int index = 0; index < codewords; index++) begin
      send_codeword($urandom_range(99) < fmt_percent);
    end
    repeat (10) @(negedge clk);

    if (results != codewords) fail($sformatf("%0d weights for %0d codewords", results, codewords));
    if (format_count[0] == 0 || format_count[1] == 0)
      fail($sformatf("codewords of one format only (%0d of 4 KiB, %0d of 2 KiB)", format_count[0],
                     format_count[1]));
    if (errors == 0)
      $display(
          "PASS synd_acc %s Z %0d: %0d weights (%0d of 4 KiB, %0d of 2 KiB), %0d later columns with the other format",
          test_name, Z, results, format_count[0], format_count[1], format_changes);
    $finish;
  end

endmodule
