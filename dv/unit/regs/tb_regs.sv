// Unit testbench of the register file: every register, the tables, errors, AXI4-Lite orders and reset.

`include "pls_defs.vh"

module tb_regs;

  localparam integer Z = 256;
  localparam integer NUM_CORES = 4;
  localparam integer BF_ENGINES = 2;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

`ifdef PLS_NO_SOFT
  localparam bit SOFT_BUILT = 1'b0;
`else
  localparam bit SOFT_BUILT = 1'b1;
`endif
`ifdef PLS_NO_REBUILD
  localparam bit REBUILD_BUILT = 1'b0;
`else
  localparam bit REBUILD_BUILT = 1'b1;
`endif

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
  logic irq;

  logic cfg_enable, cfg_soft_en, cfg_rebuild_en, cfg_crc_insert;
  logic [5:0] cfg_max_iter;
  logic [3:0] cfg_stall_iters;
  logic [1:0] cfg_offset;
  logic [15:0] cfg_syn_ceiling, cfg_erased_threshold;
  logic [4:0] cfg_retry_limit;
  logic [7:0] cfg_soft_delta;
  logic [7:0] cfg_soft_delta_qlc;
  logic [31:0] cfg_read_timeout, cfg_stripe_mask;
  logic [159:0] cfg_llr_tables;
  logic cfg_bf_enable;
  logic [15:0] cfg_bf_weight_limit;
  logic [4:0] cfg_bf_max_iter;
  logic [23:0] cfg_bf_threshold_w4, cfg_bf_threshold_w3, cfg_bf_threshold_w2;
  logic bf_decode_inc = 1'b0;
  logic [1:0] bf_fallback_inc = '0;

  logic rt_rd_en = 1'b0;
  logic [1:0] rt_rd_class = '0;
  logic [4:0] rt_rd_entry = '0;
  logic [119:0] rt_rd_offsets;
  logic [1:0] rt_rd_rclass;
  logic [159:0] sticky_table;
  logic [159:0] sticky_qlc_table;
  logic sticky_wr_en = 1'b0;
  logic sticky_wr_mode = 1'b0;
  logic [4:0] sticky_wr_die = '0;
  logic [4:0] sticky_wr_entry = '0;
  logic retire_valid;
  logic [5:0] retire_tag;
  logic err_dup_tag = 1'b0;
  logic [5:0] err_dup_tag_value = '0;
  logic err_stray = 1'b0;
  logic err_write_framing = 1'b0;
  logic err_no_read_id = 1'b0;
  logic [6:0] active_jobs = '0;
  logic [3:0] class_active = '0;
  logic [3:0] cfg_class_mode;
  logic [31:0] cfg_ns_format;
  logic st_valid = 1'b0;
  logic [15:0] st_weight = '0;
  logic st_fmt = 1'b0;
  logic stats_ctl_wr_en;
  logic [3:0] stats_ctl_wr_bin_shift;
  logic [4:0] stats_ctl_wr_interval_shift;
  logic [31:0] stats_ctl_value;
  logic stats_rd_en;
  logic [8:0] stats_rd_word;
  logic [31:0] stats_rd_data;

  pls_stats u_stats (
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

  pls_regs #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) dut (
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
      .cfg_soft_delta_qlc(cfg_soft_delta_qlc),
      .cfg_read_timeout(cfg_read_timeout),
      .cfg_stripe_mask(cfg_stripe_mask),
      .cfg_llr_tables(cfg_llr_tables),
      .cfg_class_mode(cfg_class_mode),
      .cfg_ns_format(cfg_ns_format),
      .cfg_bf_enable(cfg_bf_enable),
      .cfg_bf_weight_limit(cfg_bf_weight_limit),
      .cfg_bf_max_iter(cfg_bf_max_iter),
      .cfg_bf_threshold_w4(cfg_bf_threshold_w4),
      .cfg_bf_threshold_w3(cfg_bf_threshold_w3),
      .cfg_bf_threshold_w2(cfg_bf_threshold_w2),
      .bf_decode_inc(bf_decode_inc),
      .bf_fallback_inc(bf_fallback_inc),
      .rt_rd_en(rt_rd_en),
      .rt_rd_class(rt_rd_class),
      .rt_rd_entry(rt_rd_entry),
      .rt_rd_offsets(rt_rd_offsets),
      .rt_rd_rclass(rt_rd_rclass),
      .sticky_table(sticky_table),
      .sticky_qlc_table(sticky_qlc_table),
      .sticky_wr_en(sticky_wr_en),
      .sticky_wr_mode(sticky_wr_mode),
      .sticky_wr_die(sticky_wr_die),
      .sticky_wr_entry(sticky_wr_entry),
      .retire_valid(retire_valid),
      .retire_tag(retire_tag),
      .err_dup_tag(err_dup_tag),
      .err_dup_tag_value(err_dup_tag_value),
      .err_stray(err_stray),
      .err_write_framing(err_write_framing),
      .err_no_read_id(err_no_read_id),
      .active_jobs(active_jobs),
      .class_active(class_active),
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
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL-DETAIL %0t %s", $time, what);
    end
  endtask

  // EXPECTED REGISTER STATE
  // Field layout typed from the register map, not taken from the RTL.
  bit [31:0] exp_control;
  bit [3:0] exp_error;
  bit [3:0] exp_irq_enable;
  int unsigned exp_stray;
  bit [5:0] exp_dup_tag;
  bit [31:0] exp_decode;
  bit [31:0] exp_syn_ceiling;
  bit [31:0] exp_erased;
  bit [31:0] exp_retry;
  bit [31:0] exp_timeout;
  bit [31:0] exp_stripe;
  bit [4:0] exp_sticky[32];
  bit [4:0] exp_sticky_qlc[32];
  bit [3:0] exp_class_mode;
  bit [31:0] exp_soft_qlc;
  bit [31:0] exp_ns_format;
  bit [4:0] exp_llr[32];
  bit [31:0] exp_rt_word0[128];
  bit [31:0] exp_rt_word1[128];
  bit [31:0] exp_rt_ext[2][128];  // extension words 0 and 1: levels 8 to 11 and 12 to 15
  bit [31:0] exp_stage;
  bit [31:0] exp_ext_stage[2];
  bit [31:0] exp_stats_control;
  bit [31:0] exp_bf_config;
  bit [31:0] exp_bf_threshold[3];  // weight 4, 3 and 2
  bit [31:0] exp_bf_decodes;
  bit [31:0] exp_bf_fallbacks;

  function automatic bit [4:0] default_llr(int bin);
    case (bin)
      0: return 5'd8;
      1: return 5'd5;
      2: return 5'd3;
      3: return 5'd1;
      4: return 5'h1f;
      5: return 5'h1d;
      6: return 5'h1b;
      default: return 5'h18;
    endcase
  endfunction

  function automatic bit [31:0] control_mask();
    return 32'h9 | (SOFT_BUILT ? 32'h2 : 32'h0) | (REBUILD_BUILT ? 32'h4 : 32'h0);
  endfunction

  task automatic model_reset();
    exp_control = 32'h8 | (SOFT_BUILT ? 32'h2 : 32'h0) | (REBUILD_BUILT ? 32'h4 : 32'h0);
    exp_error = '0;
    exp_irq_enable = '0;
    exp_stray = 0;
    exp_dup_tag = '0;
    exp_decode = 32'h0001_0314;
    exp_syn_ceiling = 32'd1024;
    exp_erased = 32'd256;
    exp_retry = 32'h0000_061f;
    exp_timeout = 32'h0010_0000;
    exp_stripe = 32'hffff_ffff;
    for (int i = 0; i < 32; i++) begin
      exp_sticky[i] = '0;
      exp_sticky_qlc[i] = '0;
      exp_llr[i] = default_llr(i % 8);
    end
    exp_class_mode = '0;
    exp_soft_qlc = 32'h0000_0002;
    exp_ns_format = '0;
    for (int i = 0; i < 128; i++) begin
      exp_rt_word0[i] = '0;
      exp_rt_word1[i] = '0;
      exp_rt_ext[0][i] = '0;
      exp_rt_ext[1][i] = '0;
    end
    exp_stage = '0;
    exp_ext_stage = '{default: '0};
    exp_stats_control = 32'h0000_0A02;
    exp_bf_config = 32'h01AF_0801;
    exp_bf_threshold[0] = 32'h006D_B6DC;
    exp_bf_threshold[1] = 32'h006D_B6DB;
    exp_bf_threshold[2] = 32'h0049_9493;
    exp_bf_decodes = 0;
    exp_bf_fallbacks = 0;
  endtask

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Expected read value and response of an address.
  task automatic expected_read(input bit [12:0] addr, output bit [31:0] value,
                               output bit [1:0] resp);
    bit [10:0] word = addr[12:2];
    value = '0;
    resp  = OKAY;
    if (word >= 11'h500) begin
      resp = SLVERR;
    end else if (word >= 11'h400) begin
      int index = (word - 11'h400) >> 1;
      value = exp_rt_ext[word[0]][index];
    end else if (word >= 11'h200) begin
      // No codeword is counted here, so the snapshot keeps its reset value of zero.
      value = (word == 11'h200) ? exp_stats_control : '0;
    end else if (word >= 11'h100) begin
      int index = (word - 11'h100) >> 1;
      value = word[0] ? exp_rt_word1[index] : exp_rt_word0[index];
    end else if (word >= 11'hA0) begin
      resp = SLVERR;
    end else if (word >= 11'h80) begin
      value = {27'd0, exp_llr[word-11'h80]};
    end else if (word >= 11'h60) begin
      value = {27'd0, exp_sticky_qlc[word-11'h60]};
    end else if (word >= 11'h40) begin
      value = {27'd0, exp_sticky[word-11'h40]};
    end else begin
      case ({word, 2'b00})
        12'h000: value = 32'h504C_5312;
        // SOFT_QLC at bit 22 and FORMAT_2K at bit 23 are set in every build.
        12'h004:
        value = {
          8'd0, 1'b1, 1'b1, 4'(BF_ENGINES), 10'(Z), 4'(NUM_CORES), 2'd0, REBUILD_BUILT, SOFT_BUILT
        };
        12'h008: value = exp_control;
        12'h00C: value = {20'd0, class_active, 1'b0, active_jobs};
        12'h010: value = {28'd0, exp_error};
        12'h014: value = {28'd0, exp_irq_enable};
        12'h018: value = exp_stray;
        12'h01C: value = {26'd0, exp_dup_tag};
        12'h020: value = exp_decode;
        12'h024: value = exp_syn_ceiling;
        12'h028: value = exp_erased;
        12'h02C: value = exp_retry;
        12'h030: value = exp_timeout;
        12'h034: value = exp_stripe;
        12'h038: value = '0;
        12'h03C: value = exp_bf_config;
        12'h040: value = exp_bf_threshold[0];
        12'h044: value = exp_bf_threshold[1];
        12'h048: value = exp_bf_threshold[2];
        12'h04C: value = exp_bf_decodes;
        12'h050: value = exp_bf_fallbacks;
        12'h054: value = {28'd0, exp_class_mode};
        12'h058: value = exp_soft_qlc;
        12'h05C: value = exp_ns_format;
        default: resp = SLVERR;
      endcase
    end
  endtask

  // Model of a write; returns the expected response.
  function automatic bit [1:0] model_write(bit [12:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [10:0] word = addr[12:2];
    bit [31:0] mask = strobe_mask(strb);
    if (word >= 11'h500) begin
      return SLVERR;
    end else if (word >= 11'h400) begin
      // Either extension word fills its own staging word, whatever entry it addresses.
      if (strb != 4'hf) return SLVERR;
      exp_ext_stage[word[0]] = data;
      return OKAY;
    end else if (word >= 11'h200) begin
      if (word == 11'h200) exp_stats_control = merge(exp_stats_control, data, mask & 32'h1f0f);
      return OKAY;
    end else if (word >= 11'h100) begin
      int index = (word - 11'h100) >> 1;
      if (strb != 4'hf) return SLVERR;
      if (!word[0]) begin
        exp_stage = data;
      end else begin
        exp_rt_word0[index] = exp_stage;
        exp_rt_word1[index] = data & 32'h03ff_ffff;
        exp_rt_ext[0][index] = exp_ext_stage[0];
        exp_rt_ext[1][index] = exp_ext_stage[1];
        exp_ext_stage = '{default: '0};
      end
      return OKAY;
    end else if (word >= 11'hA0) begin
      return SLVERR;
    end else if (word >= 11'h80) begin
      exp_llr[word-11'h80] = 5'(merge({27'd0, exp_llr[word-11'h80]}, data, mask));
      if (exp_llr[word-11'h80] == 5'b10000) exp_llr[word-11'h80] = 5'b10001;
      return OKAY;
    end else if (word >= 11'h60) begin
      exp_sticky_qlc[word-11'h60] = 5'(merge({27'd0, exp_sticky_qlc[word-11'h60]}, data, mask));
      return OKAY;
    end else if (word >= 11'h40) begin
      exp_sticky[word-11'h40] = 5'(merge({27'd0, exp_sticky[word-11'h40]}, data, mask));
      return OKAY;
    end
    case ({word, 2'b00})
      12'h000, 12'h004, 12'h00C, 12'h01C: return OKAY;
      12'h008: exp_control = merge(exp_control, data, mask & control_mask());
      12'h010: exp_error = exp_error & ~4'(data & mask);
      12'h014: exp_irq_enable = 4'(merge({28'd0, exp_irq_enable}, data, mask & 32'hf));
      12'h018: exp_stray = 0;
      12'h020: exp_decode = merge(exp_decode, data, mask & 32'h0003_0f3f);
      12'h024: exp_syn_ceiling = merge(exp_syn_ceiling, data, mask & 32'hffff);
      12'h028: exp_erased = merge(exp_erased, data, mask & 32'hffff);
      12'h02C: exp_retry = merge(exp_retry, data, mask & 32'hff1f);
      12'h030: exp_timeout = merge(exp_timeout, data, mask);
      12'h034: exp_stripe = merge(exp_stripe, data, mask);
      12'h038: ;
      12'h03C: exp_bf_config = merge(exp_bf_config, data, mask & 32'hffff_1f01);
      12'h040: exp_bf_threshold[0] = merge(exp_bf_threshold[0], data, mask & 32'h00ff_ffff);
      12'h044: exp_bf_threshold[1] = merge(exp_bf_threshold[1], data, mask & 32'h00ff_ffff);
      12'h048: exp_bf_threshold[2] = merge(exp_bf_threshold[2], data, mask & 32'h00ff_ffff);
      12'h04C: exp_bf_decodes = 0;
      12'h050: exp_bf_fallbacks = 0;
      12'h054: exp_class_mode = 4'(merge({28'd0, exp_class_mode}, data, mask & 32'hf));
      12'h058: exp_soft_qlc = merge(exp_soft_qlc, data, mask & 32'hff);
      12'h05C: exp_ns_format = merge(exp_ns_format, data, mask);
      default: return SLVERR;
    endcase
    return OKAY;
  endfunction

  // Configuration outputs against the model.
  task automatic check_outputs(input string where);
    check(cfg_enable == exp_control[0], {where, ": cfg_enable"});
    check(cfg_soft_en == exp_control[1], {where, ": cfg_soft_en"});
    check(cfg_rebuild_en == exp_control[2], {where, ": cfg_rebuild_en"});
    check(cfg_crc_insert == exp_control[3], {where, ": cfg_crc_insert"});
    check(cfg_max_iter == exp_decode[5:0], {where, ": cfg_max_iter"});
    check(cfg_stall_iters == exp_decode[11:8], {where, ": cfg_stall_iters"});
    check(cfg_offset == exp_decode[17:16], {where, ": cfg_offset"});
    check(cfg_syn_ceiling == exp_syn_ceiling[15:0], {where, ": cfg_syn_ceiling"});
    check(cfg_erased_threshold == exp_erased[15:0], {where, ": cfg_erased_threshold"});
    check(cfg_retry_limit == exp_retry[4:0], {where, ": cfg_retry_limit"});
    check(cfg_soft_delta == exp_retry[15:8], {where, ": cfg_soft_delta"});
    check(cfg_soft_delta_qlc == exp_soft_qlc[7:0], {where, ": cfg_soft_delta_qlc"});
    check(cfg_read_timeout == exp_timeout, {where, ": cfg_read_timeout"});
    check(cfg_stripe_mask == exp_stripe, {where, ": cfg_stripe_mask"});
    check(irq == |(exp_error & exp_irq_enable), {where, ": irq"});
    check(cfg_bf_enable == exp_bf_config[0], {where, ": cfg_bf_enable"});
    check(cfg_bf_max_iter == exp_bf_config[12:8], {where, ": cfg_bf_max_iter"});
    check(cfg_bf_weight_limit == exp_bf_config[31:16], {where, ": cfg_bf_weight_limit"});
    check(cfg_bf_threshold_w4 == exp_bf_threshold[0][23:0], {where, ": cfg_bf_threshold_w4"});
    check(cfg_bf_threshold_w3 == exp_bf_threshold[1][23:0], {where, ": cfg_bf_threshold_w3"});
    check(cfg_bf_threshold_w2 == exp_bf_threshold[2][23:0], {where, ": cfg_bf_threshold_w2"});
    for (int i = 0; i < 32; i++) begin
      check(cfg_llr_tables[i*5+:5] == exp_llr[i], $sformatf("%s: llr %0d", where, i));
      check(sticky_table[i*5+:5] == exp_sticky[i], $sformatf("%s: sticky %0d", where, i));
      check(sticky_qlc_table[i*5+:5] == exp_sticky_qlc[i], $sformatf("%s: sticky QLC %0d", where,
                                                                     i));
    end
    check(cfg_class_mode == exp_class_mode, {where, ": cfg_class_mode"});
    check(cfg_ns_format == exp_ns_format, {where, ": cfg_ns_format"});
  endtask

  // AXI4-LITE MASTER
  int max_delay = 3;
  int order_mode = -1;  // -1 random, 0 AW first, 1 W first, 2 together
  longint last_aw_take;
  longint last_w_take;
  longint b_first_cycle;

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic send_aw(bit [12:0] addr, int delay);
    idle(delay);
    awvalid <= 1'b1;
    awaddr  <= addr;
    do @(posedge clk); while (!(awvalid && awready));
    last_aw_take = cycle;
    awvalid <= 1'b0;
    awaddr  <= $urandom;
  endtask

  task automatic send_w(bit [31:0] data, bit [3:0] strb, int delay);
    idle(delay);
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= strb;
    do @(posedge clk); while (!(wvalid && wready));
    last_w_take = cycle;
    wvalid <= 1'b0;
    wdata  <= $urandom;
  endtask

  task automatic axi_write(input bit [12:0] addr, input bit [31:0] data, input bit [3:0] strb,
                           output bit [1:0] resp);
    int mode = (order_mode < 0) ? $urandom_range(0, 2) : order_mode;
    int aw_delay = (mode == 1) ? $urandom_range(1, max_delay + 1) : 0;
    int w_delay = (mode == 0) ? $urandom_range(1, max_delay + 1) : 0;
    fork
      send_aw(addr, aw_delay);
      send_w(data, strb, w_delay);
    join
    bready <= ($urandom_range(0, 1) == 1);
    b_first_cycle = -1;
    forever begin
      @(posedge clk);
      if (bvalid && b_first_cycle < 0) b_first_cycle = cycle;
      if (bvalid && bready) break;
      if (bvalid && !bready && $urandom_range(0, 2) == 0) bready <= 1'b1;
    end
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axi_read(input bit [12:0] addr, output bit [31:0] data, output bit [1:0] resp);
    idle($urandom_range(0, max_delay));
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!(arvalid && arready));
    arvalid <= 1'b0;
    araddr  <= $urandom;
    rready  <= ($urandom_range(0, 1) == 1);
    forever begin
      @(posedge clk);
      if (rvalid && rready) break;
      if (rvalid && !rready && $urandom_range(0, 2) == 0) rready <= 1'b1;
    end
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic write_check(bit [12:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    bit [1:0] resp;
    bit [1:0] want;
    want = model_write(addr, data, strb);
    axi_write(addr, data, strb, resp);
    check(resp == want, $sformatf("write %03h resp %0d want %0d", addr, resp, want));
  endtask

  task automatic read_check(bit [12:0] addr);
    bit [31:0] value;
    bit [1:0] resp;
    bit [31:0] want;
    bit [1:0] want_resp;
    axi_read(addr, value, resp);
    expected_read(addr, want, want_resp);
    check(resp == want_resp, $sformatf("read %03h resp %0d want %0d", addr, resp, want_resp));
    check(value == want, $sformatf("read %03h = %08h want %08h", addr, value, want));
  endtask

  // Every address of the map, mapped or not.
  task automatic read_all();
    for (int addr = 0; addr < 12'h800; addr += 4) begin
      if (addr <= 12'h060 || addr == 12'h0fc || (addr >= 12'h100 && addr < 12'h284) ||
          addr == 12'h3fc || addr >= 12'h400 || $urandom_range(0, 7) == 0) begin
        read_check(13'(addr));
      end
    end
    for (int addr = 12'h800; addr < 12'h880; addr += 4) read_check(13'(addr));
    read_check(12'h880);
    read_check(12'hc14);
    read_check(12'hffc);
    for (int addr = 13'h1000; addr < 13'h1400; addr += 4) read_check(13'(addr));
    for (int addr = 13'h1400; addr < 'h2000; addr += 4) begin
      if (addr == 13'h1400 || addr == 13'h1ffc || $urandom_range(0, 31) == 0) read_check(13'(addr));
    end
  endtask

  // SEQUENCER TABLE READ
  task automatic rt_read(input int index, output bit [121:0] entry);
    rt_rd_en <= 1'b1;
    rt_rd_class <= 2'(index >> 5);
    rt_rd_entry <= 5'(index);
    @(posedge clk);
    rt_rd_en <= 1'b0;
    @(posedge clk);
    entry = {rt_rd_rclass, rt_rd_offsets};
  endtask

  // Level k + 1 at bits 8k + 7 to 8k, the retry class above level 15
  function automatic bit [121:0] exp_entry(int index);
    return {exp_rt_word1[index][25:24], exp_rt_ext[1][index], exp_rt_ext[0][index],
            exp_rt_word1[index][23:0], exp_rt_word0[index]};
  endfunction

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    idle(cycles);
    rst_n <= 1'b1;
    model_reset();
  endtask

  // TESTS
  task automatic test_defaults();
    read_all();
    check_outputs("defaults");
    for (int i = 0; i < 128; i++) begin
      bit [121:0] entry;
      rt_read(i, entry);
      check(entry == '0, $sformatf("retry entry %0d after reset", i));
    end
  endtask

  task automatic test_random_rw(int count);
    bit [12:0] addresses[$];
    for (int a = 0; a <= 12'h05C; a += 4) addresses.push_back(13'(a));
    for (int i = 0; i < 8; i++) begin
      addresses.push_back(13'(12'h100 + 4 * $urandom_range(0, 31)));
      addresses.push_back(13'(12'h180 + 4 * $urandom_range(0, 31)));
      addresses.push_back(13'(12'h200 + 4 * $urandom_range(0, 31)));
      addresses.push_back(13'(12'h400 + 4 * $urandom_range(0, 255)));
      addresses.push_back(13'(13'h1000 + 4 * $urandom_range(0, 255)));
    end
    addresses.push_back(12'h060);
    addresses.push_back(12'h0fc);
    addresses.push_back(12'h280);
    addresses.push_back(12'h3fc);
    addresses.push_back(13'h1400);
    addresses.push_back(13'h1ffc);
    addresses.push_back(13'(13'h1400 + 4 * $urandom_range(0, 767)));
    addresses.push_back(12'h900);
    addresses.push_back(12'h800);
    addresses.push_back(12'h800);
    addresses.push_back(12'h804);
    addresses.push_back(12'h814);
    addresses.push_back(12'h818);
    addresses.push_back(13'(12'h840 + 4 * $urandom_range(0, 15)));
    for (int n = 0; n < count; n++) begin
      bit [12:0] addr = addresses[$urandom_range(0, addresses.size() - 1)];
      bit [3:0] strb = ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hf;
      // The enable would let the job path run; keep it as the model has it.
      if (addr == 12'h010 || addr == 12'h018) continue;
      write_check(addr, $urandom, strb);
      check_outputs($sformatf("after write %03h", addr));
      read_check(addr);
      if ($urandom_range(0, 3) == 0) read_check(addresses[$urandom_range(0, addresses.size() - 1)]);
    end
  endtask

  // An event driven from the write handshakes meets the write when BVALID is low in the
  // event's cycle and high in the next, because BVALID rises in the cycle after the write takes
  // effect. The first task is called in the event's cycle and returns at the edge that ends it,
  // and the second is called after that edge.
  task automatic check_before_response(input string what);
    @(negedge clk);
    check(!bvalid, {what, ": write response before the write took effect"});
    @(posedge clk);
  endtask

  task automatic check_response_follows(input string what);
    @(negedge clk);
    check(bvalid, {what, ": not in the cycle in which the write took effect"});
  endtask

  task automatic test_errors();
    bit [1:0] resp;
    write_check(12'h014, 32'h0);
    write_check(12'h010, 32'hf);
    // Each error input sets its own bit.
    err_dup_tag <= 1'b1;
    err_dup_tag_value <= 6'd37;
    @(posedge clk);
    err_dup_tag <= 1'b0;
    err_dup_tag_value <= 6'd5;
    @(posedge clk);
    exp_error[0] = 1'b1;
    exp_dup_tag = 6'd37;
    read_check(12'h010);
    read_check(12'h01C);
    err_write_framing <= 1'b1;
    @(posedge clk);
    err_write_framing <= 1'b0;
    err_no_read_id <= 1'b1;
    @(posedge clk);
    err_no_read_id <= 1'b0;
    @(posedge clk);
    exp_error[2] = 1'b1;
    exp_error[3] = 1'b1;
    read_check(12'h010);
    check(!irq, "irq stays low with nothing enabled");
    write_check(12'h014, 32'h4);
    @(posedge clk);
    check(irq, "irq with framing error enabled");
    check_outputs("irq");
    // W1C of one bit leaves the others.
    write_check(12'h010, 32'h4);
    @(posedge clk);
    check(!irq, "irq after clearing the enabled bit");
    read_check(12'h010);
    write_check(12'h010, 32'hf, 4'h0);
    read_check(12'h010);
    write_check(12'h010, 32'hf);
    read_check(12'h010);

    // A stray event in the cycle that a write clears STRAY_COUNT is counted.
    repeat (5) begin
      err_stray <= 1'b1;
      @(posedge clk);
    end
    err_stray <= 1'b0;
    @(posedge clk);
    exp_stray = 5;
    exp_error[1] = 1'b1;
    read_check(12'h018);
    order_mode = 2;
    fork
      write_check(12'h018, 32'h0);
      begin
        wait (awvalid && wvalid);
        do @(posedge clk); while (!(awvalid && awready && wvalid && wready));
        err_stray <= 1'b1;
        check_before_response("stray event");
        err_stray <= 1'b0;
        check_response_follows("stray event");
      end
    join
    order_mode = -1;
    exp_stray = 1;
    read_check(12'h018);

    // An error event in the cycle of its W1C write stays set.
    order_mode = 2;
    fork
      write_check(12'h010, 32'h2);
      begin
        wait (awvalid && wvalid);
        do @(posedge clk); while (!(awvalid && awready && wvalid && wready));
        err_stray <= 1'b1;
        check_before_response("stray event");
        err_stray <= 1'b0;
        check_response_follows("stray event");
      end
    join
    order_mode = -1;
    exp_error[1] = 1'b1;
    exp_stray = 2;
    read_check(12'h010);
    read_check(12'h018);

    // Saturation
    err_stray <= 1'b1;
    repeat (70000) @(posedge clk);
    err_stray <= 1'b0;
    @(posedge clk);
    exp_stray = 32'hffff;
    read_check(12'h018);
    write_check(12'h018, 32'h1234);
    read_check(12'h018);
    write_check(12'h010, 32'hf);
    read_check(12'h010);
    active_jobs <= 7'd64;
    @(posedge clk);
    read_check(12'h00C);
    active_jobs <= 7'd17;
    @(posedge clk);
    read_check(12'h00C);
  endtask

  // BF_DECODES and BF_FALLBACKS count the dispatcher's events, up to three fallbacks a cycle.
  // A clearing write keeps the events of its own cycle, and the counts stop at all ones.
  task automatic bf_events(int cycles);
    repeat (cycles) begin
      bit decode = ($urandom_range(0, 1) == 1);
      bit [1:0] fallbacks = 2'($urandom_range(0, 3));
      bf_decode_inc   <= decode;
      bf_fallback_inc <= fallbacks;
      @(posedge clk);
      exp_bf_decodes = (exp_bf_decodes == 32'hffff_ffff) ? exp_bf_decodes : exp_bf_decodes + decode;
      exp_bf_fallbacks = (64'(exp_bf_fallbacks) + fallbacks > 64'hffff_ffff) ? 32'hffff_ffff :
          exp_bf_fallbacks + fallbacks;
    end
    bf_decode_inc   <= 1'b0;
    bf_fallback_inc <= '0;
    @(posedge clk);
  endtask

  task automatic test_bf_counts();
    int three_seen = 0;
    bf_events(200);
    read_check(12'h04C);
    read_check(12'h050);
    // Clear while counting: the event of the write's cycle is counted after the clear.
    for (int n = 0; n < 8; n++) begin
      bit [12:0] addr = (n % 2 == 0) ? 12'h04C : 12'h050;
      bit decode = (n % 4 < 2);
      bit [1:0] fallbacks = 2'(n % 4);
      order_mode = 2;
      fork
        write_check(addr, $urandom, 4'($urandom));
        begin
          wait (awvalid && wvalid);
          do @(posedge clk); while (!(awvalid && awready && wvalid && wready));
          bf_decode_inc   <= decode;
          bf_fallback_inc <= fallbacks;
          check_before_response("counter event");
          bf_decode_inc   <= 1'b0;
          bf_fallback_inc <= '0;
          check_response_follows("counter event");
        end
      join
      order_mode = -1;
      if (addr == 12'h04C) begin
        exp_bf_decodes = decode;
        exp_bf_fallbacks = exp_bf_fallbacks + fallbacks;
      end else begin
        exp_bf_decodes = exp_bf_decodes + decode;
        exp_bf_fallbacks = fallbacks;
        if (fallbacks == 2'd3) three_seen++;
      end
      read_check(12'h04C);
      read_check(12'h050);
    end
    check(three_seen > 0, "three fallbacks in the cycle of a clear");
    // Saturation, from a count placed just below the top. The checker's counting properties
    // are held off across the forced edge, which no event explains.
    $assertkill(0, dut.u_checker.a_bf_decodes_count, dut.u_checker.a_bf_fallbacks_count);
    force dut.u_status.bf_decodes_reg = 32'hffff_fff0;
    force dut.u_status.bf_fallbacks_reg = 32'hffff_ffd0;
    @(posedge clk);
    release dut.u_status.bf_decodes_reg;
    release dut.u_status.bf_fallbacks_reg;
    @(posedge clk);
    $asserton(0, dut.u_checker.a_bf_decodes_count, dut.u_checker.a_bf_fallbacks_count);
    exp_bf_decodes   = 32'hffff_fff0;
    exp_bf_fallbacks = 32'hffff_ffd0;
    bf_events(60);
    check(exp_bf_decodes == 32'hffff_ffff && exp_bf_fallbacks == 32'hffff_ffff,
          "both counts reached the top");
    read_check(12'h04C);
    read_check(12'h050);
    write_check(12'h04C, 32'h0);
    write_check(12'h050, 32'h0);
    read_check(12'h04C);
    read_check(12'h050);
  endtask

  task automatic test_retire();
    int pulses = 0;
    bit [5:0] seen;
    for (int n = 0; n < 6; n++) begin
      bit [5:0] tag = 6'($urandom);
      pulses = 0;
      fork
        write_check(12'h038, {$urandom_range(0, 3), 24'd0, 2'd0, tag}, 4'hf);
        begin
          repeat (4 * max_delay + 20) begin
            @(posedge clk);
            if (retire_valid) begin
              pulses++;
              seen = retire_tag;
            end
          end
        end
      join
      check(pulses == 1, $sformatf("one retire pulse, saw %0d", pulses));
      check(seen == tag, $sformatf("retire tag %0d want %0d", seen, tag));
    end
    read_check(12'h038);
  endtask

  task automatic test_retry_table();
    bit [121:0] entry;
    // Word 0 alone changes nothing the sequencer sees.
    for (int n = 0; n < 40; n++) begin
      int index = $urandom_range(0, 127);
      bit [31:0] w0 = $urandom;
      bit [31:0] w1 = $urandom;
      write_check(13'(12'h400 + 8 * index), w0);
      rt_read(index, entry);
      check(entry == exp_entry(index), $sformatf("entry %0d after word 0 only", index));
      read_check(13'(12'h400 + 8 * index));
      write_check(13'(12'h404 + 8 * index), w1);
      rt_read(index, entry);
      check(entry == exp_entry(index), $sformatf("entry %0d after word 1: %h want %h", index,
                                                 entry, exp_entry(index)));
      read_check(13'(12'h400 + 8 * index));
      read_check(13'(12'h404 + 8 * index));
    end
    // A partial strobe is refused and leaves the entry.
    write_check(12'h404, 32'hdead_beef, 4'h3);
    write_check(12'h400, 32'hdead_beef, 4'h1);
    rt_read(0, entry);
    check(entry == exp_entry(0), "entry 0 after refused writes");
    read_check(12'h400);
    read_check(12'h404);
  endtask

  // The sequencer reads one entry every cycle while firmware writes it. A read issued in the
  // cycle before BVALID sees the new entry, and once seen the new entry stays. Half the new
  // entries carry extension levels and half are written the release 1.0 way, so the reads also
  // see levels 8 to 15 change with the entry.
  task automatic test_retry_race();
    for (int n = 0; n < 24; n++) begin
      int index = $urandom_range(0, 127);
      bit [121:0] old_entry;
      bit [121:0] new_entry;
      bit saw_new = 0;
      bit done = 0;
      longint seen_new_cycle = -1;
      if (n % 2 == 0) begin
        write_check(13'(13'h1000 + 8 * index), $urandom);
        write_check(13'(13'h1004 + 8 * $urandom_range(0, 127)), $urandom);
      end
      write_check(13'(12'h400 + 8 * index), $urandom);
      old_entry = exp_entry(index);
      void'(model_write(13'(12'h404 + 8 * index), $urandom & 32'h03ff_ffff, 4'hf));
      new_entry = exp_entry(index);
      rt_rd_en <= 1'b1;
      rt_rd_class <= 2'(index >> 5);
      rt_rd_entry <= 5'(index);
      @(posedge clk);
      fork
        begin
          bit [1:0] resp;
          axi_write(13'(12'h404 + 8 * index), exp_rt_word1[index], 4'hf, resp);
          check(resp == OKAY, "race write response");
          idle(2);
          done = 1;
        end
        begin
          while (!done) begin
            @(posedge clk);
            if ({rt_rd_rclass, rt_rd_offsets} == new_entry) begin
              if (!saw_new) seen_new_cycle = cycle;
              saw_new = 1;
            end else begin
              check(!saw_new, "entry went back to the old value");
              check({rt_rd_rclass, rt_rd_offsets} == old_entry, "entry neither old nor new");
            end
          end
        end
      join
      rt_rd_en <= 1'b0;
      check(saw_new, "new entry seen");
      check(seen_new_cycle >= 0 && seen_new_cycle <= b_first_cycle,
            $sformatf("new entry seen in cycle %0d, BVALID in %0d", seen_new_cycle, b_first_cycle));
      read_check(13'(13'h1000 + 8 * index));
      read_check(13'(13'h1004 + 8 * index));
    end
    // A table read over AXI waits while the sequencer reads, then completes.
    begin
      bit [31:0] value;
      bit [1:0] resp;
      int index = $urandom_range(0, 127);
      rt_rd_en <= 1'b1;
      fork
        axi_read(13'(12'h404 + 8 * index), value, resp);
        begin
          idle(30);
          rt_rd_en <= 1'b0;
        end
      join
      check(value == exp_rt_word1[index] && resp == OKAY, "table read after sequencer reads");
    end
  endtask

  // RETRY_ENTRY reads while the sequencer reads the table at most every other cycle, as it
  // does in the block. Each read's latency from its AR handshake to RVALID is measured here and
  // may exceed the latency without sequencer reads by one cycle, the wait bound of the
  // interface note. The test fails unless some read waited that cycle.
  localparam int TableReadWaitBound = 1;

  task automatic table_read_timed(input int word, input bit extension, output bit [31:0] value,
                                  output int latency);
    longint ar_cycle;
    arvalid <= 1'b1;
    araddr  <= 13'((extension ? 13'h1000 : 13'h0400) + 4 * word);
    rready  <= 1'b1;
    do @(posedge clk); while (!(arvalid && arready));
    ar_cycle = cycle;
    arvalid <= 1'b0;
    araddr  <= $urandom;
    do @(posedge clk); while (!rvalid);
    latency = int'(cycle - ar_cycle);
    value = rdata;
    check(rresp == OKAY, "table read response");
    rready <= 1'b0;
    @(posedge clk);
  endtask

  task automatic test_table_read_wait();
    int base_latency = -1;
    int longest = 0;
    int waited = 0;
    bit sequencer_on = 0;
    bit stop = 0;
    for (int n = 0; n < 16; n++) begin
      int index = $urandom_range(0, 127);
      write_check(13'(13'h1000 + 8 * index), $urandom);
      write_check(13'(13'h1004 + 8 * index), $urandom);
      write_check(13'(12'h400 + 8 * index), $urandom);
      write_check(13'(12'h404 + 8 * index), $urandom);
    end
    fork
      // Sequencer reads, never in two consecutive cycles, with idle cycles drawn at random
      begin
        bit last = 0;
        while (!stop) begin
          bit read = sequencer_on && !last && ($urandom_range(0, 3) != 0);
          rt_rd_en <= read;
          rt_rd_class <= 2'($urandom);
          rt_rd_entry <= 5'($urandom);
          last = read;
          @(posedge clk);
        end
        rt_rd_en <= 1'b0;
      end
      begin
        for (int n = 0; n < 400; n++) begin
          int word = $urandom_range(0, 255);
          bit extension = (n % 2 == 1);
          int latency;
          bit [31:0] value;
          bit [31:0] want;
          sequencer_on = (n >= 8);
          idle($urandom_range(0, 3));
          table_read_timed(word, extension, value, latency);
          if (extension) want = exp_rt_ext[word%2][word/2];
          else want = (word % 2) ? exp_rt_word1[word/2] : exp_rt_word0[word/2];
          check(value == want, $sformatf("table word %0d extension %0d = %08h want %08h", word,
                                         extension, value, want));
          if (n < 8) begin
            check(base_latency < 0 || latency == base_latency, "latency without sequencer reads");
            base_latency = latency;
          end else begin
            if (latency > longest) longest = latency;
            if (latency == base_latency + TableReadWaitBound) waited++;
            check(latency <= base_latency + TableReadWaitBound,
                  $sformatf("table read took %0d cycles, %0d without sequencer reads", latency,
                            base_latency));
          end
        end
        stop = 1;
      end
    join
    $display("table reads: %0d cycles without sequencer reads, longest %0d beside them, %0d waited",
             base_latency, longest, waited);
    $display("METRIC regs_table_read_wait_cycles %0d", longest - base_latency);
    check(waited > 0, "no table read waited for a sequencer read");
  endtask

  // Firmware and the sequencer write sticky entries in the same cycle. The sequencer's write
  // goes to the table of its mode and its value is kept when firmware writes the same die of
  // that table. A firmware write to the other table, or to another die, takes effect. The
  // write takes effect in the cycle after the later of its AW and W handshakes.
  task automatic test_sticky_race();
    int kinds[4] = '{default: 0};
    for (int n = 0; n < 64; n++) begin
      int die = $urandom_range(0, 31);
      int other = (die + 1 + $urandom_range(0, 30)) % 32;
      bit [4:0] fw_value = 5'($urandom);
      bit [4:0] hw_value = 5'($urandom);
      bit same_die = (n % 2 == 0);
      bit fw_qlc = n[1];
      bit hw_qlc = n[2];
      int hw_die = same_die ? die : other;
      bit [12:0] addr = 13'((fw_qlc ? 12'h180 : 12'h100) + 4 * die);
      void'(model_write(addr, {27'd0, fw_value}, 4'hf));
      fork
        begin
          bit [1:0] resp;
          axi_write(addr, {27'd0, fw_value}, 4'hf, resp);
          check(resp == OKAY, "sticky write response");
        end
        begin
          bit aw_done = 0;
          bit w_done = 0;
          while (!(aw_done && w_done)) begin
            @(posedge clk);
            aw_done |= awvalid && awready;
            w_done |= wvalid && wready;
          end
          sticky_wr_en <= 1'b1;
          sticky_wr_mode <= hw_qlc;
          sticky_wr_die <= 5'(hw_die);
          sticky_wr_entry <= hw_value;
          check_before_response("sticky write");
          sticky_wr_en <= 1'b0;
          check_response_follows("sticky write");
        end
      join
      if (hw_qlc) exp_sticky_qlc[hw_die] = hw_value;
      else exp_sticky[hw_die] = hw_value;
      if (same_die) kinds[{fw_qlc == hw_qlc, 1'b1}]++;
      idle(1);
      check_outputs($sformatf("sticky race, firmware %s die %0d, sequencer %s die %0d",
                              fw_qlc ? "QLC" : "TLC", die, hw_qlc ? "QLC" : "TLC", hw_die));
      read_check(13'(12'h100 + 4 * die));
      read_check(13'(12'h180 + 4 * die));
      read_check(13'(12'h100 + 4 * hw_die));
      read_check(13'(12'h180 + 4 * hw_die));
    end
    check(kinds[3] > 0 && kinds[1] > 0, "same die met in one table and across tables");
  endtask

  // A write and a read of the same register, with the AR handshake one cycle before, in the
  // cycle of, or one cycle after the later of the AW and W handshakes. The read takes the
  // register's value in the cycle after its handshake and the write takes effect in the cycle
  // after its later handshake, so the first two return the value before the write and the third
  // the new one. Each handshake is checked at its edge, so every seed reaches the case.
  task automatic test_same_cycle();
    bit [12:0] addresses[$];
    addresses = '{12'h008, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h034,
                  12'h03C, 12'h040, 12'h044, 12'h048, 12'h054, 12'h058, 12'h05C, 12'h800};
    for (int n = 0; n < 4; n++) begin
      addresses.push_back(13'(12'h100 + 4 * $urandom_range(0, 31)));
      addresses.push_back(13'(12'h180 + 4 * $urandom_range(0, 31)));
      addresses.push_back(13'(12'h200 + 4 * $urandom_range(0, 31)));
    end
    foreach (addresses[a]) begin
      for (int offset = -1; offset <= 1; offset++) begin
        for (int order = 0; order < 3; order++) begin
          bit [12:0] addr = addresses[a];
          bit [31:0] data = $urandom;
          bit [ 3:0] strb = ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hf;
          bit [31:0] old_value;
          bit [31:0] new_value;
          bit [ 1:0] old_resp;
          bit [ 1:0] new_resp;
          bit [ 1:0] want_b;
          bit [31:0] value;
          bit [ 1:0] resp;
          bit        b_seen;
          bit        r_seen;
          // The write edge is 4, the AR edge 4 + offset, and the earlier half of the write
          // comes at edge 2 (order 0 AW first, 1 W first, 2 both at edge 4).
          int        aw_edge = (order == 0) ? 2 : 4;
          int        w_edge = (order == 1) ? 2 : 4;
          int        ar_edge = 4 + offset;

          if (addr == 12'h010) begin
            err_write_framing <= 1'b1;
            err_no_read_id <= 1'b1;
            @(posedge clk);
            err_write_framing <= 1'b0;
            err_no_read_id <= 1'b0;
            exp_error |= 4'b1100;
          end
          idle(2);
          @(negedge clk);
          check(awready && wready && arready && !bvalid && !rvalid, "port idle before the race");
          expected_read(addr, old_value, old_resp);
          want_b = model_write(addr, data, strb);
          expected_read(addr, new_value, new_resp);
          b_seen = 0;
          r_seen = 0;
          bready = 1'b1;
          rready = 1'b1;
          // Step k sets what edge k + 1 samples, and reads what edge k left.
          for (int step = 0; step < 10; step++) begin
            awvalid = (step + 1 == aw_edge);
            awaddr  = addr;
            wvalid  = (step + 1 == w_edge);
            wdata   = data;
            wstrb   = strb;
            arvalid = (step + 1 == ar_edge);
            araddr  = addr;
            if (step + 1 == aw_edge) check(awready, "AW taken at its edge");
            if (step + 1 == w_edge) check(wready, "W taken at its edge");
            if (step + 1 == ar_edge) check(arready, "AR taken at its edge");
            if (bvalid) begin
              b_seen = 1;
              check(bresp == want_b, $sformatf("race write %03h resp %0d want %0d", addr, bresp,
                                               want_b));
            end
            if (rvalid) begin
              r_seen = 1;
              value  = rdata;
              resp   = rresp;
            end
            @(negedge clk);
          end
          bready = 1'b0;
          rready = 1'b0;
          check(b_seen && r_seen, $sformatf("race at %03h answered", addr));
          if (offset <= 0) begin
            check(value == old_value && resp == old_resp, $sformatf(
                  "read %03h at offset %0d = %08h want the old value %08h", addr, offset, value,
                  old_value));
          end else begin
            check(value == new_value && resp == new_resp, $sformatf(
                  "read %03h at offset %0d = %08h want the new value %08h", addr, offset, value,
                  new_value));
          end
          check_outputs($sformatf("after the race at %03h", addr));
        end
      end
    end
  endtask

  // SETTINGS ACROSS THE WRITE CYCLE
  // A write with its later handshake in cycle H takes effect in H + 1. The settings that a unit
  // samples in the cycle of its event show the new value from H + 1, so that an event in H + 1
  // sees the write and one in H does not. CRC_INSERT, SOFT_DELTA, SOFT_DELTA_QLC and
  // READ_TIMEOUT are taken by their units a cycle after the event, so they show it from H + 2,
  // as do irq and BVALID, and an ID_RETIRE write pulses the retire in H + 2 alone.
  localparam integer PASS_W = 3 + 6 + 4 + 2 + 16 + 16 + 5 + 32 + 160 + 1 + 5 + 16 + 72 + 160 + 160 + 4
      + 32;
  localparam integer HELD_W = 1 + 8 + 8 + 32;

  function automatic bit [PASS_W-1:0] expected_pass();
    bit [159:0] llr;
    bit [159:0] sticky;
    bit [159:0] sticky_qlc;
    for (int i = 0; i < 32; i++) begin
      llr[i*5+:5] = exp_llr[i];
      sticky[i*5+:5] = exp_sticky[i];
      sticky_qlc[i*5+:5] = exp_sticky_qlc[i];
    end
    return {exp_control[2:0], exp_decode[5:0], exp_decode[11:8], exp_decode[17:16],
            exp_syn_ceiling[15:0], exp_erased[15:0], exp_retry[4:0], exp_stripe, llr,
            exp_bf_config[0], exp_bf_config[12:8], exp_bf_config[31:16],
            exp_bf_threshold[0][23:0], exp_bf_threshold[1][23:0], exp_bf_threshold[2][23:0],
            sticky, sticky_qlc, exp_class_mode, exp_ns_format};
  endfunction

  function automatic bit [PASS_W-1:0] actual_pass();
    return {cfg_rebuild_en, cfg_soft_en, cfg_enable, cfg_max_iter, cfg_stall_iters, cfg_offset,
            cfg_syn_ceiling, cfg_erased_threshold, cfg_retry_limit, cfg_stripe_mask,
            cfg_llr_tables, cfg_bf_enable, cfg_bf_max_iter, cfg_bf_weight_limit,
            cfg_bf_threshold_w4, cfg_bf_threshold_w3, cfg_bf_threshold_w2, sticky_table,
            sticky_qlc_table, cfg_class_mode, cfg_ns_format};
  endfunction

  function automatic bit [HELD_W-1:0] expected_held();
    return {exp_control[3], exp_retry[15:8], exp_soft_qlc[7:0], exp_timeout};
  endfunction

  function automatic bit [HELD_W-1:0] actual_held();
    return {cfg_crc_insert, cfg_soft_delta, cfg_soft_delta_qlc, cfg_read_timeout};
  endfunction

  task automatic test_settings_cycle();
    bit [12:0] addresses[$];
    int changed_pass = 0;
    int changed_held = 0;
    int changed_irq = 0;
    addresses = '{12'h008, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h034,
                  12'h038, 12'h03C, 12'h040, 12'h044, 12'h048, 12'h054, 12'h058, 12'h05C};
    for (int n = 0; n < 6; n++) begin
      addresses.push_back(13'(12'h100 + 4 * $urandom_range(0, 31)));
      addresses.push_back(13'(12'h180 + 4 * $urandom_range(0, 31)));
      addresses.push_back(13'(12'h200 + 4 * $urandom_range(0, 31)));
    end
    foreach (addresses[a]) begin
      for (int order = 0; order < 3; order++) begin
        bit [12:0] addr = addresses[a];
        bit [31:0] old_value;
        bit [ 1:0] old_resp;
        bit [31:0] data;
        bit [ 3:0] strb = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hf;
        bit [PASS_W-1:0] old_pass;
        bit [PASS_W-1:0] new_pass;
        bit [HELD_W-1:0] old_held;
        bit [HELD_W-1:0] new_held;
        bit old_irq;
        bit new_irq;
        bit retire_want;
        // The later handshake is at edge 4, so cycle H is the one that edge 4 ends and is
        // seen at step 3. The earlier half comes at edge 2 unless both come together.
        int aw_edge = (order == 0) ? 2 : 4;
        int w_edge = (order == 1) ? 2 : 4;

        // Two ERROR bits are set so that IRQ_ENABLE and ERROR writes move irq.
        err_write_framing <= 1'b1;
        err_no_read_id <= 1'b1;
        @(posedge clk);
        err_write_framing <= 1'b0;
        err_no_read_id <= 1'b0;
        exp_error |= 4'b1100;
        idle(2);
        @(negedge clk);
        check(awready && wready && !bvalid, "port idle before the write");
        expected_read(addr, old_value, old_resp);
        old_irq = |(exp_error & exp_irq_enable);
        data = ~old_value;
        // ERROR is cleared whole, and IRQ_ENABLE turns irq over.
        if (addr == 12'h010 || addr == 12'h014) strb = 4'hf;
        if (addr == 12'h010) data = 32'hf;
        if (addr == 12'h014) data = old_irq ? 32'h0 : 32'hf;
        old_pass = expected_pass();
        old_held = expected_held();
        void'(model_write(addr, data, strb));
        new_pass = expected_pass();
        new_held = expected_held();
        new_irq = |(exp_error & exp_irq_enable);
        retire_want = (addr == 12'h038) && strb[0];
        if (new_pass != old_pass) changed_pass++;
        if (new_held != old_held) changed_held++;
        if (new_irq != old_irq) changed_irq++;
        bready = 1'b1;
        for (int step = 0; step < 9; step++) begin
          string where = $sformatf("write %03h strobes %h order %0d, cycle H %s %0d", addr, strb,
                                   order, (step < 3) ? "-" : "+", (step < 3) ? 3 - step : step - 3);
          awvalid = (step + 1 == aw_edge);
          awaddr  = addr;
          wvalid  = (step + 1 == w_edge);
          wdata   = data;
          wstrb   = strb;
          if (step + 1 == aw_edge) check(awready, "AW taken at its edge");
          if (step + 1 == w_edge) check(wready, "W taken at its edge");
          check(actual_pass() == ((step >= 4) ? new_pass : old_pass),
                {where, ": settings sampled in the event's cycle"});
          check(actual_held() == ((step >= 5) ? new_held : old_held),
                {where, ": settings taken a cycle after the event"});
          check(irq == ((step >= 5) ? new_irq : old_irq), {where, ": irq"});
          check(bvalid == (step >= 5 && step < 6), {where, ": BVALID"});
          check(retire_valid == (retire_want && step == 5), {where, ": retire pulse"});
          if (retire_valid) check(retire_tag == data[5:0], {where, ": retire tag"});
          @(negedge clk);
        end
        bready = 1'b0;
        check_outputs($sformatf("after the write to %03h", addr));
      end
    end
    $display("INFO %0d writes changed a setting sampled in its cycle, %0d one taken a cycle later, %0d irq",
             changed_pass, changed_held, changed_irq);
    check(changed_pass > 0 && changed_held > 0 && changed_irq > 0,
          "every kind of setting changed across its write cycle");
  endtask

  // Reset with traffic pending, and an access in the first cycle after reset.
  task automatic test_reset();
    bit [31:0] value;
    bit [1:0] resp;
    write_check(12'h008, 32'h1);
    write_check(12'h020, 32'h0002_0305);
    write_check(12'h03C, 32'h0123_0400);
    write_check(12'h048, 32'h0012_3456);
    bf_events(20);
    write_check(12'h400, 32'h1111_2222);
    write_check(12'h404, 32'h0133_4455);
    write_check(12'h13C, 32'h1f);
    write_check(12'h800, 32'h0000_1f0f);
    fork
      begin
        awvalid <= 1'b1;
        awaddr  <= 12'h024;
        wvalid  <= 1'b1;
        wdata   <= 32'h55;
        wstrb   <= 4'hf;
        arvalid <= 1'b1;
        araddr  <= 12'h020;
        @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        awvalid <= 1'b1;
        arvalid <= 1'b1;
        wvalid  <= 1'b1;
        repeat (5) begin
          @(posedge clk);
          check(!awready && !wready && !arready && !bvalid && !rvalid,
                "ports quiet in reset");
        end
        awaddr <= 12'h024;
        wdata  <= 32'h77;
        araddr <= 12'h020;
        rst_n  <= 1'b1;
        model_reset();
        @(posedge clk);
        check(awready && wready && arready, "access taken in the first cycle after reset");
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        arvalid <= 1'b0;
        bready  <= 1'b1;
        rready  <= 1'b1;
        void'(model_write(12'h024, 32'h77, 4'hf));
        while (!(bvalid && rvalid)) begin
          @(posedge clk);
          if (rvalid) begin
            value = rdata;
            resp  = rresp;
          end
          if (bvalid) check(bresp == OKAY, "write after reset response");
        end
        bready <= 1'b0;
        rready <= 1'b0;
        @(posedge clk);
        check(value == 32'h0001_0314 && resp == OKAY, "read after reset sees the default");
      end
    join
    check_outputs("after reset");
    read_all();
  endtask

  // PIPELINED WRITES
  // An AXI master may present the next write's address and data while the previous response
  // is still held. They must wait at the port and leave the earlier write's data alone.
  task automatic test_pipelined_writes(int count);
    bit [12:0] first_addr;
    bit [12:0] second_addr;
    bit [31:0] first_data;
    bit [31:0] second_data;
    bit [ 1:0] first_want;
    bit [ 1:0] second_want;
    for (int n = 0; n < count; n++) begin
      first_addr  = ($urandom_range(0, 1) == 1) ? 12'h024 : 12'h028;
      second_addr = (first_addr == 12'h024) ? 12'h028 : 12'h024;
      first_data  = $urandom;
      second_data = $urandom;
      first_want  = model_write(first_addr, first_data, 4'hf);
      second_want = model_write(second_addr, second_data, 4'hf);
      bready <= 1'b0;

      // Half the time the first write's data leads its address, and the second write's data
      // is presented before the first address arrives.
      if ((n % 2) == 0) begin
        fork
          send_aw(first_addr, $urandom_range(3, 6));
          begin
            send_w(first_data, 4'hf, 0);
            wvalid <= 1'b1;
            wdata  <= second_data;
            wstrb  <= 4'hf;
          end
        join
      end else begin
        fork
          send_aw(first_addr, 0);
          send_w(first_data, 4'hf, 0);
        join
        wvalid <= 1'b1;
        wdata  <= second_data;
        wstrb  <= 4'hf;
      end
      awvalid <= 1'b1;
      awaddr  <= second_addr;
      idle($urandom_range(2, 6));
      while (!bvalid) @(posedge clk);
      check(bresp == first_want, "pipelined first write response");
      bready <= 1'b1;
      @(posedge clk);
      bready <= 1'b0;
      fork
        begin
          while (!(awvalid && awready)) @(posedge clk);
          awvalid <= 1'b0;
        end
        begin
          while (!(wvalid && wready)) @(posedge clk);
          wvalid <= 1'b0;
        end
      join
      while (!bvalid) @(posedge clk);
      check(bresp == second_want, "pipelined second write response");
      bready <= 1'b1;
      @(posedge clk);
      bready <= 1'b0;
      read_check(first_addr);
      read_check(second_addr);
    end
  endtask

  // CELL MODES AND STATUS
  // SOFT_QLC holds SOFT_DELTA_QLC in bits 7:0 and resets to 2. CAPABILITY bit 22 is set in
  // every build.
  task automatic test_soft_qlc();
    bit [31:0] value;
    bit [ 1:0] resp;
    axi_read(12'h004, value, resp);
    check(resp == OKAY && value[22] && value[31:24] == '0, $sformatf(
          "CAPABILITY %08h has SOFT_QLC", value));
    axi_read(12'h058, value, resp);
    check(resp == OKAY && value == 32'h0000_0002, $sformatf("SOFT_QLC reset %08h", value));
    check(cfg_soft_delta_qlc == 8'd2, "cfg_soft_delta_qlc reset");
    check_outputs("SOFT_QLC after reset");

    // Every strobe pattern, then bits above the field
    for (int strb = 0; strb < 16; strb++) begin
      write_check(12'h058, $urandom, 4'(strb));
      check_outputs($sformatf("after SOFT_QLC write strobes %h", strb));
      read_check(12'h058);
    end
    write_check(12'h058, 32'hffff_ffff);
    axi_read(12'h058, value, resp);
    check(resp == OKAY && value == 32'h0000_00ff, $sformatf("SOFT_QLC reads %08h", value));

    // RETRY and SOFT_QLC leave each other's soft step alone.
    write_check(12'h058, 32'h0000_0011);
    write_check(12'h02C, 32'h0000_0a05);
    check(cfg_soft_delta_qlc == 8'h11 && cfg_soft_delta == 8'h0a, "RETRY write keeps SOFT_QLC");
    write_check(12'h058, 32'h0000_0022);
    check(cfg_soft_delta_qlc == 8'h22 && cfg_soft_delta == 8'h0a, "SOFT_QLC write keeps RETRY");
    read_check(12'h02C);
    read_check(12'h058);

    read_check(12'h058);
    read_all();
  endtask

  // NS_FORMAT holds one format bit per namespace and resets to 0 (4 KiB). CAPABILITY bit 23 is
  // set in every build, and 0x060 is the first unmapped word of the control space.
  task automatic test_ns_format();
    bit [31:0] value;
    bit [ 1:0] resp;
    axi_read(12'h000, value, resp);
    check(resp == OKAY && value == 32'h504C_5312, $sformatf("ID %08h, version 1.2", value));
    axi_read(12'h004, value, resp);
    check(resp == OKAY && value[23] && value[31:24] == '0, $sformatf(
          "CAPABILITY %08h has FORMAT_2K", value));
    axi_read(12'h05C, value, resp);
    check(resp == OKAY && value == 32'h0, $sformatf("NS_FORMAT reset %08h", value));
    check(cfg_ns_format == 32'h0, "cfg_ns_format reset");
    check_outputs("NS_FORMAT after reset");

    // Every strobe pattern, every namespace alone, then all of them
    for (int strb = 0; strb < 16; strb++) begin
      write_check(12'h05C, $urandom, 4'(strb));
      check_outputs($sformatf("after NS_FORMAT write strobes %h", strb));
      read_check(12'h05C);
    end
    for (int ns = 0; ns < 32; ns++) begin
      write_check(12'h05C, 32'(1) << ns);
      check_outputs($sformatf("namespace %0d 2 KiB", ns));
      read_check(12'h05C);
    end
    write_check(12'h05C, 32'hffff_ffff);
    axi_read(12'h05C, value, resp);
    check(resp == OKAY && value == 32'hffff_ffff, $sformatf("NS_FORMAT reads %08h", value));

    // CLASS_MODE and NS_FORMAT leave each other alone.
    write_check(12'h054, 32'h0000_0005);
    check(cfg_ns_format == 32'hffff_ffff && cfg_class_mode == 4'h5, "CLASS_MODE keeps NS_FORMAT");
    write_check(12'h05C, 32'h8000_0001);
    check(cfg_ns_format == 32'h8000_0001 && cfg_class_mode == 4'h5, "NS_FORMAT keeps CLASS_MODE");

    // The unmapped word above NS_FORMAT
    axi_write(12'h060, 32'hffff_ffff, 4'hf, resp);
    check(resp == SLVERR, "write 060 answers SLVERR");
    axi_read(12'h060, value, resp);
    check(resp == SLVERR && value == '0, $sformatf("read 060 = %08h resp %0d", value, resp));
    check_outputs("after the unmapped accesses");
    read_check(12'h05C);
    read_all();
  endtask

  // CLASS_MODE holds one bit per class and resets to 0. STATUS shows the active-job count in
  // bits 6:0 and the per-class active bits in 11:8, with bit 7 and bits 31:12 zero.
  task automatic test_class_mode();
    read_check(12'h054);
    check(cfg_class_mode == 4'h0, "CLASS_MODE resets to TLC for every class");
    for (int n = 0; n < 24; n++) begin
      bit [31:0] data = $urandom;
      bit [3:0] strb = (n % 3 == 0) ? 4'($urandom) : 4'hf;
      class_active <= 4'($urandom);
      active_jobs <= 7'($urandom_range(0, 64));
      write_check(12'h054, data, strb);
      check_outputs($sformatf("after CLASS_MODE write %08h strobes %h", data, strb));
      read_check(12'h054);
      read_check(12'h00C);
    end
    // Every class alone, set and cleared while a job of that class is active
    for (int c = 0; c < 4; c++) begin
      class_active <= 4'(1 << c);
      write_check(12'h054, 32'(1 << c));
      check_outputs($sformatf("class %0d QLC", c));
      read_check(12'h00C);
      write_check(12'h054, 32'h0);
      check_outputs($sformatf("class %0d TLC", c));
    end
    class_active <= 4'hf;
    active_jobs <= 7'd64;
    @(posedge clk);
    read_check(12'h00C);
    class_active <= '0;
    active_jobs <= '0;
    @(posedge clk);
    read_check(12'h00C);
  endtask

  // Checks one entry at the sequencer port and in both register windows.
  task automatic check_entry(input int index, input string where);
    bit [121:0] entry;
    rt_read(index, entry);
    check(entry == exp_entry(index), $sformatf("%s: entry %0d at the sequencer port %h want %h",
                                               where, index, entry, exp_entry(index)));
    read_check(13'(12'h400 + 8 * index));
    read_check(13'(12'h404 + 8 * index));
    read_check(13'(13'h1000 + 8 * index));
    read_check(13'(13'h1004 + 8 * index));
  endtask

  // Levels as the interface note lays them out: level k + 1 in bits 8k + 7 to 8k
  function automatic bit [119:0] random_levels();
    bit [119:0] levels;
    for (int k = 0; k < 15; k++) levels[8*k+:8] = 8'($urandom_range(1, 255));
    return levels;
  endfunction

  // QLC firmware order: extension word 0, extension word 1, word 0, word 1
  task automatic write_entry_qlc(input int index, input bit [119:0] levels, input int rclass);
    write_check(13'(13'h1000 + 8 * index), levels[87:56]);
    write_check(13'(13'h1004 + 8 * index), levels[119:88]);
    write_check(13'(12'h400 + 8 * index), levels[31:0]);
    write_check(13'(12'h404 + 8 * index), {6'd0, 2'(rclass), levels[55:32]});
  endtask

  task automatic write_entry_plain(input int index, input bit [55:0] levels, input int rclass);
    write_check(13'(12'h400 + 8 * index), levels[31:0]);
    write_check(13'(12'h404 + 8 * index), {6'd0, 2'(rclass), levels[55:32]});
  endtask

  // RELEASE 1.0 FIRMWARE BESIDE QLC ENTRIES
  task automatic test_qlc_entries();
    int index;
    bit [119:0] levels;
    bit [121:0] want;
    bit [121:0] entry;
    // A QLC entry stores all fifteen levels, in the layout typed here from the interface note.
    for (int n = 0; n < 24; n++) begin
      index  = $urandom_range(0, 127);
      levels = random_levels();
      write_entry_qlc(index, levels, n % 4);
      rt_read(index, entry);
      want = {2'(n % 4), levels};
      check(entry == want, $sformatf("QLC entry %0d %h want %h", index, entry, want));
      check_entry(index, "QLC entry");
    end

    // An entry written the release 1.0 way after a QLC entry reads zero levels 8 to 15.
    for (int n = 0; n < 12; n++) begin
      index  = $urandom_range(0, 127);
      levels = random_levels();
      write_entry_qlc(index, levels, 1);
      check(exp_rt_ext[0][index] != 0 && exp_rt_ext[1][index] != 0, "QLC entry has levels 8-15");
      write_entry_plain(index, random_levels() >> 64, 2);
      rt_read(index, entry);
      check(entry[119:56] == '0, $sformatf("1.0 entry %0d after a QLC entry: levels 8-15 %h",
                                           index, entry[119:56]));
      check_entry(index, "1.0 entry after a QLC entry");
      // And a 1.0 entry at another index after a QLC commit
      write_entry_qlc(index, levels, 3);
      index = (index + 1 + $urandom_range(0, 126)) % 128;
      write_entry_plain(index, random_levels() >> 64, 0);
      rt_read(index, entry);
      check(entry[119:56] == '0, $sformatf("1.0 entry %0d after a QLC commit: levels 8-15 %h",
                                           index, entry[119:56]));
      check_entry(index, "1.0 entry after a QLC commit");
    end

    // Extension words without a word-1 write change no entry, in either window or at the port.
    for (int n = 0; n < 8; n++) begin
      index = $urandom_range(0, 127);
      write_entry_qlc(index, random_levels(), 2);
      write_check(13'(13'h1000 + 8 * index), $urandom);
      write_check(13'(13'h1004 + 8 * index), $urandom);
      write_check(13'(12'h400 + 8 * index), $urandom);
      check_entry(index, "extension words and word 0 without word 1");
      for (int k = 0; k < 4; k++) check_entry($urandom_range(0, 127), "other entry");
      // The staged words go with the next word-1 write, whatever entry it addresses.
      index = $urandom_range(0, 127);
      write_check(13'(12'h404 + 8 * index), $urandom);
      check_entry(index, "word 1 after staged extension words");
    end

    // A partial-strobe extension write changes nothing and answers SLVERR. The staging word it
    // addressed keeps the value of the last full write, and no entry changes.
    for (int n = 0; n < 12; n++) begin
      bit [3:0] strb;
      bit [1:0] resp;
      index = $urandom_range(0, 127);
      do strb = 4'($urandom); while (strb == 4'hf);
      write_entry_qlc(index, random_levels(), 1);
      if (n % 2 == 0) write_check(13'(13'h1000 + 8 * index), $urandom);
      axi_write(13'(13'h1000 + 8 * index + 4 * (n % 3 == 0)), $urandom, strb, resp);
      check(resp == SLVERR, $sformatf("partial-strobe extension write %h answers %0d", strb, resp));
      axi_write(13'(13'h1004 + 8 * index), $urandom, strb, resp);
      check(resp == SLVERR, "partial-strobe extension word 1 write answers SLVERR");
      check_entry(index, "after partial-strobe extension writes");
      write_check(13'(12'h404 + 8 * index), $urandom);
      check_entry(index, "word 1 after partial-strobe extension writes");
    end
  endtask

  // WRITTEN FLAGS ACROSS RESET
  // Entries programmed in both windows read as zero after reset, at the sequencer port and
  // over the register port, from the first cycle after reset. Every staging word is cleared.
  task automatic test_written();
    bit [121:0] entry;
    bit [31:0] value;
    bit [1:0] resp;
    int first_index;
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < 32; n++) write_entry_qlc($urandom_range(0, 127), random_levels(), n % 4);
      first_index = $urandom_range(0, 127);
      write_entry_qlc(first_index, random_levels(), 3);
      write_check(13'h1000, 32'hffff_ffff);
      write_check(13'h1004, 32'h8080_8080);

      // Reset with the sequencer reading and a register read waiting
      fork
        begin
          rt_rd_en <= 1'b1;
          rt_rd_class <= 2'(first_index >> 5);
          rt_rd_entry <= 5'(first_index);
          arvalid <= 1'b1;
          araddr <= 13'(13'h1000 + 8 * first_index);
          @(posedge clk);
          rst_n <= 1'b0;
          idle(1 + round);
          // An access and a table read in the first cycle after reset
          arvalid <= 1'b1;
          araddr <= 13'(13'h1004 + 8 * first_index);
          rst_n <= 1'b1;
          model_reset();
          @(posedge clk);
          check(arready, "register read taken in the first cycle after reset");
          arvalid <= 1'b0;
          rt_rd_en <= 1'b0;
          rready <= 1'b1;
          @(posedge clk);
          check({rt_rd_rclass, rt_rd_offsets} == '0, $sformatf(
                "entry %0d read in the first cycle after reset", first_index));
          while (!rvalid) @(posedge clk);
          check(rdata == 32'd0 && rresp == OKAY, $sformatf(
                "extension word of entry %0d in the first cycle after reset = %08h", first_index,
                rdata));
          @(posedge clk);
          rready <= 1'b0;
        end
      join
      for (int i = 0; i < 128; i++) begin
        rt_read(i, entry);
        check(entry == '0, $sformatf("entry %0d after reset at the sequencer port", i));
      end
      for (int i = 0; i < 128; i += 1 + round) begin
        read_check(13'(12'h400 + 8 * i));
        read_check(13'(12'h404 + 8 * i));
        read_check(13'(13'h1000 + 8 * i));
        read_check(13'(13'h1004 + 8 * i));
      end
      // The word-0 staging written before the reset is gone too, so a word-1 write alone stores
      // zero levels 1 to 4.
      write_check(13'(12'h404 + 8 * first_index), $urandom());
      check_entry(first_index, "word 1 alone after reset");
      rt_read(first_index, entry);
      check(entry[31:0] == '0, "word-0 staging cleared by reset");
      // The staging written before the reset is gone, so a 1.0 entry gets zero levels 8 to 15.
      write_entry_plain(first_index, random_levels() >> 64, 1);
      check_entry(first_index, "1.0 entry after reset");
      rt_read(first_index, entry);
      check(entry[119:56] == '0, "extension staging cleared by reset");
      check_entry((first_index + 1) % 128, "unwritten neighbour after reset");
    end
  endtask

  // RETRY TABLE READS AROUND WORD-1 STORES
  // With R the cycle in which RVALID rises, a read of either window returns the entry as stored
  // by every word-1 write whose later handshake came before R - 3, and by none later. RVALID
  // rises 3 to 6 cycles after the AR handshake, and at most 4 when no store takes effect while
  // the read waits, because the sequencer reads the table at most every other cycle.
  localparam int TableReadShortest = 3;
  localparam int TableReadLongest = 6;
  localparam int TableReadNoStore = 4;
  localparam int TableSeenBefore = 3;  // seen when the handshake is before R - 3

  // Word 0, word 1, extension word 0 and extension word 1, from bit 0 up
  function automatic bit [127:0] entry_words(int index);
    return {exp_rt_ext[1][index], exp_rt_ext[0][index], exp_rt_word1[index], exp_rt_word0[index]};
  endfunction

  function automatic bit [12:0] table_address(int index, int word);
    return 13'(((word < 2) ? 13'h0400 : 13'h1000) + 8 * index + 4 * (word % 2));
  endfunction

  // Writes of one burst, and the stores among them
  bit [12:0] burst_addr[$];
  bit [31:0] burst_data[$];
  bit [3:0] burst_strb[$];
  bit [1:0] burst_resp[$];
  int burst_store[$];  // position in the store lists, or -1
  longint store_handshake[$];
  int store_index[$];
  bit [127:0] store_words[$];  // the entry as the store leaves it

  int table_latency[7];
  int table_edge_seen;  // stores in R - 4 that changed the word read
  int table_edge_unseen;  // stores in R - 3 that changed the word read
  int table_late_unseen;  // stores in R - 2 that changed the word read
  int table_at_ar[int];  // stores of the read entry by handshake less the AR handshake

  task automatic burst_clear();
    burst_addr.delete();
    burst_data.delete();
    burst_strb.delete();
    burst_resp.delete();
    burst_store.delete();
    store_handshake.delete();
    store_index.delete();
    store_words.delete();
  endtask

  task automatic burst_push(input bit [12:0] addr, input bit [31:0] data, input bit [3:0] strb);
    bit [10:0] word = addr[12:2];
    burst_addr.push_back(addr);
    burst_data.push_back(data);
    burst_strb.push_back(strb);
    burst_resp.push_back(model_write(addr, data, strb));
    if (word >= 11'h100 && word < 11'h200 && word[0] && strb == 4'hf) begin
      int index = (word - 11'h100) >> 1;
      burst_store.push_back(store_index.size());
      store_index.push_back(index);
      store_words.push_back(entry_words(index));
      store_handshake.push_back(-1);
    end else begin
      burst_store.push_back(-1);
    end
  endtask

  // One read of word `word` of entry `target` against the stores of the burst
  task automatic check_table_read(input int target, input int word, input bit [127:0] base,
                                  input longint ar_cycle, input longint r_cycle,
                                  input bit [31:0] value, input bit [1:0] resp,
                                  input string where);
    bit [127:0] want = base;
    bit [127:0] running = base;
    bit store_in_wait = 0;
    longint latency = r_cycle - ar_cycle;
    string what = $sformatf("%s: read of entry %0d word %0d, AR in %0d, RVALID in %0d", where,
                            target, word, ar_cycle, r_cycle);
    check(r_cycle >= 0, {what, ": no RVALID"});
    check(latency >= TableReadShortest && latency <= TableReadLongest,
          $sformatf("%s: RVALID %0d cycles after the AR handshake", what, latency));
    if (latency >= 0 && latency <= TableReadLongest) table_latency[latency]++;
    foreach (store_index[i]) begin
      longint handshake = store_handshake[i];
      int offset;
      if (handshake + 1 > ar_cycle && handshake + 1 < r_cycle) store_in_wait = 1;
      if (store_index[i] != target) continue;
      offset = int'(handshake - ar_cycle);
      if (!table_at_ar.exists(offset)) table_at_ar[offset] = 0;
      table_at_ar[offset]++;
      if (handshake <= ar_cycle) begin
        check(handshake < r_cycle - TableSeenBefore, $sformatf(
              "%s: word-1 write handshaken in %0d, at or before the AR handshake, is not seen",
              what, handshake));
      end
      if (handshake < r_cycle - TableSeenBefore) want = store_words[i];
      if (store_words[i][32*word+:32] != running[32*word+:32]) begin
        if (handshake == r_cycle - TableSeenBefore - 1) table_edge_seen++;
        if (handshake == r_cycle - TableSeenBefore) table_edge_unseen++;
        if (handshake == r_cycle - TableSeenBefore + 1) table_late_unseen++;
      end
      running = store_words[i];
    end
    if (!store_in_wait) begin
      check(latency <= TableReadNoStore, $sformatf(
            "%s: RVALID %0d cycles after the AR handshake with no store during the wait", what,
            latency));
    end
    check(resp == OKAY, {what, ": response"});
    check(value == want[32*word+:32], $sformatf("%s = %08h want %08h (stores: %s)", what, value,
                                               want[32*word+:32], store_list(target)));
  endtask

  function automatic string store_list(int target);
    string text = "";
    foreach (store_index[i]) begin
      if (store_index[i] == target) begin
        text = {text, $sformatf(" %0d", store_handshake[i])};
      end
    end
    return text;
  endfunction

  task automatic table_rule_summary(input string name);
    $display("INFO %s: latencies 3 to 6: %0d %0d %0d %0d, stores in R-4 %0d, R-3 %0d, R-2 %0d",
             name, table_latency[3], table_latency[4], table_latency[5], table_latency[6],
             table_edge_seen, table_edge_unseen, table_late_unseen);
    // The read waits for a store that takes effect in its table cycle, so a store in R - 3 may
    // never be met. It is counted, and R - 2 is the nearest later store required.
    check(table_edge_seen > 0 && table_late_unseen > 0,
          "stores of the read entry met in R - 4 and in R - 2");
    check(table_latency[3] > 0 && table_latency[4] > 0 && table_latency[5] + table_latency[6] > 0,
          "table reads of 3, 4 and more cycles");
    check(table_at_ar.exists(-1) && table_at_ar.exists(0) && table_at_ar.exists(1),
          "stores of the read entry in AR - 1, AR and AR + 1");
  endtask

  task automatic test_table_read_rule(int count);
    bit sequencer_last = 0;
    table_latency = '{default: 0};
    table_edge_seen = 0;
    table_edge_unseen = 0;
    table_late_unseen = 0;
    table_at_ar.delete();
    for (int n = 0; n < count; n++) begin
      int target = $urandom_range(0, 127);
      int word = $urandom_range(0, 3);
      int pattern = $urandom_range(0, 2);  // sequencer off, every other cycle, random
      int groups = $urandom_range(1, 4);
      int read_delay;
      bit [127:0] base = entry_words(target);
      longint aw_taken[$];
      longint w_taken[$];
      longint ar_cycle = -1;
      longint r_cycle = -1;
      bit [31:0] value;
      bit [1:0] resp;
      bit stop = 0;

      // Groups of staging writes and a word-1 write, most of them to the entry read
      burst_clear();
      for (int g = 0; g < groups; g++) begin
        int index = ($urandom_range(0, 4) < 3) ? target : $urandom_range(0, 127);
        bit [3:0] strb = ($urandom_range(0, 19) == 0) ? 4'($urandom_range(0, 14)) : 4'hf;
        if ($urandom_range(0, 2) != 0) begin
          burst_push(table_address(index, 2), $urandom, 4'hf);
          burst_push(table_address(index, 3), $urandom, 4'hf);
        end
        if ($urandom_range(0, 3) != 0) burst_push(table_address(index, 0), $urandom, 4'hf);
        burst_push(table_address(index, 1), $urandom, strb);
      end
      read_delay = $urandom_range(0, 3 * burst_addr.size() + 2);

      fork
        // Sequencer reads, never in two consecutive cycles, also across cases
        begin
          while (!stop) begin
            bit read = (pattern == 1) ? !sequencer_last :
                (pattern == 2) ? (!sequencer_last && $urandom_range(0, 1) == 1) : 1'b0;
            int index = ($urandom_range(0, 2) == 0) ? target : $urandom_range(0, 127);
            rt_rd_en <= read;
            rt_rd_class <= 2'(index >> 5);
            rt_rd_entry <= 5'(index);
            sequencer_last = read;
            @(posedge clk);
          end
        end
        begin
          fork
            // Addresses and data as early as the port takes them. A valid is lowered only
            // before a gap, so that no cycle gets two assignments.
            begin
              foreach (burst_addr[i]) begin
                int gap = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 3);
                if (gap > 0) begin
                  awvalid <= 1'b0;
                  idle(gap);
                end
                awvalid <= 1'b1;
                awaddr  <= burst_addr[i];
                do @(posedge clk); while (!(awvalid && awready));
                aw_taken.push_back(cycle);
              end
              awvalid <= 1'b0;
            end
            begin
              foreach (burst_data[i]) begin
                int gap = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 3);
                if (gap > 0) begin
                  wvalid <= 1'b0;
                  idle(gap);
                end
                wvalid <= 1'b1;
                wdata  <= burst_data[i];
                wstrb  <= burst_strb[i];
                do @(posedge clk); while (!(wvalid && wready));
                w_taken.push_back(cycle);
              end
              wvalid <= 1'b0;
            end
            begin
              foreach (burst_resp[i]) begin
                do begin
                  bready <= ($urandom_range(0, 3) != 0);
                  @(posedge clk);
                end while (!(bvalid && bready));
                check(bresp == burst_resp[i], $sformatf("burst write %04h resp %0d want %0d",
                                                        burst_addr[i], bresp, burst_resp[i]));
              end
            end
            // The read
            begin
              idle(read_delay);
              arvalid <= 1'b1;
              araddr  <= table_address(target, word);
              do @(posedge clk); while (!(arvalid && arready));
              ar_cycle = cycle;
              arvalid <= 1'b0;
              araddr  <= $urandom;
              rready  <= ($urandom_range(0, 1) == 1);
              forever begin
                @(posedge clk);
                if (rvalid && r_cycle < 0) begin
                  r_cycle = cycle;
                  value   = rdata;
                end
                if (rvalid) check(rdata == value, "read data held until its handshake");
                if (rvalid && rready) break;
                rready <= ($urandom_range(0, 2) != 0);
              end
              resp = rresp;
              rready <= 1'b0;
            end
          join
          stop = 1;
        end
      join

      foreach (burst_store[i]) begin
        if (burst_store[i] >= 0) begin
          store_handshake[burst_store[i]] = (aw_taken[i] > w_taken[i]) ? aw_taken[i] : w_taken[i];
        end
      end
      check_table_read(target, word, base, ar_cycle, r_cycle, value, resp,
                       $sformatf("random case %0d, sequencer %0d", n, pattern));
      if (n % 64 == 63) check_entry(target, "after a burst");
    end
    rt_rd_en <= 1'b0;
    bready   <= 1'b0;
    table_rule_summary("table_read_rule");
  endtask

  // Directed corners: one word-1 write whose later handshake comes from AR - 2 to AR + 6, with
  // each order of AW and W, to the entry read or another, with the sequencer idle or reading in
  // every other cycle of either phase.
  task automatic table_corner(input int offset, input int order, input int pattern,
                              input bit same, input int word, input string where);
    int target = $urandom_range(0, 127);
    int index = same ? target : (target + 1 + $urandom_range(0, 126)) % 128;
    int ar_step = 4;
    int later = ar_step + offset;
    int aw_step = (order == 0) ? later - 2 : later;
    int w_step = (order == 1) ? later - 2 : later;
    bit [31:0] word1;
    bit [127:0] base;
    longint aw_cycle = -1;
    longint w_cycle = -1;
    longint ar_cycle = -1;
    longint r_cycle = -1;
    int responses = 0;
    bit [31:0] value;
    bit [1:0] resp;

    // Staged words unlike the entry's own, so that the store changes every word
    for (int staged = 0; staged < 3; staged++) begin
      int word_of = (staged == 2) ? 0 : staged + 2;
      write_check(table_address(index, word_of),
                  32'(entry_words(index) >> (32 * word_of)) ^ 32'($urandom_range(1, 32'hffff)));
    end
    word1 = {6'($urandom_range(0, 63)), exp_rt_word1[index][25:0] ^ 26'($urandom_range(1, 255))};
    base = entry_words(target);
    burst_clear();
    burst_push(table_address(index, 1), word1, 4'hf);
    @(posedge clk);

    for (int step = 0; step < 20; step++) begin
      int seq_index = ($urandom_range(0, 1) == 0) ? target : $urandom_range(0, 127);
      awvalid <= (step >= aw_step) && (aw_cycle < 0);
      awaddr <= table_address(index, 1);
      wvalid <= (step >= w_step) && (w_cycle < 0);
      wdata <= word1;
      wstrb <= 4'hf;
      arvalid <= (step >= ar_step) && (ar_cycle < 0);
      araddr <= table_address(target, word);
      bready <= 1'b1;
      rready <= 1'b1;
      rt_rd_en <= (pattern == 1 && step % 2 == 0) || (pattern == 2 && step % 2 == 1);
      rt_rd_class <= 2'(seq_index >> 5);
      rt_rd_entry <= 5'(seq_index);
      @(posedge clk);
      if (awvalid && awready) aw_cycle = cycle;
      if (wvalid && wready) w_cycle = cycle;
      if (arvalid && arready) ar_cycle = cycle;
      if (bvalid) begin
        responses++;
        check(bresp == OKAY, {where, ": word-1 write response"});
      end
      if (rvalid && r_cycle < 0) begin
        r_cycle = cycle;
        value = rdata;
        resp = rresp;
      end
    end
    awvalid  <= 1'b0;
    wvalid   <= 1'b0;
    arvalid  <= 1'b0;
    bready   <= 1'b0;
    rready   <= 1'b0;
    rt_rd_en <= 1'b0;
    @(posedge clk);
    check(aw_cycle >= 0 && w_cycle >= 0 && ar_cycle >= 0 && responses == 1,
          {where, ": write and read taken, one response"});
    check(((aw_cycle > w_cycle) ? aw_cycle : w_cycle) - ar_cycle == offset,
          $sformatf("%s: later handshake %0d cycles from the AR handshake", where,
                    ((aw_cycle > w_cycle) ? aw_cycle : w_cycle) - ar_cycle));
    store_handshake[0] = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
    check_table_read(target, word, base, ar_cycle, r_cycle, value, resp, where);
  endtask

  task automatic test_table_read_corners();
    table_latency = '{default: 0};
    table_edge_seen = 0;
    table_edge_unseen = 0;
    table_late_unseen = 0;
    table_at_ar.delete();
    for (int pattern = 0; pattern < 3; pattern++) begin
      for (int offset = -2; offset <= 6; offset++) begin
        for (int order = 0; order < 3; order++) begin
          for (int same = 0; same < 2; same++) begin
            for (int word = 0; word < 4; word++) begin
              table_corner(offset, order, pattern, same[0], word, $sformatf(
                           "corner: write in AR %s %0d, order %0d, sequencer %0d, %s entry",
                           (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset, order,
                           pattern, same ? "same" : "other"));
            end
          end
        end
      end
    end
    table_rule_summary("table_read_corners");
    check(table_at_ar.exists(-2) && table_at_ar.exists(6), "corners from AR - 2 to AR + 6");
  endtask

  // STATUS ACROSS ITS READ CYCLE
  // A read of STATUS handshaken in cycle A returns the active count and CLASS_ACTIVE of cycle
  // A + 1. Both inputs change in every cycle, so the cycles before and after give other values.
  task automatic test_status_cycle(int count);
    bit [10:0] held[256];  // {class_active, active_jobs} by cycle, modulo 256
    bit stop = 0;
    fork
      begin
        bit [6:0] jobs = active_jobs;
        bit [3:0] classes = class_active;
        while (!stop) begin
          bit [6:0] next_jobs;
          bit [3:0] next_classes;
          do next_jobs = 7'($urandom_range(0, 64)); while (next_jobs == jobs);
          do next_classes = 4'($urandom); while (next_classes == classes);
          jobs = next_jobs;
          classes = next_classes;
          active_jobs <= jobs;
          class_active <= classes;
          @(posedge clk);
          held[int'(cycle % 256)] = {classes, jobs};
        end
      end
      begin
        for (int n = 0; n < count; n++) begin
          longint ar_cycle;
          bit [10:0] want;
          bit [31:0] value;
          idle($urandom_range(0, 3));
          arvalid <= 1'b1;
          araddr  <= 12'h00C;
          do @(posedge clk); while (!(arvalid && arready));
          ar_cycle = cycle;
          arvalid <= 1'b0;
          araddr  <= $urandom;
          rready  <= ($urandom_range(0, 2) != 0);
          do begin
            @(posedge clk);
            if (!(rvalid && rready)) rready <= ($urandom_range(0, 2) != 0);
          end while (!(rvalid && rready));
          value = rdata;
          want  = held[int'((ar_cycle + 1) % 256)];
          rready <= 1'b0;
          check(rresp == OKAY && value == {20'd0, want[10:7], 1'b0, want[6:0]}, $sformatf(
                "STATUS read handshaken in %0d = %08h want %08h, the value of the cycle after",
                ar_cycle, value, {20'd0, want[10:7], 1'b0, want[6:0]}));
        end
        stop = 1;
      end
    join
    active_jobs  <= '0;
    class_active <= '0;
    @(posedge clk);
  endtask

  // RESET OF THE REGISTER PORT
  // The top level drives the register file's rst_n from its reset register, one cycle after the
  // rst_n pin. Step 0 is cycle P, the first cycle of rst_n low at the pin, still a normal cycle
  // here, and the unit's rst_n is low from P + 1 for as many cycles as the pin is. The first
  // normal cycle after reset is step 0 again.
  localparam int Never = 1000;
  int offer_aw, offer_w, offer_ar, offer_bready, offer_rready;  // first step, or Never
  bit [12:0] offer_aw_addr;
  bit [12:0] offer_ar_addr;
  bit [31:0] offer_w_data;
  bit offer_sequencer;
  bit offer_no_retire;
  int offer_outputs_until;
  int took_aw, took_w, took_ar, rose_b, took_b, rose_r, took_r;  // step, or Never
  int count_b, count_r;
  bit [1:0] got_bresp, got_rresp;
  bit [31:0] got_rdata;
  bit [12:0] access_writes[$];
  bit [12:0] access_reads[$];

  task automatic offers_clear();
    offer_aw = Never;
    offer_w = Never;
    offer_ar = Never;
    offer_bready = Never;
    offer_rready = Never;
    offer_sequencer = 0;
    offer_outputs_until = -Never;
    took_aw = Never;
    took_w = Never;
    took_ar = Never;
    rose_b = Never;
    took_b = Never;
    rose_r = Never;
    took_r = Never;
    count_b = 0;
    count_r = 0;
  endtask

  // Each offer is held from its step until it is taken
  task automatic run_offers(input int first, input int last, input string where);
    for (int step = first; step <= last; step++) begin
      awvalid <= (step >= offer_aw) && (took_aw == Never);
      awaddr <= offer_aw_addr;
      wvalid <= (step >= offer_w) && (took_w == Never);
      wdata <= offer_w_data;
      wstrb <= 4'hf;
      arvalid <= (step >= offer_ar) && (took_ar == Never);
      araddr <= offer_ar_addr;
      bready <= (step >= offer_bready);
      rready <= (step >= offer_rready);
      rt_rd_en <= offer_sequencer && ((step + Never) % 2 == 0);
      rt_rd_class <= 2'($urandom);
      rt_rd_entry <= 5'($urandom);
      @(posedge clk);
      if (awvalid && awready) took_aw = step;
      if (wvalid && wready) took_w = step;
      if (arvalid && arready) took_ar = step;
      if (bvalid && rose_b == Never) rose_b = step;
      if (bvalid && bready) begin
        count_b++;
        took_b = step;
        got_bresp = bresp;
      end
      if (rvalid && rose_r == Never) rose_r = step;
      if (rvalid && rready) begin
        count_r++;
        took_r = step;
        got_rdata = rdata;
        got_rresp = rresp;
      end
      if (!rst_n) begin
        check(!awready && !wready && !arready && !bvalid && !rvalid && !irq,
              $sformatf("%s, reset step %0d: port quiet in reset", where, step));
      end
      if (offer_no_retire) begin
        check(!retire_valid, $sformatf("%s, step %0d: retire pulse", where, step));
      end
      if (step <= offer_outputs_until) check_outputs($sformatf("%s, step %0d", where, step));
    end
  endtask

  // Back to the register tasks, a cycle later so that no signal gets two assignments in one
  task automatic offers_end();
    awvalid  <= 1'b0;
    wvalid   <= 1'b0;
    arvalid  <= 1'b0;
    bready   <= 1'b0;
    rready   <= 1'b0;
    rt_rd_en <= 1'b0;
    @(posedge clk);
  endtask

  // A write and a read offered together, in the first normal cycle or eight cycles later
  task automatic first_access(input string where, input bit quiet_first);
    bit [12:0] waddr = access_writes[$urandom_range(0, access_writes.size() - 1)];
    bit [12:0] raddr;
    bit table_read = ($urandom_range(0, 1) == 1);
    bit [31:0] data = $urandom;
    bit [31:0] want;
    bit [1:0] want_resp;
    bit [1:0] want_b;
    int start = quiet_first ? 8 : 0;
    int latency = table_read ? 3 : 2;
    if (table_read) raddr = table_address($urandom_range(0, 127), $urandom_range(0, 3));
    else begin
      do raddr = access_reads[$urandom_range(0, access_reads.size() - 1)]; while (raddr == waddr);
    end
    expected_read(raddr, want, want_resp);
    offers_clear();
    offer_aw = start;
    offer_w = start;
    offer_ar = start;
    offer_aw_addr = waddr;
    offer_w_data = data;
    offer_ar_addr = raddr;
    offer_bready = 0;
    offer_rready = 0;
    offer_outputs_until = start;
    run_offers(0, start + 10, where);
    offers_end();
    want_b = model_write(waddr, data, 4'hf);
    where = $sformatf("%s, first access write %04h read %04h from step %0d", where, waddr, raddr,
                      start);
    check(took_aw == start && took_w == start && took_ar == start,
          $sformatf("%s: taken in steps %0d %0d %0d", where, took_aw, took_w, took_ar));
    check(count_b == 1 && rose_b == start + 2 && got_bresp == want_b, $sformatf(
          "%s: %0d write responses, BVALID from step %0d, BRESP %0d", where, count_b, rose_b,
          got_bresp));
    check(count_r == 1 && rose_r == start + latency && got_rresp == want_resp && got_rdata == want,
          $sformatf("%s: %0d read responses, RVALID from step %0d, %08h want %08h", where,
                    count_r, rose_r, got_rdata, want));
    check_outputs({where, ": after the access"});
    read_check(waddr);
  endtask

  // A half write from before reset, then after reset the missing half alone for twelve cycles
  // and the other half after them
  task automatic missing_half(input string where, input bit address_first,
                              input bit [12:0] old_addr);
    bit [12:0] addr = ($urandom_range(0, 1) == 1) ? old_addr :
        access_writes[$urandom_range(0, access_writes.size() - 1)];
    bit [31:0] data = $urandom;
    bit [1:0] want_b;
    int later;
    offers_clear();
    offer_aw_addr = addr;
    offer_w_data = data;
    offer_bready = 0;
    offer_rready = 0;
    offer_aw = address_first ? 12 : $urandom_range(0, 2);
    offer_w = address_first ? $urandom_range(0, 2) : 12;
    offer_outputs_until = 11;
    run_offers(0, 24, where);
    offers_end();
    later = (took_aw > took_w) ? took_aw : took_w;
    want_b = model_write(addr, data, 4'hf);
    check(rose_b > 12, $sformatf("%s: write response in step %0d, to the %s alone after reset",
                                 where, rose_b, address_first ? "W" : "AW"));
    check(later == 12 && count_b == 1 && rose_b == later + 2 && got_bresp == want_b, $sformatf(
          "%s: write of two halves after reset, later half in step %0d, %0d responses from %0d",
          where, later, count_b, rose_b));
    check_outputs({where, ": after the write"});
    read_check(addr);
    read_check(old_addr);
  endtask

  // Kinds of access cut by reset:
  // 0 a write with its later handshake in P (both halves, AW two steps earlier, W two earlier)
  // 1 an AW taken without W (in P, two steps earlier)
  // 2 a W taken without AW (in P, two steps earlier)
  // 3 BVALID up and not taken, a write in P - 1, BVALID taken in P
  // 4 RVALID up and not taken, a read in P - 1, a read in P, RVALID taken in P
  // 5 a table read waiting: AR in P - 2, AR in P - 3 with a store in that cycle, AR in P - 1
  //   beside sequencer reads, AR in P beside sequencer reads and a store in P - 1
  task automatic reset_case(input int kind, input int variant, input int length,
                            input bit [12:0] addr);
    string where = $sformatf("reset kind %0d variant %0d at %04h, %0d cycles low", kind, variant,
                             addr, length);
    bit [31:0] data = $urandom;
    bit [31:0] want;
    bit [1:0] want_resp;
    bit [1:0] want_b;
    bit [10:0] word = addr[12:2];
    bit table_word = (word >= 11'h100 && word < 11'h200) || word >= 11'h400;
    int index = word[7:1];
    int ar_step = (variant == 0) ? -2 : (variant == 1) ? -3 : (variant == 2) ? -1 : 0;
    bit quiet_first = ($urandom_range(0, 1) == 1);

    // Registers away from their reset values
    for (int n = 0; n < 2; n++) begin
      write_check(access_writes[$urandom_range(0, access_writes.size() - 1)], $urandom);
    end
    offer_no_retire = 0;
    offers_clear();
    offer_aw_addr = addr;
    offer_w_data = data;
    offer_ar_addr = addr;
    expected_read(addr, want, want_resp);
    case (kind)
      0: begin
        offer_w_data = ~want;
        offer_aw = (variant == 1) ? -2 : 0;
        offer_w = (variant == 2) ? -2 : 0;
        offer_bready = -3;
      end
      1: offer_aw = variant ? -2 : 0;
      2: offer_w = variant ? -2 : 0;
      3: begin
        want_b = model_write(addr, data, 4'hf);
        offer_aw = (variant == 1) ? -1 : -6;
        offer_w = offer_aw;
        offer_bready = (variant == 0) ? Never : (variant == 1) ? -1 : 0;
      end
      4: begin
        offer_ar = (variant == 1) ? -1 : (variant == 2) ? 0 : -6;
        offer_rready = (variant == 0) ? Never : (variant == 3) ? 0 : offer_ar;
      end
      default: begin
        offer_ar_addr = table_address(index, $urandom_range(0, 3));
        offer_ar = ar_step;
        offer_rready = ar_step;
        offer_sequencer = (variant >= 2);
        if (variant == 1 || variant == 3) begin
          offer_aw_addr = table_address(index, 1);
          offer_aw = (variant == 1) ? ar_step : ar_step - 1;
          offer_w = offer_aw;
          offer_bready = offer_aw;
          void'(model_write(offer_aw_addr, data, 4'hf));
        end
      end
    endcase
    run_offers(-7, 0, where);
    case (kind)
      0: begin
        check(took_aw == offer_aw && took_w == offer_w, $sformatf(
              "%s: write halves taken in steps %0d and %0d", where, took_aw, took_w));
      end
      1: check(took_aw == offer_aw && took_w == Never, {where, ": AW taken alone"});
      2: check(took_w == offer_w && took_aw == Never, {where, ": W taken alone"});
      3: begin
        check(took_aw == offer_aw && took_w == offer_w, {where, ": write taken"});
        if (variant == 0) check(rose_b == -4 && count_b == 0, {where, ": BVALID up and held"});
        if (variant == 1) check(rose_b == Never, {where, ": BVALID before reset"});
        if (variant == 2) begin
          check(rose_b == -4 && count_b == 1 && took_b == 0 && got_bresp == want_b,
                {where, ": write response taken in P"});
        end
      end
      4: begin
        check(took_ar == offer_ar, {where, ": read taken"});
        if (variant == 0) check(rose_r == -4 && count_r == 0, {where, ": RVALID up and held"});
        if (variant == 1 || variant == 2) check(rose_r == Never, {where, ": RVALID before reset"});
        if (variant == 3) begin
          check(rose_r == -4 && count_r == 1 && took_r == 0 && got_rdata == want &&
                got_rresp == want_resp, {where, ": read response taken in P"});
        end
      end
      default: begin
        check(took_ar == ar_step && took_aw == offer_aw && took_w == offer_w,
              {where, ": table read and store taken"});
        check(rose_r == Never, $sformatf("%s: table read answered before reset, AR in step %0d",
                                         where, ar_step));
      end
    endcase

    // Reset, with every response ready to be taken
    if (kind == 0) offer_no_retire = 1;
    offers_clear();
    offer_bready = 1;
    offer_rready = 1;
    rst_n <= 1'b0;
    run_offers(1, length, where);
    rst_n <= 1'b1;
    model_reset();

    // After reset
    if (kind == 1 || kind == 2) missing_half(where, kind == 1, addr);
    else first_access(where, quiet_first);

    // The write in P left nothing: no entry, no staged word, no register
    if (kind == 0) begin
      if (table_word && !(word[0] && word < 11'h200)) begin
        write_check(table_address(index, 1), $urandom);
      end
      if (table_word) check_entry(index, {where, ": entry or staging written in P"});
      else read_check(addr);
      check_outputs({where, ": at the end"});
      offer_no_retire = 0;
    end
  endtask

  task automatic test_reset_port(int rounds);
    bit [12:0] targets[$];
    int kinds[$];
    int variants[$];
    int lengths[$];
    bit [12:0] addresses[$];
    access_writes = '{12'h008, 12'h014, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h034,
                      12'h03C, 12'h040, 12'h044, 12'h048, 12'h054, 12'h058, 12'h05C, 12'h800};
    for (int n = 0; n < 3; n++) begin
      access_writes.push_back(13'(12'h100 + 4 * $urandom_range(0, 31)));
      access_writes.push_back(13'(12'h180 + 4 * $urandom_range(0, 31)));
      access_writes.push_back(13'(12'h200 + 4 * $urandom_range(0, 31)));
    end
    access_reads = access_writes;
    access_reads.push_back(12'h000);
    access_reads.push_back(12'h004);
    access_reads.push_back(12'h00C);
    access_reads.push_back(12'h804);
    targets = access_writes;
    targets.push_back(12'h038);
    for (int w = 0; w < 4; w++) targets.push_back(table_address($urandom_range(0, 127), w));

    // Every target written in P with each order and reset length, then the other kinds with
    // each variant and reset length
    for (int round = 0; round < rounds; round++) begin
      foreach (targets[t]) begin
        kinds.push_back(0);
        variants.push_back((t + round) % 3);
        lengths.push_back(1 + (t / 3 + round) % 3);
        addresses.push_back(targets[t]);
      end
      for (int length = 1; length <= 3; length++) begin
        for (int kind = 1; kind <= 5; kind++) begin
          for (int variant = 0; variant < ((kind <= 2) ? 2 : (kind == 3) ? 3 : 4); variant++) begin
            bit [12:0] write_addr = access_writes[$urandom_range(0, access_writes.size() - 1)];
            bit [12:0] read_addr = access_reads[$urandom_range(0, access_reads.size() - 1)];
            bit [12:0] table_addr = table_address($urandom_range(0, 127), $urandom_range(0, 3));
            bit to_table = (kind == 5) || (kind <= 2 && variant == kind - 1);
            kinds.push_back(kind);
            variants.push_back(variant);
            lengths.push_back(length);
            if (kind == 4) addresses.push_back(read_addr);
            else if (to_table) addresses.push_back(table_addr);
            else addresses.push_back(write_addr);
          end
        end
      end
    end
    do_reset(2);
    @(posedge clk);
    foreach (kinds[n]) reset_case(kinds[n], variants[n], lengths[n], addresses[n]);
    check_outputs("after the reset cases");
  endtask

  // MAIN
  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    model_reset();
    idle(3);
    rst_n <= 1'b1;
    @(posedge clk);
    if (test_name == "defaults" || test_name == "all") test_defaults();
    if (test_name == "rw" || test_name == "all") test_random_rw(400);
    if (test_name == "errors" || test_name == "all") test_errors();
    if (test_name == "retire" || test_name == "all") test_retire();
    if (test_name == "bf_counts" || test_name == "all") test_bf_counts();
    if (test_name == "retry" || test_name == "all") test_retry_table();
    if (test_name == "race" || test_name == "all") begin
      test_retry_race();
      test_sticky_race();
    end
    if (test_name == "pipelined" || test_name == "all") test_pipelined_writes(40);
    if (test_name == "same_cycle" || test_name == "all") test_same_cycle();
    if (test_name == "settings_cycle" || test_name == "all") test_settings_cycle();
    if (test_name == "reset" || test_name == "all") test_reset();
    if (test_name == "table_wait" || test_name == "all") test_table_read_wait();
    if (test_name == "class_mode" || test_name == "all") test_class_mode();
    if (test_name == "soft_qlc" || test_name == "all") test_soft_qlc();
    if (test_name == "ns_format" || test_name == "all") test_ns_format();
    if (test_name == "qlc_entries" || test_name == "all") test_qlc_entries();
    if (test_name == "written" || test_name == "all") test_written();
    if (test_name == "table_read_rule" || test_name == "all") begin
      test_table_read_rule((test_name == "all") ? 300 : 4000);
    end
    if (test_name == "table_read_corners" || test_name == "all") test_table_read_corners();
    if (test_name == "status_cycle" || test_name == "all") begin
      test_status_cycle((test_name == "all") ? 200 : 2000);
    end
    if (test_name == "reset_port" || test_name == "all") begin
      test_reset_port((test_name == "all") ? 1 : 3);
    end
    idle(5);
    if (errors == 0 && checks > 0) $display("PASS tb_regs %s: %0d checks", test_name, checks);
    else $display("FAIL tb_regs %s: %0d of %0d checks failed", test_name, errors, checks);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_regs time-out");
    $finish;
  end

endmodule
