// Hazard stalls of the phase-1 issue sequencer against a random write-back model.

`include "pls_defs.vh"
module tb_core_issue;
  `include "pls_code_table.vh"
  logic clk = 0, rst_n = 0, start = 0, kill = 0;
  logic start_fmt = 0;
  always #1 clk = ~clk;
  logic ce_a, ce_b;
  logic [6:0] ca_a, ca_b;
  wire ch_rd_en;
  wire [6:0] cha, chb;
  wire hazard_stall;
  wire s1_valid, s1_iter1, s1_first, s1_last;
  wire [3:0] s1_layer;
  wire [4:0] s1_pair;
  wire [8:0] s1_index;
  wire s1_valid_a, s1_valid_b, s1_init_a, s1_init_b;
  wire [7:0] s1_shift_a, s1_shift_b;
  wire [6:0] s1_addr_a, s1_addr_b;
  pls_core_issue #(
      .Z(256)
  ) dut (
      .clk,
      .rst_n,
      .start,
      .start_fmt,
      .kill,
      .max_iter(6'd3),
      .clear_next_en_a(ce_a),
      .clear_next_addr_a(ca_a),
      .clear_next_en_b(ce_b),
      .clear_next_addr_b(ca_b),
      .ch_rd_en,
      .ch_rd_addr_a(cha),
      .ch_rd_addr_b(chb),
      .hazard_stall,
      .s1_valid,
      .s1_iter1,
      .s1_first,
      .s1_last,
      .s1_layer,
      .s1_pair,
      .s1_index,
      .s1_valid_a,
      .s1_valid_b,
      .s1_init_a,
      .s1_init_b,
      .s1_shift_a,
      .s1_shift_b,
      .s1_addr_a,
      .s1_addr_b
  );
  // write-back model: each issued column comes back after a random delay, one per bank per cycle,
  // announced to the sequencer one cycle before it lands
  int due_a[int];
  int due_b[int];  // addr -> cycle
  int cyc = 0, expect_index = 0, issued = 0, stalls = 0, errors = 0, delay_max, fmt, sched_len;
  always @(posedge clk) cyc <= cyc + 1;
  always @(negedge clk) begin
    ce_a = 0;
    ce_b = 0;
    foreach (due_a[a])
    if (due_a[a] <= cyc && !ce_a) begin
      ce_a = 1;
      ca_a = a;
    end
    foreach (due_b[b])
    if (due_b[b] <= cyc && !ce_b) begin
      ce_b = 1;
      ca_b = b;
    end
  end
  always @(posedge clk)
    if (rst_n) begin
      if (ce_a) due_a.delete(ca_a);
      if (ce_b) due_b.delete(ca_b);
      if (hazard_stall) stalls++;
      if (s1_valid) begin
        if (s1_index != expect_index) begin
          $error("index %0d expected %0d", s1_index, expect_index);
          errors++;
        end
        expect_index = (expect_index + 1) % sched_len;
        issued++;
        if (s1_valid_a) begin
          if (due_a.exists(s1_addr_a)) begin
            $error("A %0d issued twice", s1_addr_a);
            errors++;
          end
          due_a[s1_addr_a] = cyc + $urandom_range(3, delay_max);
        end
        if (s1_valid_b) begin
          if (due_b.exists(s1_addr_b)) begin
            $error("B %0d issued twice", s1_addr_b);
            errors++;
          end
          due_b[s1_addr_b] = cyc + $urandom_range(3, delay_max);
        end
      end
    end
  initial begin
    if (!$value$plusargs("DELAY=%d", delay_max)) delay_max = 40;
    if (!$value$plusargs("FMT=%d", fmt)) fmt = 0;
    sched_len = fmt != 0 ? PLS_SCHED_LEN_2K : PLS_SCHED_LEN;
    ce_a = 0;
    ce_b = 0;
    ca_a = 0;
    ca_b = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    start = 1;
    start_fmt = fmt[0];
    @(negedge clk);
    start = 0;
    start_fmt = 1'bx;
    repeat (3) @(negedge clk);
    while (dut.active_reg && cyc < 40000) @(negedge clk);
    repeat (20) @(negedge clk);
    $display("format %0d: issued %0d pairs, %0d stall cycles, %0d errors, active %0d", fmt, issued,
             stalls, errors, dut.active_reg);
    if (issued != 3 * sched_len) errors++;
    if (stalls == 0) begin
      $display("FAIL no hazard stall under write-back delays of up to %0d cycles", delay_max);
      errors++;
    end
    if (errors == 0) $display("PASS core_issue");
    else $display("FAIL core_issue");
    $finish;
  end
endmodule
