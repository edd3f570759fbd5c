// Read-recovery and LDPC decode subsystem top level.

`include "pls_defs.vh"

module pls_ldpc_top #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4,
    parameter integer BF_ENGINES = 2
) (
    input wire clk,
    input wire rst_n,

    // REGISTER PORT
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`PLS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`PLS_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        irq,

    // JOB DESCRIPTORS
    input  wire                    s_job_valid,
    output wire                    s_job_ready,
    input  wire [  `PLS_TAG_W-1:0] s_job_tag,
    input  wire [  `PLS_DIE_W-1:0] s_job_die,
    input  wire [`PLS_BLOCK_W-1:0] s_job_block,
    input  wire [ `PLS_PAGE_W-1:0] s_job_page,
    input  wire [   `PLS_CW_W-1:0] s_job_cw,
    input  wire [`PLS_CLASS_W-1:0] s_job_class,
    input  wire [   `PLS_NS_W-1:0] s_job_ns,

    // COMPLETIONS
    output wire                     m_cpl_valid,
    input  wire                     m_cpl_ready,
    output wire [   `PLS_TAG_W-1:0] m_cpl_tag,
    output wire [`PLS_STATUS_W-1:0] m_cpl_status,
    output wire [  `PLS_STEP_W-1:0] m_cpl_step,
    output wire [ `PLS_READS_W-1:0] m_cpl_reads,
    output wire [ `PLS_FLIPS_W-1:0] m_cpl_flips,

    // READ REQUESTS
    output wire                      m_rd_valid,
    input  wire                      m_rd_ready,
    output wire [    `PLS_RID_W-1:0] m_rd_id,
    output wire [    `PLS_DIE_W-1:0] m_rd_die,
    output wire [  `PLS_BLOCK_W-1:0] m_rd_block,
    output wire [   `PLS_PAGE_W-1:0] m_rd_page,
    output wire [     `PLS_CW_W-1:0] m_rd_cw,
    output wire                      m_rd_soft,
    output wire [ `PLS_OFFSET_W-1:0] m_rd_soft_delta,
    output wire [`PLS_OFFSETS_W-1:0] m_rd_offsets,
    output wire                      m_rd_mode,
    output wire                      m_rd_fmt,

    // SENSE DATA IN
    input  wire                         s_sense_tvalid,
    output wire                         s_sense_tready,
    input  wire [                Z-1:0] s_sense_tdata,
    input  wire                         s_sense_tlast,
    input  wire [`PLS_SENSE_USER_W-1:0] s_sense_tuser,

    // DECODED DATA OUT
    output wire                  m_data_tvalid,
    input  wire                  m_data_tready,
    output wire [         Z-1:0] m_data_tdata,
    output wire                  m_data_tlast,
    output wire [`PLS_TAG_W-1:0] m_data_tid,
    output wire [`PLS_TAG_W-1:0] m_data_tuser,

    // WRITE PATH
    input  wire                      s_wr_tvalid,
    output wire                      s_wr_tready,
    input  wire [             Z-1:0] s_wr_tdata,
    input  wire                      s_wr_tlast,
    input  wire [     `PLS_NS_W-1:0] s_wr_tuser,
    output wire                      m_wr_tvalid,
    input  wire                      m_wr_tready,
    output wire [             Z-1:0] m_wr_tdata,
    output wire                      m_wr_tlast,
    output wire [`PLS_WR_USER_W-1:0] m_wr_tuser
);

  // CONFIGURATION
  wire                                        cfg_enable;
  wire                                        cfg_soft_en;
  wire                                        cfg_rebuild_en;
  wire                                        cfg_crc_insert;
  wire [                     `PLS_ITER_W-1:0] cfg_max_iter;
  wire [                    `PLS_STALL_W-1:0] cfg_stall_iters;
  wire [               `PLS_DEC_OFFSET_W-1:0] cfg_offset;
  wire [                   `PLS_WEIGHT_W-1:0] cfg_syn_ceiling;
  wire [                    `PLS_COUNT_W-1:0] cfg_erased_threshold;
  wire [                    `PLS_ENTRY_W-1:0] cfg_retry_limit;
  wire [                   `PLS_OFFSET_W-1:0] cfg_soft_delta;
  wire [                   `PLS_OFFSET_W-1:0] cfg_soft_delta_qlc;
  wire [                                31:0] cfg_read_timeout;
  wire [                       `PLS_DIES-1:0] cfg_stripe_mask;
  wire [`PLS_LLR_TABLES*`PLS_LLR_TABLE_W-1:0] cfg_llr_tables;
  wire                                        cfg_bf_enable;
  wire [                   `PLS_WEIGHT_W-1:0] cfg_bf_weight_limit;
  wire [                  `PLS_BF_ITER_W-1:0] cfg_bf_max_iter;
  wire [             `PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w4;
  wire [             `PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w3;
  wire [             `PLS_BF_THRESHOLD_W-1:0] cfg_bf_threshold_w2;

  // TABLES
  wire                                        rt_rd_en;
  wire [                    `PLS_CLASS_W-1:0] rt_rd_class;
  wire [                    `PLS_ENTRY_W-1:0] rt_rd_entry;
  wire [                  `PLS_OFFSETS_W-1:0] rt_rd_offsets;
  wire [                    `PLS_CLASS_W-1:0] rt_rd_rclass;
  wire [          `PLS_DIES*`PLS_ENTRY_W-1:0] sticky_table;
  wire [          `PLS_DIES*`PLS_ENTRY_W-1:0] sticky_qlc_table;
  wire                                        sticky_wr_en;
  wire                                        sticky_wr_mode;
  wire [                      `PLS_DIE_W-1:0] sticky_wr_die;
  wire [                    `PLS_ENTRY_W-1:0] sticky_wr_entry;
  wire                                        retire_valid;
  wire [                      `PLS_TAG_W-1:0] retire_tag;

  // ERRORS AND STATUS
  wire                                        err_dup_tag;
  wire [                      `PLS_TAG_W-1:0] err_dup_tag_value;
  wire                                        err_stray;
  wire                                        err_no_read_id;
  wire [                        `PLS_TAG_W:0] active_jobs;
  wire [                    `PLS_CLASSES-1:0] class_active;
  wire [                    `PLS_CLASSES-1:0] cfg_class_mode;

  // JOB TRACKER TO SEQUENCER
  wire                                        new_valid;
  wire                                        new_ready;
  wire [                      `PLS_TAG_W-1:0] new_tag;
  wire [                      `PLS_DIE_W-1:0] new_die;
  wire [                    `PLS_CLASS_W-1:0] new_class;
  wire                                        new_mode;
  wire [                      `PLS_TAG_W-1:0] lookup_tag;
  wire [                      `PLS_DIE_W-1:0] lookup_die;
  wire [                    `PLS_BLOCK_W-1:0] lookup_block;
  wire [                     `PLS_PAGE_W-1:0] lookup_page;
  wire [                       `PLS_CW_W-1:0] lookup_cw;
  wire [                    `PLS_CLASS_W-1:0] lookup_class;
  wire                                        lookup_mode;
  wire                                        fin_valid;
  wire                                        fin_ready;
  wire [                      `PLS_TAG_W-1:0] fin_tag;
  wire [                   `PLS_STATUS_W-1:0] fin_status;
  wire [                     `PLS_STEP_W-1:0] fin_step;
  wire [                    `PLS_READS_W-1:0] fin_reads;
  wire [                    `PLS_FLIPS_W-1:0] fin_flips;

  // INGEST AND SEQUENCER
  wire                                        sense_count_en;
  wire                                        hdr_valid;
  wire [                      `PLS_RID_W-1:0] hdr_rid;
  wire [                    `PLS_SENSE_W-1:0] hdr_sense;
  wire                                        hdr_resp_valid;
  wire [                                 1:0] hdr_resp_action;
  wire [                     `PLS_SLOT_W-1:0] hdr_resp_slot;
  wire                                        hdr_resp_soft;
  wire                                        hdr_resp_set;
  wire                                        res_valid;
  wire                                        res_ready;
  wire [                      `PLS_RID_W-1:0] res_rid;
  wire [                    `PLS_SENSE_W-1:0] res_sense;
  wire                                        res_good;
  wire [                     `PLS_SLOT_W-1:0] res_slot;
  wire [                   `PLS_WEIGHT_W-1:0] res_weight;
  wire [                    `PLS_COUNT_W-1:0] res_zeros;
  wire                                        res_crc_ok;

  // CODEWORD BUFFER WRITE
  wire                                        buf_wr_en;
  wire [                     `PLS_SLOT_W-1:0] buf_wr_slot;
  wire [                      `PLS_COL_W-1:0] buf_wr_col;
  wire [                               Z-1:0] buf_wr_data;

  // SOFT PLANE WRITE
  wire                                        plane_wr_en;
  wire                                        plane_wr_set;
  wire [                    `PLS_SENSE_W-1:0] plane_wr_sense;
  wire [                      `PLS_COL_W-1:0] plane_wr_col;
  wire [                               Z-1:0] plane_wr_data;

  // DECODE REQUESTS AND RESULTS
  wire                                        dec_valid;
  wire                                        dec_ready;
  wire [                      `PLS_TAG_W-1:0] dec_tag;
  wire [                     `PLS_SLOT_W-1:0] dec_slot;
  wire                                        dec_soft;
  wire                                        dec_set;
  wire [                    `PLS_CLASS_W-1:0] dec_rclass;
  wire                                        dec_member;
  wire [                   `PLS_WEIGHT_W-1:0] dec_weight;
  wire                                        dd_valid;
  wire                                        dd_ready;
  wire [                      `PLS_TAG_W-1:0] dd_tag;
  wire [                     `PLS_CORE_W-1:0] dd_core;
  wire                                        dd_half;
  wire [                   `PLS_REASON_W-1:0] dd_reason;
  wire [               `PLS_LAYERS_RUN_W-1:0] dd_layers;
  wire                                        hd_discard_valid;
  wire [                     `PLS_CORE_W-1:0] hd_discard_core;
  wire                                        hd_discard_half;

  // RELEASE
  wire                                        rel_valid;
  wire                                        rel_ready;
  wire [                      `PLS_TAG_W-1:0] rel_tag;
  wire [                     `PLS_SLOT_W-1:0] rel_slot;
  wire [                     `PLS_CORE_W-1:0] rel_core;
  wire                                        rel_half;
  wire                                        rdone_valid;
  wire                                        rdone_ready;
  wire [                      `PLS_TAG_W-1:0] rdone_tag;
  wire                                        rdone_pass;
  wire [                    `PLS_FLIPS_W-1:0] rdone_flips;
  wire                                        rel_member;
  wire                                        byp_valid;
  wire                                        byp_ready;
  wire [                      `PLS_TAG_W-1:0] byp_tag;
  wire [                     `PLS_SLOT_W-1:0] byp_slot;
  wire                                        byp_member;
  wire                                        byp_fmt;
  wire                                        rel_hd_free_valid;
  wire [                     `PLS_CORE_W-1:0] rel_hd_free_core;
  wire                                        rel_hd_free_half;
  wire                                        chk_raw_rd_en;
  wire [                     `PLS_SLOT_W-1:0] chk_raw_rd_slot;
  wire [                      `PLS_COL_W-1:0] chk_raw_rd_col;
  wire [                               Z-1:0] chk_raw_rd_data;
  wire                                        out_raw_rd_en;
  wire [                     `PLS_SLOT_W-1:0] out_raw_rd_slot;
  wire [                      `PLS_COL_W-1:0] out_raw_rd_col;
  wire [                               Z-1:0] out_raw_rd_data;
  wire [                       NUM_CORES-1:0] chk_hd_rd_en;
  wire                                        chk_hd_rd_half;
  wire [                      `PLS_COL_W-1:0] chk_hd_rd_col;
  wire [                     Z*NUM_CORES-1:0] chk_hd_rd_data;
  wire [                       NUM_CORES-1:0] out_hd_rd_en;
  wire                                        out_hd_rd_half;
  wire [                      `PLS_COL_W-1:0] out_hd_rd_col;
  wire [                     Z*NUM_CORES-1:0] out_hd_rd_data;

  // DISPATCH TO CORES
  wire [                       NUM_CORES-1:0] creq_valid;
  wire [                       NUM_CORES-1:0] creq_ready;
  wire [                      `PLS_TAG_W-1:0] creq_tag;
  wire [                     `PLS_SLOT_W-1:0] creq_slot;
  wire                                        creq_soft;
  wire                                        creq_set;
  wire [                `PLS_LLR_TABLE_W-1:0] creq_llr;
  wire [                     `PLS_ITER_W-1:0] creq_max_iter;
  wire [                    `PLS_STALL_W-1:0] creq_stall_iters;
  wire [               `PLS_DEC_OFFSET_W-1:0] creq_offset;
  wire [                       NUM_CORES-1:0] cdone_valid;
  wire [                       NUM_CORES-1:0] cdone_ready;
  wire [            `PLS_TAG_W*NUM_CORES-1:0] cdone_tag;
  wire [                       NUM_CORES-1:0] cdone_half;
  wire [         `PLS_REASON_W*NUM_CORES-1:0] cdone_reason;
  wire [     `PLS_LAYERS_RUN_W*NUM_CORES-1:0] cdone_layers;
  wire [                       NUM_CORES-1:0] core_hazard_stall;

  // BIT-FLIPPING ENGINES
  wire [                      BF_ENGINES-1:0] breq_valid;
  wire [                      BF_ENGINES-1:0] breq_ready;
  wire [                      `PLS_TAG_W-1:0] breq_tag;
  wire [                     `PLS_SLOT_W-1:0] breq_slot;
  wire [                  `PLS_BF_ITER_W-1:0] breq_max_iter;
  wire [             `PLS_BF_THRESHOLD_W-1:0] breq_threshold_w4;
  wire [             `PLS_BF_THRESHOLD_W-1:0] breq_threshold_w3;
  wire [             `PLS_BF_THRESHOLD_W-1:0] breq_threshold_w2;
  wire [                      BF_ENGINES-1:0] bres_valid;
  wire [           `PLS_TAG_W*BF_ENGINES-1:0] bres_tag;
  wire [                      BF_ENGINES-1:0] bres_converged;
  wire [        `PLS_BF_BUF_W*BF_ENGINES-1:0] bres_buffer;
  wire                                        brel_valid;
  wire                                        brel_ready;
  wire [                      `PLS_TAG_W-1:0] brel_tag;
  wire [                     `PLS_SLOT_W-1:0] brel_slot;
  wire [                `PLS_BF_ENGINE_W-1:0] brel_engine;
  wire [                   `PLS_BF_BUF_W-1:0] brel_buffer;
  wire                                        bver_valid;
  wire [                      `PLS_TAG_W-1:0] bver_tag;
  wire                                        bver_pass;
  wire                                        bf_free_valid;
  wire [                `PLS_BF_ENGINE_W-1:0] bf_free_engine;
  wire [                   `PLS_BF_BUF_W-1:0] bf_free_buffer;
  wire                                        bf_decode_inc;
  wire [                                 1:0] bf_fallback_inc;
  wire [                      BF_ENGINES-1:0] bf_ch_rd_en;
  wire [          `PLS_SLOT_W*BF_ENGINES-1:0] bf_ch_rd_slot;
  wire [     `PLS_BANK_ADDR_W*BF_ENGINES-1:0] bf_ch_rd_addr;
  wire [                    Z*BF_ENGINES-1:0] bf_ch_rd_bits_a;
  wire [                    Z*BF_ENGINES-1:0] bf_ch_rd_bits_b;
  wire [                      BF_ENGINES-1:0] chk_bf_rd_en;
  wire [                   `PLS_BF_BUF_W-1:0] chk_bf_rd_buffer;
  wire [                      `PLS_COL_W-1:0] chk_bf_rd_col;
  wire [                    Z*BF_ENGINES-1:0] chk_bf_rd_data;
  wire [                      BF_ENGINES-1:0] out_bf_rd_en;
  wire [                   `PLS_BF_BUF_W-1:0] out_bf_rd_buffer;
  wire [                      `PLS_COL_W-1:0] out_bf_rd_col;
  wire [                    Z*BF_ENGINES-1:0] out_bf_rd_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       `PLS_BF_ITER_W*BF_ENGINES-1:0] bres_iterations;  // watched by the testbench
  wire [                      BF_ENGINES-1:0] bf_busy;  // watched by the testbench
  wire [                      BF_ENGINES-1:0] bf_idle_no_buffer;  // watched by the testbench
  wire                                        bf_waiting;  // watched by the testbench
  /* verilator lint_on UNUSEDSIGNAL */

  // CORES TO CODEWORD BUFFER
  wire [                       NUM_CORES-1:0] ch_rd_en;
  wire [           `PLS_SLOT_W*NUM_CORES-1:0] ch_rd_slot;
  wire [                       NUM_CORES-1:0] ch_rd_soft;
  wire [                       NUM_CORES-1:0] ch_rd_set;
  wire [      `PLS_BANK_ADDR_W*NUM_CORES-1:0] ch_rd_addr_a;
  wire [      `PLS_BANK_ADDR_W*NUM_CORES-1:0] ch_rd_addr_b;
  wire [          `PLS_BIN_W*Z*NUM_CORES-1:0] ch_rd_bins_a;
  wire [          `PLS_BIN_W*Z*NUM_CORES-1:0] ch_rd_bins_b;

  // XOR REBUILD
  wire                                        rbreq_ready;
  wire                                        mstart_valid;
  wire [                      `PLS_TAG_W-1:0] mstart_tag;
  wire [                      `PLS_DIE_W-1:0] mstart_die;
  wire                                        mdone_ready;
  wire                                        rbdone_valid;
  wire [                      `PLS_TAG_W-1:0] rbdone_tag;
  wire [                   `PLS_STATUS_W-1:0] rbdone_status;
  wire [                    `PLS_FLIPS_W-1:0] rbdone_flips;
  wire                                        frel_valid;
  wire                                        frel_ready;
  wire [                      `PLS_TAG_W-1:0] frel_tag;
  wire                                        fdone_valid;
  wire                                        fdone_ready;
  wire                                        fdone_pass;
  wire                                        acc_rd_en;
  wire [                      `PLS_COL_W-1:0] acc_rd_col;
  wire [                               Z-1:0] acc_rd_data;
  wire                                        acc_xor_en;
  wire [                      `PLS_COL_W-1:0] acc_xor_col;
  wire [                               Z-1:0] acc_xor_data;
  wire                                        rbreq_valid;
  wire [                      `PLS_TAG_W-1:0] rbreq_tag;
  wire [                      `PLS_DIE_W-1:0] rbreq_die;
  wire [                       `PLS_DIES-1:0] rbreq_mask;
  wire                                        mstart_ready;
  wire                                        mdone_valid;
  wire [                      `PLS_TAG_W-1:0] mdone_tag;
  wire [                   `PLS_STATUS_W-1:0] mdone_status;
  wire [                    `PLS_FLIPS_W-1:0] mdone_flips;
  wire                                        rbdone_ready;

  // CODEWORD FORMAT
  wire [                 `PLS_NAMESPACES-1:0] cfg_ns_format;
  wire                                        new_fmt;
  wire                                        lookup_fmt;
  wire                                        hdr_resp_fmt;
  wire                                        dec_fmt;
  wire                                        creq_fmt;
  wire                                        breq_fmt;
  wire                                        brel_fmt;
  wire                                        rel_fmt;
  wire                                        rdone_fmt;
  wire                                        rbreq_fmt;
  wire                                        frel_fmt;

  // RESET REGISTER
  // Only this register fans out, so the reset input delay ends at one flop instead of running
  // through the reset gating of every unit. The block sees reset one cycle after the port. The
  // flop has no reset of its own and holds a sampled value from the first clock edge on.
  reg                                         rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  // SENSE PORT ACTIVITY
  // The read timer counts only cycles in which the sense port is ready or idle, so that
  // back-pressure from the block itself never times a read out.
  assign sense_count_en = ~s_sense_tvalid | s_sense_tready;

  // WRITE-PATH ENCODER
  wire err_write_framing;

  pls_encoder #(
      .Z(Z)
  ) u_encoder (
      .clk(clk),
      .rst_n(rst_n_reg),
      .cfg_crc_insert(cfg_crc_insert),
      .cfg_ns_format(cfg_ns_format),
      .s_wr_tvalid(s_wr_tvalid),
      .s_wr_tready(s_wr_tready),
      .s_wr_tdata(s_wr_tdata),
      .s_wr_tlast(s_wr_tlast),
      .s_wr_tuser(s_wr_tuser),
      .m_wr_tvalid(m_wr_tvalid),
      .m_wr_tready(m_wr_tready),
      .m_wr_tdata(m_wr_tdata),
      .m_wr_tlast(m_wr_tlast),
      .m_wr_tuser(m_wr_tuser),
      .err_write_framing(err_write_framing)
  );

  // STATISTICS
  // A codeword counts when its release check passed and its release is done, which covers
  // stripe members and leaves out the rebuilt codeword, whose done goes to the rebuild unit.
  wire                                   st_valid;
  wire [               `PLS_FLIPS_W-1:0] st_weight;
  wire                                   stats_ctl_wr_en;
  wire [     `PLS_STATS_BIN_SHIFT_W-1:0] stats_ctl_wr_bin_shift;
  wire [`PLS_STATS_INTERVAL_SHIFT_W-1:0] stats_ctl_wr_interval_shift;
  wire [                           31:0] stats_ctl_value;
  wire                                   stats_rd_en;
  wire [          `PLS_STATS_WORD_W-1:0] stats_rd_word;
  wire [                           31:0] stats_rd_data;

  assign st_valid  = rdone_valid && rdone_ready && rdone_pass;
  assign st_weight = rdone_flips;

  pls_stats #(
      .Z(Z)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n_reg),
      .s_st_valid(st_valid),
      .s_st_weight(st_weight),
      .s_st_fmt(rdone_fmt),
      .ctl_wr_en(stats_ctl_wr_en),
      .ctl_wr_bin_shift(stats_ctl_wr_bin_shift),
      .ctl_wr_interval_shift(stats_ctl_wr_interval_shift),
      .ctl_value(stats_ctl_value),
      .rd_en(stats_rd_en),
      .rd_word(stats_rd_word),
      .rd_data(stats_rd_data)
  );

  // REGISTER FILE AND TABLES
  pls_regs #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n_reg),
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
      .cfg_class_mode(cfg_class_mode),
      .cfg_ns_format(cfg_ns_format),
      .stats_ctl_wr_en(stats_ctl_wr_en),
      .stats_ctl_wr_bin_shift(stats_ctl_wr_bin_shift),
      .stats_ctl_wr_interval_shift(stats_ctl_wr_interval_shift),
      .stats_ctl_value(stats_ctl_value),
      .stats_rd_en(stats_rd_en),
      .stats_rd_word(stats_rd_word),
      .stats_rd_data(stats_rd_data)
  );

  // JOB TRACKER
  pls_job_tracker u_job_tracker (
      .clk(clk),
      .rst_n(rst_n_reg),
      .cfg_enable(cfg_enable),
      .cfg_class_mode(cfg_class_mode),
      .cfg_ns_format(cfg_ns_format),
      .s_job_valid(s_job_valid),
      .s_job_ready(s_job_ready),
      .s_job_tag(s_job_tag),
      .s_job_die(s_job_die),
      .s_job_block(s_job_block),
      .s_job_page(s_job_page),
      .s_job_cw(s_job_cw),
      .s_job_class(s_job_class),
      .s_job_ns(s_job_ns),
      .m_cpl_valid(m_cpl_valid),
      .m_cpl_ready(m_cpl_ready),
      .m_cpl_tag(m_cpl_tag),
      .m_cpl_status(m_cpl_status),
      .m_cpl_step(m_cpl_step),
      .m_cpl_reads(m_cpl_reads),
      .m_cpl_flips(m_cpl_flips),
      .m_new_valid(new_valid),
      .m_new_ready(new_ready),
      .m_new_tag(new_tag),
      .m_new_die(new_die),
      .m_new_class(new_class),
      .m_new_mode(new_mode),
      .m_new_fmt(new_fmt),
      .lookup_tag(lookup_tag),
      .lookup_die(lookup_die),
      .lookup_block(lookup_block),
      .lookup_page(lookup_page),
      .lookup_cw(lookup_cw),
      .lookup_class(lookup_class),
      .lookup_mode(lookup_mode),
      .lookup_fmt(lookup_fmt),
      .s_fin_valid(fin_valid),
      .s_fin_ready(fin_ready),
      .s_fin_tag(fin_tag),
      .s_fin_status(fin_status),
      .s_fin_step(fin_step),
      .s_fin_reads(fin_reads),
      .s_fin_flips(fin_flips),
      .err_dup_tag(err_dup_tag),
      .err_dup_tag_value(err_dup_tag_value),
      .active_jobs(active_jobs),
      .class_active(class_active)
  );

  // RECOVERY SEQUENCER
  pls_seq #(
      .Z(Z),
      .NUM_CORES(NUM_CORES)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n_reg),
      .cfg_enable(cfg_enable),
      .cfg_soft_en(cfg_soft_en),
      .cfg_rebuild_en(cfg_rebuild_en),
      .cfg_syn_ceiling(cfg_syn_ceiling),
      .cfg_erased_threshold(cfg_erased_threshold),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_soft_delta(cfg_soft_delta),
      .cfg_soft_delta_qlc(cfg_soft_delta_qlc),
      .cfg_read_timeout(cfg_read_timeout),
      .cfg_stripe_mask(cfg_stripe_mask),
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
      .err_no_read_id(err_no_read_id),
      .s_new_valid(new_valid),
      .s_new_ready(new_ready),
      .s_new_tag(new_tag),
      .s_new_die(new_die),
      .s_new_class(new_class),
      .s_new_mode(new_mode),
      .s_new_fmt(new_fmt),
      .lookup_tag(lookup_tag),
      .lookup_die(lookup_die),
      .lookup_block(lookup_block),
      .lookup_page(lookup_page),
      .lookup_cw(lookup_cw),
      .lookup_class(lookup_class),
      .lookup_mode(lookup_mode),
      .lookup_fmt(lookup_fmt),
      .m_fin_valid(fin_valid),
      .m_fin_ready(fin_ready),
      .m_fin_tag(fin_tag),
      .m_fin_status(fin_status),
      .m_fin_step(fin_step),
      .m_fin_reads(fin_reads),
      .m_fin_flips(fin_flips),
      .m_rd_valid(m_rd_valid),
      .m_rd_ready(m_rd_ready),
      .m_rd_id(m_rd_id),
      .m_rd_die(m_rd_die),
      .m_rd_block(m_rd_block),
      .m_rd_page(m_rd_page),
      .m_rd_cw(m_rd_cw),
      .m_rd_soft(m_rd_soft),
      .m_rd_soft_delta(m_rd_soft_delta),
      .m_rd_offsets(m_rd_offsets),
      .m_rd_mode(m_rd_mode),
      .m_rd_fmt(m_rd_fmt),
      .sense_count_en(sense_count_en),
      .hdr_valid(hdr_valid),
      .hdr_rid(hdr_rid),
      .hdr_sense(hdr_sense),
      .hdr_resp_valid(hdr_resp_valid),
      .hdr_resp_action(hdr_resp_action),
      .hdr_resp_slot(hdr_resp_slot),
      .hdr_resp_soft(hdr_resp_soft),
      .hdr_resp_set(hdr_resp_set),
      .hdr_resp_fmt(hdr_resp_fmt),
      .s_res_valid(res_valid),
      .s_res_ready(res_ready),
      .s_res_rid(res_rid),
      .s_res_sense(res_sense),
      .s_res_good(res_good),
      .s_res_slot(res_slot),
      .s_res_weight(res_weight),
      .s_res_zeros(res_zeros),
      .s_res_crc_ok(res_crc_ok),
      .m_dec_valid(dec_valid),
      .m_dec_ready(dec_ready),
      .m_dec_tag(dec_tag),
      .m_dec_slot(dec_slot),
      .m_dec_soft(dec_soft),
      .m_dec_set(dec_set),
      .m_dec_rclass(dec_rclass),
      .m_dec_member(dec_member),
      .m_dec_weight(dec_weight),
      .m_dec_fmt(dec_fmt),
      .s_dd_valid(dd_valid),
      .s_dd_ready(dd_ready),
      .s_dd_tag(dd_tag),
      .s_dd_core(dd_core),
      .s_dd_half(dd_half),
      .s_dd_reason(dd_reason),
      .s_dd_layers(dd_layers),
      .hd_discard_valid(hd_discard_valid),
      .hd_discard_core(hd_discard_core),
      .hd_discard_half(hd_discard_half),
      .m_rel_valid(rel_valid),
      .m_rel_ready(rel_ready),
      .m_rel_tag(rel_tag),
      .m_rel_slot(rel_slot),
      .m_rel_core(rel_core),
      .m_rel_half(rel_half),
      .s_rdone_valid(rdone_valid),
      .s_rdone_ready(rdone_ready),
      .s_rdone_tag(rdone_tag),
      .s_rdone_pass(rdone_pass),
      .s_rdone_flips(rdone_flips),
      .m_rel_member(rel_member),
      .m_rel_fmt(rel_fmt),
      .m_byp_valid(byp_valid),
      .m_byp_ready(byp_ready),
      .m_byp_tag(byp_tag),
      .m_byp_slot(byp_slot),
      .m_byp_member(byp_member),
      .m_byp_fmt(byp_fmt),
      .m_rbreq_valid(rbreq_valid),
      .m_rbreq_ready(rbreq_ready),
      .m_rbreq_tag(rbreq_tag),
      .m_rbreq_die(rbreq_die),
      .m_rbreq_mask(rbreq_mask),
      .m_rbreq_fmt(rbreq_fmt),
      .s_mstart_valid(mstart_valid),
      .s_mstart_ready(mstart_ready),
      .s_mstart_tag(mstart_tag),
      .s_mstart_die(mstart_die),
      .m_mdone_valid(mdone_valid),
      .m_mdone_ready(mdone_ready),
      .m_mdone_tag(mdone_tag),
      .m_mdone_status(mdone_status),
      .m_mdone_flips(mdone_flips),
      .s_rbdone_valid(rbdone_valid),
      .s_rbdone_ready(rbdone_ready),
      .s_rbdone_tag(rbdone_tag),
      .s_rbdone_status(rbdone_status),
      .s_rbdone_flips(rbdone_flips)
  );

  // INGEST SYNDROME UNIT
  pls_ingest #(
      .Z(Z)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n_reg),
      .s_sense_tvalid(s_sense_tvalid),
      .s_sense_tready(s_sense_tready),
      .s_sense_tdata(s_sense_tdata),
      .s_sense_tlast(s_sense_tlast),
      .s_sense_tuser(s_sense_tuser),
      .hdr_valid(hdr_valid),
      .hdr_rid(hdr_rid),
      .hdr_sense(hdr_sense),
      .hdr_resp_valid(hdr_resp_valid),
      .hdr_resp_action(hdr_resp_action),
      .hdr_resp_slot(hdr_resp_slot),
      .hdr_resp_soft(hdr_resp_soft),
      .hdr_resp_set(hdr_resp_set),
      .hdr_resp_fmt(hdr_resp_fmt),
      .m_res_valid(res_valid),
      .m_res_ready(res_ready),
      .m_res_rid(res_rid),
      .m_res_sense(res_sense),
      .m_res_good(res_good),
      .m_res_slot(res_slot),
      .m_res_weight(res_weight),
      .m_res_zeros(res_zeros),
      .m_res_crc_ok(res_crc_ok),
      .buf_wr_en(buf_wr_en),
      .buf_wr_slot(buf_wr_slot),
      .buf_wr_col(buf_wr_col),
      .buf_wr_data(buf_wr_data),
      .plane_wr_en(plane_wr_en),
      .plane_wr_set(plane_wr_set),
      .plane_wr_sense(plane_wr_sense),
      .plane_wr_col(plane_wr_col),
      .plane_wr_data(plane_wr_data),
      .err_stray(err_stray)
  );

  // CODEWORD BUFFER
  pls_cw_buffer #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) u_cw_buffer (
      .clk(clk),
      .rst_n(rst_n_reg),
      .wr_en(buf_wr_en),
      .wr_slot(buf_wr_slot),
      .wr_col(buf_wr_col),
      .wr_data(buf_wr_data),
      .plane_wr_en(plane_wr_en),
      .plane_wr_set(plane_wr_set),
      .plane_wr_sense(plane_wr_sense),
      .plane_wr_col(plane_wr_col),
      .plane_wr_data(plane_wr_data),
      .core_rd_en(ch_rd_en),
      .core_rd_slot(ch_rd_slot),
      .core_rd_soft(ch_rd_soft),
      .core_rd_set(ch_rd_set),
      .core_rd_addr_a(ch_rd_addr_a),
      .core_rd_addr_b(ch_rd_addr_b),
      .core_rd_bins_a(ch_rd_bins_a),
      .core_rd_bins_b(ch_rd_bins_b),
      .bf_rd_en(bf_ch_rd_en),
      .bf_rd_slot(bf_ch_rd_slot),
      .bf_rd_addr(bf_ch_rd_addr),
      .bf_rd_bits_a(bf_ch_rd_bits_a),
      .bf_rd_bits_b(bf_ch_rd_bits_b),
      .chk_rd_en(chk_raw_rd_en),
      .chk_rd_slot(chk_raw_rd_slot),
      .chk_rd_col(chk_raw_rd_col),
      .chk_rd_data(chk_raw_rd_data),
      .out_rd_en(out_raw_rd_en),
      .out_rd_slot(out_raw_rd_slot),
      .out_rd_col(out_raw_rd_col),
      .out_rd_data(out_raw_rd_data)
  );

  // DISPATCH
  pls_dispatch #(
      .NUM_CORES (NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) u_dispatch (
      .clk(clk),
      .rst_n(rst_n_reg),
      .cfg_max_iter(cfg_max_iter),
      .cfg_stall_iters(cfg_stall_iters),
      .cfg_offset(cfg_offset),
      .cfg_llr_tables(cfg_llr_tables),
      .cfg_bf_enable(cfg_bf_enable),
      .cfg_bf_weight_limit(cfg_bf_weight_limit),
      .cfg_bf_max_iter(cfg_bf_max_iter),
      .cfg_bf_threshold_w4(cfg_bf_threshold_w4),
      .cfg_bf_threshold_w3(cfg_bf_threshold_w3),
      .cfg_bf_threshold_w2(cfg_bf_threshold_w2),
      .s_dec_valid(dec_valid),
      .s_dec_ready(dec_ready),
      .s_dec_tag(dec_tag),
      .s_dec_slot(dec_slot),
      .s_dec_soft(dec_soft),
      .s_dec_set(dec_set),
      .s_dec_rclass(dec_rclass),
      .s_dec_member(dec_member),
      .s_dec_weight(dec_weight),
      .s_dec_fmt(dec_fmt),
      .m_creq_valid(creq_valid),
      .m_creq_ready(creq_ready),
      .m_creq_tag(creq_tag),
      .m_creq_slot(creq_slot),
      .m_creq_soft(creq_soft),
      .m_creq_set(creq_set),
      .m_creq_llr(creq_llr),
      .m_creq_max_iter(creq_max_iter),
      .m_creq_stall_iters(creq_stall_iters),
      .m_creq_offset(creq_offset),
      .m_creq_fmt(creq_fmt),
      .s_cdone_valid(cdone_valid),
      .s_cdone_ready(cdone_ready),
      .s_cdone_tag(cdone_tag),
      .s_cdone_half(cdone_half),
      .s_cdone_reason(cdone_reason),
      .s_cdone_layers(cdone_layers),
      .m_dd_valid(dd_valid),
      .m_dd_ready(dd_ready),
      .m_dd_tag(dd_tag),
      .m_dd_core(dd_core),
      .m_dd_half(dd_half),
      .m_dd_reason(dd_reason),
      .m_dd_layers(dd_layers),
      .m_breq_valid(breq_valid),
      .m_breq_ready(breq_ready),
      .m_breq_tag(breq_tag),
      .m_breq_slot(breq_slot),
      .m_breq_max_iter(breq_max_iter),
      .m_breq_threshold_w4(breq_threshold_w4),
      .m_breq_threshold_w3(breq_threshold_w3),
      .m_breq_threshold_w2(breq_threshold_w2),
      .m_breq_fmt(breq_fmt),
      .s_bres_valid(bres_valid),
      .s_bres_tag(bres_tag),
      .s_bres_converged(bres_converged),
      .s_bres_buffer(bres_buffer),
      .m_brel_valid(brel_valid),
      .m_brel_ready(brel_ready),
      .m_brel_tag(brel_tag),
      .m_brel_slot(brel_slot),
      .m_brel_engine(brel_engine),
      .m_brel_buffer(brel_buffer),
      .m_brel_fmt(brel_fmt),
      .s_bver_valid(bver_valid),
      .s_bver_tag(bver_tag),
      .s_bver_pass(bver_pass),
      .bf_decode_inc(bf_decode_inc),
      .bf_fallback_inc(bf_fallback_inc),
      .bf_waiting(bf_waiting)
  );

  // BIT-FLIPPING ENGINES
  genvar bf_index;
  generate
    for (bf_index = 0; bf_index < BF_ENGINES; bf_index = bf_index + 1) begin : g_bf
      wire buf_free;

      assign buf_free = bf_free_valid && bf_free_engine == bf_index;

      pls_bf_engine #(
          .Z(Z)
      ) u_bf (
          .clk(clk),
          .rst_n(rst_n_reg),
          .s_req_valid(breq_valid[bf_index]),
          .s_req_ready(breq_ready[bf_index]),
          .s_req_tag(breq_tag),
          .s_req_slot(breq_slot),
          .s_req_max_iter(breq_max_iter),
          .s_req_threshold_w4(breq_threshold_w4),
          .s_req_threshold_w3(breq_threshold_w3),
          .s_req_threshold_w2(breq_threshold_w2),
          .s_req_fmt(breq_fmt),
          .m_res_valid(bres_valid[bf_index]),
          .m_res_tag(bres_tag[bf_index*`PLS_TAG_W+:`PLS_TAG_W]),
          .m_res_converged(bres_converged[bf_index]),
          .m_res_buffer(bres_buffer[bf_index*`PLS_BF_BUF_W+:`PLS_BF_BUF_W]),
          .m_res_iterations(bres_iterations[bf_index*`PLS_BF_ITER_W+:`PLS_BF_ITER_W]),
          .ch_rd_en(bf_ch_rd_en[bf_index]),
          .ch_rd_slot(bf_ch_rd_slot[bf_index*`PLS_SLOT_W+:`PLS_SLOT_W]),
          .ch_rd_addr(bf_ch_rd_addr[bf_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W]),
          .ch_rd_bits_a(bf_ch_rd_bits_a[bf_index*Z+:Z]),
          .ch_rd_bits_b(bf_ch_rd_bits_b[bf_index*Z+:Z]),
          .chk_rd_en(chk_bf_rd_en[bf_index]),
          .chk_rd_buffer(chk_bf_rd_buffer),
          .chk_rd_col(chk_bf_rd_col),
          .chk_rd_data(chk_bf_rd_data[bf_index*Z+:Z]),
          .out_rd_en(out_bf_rd_en[bf_index]),
          .out_rd_buffer(out_bf_rd_buffer),
          .out_rd_col(out_bf_rd_col),
          .out_rd_data(out_bf_rd_data[bf_index*Z+:Z]),
          .buf_free_valid(buf_free),
          .buf_free_buffer(bf_free_buffer),
          .busy(bf_busy[bf_index]),
          .idle_no_buffer(bf_idle_no_buffer[bf_index])
      );
    end
  endgenerate

  // MIN-SUM CORES
  genvar core_index;
  generate
    for (core_index = 0; core_index < NUM_CORES; core_index = core_index + 1) begin : g_core
      wire [1:0] hd_free;

      // Results are released by the release checker or discarded by the sequencer.
      assign hd_free[0] = (rel_hd_free_valid && rel_hd_free_core == core_index && !rel_hd_free_half)
          || (hd_discard_valid && hd_discard_core == core_index && !hd_discard_half);
      assign hd_free[1] = (rel_hd_free_valid && rel_hd_free_core == core_index && rel_hd_free_half)
          || (hd_discard_valid && hd_discard_core == core_index && hd_discard_half);

      pls_core #(
          .Z(Z)
      ) u_core (
          .clk(clk),
          .rst_n(rst_n_reg),
          .s_req_valid(creq_valid[core_index]),
          .s_req_ready(creq_ready[core_index]),
          .s_req_tag(creq_tag),
          .s_req_slot(creq_slot),
          .s_req_soft(creq_soft),
          .s_req_set(creq_set),
          .s_req_llr(creq_llr),
          .s_req_max_iter(creq_max_iter),
          .s_req_stall_iters(creq_stall_iters),
          .s_req_offset(creq_offset),
          .s_req_fmt(creq_fmt),
          .m_done_valid(cdone_valid[core_index]),
          .m_done_ready(cdone_ready[core_index]),
          .m_done_tag(cdone_tag[core_index*`PLS_TAG_W+:`PLS_TAG_W]),
          .m_done_half(cdone_half[core_index]),
          .m_done_reason(cdone_reason[core_index*`PLS_REASON_W+:`PLS_REASON_W]),
          .m_done_layers(cdone_layers[core_index*`PLS_LAYERS_RUN_W+:`PLS_LAYERS_RUN_W]),
          .ch_rd_en(ch_rd_en[core_index]),
          .ch_rd_slot(ch_rd_slot[core_index*`PLS_SLOT_W+:`PLS_SLOT_W]),
          .ch_rd_soft(ch_rd_soft[core_index]),
          .ch_rd_set(ch_rd_set[core_index]),
          .ch_rd_addr_a(ch_rd_addr_a[core_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W]),
          .ch_rd_addr_b(ch_rd_addr_b[core_index*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W]),
          .ch_rd_bins_a(ch_rd_bins_a[core_index*`PLS_BIN_W*Z+:`PLS_BIN_W*Z]),
          .ch_rd_bins_b(ch_rd_bins_b[core_index*`PLS_BIN_W*Z+:`PLS_BIN_W*Z]),
          .chk_rd_en(chk_hd_rd_en[core_index]),
          .chk_rd_half(chk_hd_rd_half),
          .chk_rd_col(chk_hd_rd_col),
          .chk_rd_data(chk_hd_rd_data[core_index*Z+:Z]),
          .out_rd_en(out_hd_rd_en[core_index]),
          .out_rd_half(out_hd_rd_half),
          .out_rd_col(out_hd_rd_col),
          .out_rd_data(out_hd_rd_data[core_index*Z+:Z]),
          .hd_free(hd_free),
          .hazard_stall(core_hazard_stall[core_index])
      );
    end
  endgenerate

  // RELEASE CHECKER
  pls_release #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n_reg),
      .s_rel_valid(rel_valid),
      .s_rel_ready(rel_ready),
      .s_rel_tag(rel_tag),
      .s_rel_slot(rel_slot),
      .s_rel_core(rel_core),
      .s_rel_half(rel_half),
      .s_rel_member(rel_member),
      .s_rel_fmt(rel_fmt),
      .s_byp_valid(byp_valid),
      .s_byp_ready(byp_ready),
      .s_byp_tag(byp_tag),
      .s_byp_slot(byp_slot),
      .s_byp_member(byp_member),
      .s_byp_fmt(byp_fmt),
      .s_frel_valid(frel_valid),
      .s_frel_ready(frel_ready),
      .s_frel_tag(frel_tag),
      .s_frel_fmt(frel_fmt),
      .m_fdone_valid(fdone_valid),
      .m_fdone_ready(fdone_ready),
      .m_fdone_pass(fdone_pass),
      .s_brel_valid(brel_valid),
      .s_brel_ready(brel_ready),
      .s_brel_tag(brel_tag),
      .s_brel_slot(brel_slot),
      .s_brel_engine(brel_engine),
      .s_brel_buffer(brel_buffer),
      .s_brel_fmt(brel_fmt),
      .m_bver_valid(bver_valid),
      .m_bver_tag(bver_tag),
      .m_bver_pass(bver_pass),
      .bf_free_valid(bf_free_valid),
      .bf_free_engine(bf_free_engine),
      .bf_free_buffer(bf_free_buffer),
      .chk_bf_rd_en(chk_bf_rd_en),
      .chk_bf_rd_buffer(chk_bf_rd_buffer),
      .chk_bf_rd_col(chk_bf_rd_col),
      .chk_bf_rd_data(chk_bf_rd_data),
      .out_bf_rd_en(out_bf_rd_en),
      .out_bf_rd_buffer(out_bf_rd_buffer),
      .out_bf_rd_col(out_bf_rd_col),
      .out_bf_rd_data(out_bf_rd_data),
      .m_rdone_valid(rdone_valid),
      .m_rdone_ready(rdone_ready),
      .m_rdone_tag(rdone_tag),
      .m_rdone_pass(rdone_pass),
      .m_rdone_flips(rdone_flips),
      .m_rdone_fmt(rdone_fmt),
      .hd_free_valid(rel_hd_free_valid),
      .hd_free_core(rel_hd_free_core),
      .hd_free_half(rel_hd_free_half),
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

