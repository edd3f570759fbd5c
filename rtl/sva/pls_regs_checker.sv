// AXI4-Lite rules and table port rules of the register file.

`include "pls_defs.vh"

module pls_regs_checker (
    input wire                                        clk,
    input wire                                        rst_n,
    input wire                                        s_axil_awvalid,
    input wire                                        s_axil_awready,
    input wire [                `PLS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire                                        s_axil_wvalid,
    input wire                                        s_axil_wready,
    input wire [                                31:0] s_axil_wdata,
    input wire [                                 3:0] s_axil_wstrb,
    input wire                                        s_axil_bvalid,
    input wire                                        s_axil_bready,
    input wire [                                 1:0] s_axil_bresp,
    input wire                                        s_axil_arvalid,
    input wire                                        s_axil_arready,
    input wire [                `PLS_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire                                        s_axil_rvalid,
    input wire                                        s_axil_rready,
    input wire [                                31:0] s_axil_rdata,
    input wire [                                 1:0] s_axil_rresp,
    input wire                                        irq,
    input wire [                   `PLS_ERR_BITS-1:0] error_reg,
    input wire [                   `PLS_ERR_BITS-1:0] irq_enable_reg,
    input wire                                        rt_rd_en,
    input wire [                  `PLS_OFFSETS_W-1:0] rt_rd_offsets,
    input wire [                    `PLS_CLASS_W-1:0] rt_rd_rclass,
    input wire [          `PLS_DIES*`PLS_ENTRY_W-1:0] sticky_table,
    input wire [          `PLS_DIES*`PLS_ENTRY_W-1:0] sticky_qlc_table,
    input wire                                        sticky_wr_en,
    input wire                                        sticky_wr_mode,
    input wire [                      `PLS_DIE_W-1:0] sticky_wr_die,
    input wire [                    `PLS_ENTRY_W-1:0] sticky_wr_entry,
    input wire                                        aw_full_reg,
    input wire [                `PLS_AXIL_ADDR_W-3:0] aw_word_reg,
    input wire                                        aw_sticky_reg,
    input wire                                        aw_sticky_qlc_reg,
    input wire                                        aw_llr_reg,
    input wire [`PLS_LLR_TABLES*`PLS_LLR_TABLE_W-1:0] cfg_llr_tables,
    input wire [                    `PLS_CLASSES-1:0] class_mode_reg,
    input wire [                 `PLS_NAMESPACES-1:0] ns_format_reg,
    input wire [                 `PLS_NAMESPACES-1:0] cfg_ns_format,
    input wire [                   `PLS_OFFSET_W-1:0] cfg_soft_delta_qlc,
    input wire [                    `PLS_CLASSES-1:0] class_active
);

  // RESET HISTORY
  // The edge that ends a reset cycle is disabled by the reset sampled before it, because
  // the simulator reads the disable condition after the edge.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  // The reset comes from the block's reset register, which holds no value before the first
  // clock edge, so nothing is checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // OUTSTANDING ACCESSES
  reg [1:0] writes_open;
  reg [1:0] reads_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= 2'd0;
      reads_open  <= 2'd0;
    end else begin
      writes_open <= writes_open + (s_axil_awvalid && s_axil_awready) -
          (s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + (s_axil_arvalid && s_axil_arready) -
          (s_axil_rvalid && s_axil_rready);
    end
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) writes_open <= 2'd1);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) reads_open <= 2'd1);

  // NOTHING ACCEPTED IN RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // SLAVE HANDSHAKES
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_axil_bvalid |-> writes_open == 2'd1);

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_axil_rvalid |-> reads_open == 2'd1);

  a_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      (s_axil_bvalid |-> !s_axil_bresp[0]) and (s_axil_rvalid |-> !s_axil_rresp[0]));

  // MASTER HANDSHAKES
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // TABLE PORTS
  a_rt_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && !rt_rd_en |=> $stable(
      rt_rd_offsets
  ) && $stable(
      rt_rd_rclass
  ));

  // STICKY TABLES
  // The sequencer's write lands in the table of its mode and wins there. A firmware write to
  // the other table in the same cycle lands, and a table that nobody writes holds.
  wire sticky_fw_tlc = pls_regs.sticky_write && !aw_sticky_qlc_reg;
  wire sticky_fw_qlc = pls_regs.sticky_write && aw_sticky_qlc_reg;
  wire sticky_hw_tlc = sticky_wr_en && (sticky_wr_mode == `PLS_MODE_TLC);
  wire sticky_hw_qlc = sticky_wr_en && (sticky_wr_mode == `PLS_MODE_QLC);
  wire [`PLS_ENTRY_W-1:0] sticky_fw_entry = pls_regs.u_write.w_data_reg[`PLS_ENTRY_W-1:0];

  // One property per table, not a generate over the modes. In Verilator the generate's QLC
  // properties failed on firmware writes of STICKY that left the QLC table unchanged.
  a_sticky_hw_wins :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && sticky_hw_tlc |=> sticky_table[$past(
      sticky_wr_die
  )*`PLS_ENTRY_W+:`PLS_ENTRY_W] == $past(
      sticky_wr_entry
  ));

  a_sticky_qlc_hw_wins :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && sticky_hw_qlc |=> sticky_qlc_table[$past(
      sticky_wr_die
  )*`PLS_ENTRY_W+:`PLS_ENTRY_W] == $past(
      sticky_wr_entry
  ));

  a_sticky_fw_lands :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && sticky_fw_tlc && !(sticky_hw_tlc && sticky_wr_die == pls_regs.wr_die)
      |=> sticky_table[$past(
      pls_regs.wr_die
  )*`PLS_ENTRY_W+:`PLS_ENTRY_W] == $past(
      sticky_fw_entry
  ));

  a_sticky_qlc_fw_lands :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && sticky_fw_qlc && !(sticky_hw_qlc && sticky_wr_die == pls_regs.wr_die)
      |=> sticky_qlc_table[$past(
      pls_regs.wr_die
  )*`PLS_ENTRY_W+:`PLS_ENTRY_W] == $past(
      sticky_fw_entry
  ));

  a_sticky_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !sticky_fw_tlc && !sticky_hw_tlc |=> $stable(
      sticky_table
  ));

  a_sticky_qlc_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !sticky_fw_qlc && !sticky_hw_qlc |=> $stable(
      sticky_qlc_table
  ));

  a_sticky_reset :
  assert property (@(posedge clk) disable iff (!started) !rst_n |=> sticky_table == '0 && sticky_qlc_table == '0);

  // CELL MODE
  a_class_mode_reset :
  assert property (@(posedge clk) disable iff (!started) !rst_n |=> class_mode_reg == '0);

  a_class_mode_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !pls_regs.wr_class_mode |=> $stable(
      class_mode_reg
  ));

  // CODEWORD FORMAT
  // The value passed on is the register, except in the cycle of an NS_FORMAT write, when it is
  // the value that the register takes on the next edge.
  a_ns_format_reset :
  assert property (@(posedge clk) disable iff (!started) !rst_n |=> ns_format_reg == '0);

  a_ns_format_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !pls_regs.wr_ns_format |=> $stable(
      ns_format_reg
  ));

  a_ns_format_written :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n |=> $past(
      cfg_ns_format
  ) == ns_format_reg);

  a_ns_format_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      !pls_regs.wr_ns_format |-> cfg_ns_format == ns_format_reg);

  // QLC SOFT STEP
  // SOFT_DELTA_QLC leaves as its register, so it changes only in the cycle after a write to
  // SOFT_QLC.
  a_soft_delta_qlc_reset :
  assert property (@(posedge clk) disable iff (!started)
      !rst_n |=> cfg_soft_delta_qlc == `PLS_DEF_SOFT_DELTA_QLC);

  a_soft_delta_qlc_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !pls_regs.wr_soft_qlc |=> $stable(
      cfg_soft_delta_qlc
  ));

  // RETRY TABLE STAGING
  // An extension write fills the staging word its address picks, and the word-1 write stores
  // both staging words with the entry and clears them in the same cycle.
  wire [31:0] ext_stage_low = pls_regs.u_retry_table.ext_stage_low_reg;
  wire [31:0] ext_stage_high = pls_regs.u_retry_table.ext_stage_high_reg;
  wire rt_ext_stage_en = pls_regs.rt_ext_stage_en;
  wire rt_commit_en = pls_regs.rt_commit_en;
  wire [`PLS_RT_INDEX_W-1:0] rt_commit_index = pls_regs.u_retry_table.commit_index;
  wire [`PLS_RT_ENTRY_W-1:0] rt_commit_entry = pls_regs.u_retry_table.commit_entry;
  wire [`PLS_CLASSES*`PLS_ENTRIES-1:0] rt_written = pls_regs.u_retry_table.written_reg;
  wire rt_ext_window = pls_regs.write_go && pls_regs.wr_retry_ext;

  a_ext_stage_write :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && rt_ext_stage_en |=> (($past(
      aw_word_reg[0]
  ) ? ext_stage_high : ext_stage_low) == $past(
      pls_regs.u_write.w_data_reg
  )) && (($past(
      aw_word_reg[0]
  ) ? $stable(
      ext_stage_low
  ) : $stable(
      ext_stage_high
  ))));

  a_ext_stage_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && rt_commit_en |=> ext_stage_low == 32'd0 && ext_stage_high == 32'd0);

  a_ext_stage_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !rt_ext_stage_en && !rt_commit_en |=> $stable(
      ext_stage_low
  ) && $stable(
      ext_stage_high
  ));

  a_ext_stage_reset :
  assert property (@(posedge clk) disable iff (!started)
      !rst_n |=> ext_stage_low == 32'd0 && ext_stage_high == 32'd0);

  // The port serves one write at a time, so an extension write never meets a commit.
  a_ext_stage_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) !(rt_ext_stage_en && rt_commit_en));

  a_commit_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rt_commit_en |-> rt_commit_entry == {
      pls_regs.u_write.w_data_reg[`PLS_RT_WORD1_LEVELS_W+:`PLS_CLASS_W],
      ext_stage_high,
      ext_stage_low,
      pls_regs.u_write.w_data_reg[`PLS_RT_WORD1_LEVELS_W-1:0],
      pls_regs.u_retry_table.stage_reg
  });

  a_ext_partial_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && rt_ext_window && !(&pls_regs.u_write.w_strb_reg) |-> !rt_ext_stage_en ##1 s_axil_bvalid && s_axil_bresp == 2'b10);

  // WRITTEN FLAGS
  a_written_reset :
  assert property (@(posedge clk) disable iff (!started) !rst_n |=> rt_written == '0);

  a_written_set :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && rt_commit_en |=> rt_written[$past(
      rt_commit_index
  )]);

  a_written_only_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !rt_commit_en |=> $stable(
      rt_written
  ));

  // An entry not written since reset reads as zero at both ports.
  a_unwritten_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && pls_regs.u_retry_table.ram_rd_en
      && !rt_written[pls_regs.u_retry_table.ram_rd_index] |=> pls_regs.u_retry_table.ram_entry == '0);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) irq == |(error_reg & irq_enable_reg));

  // The table flags taken with the address agree with the decode of the held address.
  function automatic bit in_window(logic [`PLS_AXIL_ADDR_W-3:0] word,
                                   logic [`PLS_AXIL_ADDR_W-1:0] base, int offset_w);
    return (word >> offset_w) == (base >> (offset_w + 2));
  endfunction

  wire held_sticky = in_window(aw_word_reg, `PLS_REG_STICKY_BASE, `PLS_REG_STICKY_WORD_W);
  wire held_sticky_qlc = in_window(aw_word_reg, `PLS_REG_STICKY_QLC_BASE, `PLS_REG_STICKY_WORD_W);
  wire held_llr = in_window(aw_word_reg, `PLS_REG_LLR_BASE, `PLS_REG_LLR_WORD_W);

  a_sticky_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      aw_full_reg |-> aw_sticky_reg == held_sticky && aw_sticky_qlc_reg == held_sticky_qlc);

  a_llr_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      aw_full_reg |-> aw_llr_reg == held_llr);

  a_setting_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      aw_full_reg |-> pls_regs.u_write.aw_control_reg == (aw_word_reg == `PLS_REG_CONTROL >> 2)
      && pls_regs.u_write.aw_syn_ceiling_reg == (aw_word_reg == `PLS_REG_SYN_CEILING >> 2)
      && pls_regs.u_write.aw_erased_threshold_reg == (aw_word_reg == `PLS_REG_ERASED_THRESHOLD >> 2)
      && pls_regs.u_write.aw_retry_reg == (aw_word_reg == `PLS_REG_RETRY >> 2)
      && pls_regs.u_write.aw_stripe_mask_reg == (aw_word_reg == `PLS_REG_STRIPE_MASK >> 2)
      && pls_regs.u_write.aw_decode_reg == (aw_word_reg == `PLS_REG_DECODE >> 2)
      && pls_regs.u_write.aw_bf_config_reg == (aw_word_reg == `PLS_REG_BF_CONFIG >> 2)
      && pls_regs.u_write.aw_bf_threshold_w4_reg == (aw_word_reg == `PLS_REG_BF_THRESHOLD_W4 >> 2)
      && pls_regs.u_write.aw_bf_threshold_w3_reg == (aw_word_reg == `PLS_REG_BF_THRESHOLD_W3 >> 2)
      && pls_regs.u_write.aw_bf_threshold_w2_reg == (aw_word_reg == `PLS_REG_BF_THRESHOLD_W2 >> 2)
      && pls_regs.u_write.aw_class_mode_reg == (aw_word_reg == `PLS_REG_CLASS_MODE >> 2));

  // No LLR entry holds -16.
  generate
    for (genvar entry = 0; entry < `PLS_LLR_TABLES * 8; entry++) begin : g_llr_range
      a_llr_range :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          cfg_llr_tables[entry*`PLS_LLR_W+:`PLS_LLR_W] != 5'b10000);
    end
  endgenerate

  // BIT-FLIPPING COUNTERS
  // Without a clearing write a counter adds its events and stops at all ones, never wrapping.
  a_bf_decodes_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !pls_regs.wr_bf_decodes |=> pls_regs.u_status.bf_decodes_reg == (($past(
      pls_regs.u_status.bf_decodes_reg
  ) == 32'hFFFF_FFFF) ? 32'hFFFF_FFFF : $past(
      pls_regs.u_status.bf_decodes_reg
  ) + $past(
      pls_regs.bf_decode_inc
  )));

  a_bf_fallbacks_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !pls_regs.wr_bf_fallbacks |=> pls_regs.u_status.bf_fallbacks_reg == (({1'b0, $past(
      pls_regs.u_status.bf_fallbacks_reg
  )} + $past(
      pls_regs.bf_fallback_inc
  ) > 33'hFFFF_FFFF) ? 32'hFFFF_FFFF : $past(
      pls_regs.u_status.bf_fallbacks_reg
  ) + $past(
      pls_regs.bf_fallback_inc
  )));

  // RETRY TABLE READ WAIT
  // A RETRY_ENTRY read waits at most one cycle for the table's read port. The bound holds while
  // the sequencer reads the table at most every other cycle and no entry is stored, so a wait
  // that meets either is not checked.
  localparam integer TABLE_READ_WAIT_BOUND = 1;

  wire table_read_waits = pls_regs.rt_axi_rd_req && !pls_regs.rt_axi_rd_grant;
  reg  rt_rd_en_last;
  wire table_wait_excuse = pls_regs.rt_commit_en || (rt_rd_en && rt_rd_en_last);
  int  table_read_wait;
  reg  table_wait_excused;

  always_ff @(posedge clk) begin
    rt_rd_en_last <= rst_n && rt_rd_en;
    if (!rst_n || !table_read_waits) begin
      table_read_wait <= 0;
      table_wait_excused <= 1'b0;
    end else begin
      table_read_wait <= table_read_wait + 1;
      table_wait_excused <= table_wait_excused || table_wait_excuse;
    end
  end

  a_table_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      table_read_waits && !table_wait_excused && !table_wait_excuse
      |-> table_read_wait < TABLE_READ_WAIT_BOUND);

  // COVER POINTS
  // A write takes effect in the cycle in which a read of the same register takes its value.
  c_write_meets_read :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_regs.write_go && pls_regs.u_write.wr_mapped && pls_regs.u_read.ar_full_reg
      && !pls_regs.u_read.rd_retry && pls_regs.u_read.ar_word_reg == aw_word_reg);

  // An ERROR bit is set by its event and cleared by a W1C write in one cycle.
  c_error_set_meets_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      (pls_regs.u_status.error_set & pls_regs.u_status.error_clear) != '0);

  // Three fallbacks are counted in one cycle, and a count meets its clearing write.
  c_bf_three_fallbacks :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) pls_regs.bf_fallback_inc == 2'd3);

  c_bf_clear_meets_count :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_regs.wr_bf_fallbacks && pls_regs.bf_fallback_inc != 2'd0);

  // Firmware and the sequencer write the same die of one sticky table in one cycle.
  c_sticky_collision :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      sticky_fw_tlc && sticky_hw_tlc && pls_regs.wr_die == sticky_wr_die);

  c_sticky_qlc_collision :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      sticky_fw_qlc && sticky_hw_qlc && pls_regs.wr_die == sticky_wr_die);

  // A CLASS_MODE write changes the mode of a class that has active jobs.
  c_class_mode_while_active :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_regs.wr_class_mode
      && ((pls_regs.u_config.class_mode_written ^ class_mode_reg) & class_active) != '0);

  // EXTENSION STAGING
  // Per entry, whether the stored levels 8 to 15 are nonzero, and whether the last commit took
  // written extension staging
  reg [`PLS_CLASSES*`PLS_ENTRIES-1:0] ext_stored;
  reg ext_was_committed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ext_stored <= '0;
      ext_was_committed <= 1'b0;
    end else if (rt_commit_en) begin
      ext_stored[rt_commit_index] <= (ext_stage_low | ext_stage_high) != 32'd0;
      ext_was_committed <= (ext_stage_low | ext_stage_high) != 32'd0;
    end
  end

  // Extension staging written, then stored by the word-1 write
  c_ext_staged_committed :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rt_commit_en && (ext_stage_low != 32'd0) && (ext_stage_high != 32'd0));

  // Staging cleared by a commit that took it, then an entry written the release 1.0 way
  c_ext_cleared_then_plain_commit :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rt_commit_en && ext_was_committed && (ext_stage_low | ext_stage_high) == 32'd0);

  // A commit over an entry that holds nonzero levels 8 to 15, the release 1.0 way
  c_commit_over_ext_entry :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rt_commit_en && ext_stored[rt_commit_index] && (ext_stage_low | ext_stage_high) == 32'd0);

  // A partial-strobe write to the extension window
  c_ext_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rt_ext_window && !(&pls_regs.u_write.w_strb_reg));

  // A sequencer read of the entry being committed with nonzero extension levels
  c_seq_bypass_ext :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_regs.u_retry_table.seq_collide && (ext_stage_low | ext_stage_high) != 32'd0);

  // A RETRY_ENTRY read is granted after waiting one cycle for a sequencer read.
  c_table_read_waits :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_regs.rt_axi_rd_grant && table_read_wait == TABLE_READ_WAIT_BOUND && !table_wait_excused);

endmodule

bind pls_regs pls_regs_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq(irq),
    .error_reg(u_status.error_reg),
    .irq_enable_reg(u_status.irq_enable_reg),
    .rt_rd_en(rt_rd_en),
    .rt_rd_offsets(rt_rd_offsets),
    .rt_rd_rclass(rt_rd_rclass),
    .sticky_table(sticky_tlc_stored),
    .sticky_qlc_table(sticky_qlc_stored),
    .sticky_wr_en(sticky_wr_en),
    .sticky_wr_mode(sticky_wr_mode),
    .sticky_wr_die(sticky_wr_die),
    .sticky_wr_entry(sticky_wr_entry),
    .aw_full_reg(u_write.aw_full_reg),
    .aw_word_reg(u_write.aw_word_reg),
    .aw_sticky_reg(u_write.aw_sticky_reg),
    .aw_sticky_qlc_reg(u_write.aw_sticky_qlc_reg),
    .aw_llr_reg(u_write.aw_llr_reg),
    .cfg_llr_tables(cfg_llr_tables),
    .class_mode_reg(u_config.class_mode_reg),
    .ns_format_reg(u_config.ns_format_reg),
    .cfg_ns_format(cfg_ns_format),
    .cfg_soft_delta_qlc(cfg_soft_delta_qlc),
    .class_active(class_active)
);
