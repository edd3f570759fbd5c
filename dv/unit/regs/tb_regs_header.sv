// Checks the software register header against the register file through register accesses.

`include "pls_defs.vh"

module tb_regs_header;

  localparam integer Z = 256;
  localparam integer NUM_CORES = 4;
  localparam integer BF_ENGINES = 2;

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

  import "DPI-C" function int pls_header_value(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int unsigned pls_header_sticky(input int die);
  import "DPI-C" function int unsigned pls_header_sticky_qlc(input int die);
  import "DPI-C" function int unsigned pls_header_class_mode_shift(input int class_index);
  import "DPI-C" function int unsigned pls_header_ns_format_shift(input int ns);
  import "DPI-C" function int unsigned pls_header_retry_ext(
    input int class_index,
    input int entry,
    input int word
  );
  import "DPI-C" function int unsigned pls_header_llr(
    input int table_index,
    input int bin
  );
  import "DPI-C" function int unsigned pls_header_stats_hist(input int bin);
  import "DPI-C" function int unsigned pls_header_bf_threshold_shift(input int index);
  import "DPI-C" function int unsigned pls_header_retry(
    input int class_index,
    input int entry,
    input int word
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic awvalid = 1'b0, awready;
  logic [12:0] awaddr = '0;
  logic wvalid = 1'b0, wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = 4'hf;
  logic bvalid, bready = 1'b1;
  logic [1:0] bresp;
  logic arvalid = 1'b0, arready;
  logic [12:0] araddr = '0;
  logic rvalid, rready = 1'b1;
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
  logic [3:0] cfg_class_mode;
  logic [31:0] cfg_ns_format;
  logic [3:0] class_active = '0;
  logic retire_valid;
  logic [5:0] retire_tag;
  logic [3:0] err_in = '0;
  logic [5:0] err_dup_tag_value = '0;
  logic [6:0] active_jobs = '0;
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
      .sticky_wr_en(1'b0),
      .sticky_wr_mode(1'b0),
      .sticky_wr_die(5'd0),
      .sticky_wr_entry(5'd0),
      .retire_valid(retire_valid),
      .retire_tag(retire_tag),
      .err_dup_tag(err_in[0]),
      .err_dup_tag_value(err_dup_tag_value),
      .err_stray(err_in[1]),
      .err_write_framing(err_in[2]),
      .err_no_read_id(err_in[3]),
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

  int errors = 0;
  int checks = 0;
  int unsigned stats_weights[4] = '{3, 9, 40, 1000};

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL-DETAIL %s", what);
    end
  endtask

  // Value of a header macro; a name the header lacks is an error.
  function automatic int unsigned h(string name);
    int unsigned value;
    if (!pls_header_value(name, value)) begin
      errors++;
      $display("FAIL-DETAIL header lacks %s", name);
      return 0;
    end
    return value;
  endfunction

  function automatic int unsigned field(string prefix, int unsigned value);
    return (value << h({prefix, "_SHIFT"})) & h({prefix, "_MASK"});
  endfunction

  function automatic int unsigned get(string prefix, int unsigned word);
    return (word & h({prefix, "_MASK"})) >> h({prefix, "_SHIFT"});
  endfunction

  task automatic write(input int unsigned addr, input int unsigned data);
    awvalid <= 1'b1;
    awaddr  <= 13'(addr);
    wvalid  <= 1'b1;
    wdata   <= data;
    fork
      begin
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    do @(posedge clk); while (!bvalid);
    check(bresp == 2'b00, $sformatf("write %03h response", addr));
  endtask

  task automatic read(input int unsigned addr, output int unsigned data);
    arvalid <= 1'b1;
    araddr  <= 13'(addr);
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    check(rresp == 2'b00, $sformatf("read %03h response", addr));
  endtask

  task automatic expect_reset(string reg_name, string reset_name);
    int unsigned value;
    read(h(reg_name), value);
    check(value == h(reset_name), $sformatf("%s reads %08h, header reset %08h", reg_name, value,
                                            h(reset_name)));
  endtask

  initial begin
    int unsigned value;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // RESET VALUES
    read(h("PLS_REG_ID"), value);
    check(value == h("PLS_ID_VALUE"), "ID");
    // Release 1.2 of block "PLS" (interface note, Registers)
    check(get("PLS_ID_BLOCK", value) == 24'h504C53 && get("PLS_ID_MAJOR", value) == 1 &&
              get("PLS_ID_MINOR", value) == 2, "ID fields");
    check(value == 32'h504C_5312, "ID value");
    check(h("PLS_REG_ADDR_BITS") == 13 && h("PLS_REG_SPACE_SIZE") == 32'h2000, "register space");
    expect_reset("PLS_REG_CLASS_MODE", "PLS_CLASS_MODE_RESET");
    check(cfg_class_mode == 4'h0, "CLASS_MODE resets to TLC");
    read(h("PLS_REG_CAPABILITY"), value);
    check(get("PLS_CAPABILITY_SOFT", value) == SOFT_BUILT, "CAPABILITY soft");
    check(get("PLS_CAPABILITY_REBUILD", value) == REBUILD_BUILT, "CAPABILITY rebuild");
    check(get("PLS_CAPABILITY_NUM_CORES", value) == NUM_CORES, "CAPABILITY cores");
    check(get("PLS_CAPABILITY_Z", value) == Z, "CAPABILITY Z");
    check(get("PLS_CAPABILITY_BF_ENGINES", value) == BF_ENGINES, "CAPABILITY BF engines");
    // SOFT_QLC is bit 22 and set in every build (interface note, CAPABILITY).
    check(h("PLS_CAPABILITY_SOFT_QLC_SHIFT") == 22 && h("PLS_CAPABILITY_SOFT_QLC_MASK") == 32'h0040_0000,
          "CAPABILITY SOFT_QLC position");
    check(get("PLS_CAPABILITY_SOFT_QLC", value) == 1, "CAPABILITY SOFT_QLC");
    // FORMAT_2K is bit 23 and set in every build (interface note, CAPABILITY).
    check(h("PLS_CAPABILITY_FORMAT_2K_SHIFT") == 23 &&
              h("PLS_CAPABILITY_FORMAT_2K_MASK") == 32'h0080_0000, "CAPABILITY FORMAT_2K position");
    check(get("PLS_CAPABILITY_FORMAT_2K", value) == 1, "CAPABILITY FORMAT_2K");
    check((value & 32'hff00_0000) == 0, "CAPABILITY bits 31:24 read zero");
    // NS_FORMAT at 0x05C, one bit per namespace, 0 for 4 KiB and 1 for 2 KiB, reset 0
    check(h("PLS_REG_NS_FORMAT") == 32'h05C, "NS_FORMAT address");
    check(h("PLS_NAMESPACES") == 32 && h("PLS_NS_FORMAT_MASK") == 32'hffff_ffff,
          "NS_FORMAT width");
    check(h("PLS_NS_FORMAT_4K") == 0 && h("PLS_NS_FORMAT_2K") == 1, "NS_FORMAT values");
    check(h("PLS_NS_FORMAT_RESET") == 0, "NS_FORMAT reset in the header");
    expect_reset("PLS_REG_NS_FORMAT", "PLS_NS_FORMAT_RESET");
    check(cfg_ns_format == 32'd0, "NS_FORMAT output reset");
    read(h("PLS_REG_CONTROL"), value);
    check(value == h((SOFT_BUILT && REBUILD_BUILT) ? "PLS_CONTROL_RESET" :
                                                     "PLS_CONTROL_RESET_HARD_ONLY"),
          $sformatf("CONTROL reset %08h", value));
    expect_reset("PLS_REG_STATUS", "PLS_STATUS_RESET");
    expect_reset("PLS_REG_ERROR", "PLS_ERROR_RESET");
    expect_reset("PLS_REG_IRQ_ENABLE", "PLS_IRQ_ENABLE_RESET");
    expect_reset("PLS_REG_STRAY_COUNT", "PLS_STRAY_COUNT_RESET");
    expect_reset("PLS_REG_DUP_TAG", "PLS_DUP_TAG_RESET");
    expect_reset("PLS_REG_DECODE", "PLS_DECODE_RESET");
    expect_reset("PLS_REG_SYN_CEILING", "PLS_SYN_CEILING_RESET");
    expect_reset("PLS_REG_ERASED_THRESHOLD", "PLS_ERASED_THRESHOLD_RESET");
    expect_reset("PLS_REG_RETRY", "PLS_RETRY_RESET");
    expect_reset("PLS_REG_READ_TIMEOUT", "PLS_READ_TIMEOUT_RESET");
    expect_reset("PLS_REG_STRIPE_MASK", "PLS_STRIPE_MASK_RESET");
    expect_reset("PLS_REG_BF_CONFIG", "PLS_BF_CONFIG_RESET");
    expect_reset("PLS_REG_BF_THRESHOLD_W4", "PLS_BF_THRESHOLD_W4_RESET");
    expect_reset("PLS_REG_BF_THRESHOLD_W3", "PLS_BF_THRESHOLD_W3_RESET");
    expect_reset("PLS_REG_BF_THRESHOLD_W2", "PLS_BF_THRESHOLD_W2_RESET");
    expect_reset("PLS_REG_BF_DECODES", "PLS_BF_COUNT_RESET");
    expect_reset("PLS_REG_BF_FALLBACKS", "PLS_BF_COUNT_RESET");
    // SOFT_QLC at 0x058, SOFT_DELTA_QLC in bits 7:0 with reset 2 (interface note, Registers)
    check(h("PLS_REG_SOFT_QLC") == 32'h058, "SOFT_QLC address");
    check(h("PLS_SOFT_DELTA_QLC_SHIFT") == 0 && h("PLS_SOFT_DELTA_QLC_MASK") == 32'hff,
          "SOFT_DELTA_QLC position");
    check(h("PLS_SOFT_QLC_RESET") == 32'h2, "SOFT_QLC reset in the header");
    expect_reset("PLS_REG_SOFT_QLC", "PLS_SOFT_QLC_RESET");
    check(cfg_soft_delta_qlc == 8'd2, "SOFT_DELTA_QLC output reset");
    // Defaults of the tier (interface note, Bit-flipping tier): on, limit 8, weight 431, and
    // the threshold rows 4 3 3 3 3 3 3 3, 3 throughout, and 3 2 2 2 1 3 2 2.
    read(h("PLS_REG_BF_CONFIG"), value);
    check(get("PLS_BF_CONFIG_ENABLE", value) == 1 && get("PLS_BF_CONFIG_MAX_ITER", value) == 8 &&
              get("PLS_BF_CONFIG_WEIGHT_LIMIT", value) == 431, "BF_CONFIG reset fields");
    begin
      int unsigned rows[3] = '{h("PLS_BF_THRESHOLD_W4_RESET"), h("PLS_BF_THRESHOLD_W3_RESET"),
                               h("PLS_BF_THRESHOLD_W2_RESET")};
      int unsigned want[3][8] = '{
          '{4, 3, 3, 3, 3, 3, 3, 3}, '{3, 3, 3, 3, 3, 3, 3, 3}, '{3, 2, 2, 2, 1, 3, 2, 2}
      };
      check(h("PLS_BF_THRESHOLD_COUNT") == 8 && h("PLS_BF_THRESHOLD_BITS") == 3,
            "threshold row layout");
      for (int r = 0; r < 3; r++) begin
        for (int m = 0; m < 8; m++) begin
          check(((rows[r] >> pls_header_bf_threshold_shift(m)) & 7) == want[r][m], $sformatf(
                "threshold row %0d iteration %0d", r, m + 1));
        end
      end
    end
    check(h("PLS_REG_STATS_BASE") == h("PLS_REG_STATS_CONTROL"), "statistics space base");
    expect_reset("PLS_REG_STATS_CONTROL", "PLS_STATS_CONTROL_RESET");
    expect_reset("PLS_REG_STATS_SEQUENCE", "PLS_STATS_SNAPSHOT_RESET");
    expect_reset("PLS_REG_STATS_COUNT", "PLS_STATS_SNAPSHOT_RESET");
    expect_reset("PLS_REG_STATS_MIN", "PLS_STATS_SNAPSHOT_RESET");
    expect_reset("PLS_REG_STATS_MAX", "PLS_STATS_SNAPSHOT_RESET");
    expect_reset("PLS_REG_STATS_SUM", "PLS_STATS_SNAPSHOT_RESET");
    expect_reset("PLS_REG_STATS_MEAN", "PLS_STATS_SNAPSHOT_RESET");
    expect_reset("PLS_REG_STATS_RAW_BER", "PLS_STATS_SNAPSHOT_RESET");
    for (int b = 0; b < h("PLS_STATS_BINS"); b++) begin
      read(pls_header_stats_hist(b), value);
      check(value == h("PLS_STATS_SNAPSHOT_RESET"), $sformatf("STATS_HIST %0d reset", b));
    end
    for (int die = 0; die < 32; die++) begin
      read(pls_header_sticky(die), value);
      check(value == h("PLS_STICKY_RESET"), $sformatf("sticky %0d reset", die));
      read(pls_header_sticky_qlc(die), value);
      check(value == h("PLS_STICKY_RESET"), $sformatf("sticky QLC %0d reset", die));
    end
    for (int t = 0; t < 4; t++) begin
      for (int b = 0; b < 8; b++) begin
        read(pls_header_llr(t, b), value);
        check(value == h($sformatf("PLS_LLR_RESET_BIN%0d", b)), $sformatf("llr %0d/%0d reset", t,
                                                                          b));
      end
    end
    for (int c = 0; c < 4; c++) begin
      for (int w = 0; w < 2; w++) begin
        read(pls_header_retry(c, 31 - c, w), value);
        check(value == h("PLS_RETRY_ENTRY_RESET"), "retry entry reset");
        read(pls_header_retry_ext(c, 31 - c, w), value);
        check(value == h("PLS_RETRY_ENTRY_RESET"), "retry extension reset");
      end
    end

    // CONFIGURATION FIELDS
    write(h("PLS_REG_CONTROL"), field("PLS_CONTROL_ENABLE", 1));
    @(posedge clk);
    check(cfg_enable && !cfg_soft_en && !cfg_rebuild_en && !cfg_crc_insert, "CONTROL enable");
    write(h("PLS_REG_CONTROL"), field("PLS_CONTROL_SOFT_EN", 1));
    @(posedge clk);
    check(!cfg_enable && cfg_soft_en == SOFT_BUILT && !cfg_crc_insert, "CONTROL soft");
    write(h("PLS_REG_CONTROL"), field("PLS_CONTROL_REBUILD_EN", 1));
    @(posedge clk);
    check(cfg_rebuild_en == REBUILD_BUILT && !cfg_soft_en, "CONTROL rebuild");
    write(h("PLS_REG_CONTROL"), field("PLS_CONTROL_CRC_INSERT", 1));
    @(posedge clk);
    check(cfg_crc_insert && !cfg_rebuild_en, "CONTROL crc insert");
    write(h("PLS_REG_DECODE"), field("PLS_DECODE_MAX_ITER", 45) | field("PLS_DECODE_STALL_ITERS", 9
          ) | field("PLS_DECODE_OFFSET", 2));
    @(posedge clk);
    check(cfg_max_iter == 45 && cfg_stall_iters == 9 && cfg_offset == 2, "DECODE fields");
    write(h("PLS_REG_SYN_CEILING"), field("PLS_SYN_CEILING", 16'hbeef));
    write(h("PLS_REG_ERASED_THRESHOLD"), field("PLS_ERASED_THRESHOLD", 16'h1234));
    write(h("PLS_REG_RETRY"), field("PLS_RETRY_LIMIT", 19) | field("PLS_RETRY_SOFT_DELTA", 8'ha5));
    write(h("PLS_REG_READ_TIMEOUT"), 32'h89ab_cdef & h("PLS_READ_TIMEOUT_MASK"));
    write(h("PLS_REG_STRIPE_MASK"), 32'h1357_9bdf & h("PLS_STRIPE_MASK_MASK"));
    @(posedge clk);
    check(cfg_syn_ceiling == 16'hbeef, "SYN_CEILING field");
    check(cfg_erased_threshold == 16'h1234, "ERASED_THRESHOLD field");
    check(cfg_retry_limit == 19 && cfg_soft_delta == 8'ha5, "RETRY fields");
    check(cfg_soft_delta_qlc == 8'd2, "RETRY write keeps SOFT_DELTA_QLC");
    write(h("PLS_REG_SOFT_QLC"), field("PLS_SOFT_DELTA_QLC", 8'h5c));
    @(posedge clk);
    check(cfg_soft_delta_qlc == 8'h5c && cfg_soft_delta == 8'ha5, "SOFT_DELTA_QLC field");
    read(h("PLS_REG_SOFT_QLC"), value);
    check(get("PLS_SOFT_DELTA_QLC", value) == 8'h5c, "SOFT_DELTA_QLC read back");
    check(cfg_read_timeout == 32'h89ab_cdef, "READ_TIMEOUT");
    check(cfg_stripe_mask == 32'h1357_9bdf, "STRIPE_MASK");
    write(h("PLS_REG_BF_CONFIG"), field("PLS_BF_CONFIG_MAX_ITER", 5'd19) |
          field("PLS_BF_CONFIG_WEIGHT_LIMIT", 16'hc0de));
    @(posedge clk);
    check(!cfg_bf_enable && cfg_bf_max_iter == 19 && cfg_bf_weight_limit == 16'hc0de,
          "BF_CONFIG fields");
    write(h("PLS_REG_BF_CONFIG"), field("PLS_BF_CONFIG_ENABLE", 1));
    @(posedge clk);
    check(cfg_bf_enable && cfg_bf_max_iter == 0 && cfg_bf_weight_limit == 0, "BF_CONFIG enable");
    write(h("PLS_REG_BF_THRESHOLD_W4"), 32'h0012_3456 & h("PLS_BF_THRESHOLD_MASK"));
    write(h("PLS_REG_BF_THRESHOLD_W3"), 32'h0065_4321 & h("PLS_BF_THRESHOLD_MASK"));
    write(h("PLS_REG_BF_THRESHOLD_W2"), 32'hffab_cdef & h("PLS_BF_THRESHOLD_MASK"));
    @(posedge clk);
    check(cfg_bf_threshold_w4 == 24'h12_3456 && cfg_bf_threshold_w3 == 24'h65_4321 &&
              cfg_bf_threshold_w2 == 24'hab_cdef, "BF_THRESHOLD rows");
    repeat (5) begin
      bf_decode_inc   <= 1'b1;
      bf_fallback_inc <= 2'd3;
      @(posedge clk);
    end
    bf_decode_inc   <= 1'b0;
    bf_fallback_inc <= 2'd0;
    read(h("PLS_REG_BF_DECODES"), value);
    check((value & h("PLS_BF_DECODES_MASK")) == 5, "BF_DECODES count");
    read(h("PLS_REG_BF_FALLBACKS"), value);
    check((value & h("PLS_BF_FALLBACKS_MASK")) == 15, "BF_FALLBACKS count");
    write(h("PLS_REG_BF_FALLBACKS"), 0);
    read(h("PLS_REG_BF_FALLBACKS"), value);
    check(value == h("PLS_BF_COUNT_RESET"), "BF_FALLBACKS cleared");

    // ERRORS, STATUS AND RETIREMENT
    foreach (err_in[bit_index]) begin
      string name;
      case (bit_index)
        0: name = "PLS_ERR_DUP_TAG";
        1: name = "PLS_ERR_STRAY";
        2: name = "PLS_ERR_WRITE_FRAMING";
        default: name = "PLS_ERR_NO_READ_ID";
      endcase
      err_in[bit_index] <= 1'b1;
      err_dup_tag_value <= 6'd41;
      @(posedge clk);
      err_in <= '0;
      @(posedge clk);
      read(h("PLS_REG_ERROR"), value);
      check(value == field(name, 1), $sformatf("%s position", name));
      write(h("PLS_REG_IRQ_ENABLE"), field(name, 1));
      @(posedge clk);
      check(irq, $sformatf("%s interrupt enable position", name));
      write(h("PLS_REG_ERROR"), h({name, "_MASK"}));
      @(posedge clk);
      check(!irq, $sformatf("%s cleared", name));
    end
    read(h("PLS_REG_DUP_TAG"), value);
    check(get("PLS_DUP_TAG", value) == 41, "DUP_TAG field");
    read(h("PLS_REG_STRAY_COUNT"), value);
    check(get("PLS_STRAY_COUNT", value) == 1, "STRAY_COUNT field");
    active_jobs <= 7'd63;
    class_active <= 4'b0101;
    read(h("PLS_REG_STATUS"), value);
    check(get("PLS_STATUS_ACTIVE_JOBS", value) == 63, "STATUS active jobs");
    check(get("PLS_STATUS_CLASS_ACTIVE", value) == 4'b0101, "STATUS class active");
    class_active <= 4'b1010;
    read(h("PLS_REG_STATUS"), value);
    check(get("PLS_STATUS_CLASS_ACTIVE", value) == 4'b1010, "STATUS class active, other classes");

    // CELL MODE
    for (int c = 0; c < 4; c++) begin
      write(h("PLS_REG_CLASS_MODE"), h("PLS_CLASS_MODE_QLC") << pls_header_class_mode_shift(c));
      @(posedge clk);
      check(cfg_class_mode == 4'(1 << c), $sformatf("CLASS_MODE class %0d", c));
      read(h("PLS_REG_CLASS_MODE"), value);
      check((value & h("PLS_CLASS_MODE_MASK")) == (1 << c), "CLASS_MODE read back");
    end
    write(h("PLS_REG_CLASS_MODE"), h("PLS_CLASS_MODE_TLC"));
    @(posedge clk);
    check(cfg_class_mode == 4'h0, "CLASS_MODE back to TLC");

    // CODEWORD FORMAT
    for (int ns = 0; ns < 32; ns += 5) begin
      write(h("PLS_REG_NS_FORMAT"), h("PLS_NS_FORMAT_2K") << pls_header_ns_format_shift(ns));
      @(posedge clk);
      check(cfg_ns_format == 32'(1) << ns, $sformatf("NS_FORMAT namespace %0d", ns));
      read(h("PLS_REG_NS_FORMAT"), value);
      check((value & h("PLS_NS_FORMAT_MASK")) == 32'(1) << ns, "NS_FORMAT read back");
    end
    write(h("PLS_REG_NS_FORMAT"), 32'hffff_ffff);
    @(posedge clk);
    check(cfg_ns_format == 32'hffff_ffff, "NS_FORMAT every namespace 2 KiB");
    write(h("PLS_REG_NS_FORMAT"), h("PLS_NS_FORMAT_4K"));
    @(posedge clk);
    check(cfg_ns_format == 32'd0, "NS_FORMAT back to 4 KiB");
    fork
      write(h("PLS_REG_ID_RETIRE"), field("PLS_ID_RETIRE_TAG", 6'd27));
      begin
        do @(posedge clk); while (!retire_valid);
        check(retire_tag == 6'd27, "ID_RETIRE tag field");
      end
    join

    // TABLES
    for (int die = 0; die < 32; die++) begin
      write(pls_header_sticky(die), field("PLS_STICKY_ENTRY", 31 - die));
      write(pls_header_sticky_qlc(die), field("PLS_STICKY_ENTRY", (die + 7) % 32));
    end
    for (int t = 0; t < 4; t++) begin
      for (int b = 0; b < 8; b++) begin
        write(pls_header_llr(t, b), field("PLS_LLR_VALUE", 3 * t + b));
      end
    end
    @(posedge clk);
    for (int die = 0; die < 32; die++) begin
      check(sticky_table[die*5+:5] == 31 - die, $sformatf("sticky %0d address", die));
      check(sticky_qlc_table[die*5+:5] == (die + 7) % 32, $sformatf("sticky QLC %0d address", die));
    end
    for (int t = 0; t < 4; t++) begin
      for (int b = 0; b < 8; b++) begin
        // 3 * 3 + 7 is -16, which the register file stores as -15
        check(cfg_llr_tables[(8*t+b)*5+:5] == ((3 * t + b == 16) ? 17 : 3 * t + b),
              $sformatf("llr %0d/%0d address", t, b));
      end
    end
    for (int c = 0; c < 4; c++) begin
      for (int e = 0; e < 32; e += 7) begin
        bit [7:0] offsets[15];
        int unsigned w0;
        int unsigned w1;
        int unsigned x0;
        int unsigned x1;
        for (int k = 0; k < 15; k++) offsets[k] = 8'(16 * c + 3 * e + k + 1);
        x0 = (offsets[7] << h("PLS_RETRY_EXT_W0_OFFSET8_SHIFT")) |
            (offsets[8] << h("PLS_RETRY_EXT_W0_OFFSET9_SHIFT")) |
            (offsets[9] << h("PLS_RETRY_EXT_W0_OFFSET10_SHIFT")) |
            (offsets[10] << h("PLS_RETRY_EXT_W0_OFFSET11_SHIFT"));
        x1 = (offsets[11] << h("PLS_RETRY_EXT_W1_OFFSET12_SHIFT")) |
            (offsets[12] << h("PLS_RETRY_EXT_W1_OFFSET13_SHIFT")) |
            (offsets[13] << h("PLS_RETRY_EXT_W1_OFFSET14_SHIFT")) |
            (offsets[14] << h("PLS_RETRY_EXT_W1_OFFSET15_SHIFT"));
        w0 = (offsets[0] << h("PLS_RETRY_W0_OFFSET1_SHIFT")) |
            (offsets[1] << h("PLS_RETRY_W0_OFFSET2_SHIFT")) |
            (offsets[2] << h("PLS_RETRY_W0_OFFSET3_SHIFT")) |
            (offsets[3] << h("PLS_RETRY_W0_OFFSET4_SHIFT"));
        w1 = (offsets[4] << h("PLS_RETRY_W1_OFFSET5_SHIFT")) |
            (offsets[5] << h("PLS_RETRY_W1_OFFSET6_SHIFT")) |
            (offsets[6] << h("PLS_RETRY_W1_OFFSET7_SHIFT")) |
            field("PLS_RETRY_W1_CLASS", 3 - c);
        write(pls_header_retry_ext(c, e, 0), x0 & h("PLS_RETRY_EXT_MASK"));
        write(pls_header_retry_ext(c, e, 1), x1 & h("PLS_RETRY_EXT_MASK"));
        write(pls_header_retry(c, e, 0), w0);
        write(pls_header_retry(c, e, 1), w1);
        rt_rd_en <= 1'b1;
        rt_rd_class <= 2'(c);
        rt_rd_entry <= 5'(e);
        @(posedge clk);
        rt_rd_en <= 1'b0;
        @(posedge clk);
        // Level k + 1 at bits 8k + 7 to 8k of the read offsets (interface note, Read requests)
        for (int k = 0; k < 15; k++) begin
          check(rt_rd_offsets[8*k+:8] == offsets[k], $sformatf("retry %0d/%0d offset %0d", c, e,
                                                               k + 1));
        end
        check(rt_rd_rclass == 3 - c, $sformatf("retry %0d/%0d class", c, e));
        read(pls_header_retry(c, e, 1), value);
        check(value == (w1 & h("PLS_RETRY_W1_MASK")), "retry word 1 read back");
        read(pls_header_retry_ext(c, e, 0), value);
        check(value == x0, "retry extension word 0 read back");
        read(pls_header_retry_ext(c, e, 1), value);
        check(value == x1, "retry extension word 1 read back");
      end
    end

    // STATISTICS
    // Four codewords of weights 3, 9, 40 and 1,000 close an interval of 2^2 with bins of 2^3.
    write(h("PLS_REG_STATS_CONTROL"), field("PLS_STATS_CONTROL_BIN_SHIFT", 3) |
          field("PLS_STATS_CONTROL_INTERVAL_SHIFT", 2));
    read(h("PLS_REG_STATS_CONTROL"), value);
    check(get("PLS_STATS_CONTROL_BIN_SHIFT", value) == 3 &&
              get("PLS_STATS_CONTROL_INTERVAL_SHIFT", value) == 2, "STATS_CONTROL fields");
    foreach (stats_weights[i]) begin
      st_valid  <= 1'b1;
      st_weight <= 16'(stats_weights[i]);
      @(posedge clk);
    end
    st_valid <= 1'b0;
    repeat (8) @(posedge clk);
    read(h("PLS_REG_STATS_SEQUENCE"), value);
    check((value & h("PLS_STATS_SEQUENCE_MASK")) == 1, "STATS_SEQUENCE");
    read(h("PLS_REG_STATS_COUNT"), value);
    check((value & h("PLS_STATS_COUNT_MASK")) == 4, "STATS_COUNT");
    read(h("PLS_REG_STATS_MIN"), value);
    check((value & h("PLS_STATS_MIN_MASK")) == 3, "STATS_MIN");
    read(h("PLS_REG_STATS_MAX"), value);
    check((value & h("PLS_STATS_MAX_MASK")) == 1000, "STATS_MAX");
    read(h("PLS_REG_STATS_SUM"), value);
    check((value & h("PLS_STATS_SUM_MASK")) == 1052, "STATS_SUM");
    // 1,052 x 2^8 / 4 and 1,052 x 2^32 / (4 x 146 x 256), rounded down
    read(h("PLS_REG_STATS_MEAN"), value);
    check((value & h("PLS_STATS_MEAN_MASK")) == 67328, $sformatf("STATS_MEAN %0d", value));
    read(h("PLS_REG_STATS_RAW_BER"), value);
    check((value & h("PLS_STATS_RAW_BER_MASK")) == 30221971, $sformatf("STATS_RAW_BER %0d", value));
    for (int b = 0; b < h("PLS_STATS_BINS"); b++) begin
      int unsigned want;
      want = (b == 0 || b == 1 || b == 5 || b == 15) ? 1 : 0;
      read(pls_header_stats_hist(b), value);
      check((value & h("PLS_STATS_HIST_MASK")) == want, $sformatf("STATS_HIST %0d = %0d", b,
                                                                   value));
    end

    repeat (3) @(posedge clk);
    if (errors == 0 && checks > 0) $display("PASS tb_regs_header: %0d checks", checks);
    else $display("FAIL tb_regs_header: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  initial begin
    #400000;
    $display("FAIL tb_regs_header time-out");
    $finish;
  end

endmodule