`ifndef PLS_NO_REBUILD
  // XOR REBUILD CONTROL
  wire acc_start;
  wire acc_start_even;
  wire acc_start_fmt;

  pls_rebuild u_rebuild (
      .clk(clk),
      .rst_n(rst_n_reg),
      .s_rbreq_valid(rbreq_valid),
      .s_rbreq_ready(rbreq_ready),
      .s_rbreq_tag(rbreq_tag),
      .s_rbreq_die(rbreq_die),
      .s_rbreq_mask(rbreq_mask),
      .s_rbreq_fmt(rbreq_fmt),
      .m_mstart_valid(mstart_valid),
      .m_mstart_ready(mstart_ready),
      .m_mstart_tag(mstart_tag),
      .m_mstart_die(mstart_die),
      .s_mdone_valid(mdone_valid),
      .s_mdone_ready(mdone_ready),
      .s_mdone_tag(mdone_tag),
      .s_mdone_status(mdone_status),
      .s_mdone_flips(mdone_flips),
      .m_rbdone_valid(rbdone_valid),
      .m_rbdone_ready(rbdone_ready),
      .m_rbdone_tag(rbdone_tag),
      .m_rbdone_status(rbdone_status),
      .m_rbdone_flips(rbdone_flips),
      .acc_start(acc_start),
      .acc_start_even(acc_start_even),
      .acc_start_fmt(acc_start_fmt),
      .m_frel_valid(frel_valid),
      .m_frel_ready(frel_ready),
      .m_frel_tag(frel_tag),
      .m_frel_fmt(frel_fmt),
      .s_fdone_valid(fdone_valid),
      .s_fdone_ready(fdone_ready),
      .s_fdone_pass(fdone_pass)
  );

  // REBUILD ACCUMULATOR
  pls_rebuild_acc #(
      .Z(Z)
  ) u_rebuild_acc (
      .clk(clk),
      .rst_n(rst_n_reg),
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
`else
  // REBUILD LEFT OUT
  /* verilator lint_off UNUSEDSIGNAL */
  assign rbreq_ready = 1'b0;
  assign mstart_valid = 1'b0;
  assign mstart_tag = {`PLS_TAG_W{1'b0}};
  assign mstart_die = {`PLS_DIE_W{1'b0}};
  assign mdone_ready = 1'b0;
  assign rbdone_valid = 1'b0;
  assign rbdone_tag = {`PLS_TAG_W{1'b0}};
  assign rbdone_status = `PLS_ST_OK;
  assign rbdone_flips = {`PLS_FLIPS_W{1'b0}};
  assign frel_valid = 1'b0;
  assign frel_tag = {`PLS_TAG_W{1'b0}};
  assign frel_fmt = `PLS_FMT_4K;
  assign fdone_ready = 1'b1;
  assign acc_rd_data = {Z{1'b0}};
  wire unused_rebuild_release = &{
    1'b0, frel_ready, fdone_valid, fdone_pass, acc_rd_en, acc_rd_col, acc_xor_en,
    acc_xor_col, acc_xor_data, rbreq_valid, rbreq_tag, rbreq_die, rbreq_mask, rbreq_fmt,
    mstart_ready, mdone_valid, mdone_tag, mdone_status, mdone_flips, rbdone_ready
  };
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
