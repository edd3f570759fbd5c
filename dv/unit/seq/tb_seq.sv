// Unit testbench of the recovery sequencer with behavioural neighbours.

`timescale 1ns / 1ps
`include "pls_defs.vh"

module tb_seq;

  // OUTCOMES OF ONE READ
  localparam int O_BYPASS = 0;  // zero syndrome, CRC passes
  localparam int O_ERASED = 1;  // zero count exactly at the threshold
  localparam int O_ERASED_LOW = 2;  // zero count below the threshold
  localparam int O_CRC_BAD = 3;  // zero syndrome, CRC fails
  localparam int O_ABOVE = 4;  // weight one above the ceiling
  localparam int O_AT_CEILING = 5;  // weight exactly the ceiling, decoded and released
  localparam int O_DECODE_OK = 6;
  localparam int O_NO_CONVERGE = 7;
  localparam int O_RELEASE_FAIL = 8;
  localparam int O_LOST = 9;  // no packet comes back
  localparam int O_WRONG_SENSE = 10;
  localparam int O_BAD_LENGTH = 11;
  localparam int OUTCOMES = 12;
  localparam int O_LATE = 12;  // packet looked up close to the timeout, never drawn at random
  localparam int O_STREAM_LOST = 13;  // soft packet streams past the timeout, later ones lost
  localparam int O_ZEROS_ABOVE = 14;  // zero count one above the threshold, decoded and released
  localparam int O_BF_PASS = 15;  // a bit-flipping result passes its check, no decode result
  // Values at the setting itself, which a 2 KiB job compares with the setting >> 1: a weight
  // of exactly SYN_CEILING skips a 2 KiB read and decodes a 4 KiB one, and a zero count of
  // exactly ERASED_THRESHOLD decodes a 2 KiB read and ends a 4 KiB one ERASED.
  localparam int O_FULL_CEILING = 16;
  localparam int O_FULL_THRESHOLD = 17;

  localparam int MAX_READS = 1100;
`ifdef PLS_NO_SOFT
  localparam bit SOFT_BUILT = 0;
`else
  localparam bit SOFT_BUILT = 1;
`endif
`ifdef PLS_NO_REBUILD
  localparam bit REBUILD_BUILT = 0;
`else
  localparam bit REBUILD_BUILT = 1;
`endif
  localparam int FIN_BOUND = 16;  // cycles from the timer reaching its count to the completion
  localparam int TIMER_EVENTS_AHEAD = `PLS_TAGS - 1;  // other timer events taken first, at most
  localparam int CYCLES_PER_EVENT = 2;  // a read can raise a second, inert timer event

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------------------
  // DUT
  logic                          cfg_enable = 1'b1;
  logic                          cfg_soft_en = 1'b0;
  logic                          cfg_rebuild_en = 1'b0;
  logic [     `PLS_WEIGHT_W-1:0] cfg_syn_ceiling = 16'd100;
  logic [      `PLS_COUNT_W-1:0] cfg_erased_threshold = 16'd40;
  logic [      `PLS_ENTRY_W-1:0] cfg_retry_limit = 5'd3;
  logic [     `PLS_OFFSET_W-1:0] cfg_soft_delta = 8'd4;
  logic [     `PLS_OFFSET_W-1:0] cfg_soft_delta_qlc = 8'd9;
  logic [                  31:0] cfg_read_timeout = 32'd3000;
  logic [        `PLS_DIES-1:0]  cfg_stripe_mask = '1;
  logic                          rt_rd_en;
  logic [      `PLS_CLASS_W-1:0] rt_rd_class;
  logic [      `PLS_ENTRY_W-1:0] rt_rd_entry;
  logic [    `PLS_OFFSETS_W-1:0] rt_rd_offsets;
  logic [      `PLS_CLASS_W-1:0] rt_rd_rclass;
  logic [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_table;
  logic [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_qlc_table;
  logic                          sticky_wr_en;
  logic                          sticky_wr_mode;
  logic [        `PLS_DIE_W-1:0] sticky_wr_die;
  logic [      `PLS_ENTRY_W-1:0] sticky_wr_entry;
  logic                          retire_valid = 1'b0;
  logic [        `PLS_TAG_W-1:0] retire_tag = '0;
  logic                          err_no_read_id;
  logic                          s_new_valid = 1'b0;
  logic                          s_new_ready;
  logic [        `PLS_TAG_W-1:0] s_new_tag = '0;
  logic [        `PLS_DIE_W-1:0] s_new_die = '0;
  logic [      `PLS_CLASS_W-1:0] s_new_class = '0;
  logic                          s_new_mode = 1'b0;
  logic                          s_new_fmt = 1'b0;
  logic [        `PLS_TAG_W-1:0] lookup_tag;
  logic [        `PLS_DIE_W-1:0] lookup_die;
  logic [      `PLS_BLOCK_W-1:0] lookup_block;
  logic [       `PLS_PAGE_W-1:0] lookup_page;
  logic [         `PLS_CW_W-1:0] lookup_cw;
  logic [      `PLS_CLASS_W-1:0] lookup_class;
  logic                          lookup_mode;
  logic                          lookup_fmt;
  logic                          m_fin_valid;
  logic                          m_fin_ready = 1'b1;
  logic [        `PLS_TAG_W-1:0] m_fin_tag;
  logic [     `PLS_STATUS_W-1:0] m_fin_status;
  logic [       `PLS_STEP_W-1:0] m_fin_step;
  logic [      `PLS_READS_W-1:0] m_fin_reads;
  logic [      `PLS_FLIPS_W-1:0] m_fin_flips;
  logic                          m_rd_valid;
  logic                          m_rd_ready = 1'b0;
  logic [        `PLS_RID_W-1:0] m_rd_id;
  logic [        `PLS_DIE_W-1:0] m_rd_die;
  logic [      `PLS_BLOCK_W-1:0] m_rd_block;
  logic [       `PLS_PAGE_W-1:0] m_rd_page;
  logic [         `PLS_CW_W-1:0] m_rd_cw;
  logic                          m_rd_soft;
  logic [     `PLS_OFFSET_W-1:0] m_rd_soft_delta;
  logic [    `PLS_OFFSETS_W-1:0] m_rd_offsets;
  logic                          m_rd_mode;
  logic                          m_rd_fmt;
  logic                          sense_count_en = 1'b1;
  logic                          hdr_valid = 1'b0;
  logic [        `PLS_RID_W-1:0] hdr_rid = '0;
  logic [      `PLS_SENSE_W-1:0] hdr_sense = '0;
  logic                          hdr_resp_valid;
  logic [                   1:0] hdr_resp_action;
  logic [       `PLS_SLOT_W-1:0] hdr_resp_slot;
  logic                          hdr_resp_soft;
  logic                          hdr_resp_set;
  logic                          hdr_resp_fmt;
  logic                          s_res_valid = 1'b0;
  logic                          s_res_ready;
  logic [        `PLS_RID_W-1:0] s_res_rid = '0;
  logic [      `PLS_SENSE_W-1:0] s_res_sense = '0;
  logic                          s_res_good = 1'b0;
  logic [       `PLS_SLOT_W-1:0] s_res_slot = '0;
  logic [     `PLS_WEIGHT_W-1:0] s_res_weight = '0;
  logic [      `PLS_COUNT_W-1:0] s_res_zeros = '0;
  logic                          s_res_crc_ok = 1'b0;
  logic                          m_dec_valid;
  logic                          m_dec_ready = 1'b0;
  logic [        `PLS_TAG_W-1:0] m_dec_tag;
  logic [       `PLS_SLOT_W-1:0] m_dec_slot;
  logic                          m_dec_soft;
  logic                          m_dec_set;
  logic [      `PLS_CLASS_W-1:0] m_dec_rclass;
  logic                          m_dec_member;
  logic [      `PLS_WEIGHT_W-1:0] m_dec_weight;
  logic                          m_dec_fmt;
  logic                          s_dd_valid = 1'b0;
  logic                          s_dd_ready;
  logic [        `PLS_TAG_W-1:0] s_dd_tag = '0;
  logic [       `PLS_CORE_W-1:0] s_dd_core = '0;
  logic                          s_dd_half = 1'b0;
  logic [     `PLS_REASON_W-1:0] s_dd_reason = '0;
  logic [ `PLS_LAYERS_RUN_W-1:0] s_dd_layers = '0;
  logic                          hd_discard_valid;
  logic [       `PLS_CORE_W-1:0] hd_discard_core;
  logic                          hd_discard_half;
  logic                          m_rel_valid;
  logic                          m_rel_ready = 1'b0;
  logic [        `PLS_TAG_W-1:0] m_rel_tag;
  logic [       `PLS_SLOT_W-1:0] m_rel_slot;
  logic [       `PLS_CORE_W-1:0] m_rel_core;
  logic                          m_rel_half;
  logic                          s_rdone_valid = 1'b0;
  logic                          s_rdone_ready;
  logic [        `PLS_TAG_W-1:0] s_rdone_tag = '0;
  logic                          s_rdone_pass = 1'b0;
  logic [      `PLS_FLIPS_W-1:0] s_rdone_flips = '0;
  logic                          m_rel_member;
  logic                          m_rel_fmt;
  logic                          m_byp_valid;
  logic                          m_byp_ready = 1'b0;
  logic [        `PLS_TAG_W-1:0] m_byp_tag;
  logic [       `PLS_SLOT_W-1:0] m_byp_slot;
  logic                          m_byp_member;
  logic                          m_byp_fmt;
  logic                          m_rbreq_valid;
  logic                          m_rbreq_ready = 1'b1;
  logic [        `PLS_TAG_W-1:0] m_rbreq_tag;
  logic [        `PLS_DIE_W-1:0] m_rbreq_die;
  logic [         `PLS_DIES-1:0] m_rbreq_mask;
  logic                          m_rbreq_fmt;
  logic                          s_mstart_valid = 1'b0;
  logic                          s_mstart_ready;
  logic [        `PLS_TAG_W-1:0] s_mstart_tag = '0;
  logic [        `PLS_DIE_W-1:0] s_mstart_die = '0;
  logic                          m_mdone_valid;
  logic                          m_mdone_ready = 1'b1;
  logic [        `PLS_TAG_W-1:0] m_mdone_tag;
  logic [     `PLS_STATUS_W-1:0] m_mdone_status;
  logic [      `PLS_FLIPS_W-1:0] m_mdone_flips;
  logic                          s_rbdone_valid = 1'b0;
  logic                          s_rbdone_ready;
  logic [        `PLS_TAG_W-1:0] s_rbdone_tag = '0;
  logic [     `PLS_STATUS_W-1:0] s_rbdone_status = '0;
  logic [      `PLS_FLIPS_W-1:0] s_rbdone_flips = '0;

  pls_seq #(
      .Z(256),
      .NUM_CORES(4)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .s_new_valid(s_new_valid),
      .s_new_ready(s_new_ready),
      .s_new_tag(s_new_tag),
      .s_new_die(s_new_die),
      .s_new_class(s_new_class),
      .s_new_mode(s_new_mode),
      .s_new_fmt(s_new_fmt),
      .lookup_tag(lookup_tag),
      .lookup_die(lookup_die),
      .lookup_block(lookup_block),
      .lookup_page(lookup_page),
      .lookup_cw(lookup_cw),
      .lookup_class(lookup_class),
      .lookup_mode(lookup_mode),
      .lookup_fmt(lookup_fmt),
      .m_fin_valid(m_fin_valid),
      .m_fin_ready(m_fin_ready),
      .m_fin_tag(m_fin_tag),
      .m_fin_status(m_fin_status),
      .m_fin_step(m_fin_step),
      .m_fin_reads(m_fin_reads),
      .m_fin_flips(m_fin_flips),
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
      .s_res_valid(s_res_valid),
      .s_res_ready(s_res_ready),
      .s_res_rid(s_res_rid),
      .s_res_sense(s_res_sense),
      .s_res_good(s_res_good),
      .s_res_slot(s_res_slot),
      .s_res_weight(s_res_weight),
      .s_res_zeros(s_res_zeros),
      .s_res_crc_ok(s_res_crc_ok),
      .m_dec_valid(m_dec_valid),
      .m_dec_ready(m_dec_ready),
      .m_dec_tag(m_dec_tag),
      .m_dec_slot(m_dec_slot),
      .m_dec_soft(m_dec_soft),
      .m_dec_set(m_dec_set),
      .m_dec_rclass(m_dec_rclass),
      .m_dec_member(m_dec_member),
      .m_dec_weight(m_dec_weight),
      .m_dec_fmt(m_dec_fmt),
      .s_dd_valid(s_dd_valid),
      .s_dd_ready(s_dd_ready),
      .s_dd_tag(s_dd_tag),
      .s_dd_core(s_dd_core),
      .s_dd_half(s_dd_half),
      .s_dd_reason(s_dd_reason),
      .s_dd_layers(s_dd_layers),
      .hd_discard_valid(hd_discard_valid),
      .hd_discard_core(hd_discard_core),
      .hd_discard_half(hd_discard_half),
      .m_rel_valid(m_rel_valid),
      .m_rel_ready(m_rel_ready),
      .m_rel_tag(m_rel_tag),
      .m_rel_slot(m_rel_slot),
      .m_rel_core(m_rel_core),
      .m_rel_half(m_rel_half),
      .s_rdone_valid(s_rdone_valid),
      .s_rdone_ready(s_rdone_ready),
      .s_rdone_tag(s_rdone_tag),
      .s_rdone_pass(s_rdone_pass),
      .s_rdone_flips(s_rdone_flips),
      .m_rel_member(m_rel_member),
      .m_rel_fmt(m_rel_fmt),
      .m_byp_valid(m_byp_valid),
      .m_byp_ready(m_byp_ready),
      .m_byp_tag(m_byp_tag),
      .m_byp_slot(m_byp_slot),
      .m_byp_member(m_byp_member),
      .m_byp_fmt(m_byp_fmt),
      .m_rbreq_valid(m_rbreq_valid),
      .m_rbreq_ready(m_rbreq_ready),
      .m_rbreq_tag(m_rbreq_tag),
      .m_rbreq_die(m_rbreq_die),
      .m_rbreq_mask(m_rbreq_mask),
      .m_rbreq_fmt(m_rbreq_fmt),
      .s_mstart_valid(s_mstart_valid),
      .s_mstart_ready(s_mstart_ready),
      .s_mstart_tag(s_mstart_tag),
      .s_mstart_die(s_mstart_die),
      .m_mdone_valid(m_mdone_valid),
      .m_mdone_ready(m_mdone_ready),
      .m_mdone_tag(m_mdone_tag),
      .m_mdone_status(m_mdone_status),
      .m_mdone_flips(m_mdone_flips),
      .s_rbdone_valid(s_rbdone_valid),
      .s_rbdone_ready(s_rbdone_ready),
      .s_rbdone_tag(s_rbdone_tag),
      .s_rbdone_status(s_rbdone_status),
      .s_rbdone_flips(s_rbdone_flips)
  );

  // ---------------------------------------------------------------------------------------
  // BOOKKEEPING
  int errors = 0;
  longint cycle = 0;
  string test_name;

  function automatic void fail(input string text);
    errors++;
    $display("FAIL %0t: %s", $time, text);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Knobs set by each test.
  int rd_ready_pct = 100;
  int dec_ready_pct = 100;
  int rel_ready_pct = 100;
  int byp_ready_pct = 100;
  int count_en_pct = 100;
  int count_en_forced = -1;  // 0 or 1 forces sense_count_en
  int packet_min = 4;
  int packet_max = 20;
  bit check_fin_bound = 1;
  longint timeout_latency_max = -1;
  int dd_min = 2;
  int dd_cycles[int];  // decode time of a tag, in place of dd_min to dd_max
  bit dd_held[int];  // decode results of these tags wait for let_go
  bit rdone_held[int];  // release results of these tags wait for let_go
  int dd_max = 30;
  int rdone_min = 2;
  int rdone_max = 20;
  int bf_pass_pct = 0;  // hard decodes that would converge end with a bit-flipping pass instead
  bit packet_any_order = 0;  // the ingest takes the first packet that is ready
  int echo_pct = 0;  // duplicate lookup of a read next to its own result
  int fin_ready_pct = 100;
  int late_early = 4;  // a late packet comes this many cycles before the timeout at most
  int late_after = 12;
  int debug_tag = -1;
  int qlc_pct = 0;  // share of submitted jobs in QLC mode
  int qlc_reads = 0;
  int qlc_member_reads = 0;
  int qlc_sticky_writes = 0;
  int fmt_2k_pct = 0;  // share of submitted jobs in 2 KiB namespaces
  int reset_cycles = 0;  // rst_n low in the mid-traffic resets, 0 for each test's own length
  int fmt_force = -1;  // 0 or 1 gives every submitted job that format
  int fmt_2k_reads = 0;
  int fmt_2k_member_reads = 0;
  int fmt_2k_soft_reads = 0;
  int fmt_2k_decodes = 0;
  int fmt_2k_releases = 0;
  int fmt_2k_rebuilds = 0;
  int fmt_2k_accepts = 0;
  logic [`PLS_OFFSETS_W-1:0] first_rd_offsets[`PLS_TAGS];  // first read request of the job
  int retry_delay = 4;  // cycles before a packet answered RETRY is looked up again
  int soft_fault_sense = -1;  // sense of a faulty soft packet, -1 draws one
  int stream_stall = 0;
  bit send_after_fault = 0;  // the channel sends the senses after a bad-length one
  bit wrong_after_fault = 0;  // the sense after a bad-length one carries the next index, and ends
  int result_hold = 0;  // cycles a result waits while the next first beat is looked up
  bit result_gated[int];  // results of these tags wait in the ingest for open_result_gate
  bit gate_reached = 0;  // a gated packet has streamed and its result waits
  bit strike_late = 0;  // a late packet is looked up in the cycle its read is abandoned

  // ---------------------------------------------------------------------------------------
  // REGISTER FILE MODEL
  // STICKY[die] in mode 0 (TLC) and STICKY_QLC[die] in mode 1
  logic [`PLS_ENTRY_W-1:0] sticky[2][`PLS_DIES];
  longint sticky_written_cycle[2][`PLS_DIES];
  logic [`PLS_ENTRY_W-1:0] sticky_written_value[2][`PLS_DIES];
  int sticky_unmatched[2][`PLS_DIES][$];  // written entries not yet matched to a completion

  function automatic logic [`PLS_OFFSETS_W-1:0] table_offsets(input int block_class,
                                                              input int entry);
    logic [`PLS_OFFSETS_W-1:0] value;
    for (int level = 0; level < `PLS_LEVELS; level++) begin
      value[level*8+:8] = 8'(block_class * 64 + entry * 2 + level * 17);
    end
    return value;
  endfunction

  // A TLC read carries levels 1 to 7 of the entry and zero for levels 8 to 15.
  function automatic logic [`PLS_OFFSETS_W-1:0] read_offsets(input int block_class,
                                                             input int entry, input bit mode);
    logic [`PLS_OFFSETS_W-1:0] value;
    value = table_offsets(block_class, entry);
    if (mode == `PLS_MODE_TLC) value[`PLS_OFFSETS_W-1:`PLS_TLC_LEVELS*8] = '0;
    return value;
  endfunction

  function automatic logic [1:0] table_rclass(input int block_class, input int entry);
    return 2'((entry >> 1) ^ block_class);
  endfunction

  always_comb begin
    for (int die = 0; die < `PLS_DIES; die++) begin
      sticky_table[die*`PLS_ENTRY_W+:`PLS_ENTRY_W] = sticky[0][die];
      sticky_qlc_table[die*`PLS_ENTRY_W+:`PLS_ENTRY_W] = sticky[1][die];
    end
  end

  always @(posedge clk) begin
    if (rt_rd_en) begin
      rt_rd_offsets <= table_offsets(rt_rd_class, rt_rd_entry);
      rt_rd_rclass  <= table_rclass(rt_rd_class, rt_rd_entry);
    end
    if (sticky_wr_en) begin
      sticky[sticky_wr_mode][sticky_wr_die] <= sticky_wr_entry;
      sticky_written_cycle[sticky_wr_mode][sticky_wr_die] <= cycle;
      sticky_written_value[sticky_wr_mode][sticky_wr_die] <= sticky_wr_entry;
      sticky_unmatched[sticky_wr_mode][sticky_wr_die].push_back(sticky_wr_entry);
      if (sticky_wr_mode) qlc_sticky_writes++;
    end
  end

  // ---------------------------------------------------------------------------------------
  // JOB TRACKER MODEL
  int job_die[`PLS_TAGS];
  int job_class[`PLS_TAGS];
  int job_block[`PLS_TAGS];
  int job_page[`PLS_TAGS];
  int job_cw[`PLS_TAGS];
  bit job_mode[`PLS_TAGS];  // cell mode the tracker took at the descriptor handshake
  bit job_fmt[`PLS_TAGS];  // codeword format the tracker took at the descriptor handshake

  // The ladder compares a 2 KiB codeword with the setting shifted right by one.
  function automatic int ceiling_of(input int tag);
    return job_fmt[tag] ? int'(cfg_syn_ceiling) / 2 : int'(cfg_syn_ceiling);
  endfunction

  function automatic int threshold_of(input int tag);
    return job_fmt[tag] ? int'(cfg_erased_threshold) / 2 : int'(cfg_erased_threshold);
  endfunction

  always @(posedge clk) begin
    lookup_die   <= `PLS_DIE_W'(job_die[lookup_tag]);
    lookup_block <= `PLS_BLOCK_W'(job_block[lookup_tag]);
    lookup_page  <= `PLS_PAGE_W'(job_page[lookup_tag]);
    lookup_cw    <= `PLS_CW_W'(job_cw[lookup_tag]);
    lookup_class <= `PLS_CLASS_W'(job_class[lookup_tag]);
    lookup_mode  <= job_mode[lookup_tag];
    lookup_fmt   <= job_fmt[lookup_tag];
  end

  // ---------------------------------------------------------------------------------------
  // REFERENCE OF THE LADDER AND THE READ-ID RULES
  // Written from the specification: ladder order, decision table, generation order g+1, g+2,
  // g+3, g, packets still due per abandoned generation.
  bit job_active[`PLS_TAGS];  // from the new-job handshake to the completion handshake
  int job_script[`PLS_TAGS][MAX_READS];
  int job_reads[`PLS_TAGS];
  int job_walk[`PLS_TAGS];
  int job_entry[`PLS_TAGS];
  int job_outcome[`PLS_TAGS];
  int job_gen[`PLS_TAGS];
  bit job_expect_read[`PLS_TAGS];
  bit job_expect_dec[`PLS_TAGS];
  bit job_expect_rel[`PLS_TAGS];
  bit job_expect_fin[`PLS_TAGS];
  bit job_expect_no_id[`PLS_TAGS];
  bit job_wait_timeout[`PLS_TAGS];
  bit job_late_dropped[`PLS_TAGS];  // late packet dropped, its generation already counted down
  int job_exp_status[`PLS_TAGS];
  int job_exp_flips[`PLS_TAGS];
  int job_slot[`PLS_TAGS];
  int job_core[`PLS_TAGS];
  int job_half[`PLS_TAGS];
  int job_dec_weight[`PLS_TAGS];  // sense-0 weight that the decode request must carry
  bit job_bf[`PLS_TAGS];  // the decode ends with a passing bit-flipping result
  longint job_start_count[`PLS_TAGS];
  longint job_reach_cycle[`PLS_TAGS];
  longint job_limit[`PLS_TAGS];  // READ_TIMEOUT of the read, sampled as it is requested
  int job_reach_errors[`PLS_TAGS];  // READ_ERROR endings seen when the read reached its count
  int job_reach_results[`PLS_TAGS];  // ingest results taken when the read reached its count
  int results_taken = 0;
  int read_errors_seen = 0;  // jobs and members ended READ_ERROR
  int timeout_ahead_max = -1;  // most READ_ERROR endings between one read's count and its end
  int jobs_done = 0;
  int jobs_started = 0;
  int status_count[4];
  int no_id_expected = 0;
  int no_id_seen = 0;
  longint new_cycle[`PLS_TAGS];
  int new_sticky[`PLS_TAGS];

  // Soft step and rebuild members
  bit job_soft[`PLS_TAGS];  // the current or expected read is soft
  int job_set[`PLS_TAGS];
  int job_step[`PLS_TAGS];
  int job_best_weight[`PLS_TAGS];
  int job_best_entry[`PLS_TAGS];
  int job_accepted[`PLS_TAGS];  // packets of the current read accepted
  int job_fault_sense[`PLS_TAGS];
  bit job_member[`PLS_TAGS];  // a member ladder runs
  int job_mdie[`PLS_TAGS];
  bit job_member_started[`PLS_TAGS];
  bit job_expect_rbreq[`PLS_TAGS];
  bit job_rebuilt[`PLS_TAGS];  // completion comes from the rebuild's end
  int job_ladder_reads[`PLS_TAGS];
  longint job_ladder_cycle[`PLS_TAGS];
  int job_ladder_sticky[`PLS_TAGS];
  logic [`PLS_DIES-1:0] job_mask[`PLS_TAGS];  // STRIPE_MASK when the ladder reached rebuild
  longint job_mask_cycle[`PLS_TAGS];
  longint mask_change_cycle[$];  // changes of STRIPE_MASK made by the random test
  logic [`PLS_DIES-1:0] mask_change_value[$];

  // The sequencer samples the mask a cycle or two after the reference does, so a mask that
  // was in force within two cycles of the reference's sample is taken.
  function automatic bit mask_near(input logic [`PLS_DIES-1:0] mask, input longint at);
    for (int index = 0; index < mask_change_cycle.size(); index++) begin
      if (mask_change_cycle[index] >= at - 2 && mask_change_cycle[index] <= at + 2
          && (mask === mask_change_value[index]
          || (index > 0 && mask === mask_change_value[index-1]))) begin
        return 1;
      end
    end
    return 0;
  endfunction
  int soft_reads_issued = 0;
  int soft_reads_done = 0;
  int members_started = 0;
  int mdones_seen = 0;
  int soft_waiting = 0;  // jobs between the soft step and their soft read request
  int stream_results = 0;
  int stale_results = 0;  // results of reads that had ended or been replaced

  bit rid_out[`PLS_TAGS];
  int rid_gen[`PLS_TAGS];
  int rid_last[`PLS_TAGS];
  int rid_due[`PLS_TAGS][4];
  bit slot_held[`PLS_SLOTS];
  longint slot_freed_cycle = -100;
  longint timer_count = 0;

  function automatic int next_gen(input int tag);
    for (int step = 1; step <= 4; step++) begin
      automatic int gen = (rid_last[tag] + step) % 4;
      if (rid_due[tag][gen] == 0 && !(rid_out[tag] && rid_gen[tag] == gen)) return gen;
    end
    return -1;
  endfunction

  // A read whose generation the sequencer chose before a random retire of its tag can be
  // presented after it, because the request may wait in the read queue. Such a read is held to
  // the packets due as they stood before the retire.
  int retire_due[`PLS_TAGS][4];
  longint retire_cycle[`PLS_TAGS];
  longint read_cycle[`PLS_TAGS];
  int retire_straddles = 0;

  initial foreach (retire_cycle[tag]) retire_cycle[tag] = -1;

  function automatic void note_retire(input int tag);
    for (int gen = 0; gen < 4; gen++) retire_due[tag][gen] = rid_due[tag][gen];
    retire_cycle[tag] = cycle;
  endfunction

  function automatic int next_gen_before_retire(input int tag);
    for (int step = 1; step <= 4; step++) begin
      automatic int gen = (rid_last[tag] + step) % 4;
      if (retire_due[tag][gen] == 0 && !(rid_out[tag] && rid_gen[tag] == gen)) return gen;
    end
    return -1;
  endfunction

  function automatic int fin_step_of(input int tag);
    return job_member_started[tag] ? `PLS_STEP_REBUILD : job_step[tag];
  endfunction

  // The end of a ladder: a completion for a job, a member report for a member.
  function automatic void expect_fin(input int tag, input int status, input int flips);
    if (job_expect_fin[tag]) fail($sformatf("tag %0d: second completion expected", tag));
    job_expect_fin[tag] = 1;
    job_exp_status[tag] = status;
    job_exp_flips[tag]  = flips;
  endfunction

  // Next read of the ladder, or the end of the job.
  function automatic void issue_next(input int tag);
    if (next_gen(tag) < 0) begin
      if (job_soft[tag]) soft_waiting--;
      job_expect_no_id[tag] = 1;
      no_id_expected++;
      expect_fin(tag, `PLS_ST_READ_ERROR, 0);
    end else begin
      job_expect_read[tag] = 1;
    end
  endfunction

  // Ladder order: retry walk, soft read at the centre entry, rebuild.
  function automatic void step_failed(input int tag);
    automatic bit walk = (job_step[tag] != `PLS_STEP_SOFT);
    if (walk && job_walk[tag] < int'(cfg_retry_limit)) begin
      job_walk[tag]++;
      job_step[tag] = `PLS_STEP_RETRY;
      job_entry[tag] = (job_entry[tag] + 1) % 32;
      issue_next(tag);
    end else if (walk && cfg_soft_en && SOFT_BUILT) begin
      if (!job_member[tag]) begin
        soft_order.push_back(tag);
        soft_waiters.push_back(tag);
      end
      job_step[tag] = `PLS_STEP_SOFT;
      job_entry[tag] = job_best_entry[tag];
      job_soft[tag] = 1;
      soft_waiting++;
      issue_next(tag);
    end else if (!job_member[tag] && cfg_rebuild_en && REBUILD_BUILT) begin
      job_expect_rbreq[tag] = 1;
      job_mask[tag] = cfg_stripe_mask;
      job_mask_cycle[tag] = cycle;
    end else begin
      expect_fin(tag, `PLS_ST_UNCORRECTABLE, 0);
    end
  endfunction

  function automatic void start_ladder(input int tag, input int die);
    job_walk[tag] = 0;
    job_step[tag] = `PLS_STEP_STICKY;
    job_entry[tag] = sticky[job_mode[tag]][die];
    job_ladder_sticky[tag] = sticky[job_mode[tag]][die];
    job_best_weight[tag] = 1 << 20;
    job_best_entry[tag] = sticky[job_mode[tag]][die];
    job_soft[tag] = 0;
    job_ladder_reads[tag] = 0;
    job_ladder_cycle[tag] = cycle;
    job_slot[tag] = -1;
  endfunction

  function automatic void free_slot(input int tag);
    if (job_slot[tag] >= 0) begin
      slot_held[job_slot[tag]] = 0;
      slot_freed_cycle = cycle;
    end
    job_slot[tag] = -1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // SENSE COUNT ENABLE
  always @(posedge clk) begin
    if (count_en_forced >= 0) sense_count_en <= count_en_forced[0];
    else sense_count_en <= ($urandom_range(99) < count_en_pct);
    if (sense_count_en) timer_count <= timer_count + 1;
  end

  // ---------------------------------------------------------------------------------------
  // NEW-JOB DRIVER
  typedef struct {
    int tag;
    int die;
    int block_class;
    bit mode;
    bit fmt;
    int script[MAX_READS];
  } job_request_t;
  job_request_t submit_queue[$];

  always @(posedge clk) begin
    if (s_new_valid && s_new_ready) begin
      automatic int tag = s_new_tag;
      automatic job_request_t request = submit_queue.pop_front();
      if (job_active[tag]) fail($sformatf("tag %0d submitted while active", tag));
      job_active[tag] = 1;
      job_script[tag] = request.script;
      job_reads[tag] = 0;
      if (job_mode[tag] != request.mode) fail($sformatf("tag %0d: mode of the new job", tag));
      if (job_fmt[tag] != request.fmt) fail($sformatf("tag %0d: format of the new job", tag));
      start_ladder(tag, request.die);
      job_member[tag] = 0;
      job_member_started[tag] = 0;
      job_expect_rbreq[tag] = 0;
      job_rebuilt[tag] = 0;
      new_cycle[tag] = cycle;
      new_sticky[tag] = sticky[request.mode][request.die];
      job_expect_read[tag] = 0;
      job_expect_dec[tag] = 0;
      job_expect_rel[tag] = 0;
      job_expect_fin[tag] = 0;
      job_expect_no_id[tag] = 0;
      job_wait_timeout[tag] = 0;
      job_late_dropped[tag] = 0;
      job_slot[tag] = -1;
      jobs_started++;
      issue_next(tag);
      s_new_valid <= 1'b0;
    end
    if ((!s_new_valid || s_new_ready) && submit_queue.size() > 0
        && !job_active[submit_queue[0].tag] && !(s_new_valid && s_new_ready)) begin
      automatic job_request_t request = submit_queue[0];
      job_die[request.tag]   = request.die;
      job_class[request.tag] = request.block_class;
      job_mode[request.tag]  = request.mode;
      job_fmt[request.tag]   = request.fmt;
      job_block[request.tag] = $urandom_range(65535);
      job_page[request.tag]  = $urandom_range(4095);
      job_cw[request.tag]    = $urandom_range(request.fmt ? 7 : 3);
      s_new_valid <= 1'b1;
      s_new_tag   <= `PLS_TAG_W'(request.tag);
      s_new_die   <= `PLS_DIE_W'(request.die);
      s_new_class <= `PLS_CLASS_W'(request.block_class);
      s_new_mode  <= request.mode;
      s_new_fmt   <= request.fmt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // CHANNEL SEQUENCER: READ REQUESTS
  typedef struct {
    int tag;
    int gen;
    int sense;
    int outcome;
    bit late;
    bit bad;  // wrong length
    bit is_soft;
    int busy;  // streaming cycles beyond the drawn ones
    int serial;  // read the packet answers, -1 for none
    bit strike;  // first beat waits for the timer to take its tag
    longint ready_cycle;
  } packet_t;
  int read_serial = 0;
  int job_serial[`PLS_TAGS];  // current read of the tag, -1 once its result has ended it
  packet_t packets[$];

  // SOFT STEP
  // A request carries the step of its job's mode as the setting stood in the cycle before
  // m_rd_valid rose with it. The register file shows a write handshaken in cycle H from H+2,
  // so this is the rule that a write is seen if H < R-2.
  logic rd_valid_last = 1'b0;
  logic [`PLS_OFFSET_W-1:0] step_tlc_last;
  logic [`PLS_OFFSET_W-1:0] step_qlc_last;
  logic [`PLS_OFFSET_W-1:0] step_tlc_request;
  logic [`PLS_OFFSET_W-1:0] step_qlc_request;
  bit step_sweep = 0;  // both settings change in every cycle
  int step_write_delay = -1;  // cycles from a QLC soft read's table read to a SOFT_DELTA_QLC write
  bit step_write_armed = 0;
  longint step_write_at;
  longint step_write_cycle = -100;  // first cycle with the last written SOFT_DELTA_QLC
  int step_write_seen = 0;  // requests whose sampling cycle was the first with the new value
  int step_write_unseen = 0;  // requests presented in the first cycle with the new value
  int soft_steps_checked[2];

  always @(posedge clk) begin
    rd_valid_last <= m_rd_valid;
    step_tlc_last <= cfg_soft_delta;
    step_qlc_last <= cfg_soft_delta_qlc;
    if (m_rd_valid && !rd_valid_last) begin
      automatic int tag = m_rd_id[`PLS_TAG_W-1:0];
      step_tlc_request <= step_tlc_last;
      step_qlc_request <= step_qlc_last;
      if (job_soft[tag] && job_mode[tag] == `PLS_MODE_QLC) begin
        if (step_write_cycle == cycle - 1) step_write_seen++;
        if (step_write_cycle == cycle) step_write_unseen++;
      end
    end
  end

  // Settings are written at clock edges only, so the sequencer and the monitor see one value.
  always @(posedge clk) begin
    if (step_sweep) begin
      cfg_soft_delta <= `PLS_OFFSET_W'(4 * cycle);
      cfg_soft_delta_qlc <= `PLS_OFFSET_W'(2 * cycle + 1);
    end else if (step_write_delay >= 0) begin
      automatic bit write = step_write_armed && cycle == step_write_at;
      if (!step_write_armed && rt_rd_en && job_soft[lookup_tag]
          && job_mode[lookup_tag] == `PLS_MODE_QLC) begin
        step_write_armed <= (step_write_delay > 0);
        step_write_at <= cycle + step_write_delay;
        write = (step_write_delay == 0);
      end
      if (write) begin
        cfg_soft_delta_qlc <= cfg_soft_delta_qlc + 8'd16;
        step_write_cycle <= cycle + 1;
        step_write_armed <= 0;
      end
    end
  end

  function automatic logic [`PLS_OFFSET_W-1:0] request_step(input int tag);
    if (!job_soft[tag]) return '0;
    if (job_mode[tag] == `PLS_MODE_QLC) return rd_valid_last ? step_qlc_request : step_qlc_last;
    return rd_valid_last ? step_tlc_request : step_tlc_last;
  endfunction

  always @(posedge clk) begin
    m_rd_ready <= ($urandom_range(99) < rd_ready_pct);
    if (m_rd_valid && m_rd_ready) begin
      automatic int tag = m_rd_id[`PLS_TAG_W-1:0];
      automatic int gen = m_rd_id[`PLS_RID_W-1:`PLS_TAG_W];
      automatic int expected_gen = next_gen(tag);
      int outcome;
      if (!job_active[tag] || !job_expect_read[tag]) begin
        fail($sformatf("tag %0d: unexpected read request", tag));
      end else begin
        automatic int die = job_member[tag] ? job_mdie[tag] : job_die[tag];
        if (job_reads[tag] == 0 && job_entry[tag] != new_sticky[tag]) begin
          fail($sformatf("tag %0d: start entry", tag));
        end
        if (m_rd_mode !== job_mode[tag]) begin
          fail($sformatf("tag %0d read %0d: mode %0b, expected %0b", tag, job_reads[tag],
                         m_rd_mode, job_mode[tag]));
        end
        if (m_rd_fmt !== job_fmt[tag]) begin
          fail($sformatf("tag %0d read %0d: format %0b, expected %0b", tag, job_reads[tag],
                         m_rd_fmt, job_fmt[tag]));
        end
        if (job_fmt[tag]) fmt_2k_reads++;
        if (job_fmt[tag] && job_member[tag]) fmt_2k_member_reads++;
        if (job_fmt[tag] && job_soft[tag]) fmt_2k_soft_reads++;
        if (job_mode[tag]) qlc_reads++;
        if (job_reads[tag] == 0) first_rd_offsets[tag] = m_rd_offsets;
        if (job_mode[tag] && job_member[tag]) qlc_member_reads++;
        if (m_rd_offsets !== read_offsets(job_class[tag], job_entry[tag], job_mode[tag])) begin
          // The sticky entry may have been rewritten by another job of the die and mode
          // between the start of the ladder and the issue.
          if (!(job_ladder_reads[tag] == 0
                && sticky_written_cycle[job_mode[tag]][die] >= job_ladder_cycle[tag] - 1
                && m_rd_offsets === read_offsets(
                job_class[tag], sticky_written_value[job_mode[tag]][die], job_mode[tag]))) begin
            fail($sformatf("tag %0d read %0d: offsets %h, expected entry %0d", tag,
                           job_reads[tag], m_rd_offsets, job_entry[tag]));
          end else begin
            job_entry[tag] = sticky_written_value[job_mode[tag]][die];
          end
        end
        if (m_rd_die != die || m_rd_block != job_block[tag]
            || m_rd_page != job_page[tag] || m_rd_cw != job_cw[tag] || m_rd_soft !== job_soft[tag]
            || m_rd_soft_delta !== request_step(tag)) begin
          fail($sformatf("tag %0d: read request fields (soft step %0d, expected %0d)", tag,
                         m_rd_soft_delta, request_step(tag)));
        end
        if (job_soft[tag]) soft_steps_checked[job_mode[tag]]++;
        if (gen != expected_gen && retire_cycle[tag] >= read_cycle[tag]
            && gen == next_gen_before_retire(tag)) begin
          retire_straddles++;
        end else if (gen != expected_gen) begin
          fail($sformatf("tag %0d: generation %0d, expected %0d", tag, gen, expected_gen));
        end
        read_cycle[tag] = cycle;
        job_expect_read[tag] = 0;
        rid_out[tag] = 1;
        rid_gen[tag] = gen;
        rid_last[tag] = gen;
        job_gen[tag] = gen;
        job_accepted[tag] = 0;
        read_serial++;
        job_serial[tag] = read_serial;
        outcome = job_script[tag][job_reads[tag]];
        if (job_soft[tag] && outcome == O_LATE) outcome = O_LOST;
        if (!job_soft[tag] && outcome == O_STREAM_LOST) outcome = O_LOST;
        job_outcome[tag] = outcome;
        job_reads[tag]++;
        job_ladder_reads[tag]++;
        if (debug_tag == tag) $display("DBG %0d tag %0d read %0d outcome %0d soft %0d entry %0d member %0d", cycle, tag, job_reads[tag], outcome, job_soft[tag], job_entry[tag], job_member[tag]);
        if (outcome == O_LOST || outcome == O_LATE || outcome == O_STREAM_LOST) begin
          job_wait_timeout[tag] = 1;
          job_start_count[tag] = timer_count;
          job_limit[tag] = (cfg_read_timeout == 0) ? 64'hFFFF_FFFF : cfg_read_timeout;
          job_reach_cycle[tag] = -1;
          expect_fin(tag, `PLS_ST_READ_ERROR, 0);
        end
        if (job_soft[tag]) begin
          // Seven senses in order, cut at the fault sense for a faulty read.
          automatic int fault = (soft_fault_sense >= 0) ? soft_fault_sense : $urandom_range(6);
          automatic int last = 6;
          automatic longint ready = cycle;
          soft_waiting--;
          soft_reads_issued++;
          if (outcome == O_STREAM_LOST && fault == 6) fault = 5;
          job_fault_sense[tag] = fault;
          if (outcome == O_LOST) last = fault - 1;
          else if (outcome == O_BAD_LENGTH && send_after_fault) last = 6;
          else if (outcome == O_BAD_LENGTH && wrong_after_fault) last = fault + 1;
          else if (outcome inside {O_BAD_LENGTH, O_WRONG_SENSE, O_STREAM_LOST}) last = fault;
          for (int sense = 0; sense <= last; sense++) begin
            packet_t packet;
            ready = ready + $urandom_range(1, 6);
            packet.tag = tag;
            packet.gen = gen;
            packet.sense = sense;
            packet.outcome = outcome;
            packet.late = 0;
            packet.bad = (sense == fault) && (outcome == O_BAD_LENGTH);
            packet.is_soft = 1;
            packet.busy = ((sense == fault) && (outcome == O_STREAM_LOST)) ? stream_stall : 0;
            packet.serial = read_serial;
            packet.strike = 0;
            if ((sense == fault) && (outcome == O_WRONG_SENSE)) packet.sense = (sense + 1) % 7;
            if ((sense == fault + 1) && (outcome == O_BAD_LENGTH) && wrong_after_fault) begin
              packet.sense = sense + 1;
            end
            packet.ready_cycle = ready;
            packets.push_back(packet);
          end
        end else if (outcome == O_LATE) begin
          // The packet races the timeout. Its payload is what the read gives if it wins.
          packet_t packet;
          automatic longint limit = (cfg_read_timeout == 0) ? 64'hFFFF_FFFF : cfg_read_timeout;
          packet.tag = tag;
          packet.gen = gen;
          packet.sense = 0;
          packet.outcome = ($urandom_range(1) == 0) ? O_DECODE_OK : O_ABOVE;
          packet.late = 1;
          packet.bad = 0;
          packet.is_soft = 0;
          packet.busy = 0;
          packet.serial = read_serial;
          packet.strike = strike_late;
          packet.ready_cycle = cycle + limit + $urandom_range(0, late_early + late_after)
              - late_early;
          packets.push_back(packet);
        end else if (outcome != O_LOST) begin
          packet_t packet;
          packet.tag = tag;
          packet.gen = gen;
          packet.sense = (outcome == O_WRONG_SENSE) ? 3 : 0;
          packet.outcome = outcome;
          packet.late = 0;
          packet.bad = (outcome == O_BAD_LENGTH);
          packet.is_soft = 0;
          packet.busy = 0;
          packet.serial = read_serial;
          packet.strike = 0;
          packet.ready_cycle = cycle + $urandom_range(1, 12);
          packets.push_back(packet);
        end
      end
    end
  end

  // Late packet of an earlier read, sent on purpose.
  task automatic send_late_packet(input int tag, input int gen);
    packet_t packet;
    packet.tag = tag;
    packet.gen = gen;
    packet.sense = 0;
    packet.outcome = O_BYPASS;
    packet.late = 0;
    packet.bad = 0;
    packet.is_soft = 0;
    packet.busy = 0;
    packet.serial = -1;
    packet.strike = 0;
    packet.ready_cycle = cycle;
    packets.push_back(packet);
  endtask

  // ---------------------------------------------------------------------------------------
  // INGEST: HEADER LOOKUP AND RESULTS
  typedef enum int {
    IN_IDLE,
    IN_LOOKUP,
    IN_ANSWER,
    IN_BUSY,
    IN_RESULT
  } ingest_state_t;
  ingest_state_t ingest_state = IN_IDLE;
  packet_t current;
  int busy_left;
  bit current_accepted;
  int current_slot;
  int drops = 0;
  int retries = 0;
  int fails = 0;
  int late_accepted = 0;
  int late_dropped = 0;
  int struck_answers = 0;
  int echoes = 0;
  int echo_delay;
  int echo_tag;
  longint echo_cycle = -10;
  bit held_valid = 0;  // a result waits while the ingest looks up the next packet
  bit held_offered = 0;
  int held_wait;
  int held_slot;
  packet_t held_packet;

  task automatic send_echo();
    hdr_valid  <= 1'b1;
    hdr_rid    <= {`PLS_GEN_W'(current.gen), `PLS_TAG_W'(current.tag)};
    hdr_sense  <= '0;
    echo_cycle = cycle;
    echo_tag   = current.tag;
    echoes++;
  endtask

  int result_weight;  // sense-0 weight of the result being offered

  task automatic fill_result(input packet_t packet, input int slot);
    automatic int outcome = packet.outcome;
    automatic int ceiling = ceiling_of(packet.tag);
    automatic int threshold = threshold_of(packet.tag);
    automatic int weight = $urandom_range(1, ceiling - 1);
    automatic int zeros = threshold + $urandom_range(1, 5000);
    automatic bit crc_ok = 1'($urandom_range(1));
    case (outcome)
      O_BYPASS: begin
        weight = 0;
        crc_ok = 1'b1;
      end
      O_ERASED: zeros = threshold;
      O_ZEROS_ABOVE: zeros = threshold + 1;
      O_ERASED_LOW: zeros = $urandom_range(0, threshold);
      O_FULL_THRESHOLD: zeros = cfg_erased_threshold;
      O_FULL_CEILING: weight = cfg_syn_ceiling;
      O_CRC_BAD: begin
        weight = 0;
        crc_ok = 1'b0;
      end
      O_ABOVE: weight = ceiling + 1;
      O_AT_CEILING: weight = ceiling;
      O_BAD_LENGTH: zeros = $urandom_range(0, threshold);
      default: ;
    endcase
    // Senses 1 to 6 report no weight, zero count or CRC.
    if (packet.sense != 0) begin
      weight = 0;
      zeros  = 0;
      crc_ok = 1'b0;
    end
    result_weight = weight;
    s_res_rid    <= {`PLS_GEN_W'(packet.gen), `PLS_TAG_W'(packet.tag)};
    s_res_sense  <= `PLS_SENSE_W'(packet.sense);
    s_res_slot   <= `PLS_SLOT_W'(slot);
    s_res_good   <= !packet.bad;
    s_res_zeros  <= 16'(zeros);
    s_res_weight <= 16'(weight);
    s_res_crc_ok <= crc_ok;
  endtask

  function automatic void result_taken(input packet_t packet, input int weight);
    automatic int tag = packet.tag;
    automatic int outcome = packet.outcome;
    // A result of a read that has ended or been replaced changes nothing.
    if (packet.serial != job_serial[tag]) begin
      stale_results++;
      return;
    end
    if (packet.is_soft) begin
      // The packet that streamed past the timeout reports after its read was abandoned.
      if (outcome == O_STREAM_LOST && packet.sense == job_fault_sense[tag]) begin
        stream_results++;
        if (job_slot[tag] >= 0) slot_held[job_slot[tag]] = 0;
        return;
      end
      if (packet.bad) begin
        free_slot(tag);
        job_serial[tag] = -1;
        if (rid_out[tag] && rid_gen[tag] == packet.gen) begin
          rid_out[tag] = 0;
          rid_due[tag][packet.gen] = 7 - job_accepted[tag];
        end
        // A wrong index looked up ahead of this result has already failed the read.
        if (!job_expect_fin[tag]) expect_fin(tag, `PLS_ST_READ_ERROR, 0);
        return;
      end
      if (packet.sense != 6) return;
      soft_reads_done++;
      if (outcome == O_FULL_THRESHOLD) outcome = job_fmt[tag] ? O_DECODE_OK : O_ERASED;
      if (outcome == O_FULL_CEILING) outcome = O_DECODE_OK;
      case (outcome)
        O_BYPASS: job_expect_rel[tag] = 1;
        O_ERASED, O_ERASED_LOW: begin
          free_slot(tag);
          expect_fin(tag, `PLS_ST_ERASED, 0);
        end
        O_CRC_BAD: begin
          free_slot(tag);
          step_failed(tag);
        end
        default: begin
          job_expect_dec[tag] = 1;
          job_dec_weight[tag] = weight;
        end
      endcase
      return;
    end
    if (debug_tag == tag) $display("DBG %0d tag %0d result outcome %0d weight %0d entry %0d best %0d/%0d", cycle, tag, outcome, weight, job_entry[tag], job_best_weight[tag], job_best_entry[tag]);
    if (outcome == O_FULL_THRESHOLD) outcome = job_fmt[tag] ? O_DECODE_OK : O_ERASED;
    if (outcome == O_FULL_CEILING) outcome = job_fmt[tag] ? O_ABOVE : O_DECODE_OK;
    if (outcome != O_ERASED && outcome != O_ERASED_LOW && !packet.bad
        && weight < job_best_weight[tag]) begin
      job_best_weight[tag] = weight;
      job_best_entry[tag]  = job_entry[tag];
    end
    case (outcome)
      O_BYPASS: job_expect_rel[tag] = 1;
      O_ERASED, O_ERASED_LOW: begin
        free_slot(tag);
        expect_fin(tag, `PLS_ST_ERASED, 0);
      end
      O_BAD_LENGTH: begin
        free_slot(tag);
        expect_fin(tag, `PLS_ST_READ_ERROR, 0);
      end
      O_CRC_BAD, O_ABOVE: begin
        free_slot(tag);
        step_failed(tag);
      end
      default: begin
        job_expect_dec[tag] = 1;
        job_dec_weight[tag] = weight;
      end
    endcase
  endfunction

  always @(posedge clk) begin
    hdr_valid <= 1'b0;
    if (!rst_n) begin
      ingest_state <= IN_IDLE;
      s_res_valid  <= 1'b0;
      held_valid = 0;
      held_offered = 0;
    end else begin
      case (ingest_state)
        IN_IDLE: begin
          // A late packet goes ahead of the others, so that it meets its timeout.
          automatic int pick = -1;
          foreach (packets[index]) begin
            if (pick < 0 && packets[index].strike && dut.u_front.take_timer
                && dut.timer_ev_tag == packets[index].tag) begin
              pick = index;
            end
          end
          foreach (packets[index]) begin
            if (pick < 0 && packets[index].ready_cycle <= cycle && packets[index].late
                && !packets[index].strike) begin
              pick = index;
            end
          end
          foreach (packets[index]) begin
            if (pick < 0 && packets[index].ready_cycle <= cycle && !packets[index].strike
                && (index == 0 || packet_any_order)) begin
              pick = index;
            end
          end
          // The struck first beat goes out at once, so that its lookup is read ahead in the
          // cycle that the engine abandons its read.
          if (pick >= 0 && packets[pick].strike) begin
            current = packets[pick];
            packets.delete(pick);
            hdr_valid <= 1'b1;
            hdr_rid <= {`PLS_GEN_W'(current.gen), `PLS_TAG_W'(current.tag)};
            hdr_sense <= `PLS_SENSE_W'(current.sense);
            ingest_state <= IN_ANSWER;
          end else if (pick >= 0) begin
            current = packets[pick];
            packets.delete(pick);
            ingest_state <= IN_LOOKUP;
          end
        end
        IN_LOOKUP: begin
          hdr_valid <= 1'b1;
          hdr_rid   <= {`PLS_GEN_W'(current.gen), `PLS_TAG_W'(current.tag)};
          hdr_sense <= `PLS_SENSE_W'(current.sense);
          ingest_state <= IN_ANSWER;
        end
        IN_ANSWER: begin
          // The request went out one edge ago; its answer is sampled on the next edge.
          if (hdr_valid) begin
            ingest_state <= IN_ANSWER;
          end
        end
        default: ;
      endcase
      if (ingest_state == IN_ANSWER && !hdr_valid) begin
        automatic int tag = current.tag;
        automatic bit live = rid_out[tag] && rid_gen[tag] == current.gen;
        automatic int expected = !live ? `PLS_HDR_DROP
            : (current.sense != job_accepted[tag]) ? `PLS_HDR_FAIL : `PLS_HDR_ACCEPT;
        automatic int held = 0;
        // A late packet is accepted unless the timeout was processed first, which is legal
        // only once the read has counted READ_TIMEOUT cycles.
        if (current.strike) begin
          struck_answers++;
          if (hdr_resp_action != `PLS_HDR_DROP) begin
            fail($sformatf("tag %0d: late first beat met its timeout and was answered %0d",
                           tag, hdr_resp_action));
          end
          // A retire in the abandon's cycle must keep the one packet due, which only the table
          // shows, because this packet counts it down at once.
          if (dut.u_rid.lk_due != 1) begin
            fail($sformatf("tag %0d: lookup saw %0d packets due, expected 1", tag,
                           dut.u_rid.lk_due));
          end
        end
        if (current.late && live) begin
          if (hdr_resp_action == `PLS_HDR_DROP && job_reach_cycle[tag] >= 0) begin
            late_dropped++;
            expected = `PLS_HDR_DROP;
            rid_out[tag] = 0;
            rid_due[tag][current.gen] = 1;
            job_late_dropped[tag] = 1;
          end else if (hdr_resp_action == `PLS_HDR_ACCEPT) begin
            late_accepted++;
            job_outcome[tag] = current.outcome;
            job_wait_timeout[tag] = 0;
            job_expect_fin[tag] = 0;
          end
        end
        for (int slot = 0; slot < `PLS_MEMBER_SLOT; slot++) held += slot_held[slot];
        // Soft reads reserve their slot before their first packet is accepted.
        for (int other = 0; other < `PLS_TAGS; other++) begin
          held += job_active[other] && job_soft[other] && !job_member[other]
              && job_accepted[other] == 0 && rid_out[other];
        end
        if (!hdr_resp_valid) fail("no header answer in the cycle after the lookup");
        note_answer(tag, hdr_resp_action);
        if (expected == `PLS_HDR_ACCEPT && hdr_resp_action == `PLS_HDR_RETRY
            && !current.is_soft && (held == `PLS_MEMBER_SLOT || cycle - slot_freed_cycle < 8
            || soft_waiting > 0 || job_member[tag])) begin
          retries++;
          ingest_state <= IN_BUSY;
          busy_left = 4;
          current_accepted = 0;
          packets.push_front(current);
          packets[0].ready_cycle = cycle + retry_delay;
          ingest_state <= IN_IDLE;
        end else if (hdr_resp_action != expected) begin
          fail($sformatf("tag %0d gen %0d sense %0d: header answer %0d, expected %0d", tag,
                         current.gen, current.sense, hdr_resp_action, expected));
          ingest_state <= IN_IDLE;
        end else begin
          current_accepted = 0;
          case (expected)
            `PLS_HDR_ACCEPT: begin
              if ((hdr_resp_slot == `PLS_MEMBER_SLOT) != job_member[tag]
                  || (job_accepted[tag] == 0 && slot_held[hdr_resp_slot])) begin
                fail($sformatf("tag %0d: slot %0d given while held", tag, hdr_resp_slot));
              end
              if (hdr_resp_soft !== current.is_soft) fail($sformatf("tag %0d: soft answer", tag));
              if (hdr_resp_fmt !== job_fmt[tag]) fail($sformatf("tag %0d: format answer", tag));
              if (job_fmt[tag]) fmt_2k_accepts++;
              if (current.is_soft && job_accepted[tag] > 0
                  && (hdr_resp_slot != job_slot[tag] || hdr_resp_set != job_set[tag])) begin
                fail($sformatf("tag %0d: soft sense %0d slot or set moved", tag, current.sense));
              end
              slot_held[hdr_resp_slot] = 1;
              job_slot[tag] = hdr_resp_slot;
              if (current.is_soft) job_set[tag] = hdr_resp_set;
              current_slot = hdr_resp_slot;
              current_accepted = 1;
              job_accepted[tag]++;
              if (job_accepted[tag] == (current.is_soft ? 7 : 1)) rid_out[tag] = 0;
            end
            `PLS_HDR_FAIL: begin
              fails++;
              rid_out[tag] = 0;
              rid_due[tag][current.gen] = (current.is_soft ? 7 : 1) - job_accepted[tag];
              if (current.is_soft) free_slot(tag);
              expect_fin(tag, `PLS_ST_READ_ERROR, 0);
            end
            default: begin
              drops++;
              if (rid_due[tag][current.gen] > 0) rid_due[tag][current.gen]--;
            end
          endcase
          busy_left = $urandom_range(packet_min, packet_max) + current.busy;
          ingest_state <= IN_BUSY;
        end
      end
      if (ingest_state == IN_BUSY) begin
        if (busy_left > 0) begin
          busy_left--;
        end else if (current_accepted && result_hold > 0) begin
          // The packet's result is held, and its stream waits until the one before has gone.
          if (!held_valid) begin
            held_valid = 1;
            held_offered = 0;
            held_wait = result_hold;
            held_packet = current;
            held_slot = current_slot;
            ingest_state <= IN_IDLE;
          end
        end else if (current_accepted && result_gated.exists(current.tag)) begin
          gate_reached = 1;
        end else if (current_accepted) begin
          fill_result(current, current_slot);
          s_res_valid  <= 1'b1;
          ingest_state <= IN_RESULT;
          echo_delay = -1;
          if ($urandom_range(99) < echo_pct && next_gen(current.tag) != current.gen
              && !current.is_soft) begin
            echo_delay = $urandom_range(0, 2);
          end
          if (echo_delay == 0) send_echo();
        end else begin
          ingest_state <= IN_IDLE;
        end
      end
      // A duplicate of the packet just accepted is looked up next to its result.
      if (ingest_state == IN_RESULT && echo_delay > 0) begin
        echo_delay--;
        if (echo_delay == 0) send_echo();
      end
      if (cycle == echo_cycle + 2) begin
        if (!hdr_resp_valid || hdr_resp_action != `PLS_HDR_DROP) begin
          fail($sformatf("tag %0d: duplicate lookup answered %0d, expected a drop", echo_tag,
                         hdr_resp_action));
        end
      end
      if (ingest_state == IN_RESULT && s_res_valid && s_res_ready) begin
        s_res_valid <= 1'b0;
        result_taken(current, result_weight);
        ingest_state <= IN_IDLE;
      end
      if (held_offered && s_res_valid && s_res_ready) begin
        s_res_valid <= 1'b0;
        result_taken(held_packet, result_weight);
        held_valid   = 0;
        held_offered = 0;
      end else if (held_valid && !held_offered) begin
        if (held_wait > 0) begin
          held_wait--;
        end else begin
          fill_result(held_packet, held_slot);
          s_res_valid <= 1'b1;
          held_offered = 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // DISPATCH AND CORES
  typedef struct {
    int tag;
    int core;
    int half;
    longint ready_cycle;
  } done_t;
  localparam longint HeldCycle = 64'h7FFF_FFFF_FFFF;
  done_t dones[$];
  done_t current_done;
  int decodes = 0;
  int bf_requests = 0;
  int bf_passes = 0;
  done_t releases[$];

  always @(posedge clk) begin
    m_dec_ready <= ($urandom_range(99) < dec_ready_pct);
    if (!rst_n) begin
      s_dd_valid <= 1'b0;
    end else begin
      if (m_dec_valid && m_dec_ready) begin
        automatic int tag = m_dec_tag;
        done_t done;
        if (!job_active[tag] || !job_expect_dec[tag]) begin
          fail($sformatf("tag %0d: unexpected decode request", tag));
        end else begin
          if (m_dec_slot != job_slot[tag]) fail($sformatf("tag %0d: decode slot", tag));
          if (m_dec_rclass != table_rclass(job_class[tag], job_entry[tag])) begin
            fail($sformatf("tag %0d: retry class %0d", tag, m_dec_rclass));
          end
          if (m_dec_soft !== job_soft[tag] || m_dec_member !== job_member[tag]
              || (job_soft[tag] && m_dec_set != job_set[tag])) begin
            fail($sformatf("tag %0d: decode kind bits", tag));
          end
          if (m_dec_fmt !== job_fmt[tag]) fail($sformatf("tag %0d: decode format", tag));
          if (job_fmt[tag]) fmt_2k_decodes++;
          if (m_dec_weight != job_dec_weight[tag]) begin
            fail($sformatf("tag %0d: decode weight %0d, expected %0d", tag, m_dec_weight,
                           job_dec_weight[tag]));
          end
        end
        job_expect_dec[tag] = 0;
        decodes++;
        done.tag = tag;
        done.core = $urandom_range(3);
        done.half = $urandom_range(1);
        done.ready_cycle = cycle + $urandom_range(dd_min, dd_max);
        if (dd_cycles.exists(tag)) done.ready_cycle = cycle + dd_cycles[tag];
        if (dd_held.exists(tag)) done.ready_cycle = HeldCycle;
        // A hard decode of a job's own die may end in a bit-flipping engine whose result
        // passes the release check. The release checker then reports the release without a
        // decode result or a release request.
        job_bf[tag] = !job_soft[tag] && !job_member[tag] && (job_outcome[tag] == O_BF_PASS
            || job_outcome[tag] inside {O_DECODE_OK, O_AT_CEILING, O_ZEROS_ABOVE}
            && $urandom_range(99) < bf_pass_pct);
        if (job_bf[tag]) begin
          bf_requests++;
          done.ready_cycle = cycle + $urandom_range(dd_min, dd_max + rdone_max);
          releases.push_back(done);
        end else begin
          dones.push_back(done);
        end
      end
      if (s_dd_valid && s_dd_ready) begin
        automatic int tag = current_done.tag;
        automatic int outcome = job_outcome[tag];
        s_dd_valid <= 1'b0;
        job_core[tag] = current_done.core;
        job_half[tag] = current_done.half;
        if (outcome == O_NO_CONVERGE) begin
          free_slot(tag);
          step_failed(tag);
        end else begin
          job_expect_rel[tag] = 1;
        end
      end else if (!s_dd_valid) begin
        for (int index = 0; index < dones.size(); index++) begin
          if (dones[index].ready_cycle <= cycle) begin
            automatic int tag = dones[index].tag;
            current_done = dones[index];
            dones.delete(index);
            s_dd_valid  <= 1'b1;
            s_dd_tag    <= `PLS_TAG_W'(tag);
            s_dd_core   <= `PLS_CORE_W'(current_done.core);
            s_dd_half   <= current_done.half[0];
            s_dd_reason <= (job_outcome[tag] == O_NO_CONVERGE)
                ? `PLS_REASON_W'($urandom_range(1, 2)) : `PLS_STOP_CONVERGED;
            s_dd_layers <= `PLS_LAYERS_RUN_W'($urandom_range(16, 320));
            break;
          end
        end
      end
    end
    if (hd_discard_valid) begin
      automatic int found = 0;
      for (int tag = 0; tag < `PLS_TAGS; tag++) begin
        if (job_active[tag] && job_outcome[tag] == O_NO_CONVERGE && job_core[tag] == hd_discard_core
            && job_half[tag] == hd_discard_half) found = 1;
      end
      if (!found) fail("discard of a half no failed decode holds");
    end
  end

  // ---------------------------------------------------------------------------------------
  // RELEASE CHECKER
  done_t current_release;
  int releases_seen = 0;

  // A release request of either port, decoded (with its core and half) or as read.
  function automatic void release_taken(input int tag, input bit bypass, input int slot,
                                        input bit member, input bit fmt, input int core,
                                        input bit half);
    done_t release_item;
    if (!job_active[tag] || !job_expect_rel[tag]) begin
      fail($sformatf("tag %0d: unexpected release request", tag));
    end else begin
      if ((job_outcome[tag] == O_BYPASS) != bypass) fail($sformatf("tag %0d: release kind", tag));
      if (slot != job_slot[tag]) fail($sformatf("tag %0d: release slot", tag));
      if (member !== job_member[tag]) fail($sformatf("tag %0d: release member", tag));
      if (fmt !== job_fmt[tag]) fail($sformatf("tag %0d: release format", tag));
      if (job_fmt[tag]) fmt_2k_releases++;
      if (!bypass && (core != job_core[tag] || half != job_half[tag])) begin
        fail($sformatf("tag %0d: release core or half", tag));
      end
    end
    job_expect_rel[tag] = 0;
    releases_seen++;
    release_item.tag = tag;
    release_item.ready_cycle = cycle + $urandom_range(rdone_min, rdone_max);
    if (rdone_held.exists(tag)) release_item.ready_cycle = HeldCycle;
    releases.push_back(release_item);
  endfunction

  always @(posedge clk) begin
    m_rel_ready <= ($urandom_range(99) < rel_ready_pct);
    m_byp_ready <= (byp_ready_pct >= 100) || ($urandom_range(99) < byp_ready_pct);
    if (!rst_n) begin
      s_rdone_valid <= 1'b0;
    end else begin
      if (m_rel_valid && m_rel_ready) begin
        release_taken(m_rel_tag, 1'b0, m_rel_slot, m_rel_member, m_rel_fmt, m_rel_core,
                      m_rel_half);
      end
      if (m_byp_valid && m_byp_ready) begin
        release_taken(m_byp_tag, 1'b1, m_byp_slot, m_byp_member, m_byp_fmt, 0, 1'b0);
      end
      if (s_rdone_valid && s_rdone_ready) begin
        automatic int tag = current_release.tag;
        s_rdone_valid <= 1'b0;
        free_slot(tag);
        if (job_bf[tag]) begin
          bf_passes++;
          job_bf[tag] = 0;
        end
        if (job_outcome[tag] == O_RELEASE_FAIL) begin
          step_failed(tag);
        end else begin
          expect_fin(tag, `PLS_ST_OK, s_rdone_flips);
        end
      end else if (!s_rdone_valid) begin
        for (int index = 0; index < releases.size(); index++) begin
          if (releases[index].ready_cycle <= cycle) begin
            automatic int tag = releases[index].tag;
            current_release = releases[index];
            releases.delete(index);
            s_rdone_valid <= 1'b1;
            s_rdone_tag   <= `PLS_TAG_W'(tag);
            s_rdone_pass  <= (job_outcome[tag] != O_RELEASE_FAIL);
            s_rdone_flips <= (job_outcome[tag] == O_BYPASS) ? '0
                : `PLS_FLIPS_W'($urandom_range(1, 900));
            break;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // COMPLETIONS, TIMEOUTS AND PULSES
  always @(posedge clk) begin
    if (fin_ready_pct < 100) m_fin_ready <= ($urandom_range(99) < fin_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int tag = 0; tag < `PLS_TAGS; tag++) begin
        if (job_active[tag] && job_wait_timeout[tag] && job_reach_cycle[tag] < 0) begin
          if (timer_count - job_start_count[tag] >= job_limit[tag]) begin
            job_reach_cycle[tag] = cycle;
            job_reach_errors[tag] = read_errors_seen;
            job_reach_results[tag] = results_taken;
          end
        end
        // Each other read that ends READ_ERROR meanwhile may have taken the engine ahead of
        // this one twice.
        if (check_fin_bound && job_active[tag] && job_wait_timeout[tag]
            && job_reach_cycle[tag] >= 0) begin
          automatic int ahead = read_errors_seen - job_reach_errors[tag];
          automatic int bound;
          if (ahead > TIMER_EVENTS_AHEAD) ahead = TIMER_EVENTS_AHEAD;
          bound = FIN_BOUND + CYCLES_PER_EVENT * ahead;
          if (cycle - job_reach_cycle[tag] > bound) begin
            fail($sformatf("tag %0d: no completion %0d cycles after its timeout", tag, bound));
            job_wait_timeout[tag] = 0;
          end
        end
      end
    end
    if (err_no_read_id) begin
      no_id_seen++;
    end
    if (rst_n && s_res_valid && s_res_ready) results_taken++;
    if (m_fin_valid && m_fin_ready) begin
      automatic int tag = m_fin_tag;
      if (!job_active[tag]) begin
        fail($sformatf("completion of tag %0d with no job", tag));
      end else if (!job_expect_fin[tag] || job_member[tag]) begin
        fail($sformatf("tag %0d: completion status %0d not expected yet", tag, m_fin_status));
      end else begin
        if (m_fin_status != job_exp_status[tag] || m_fin_flips != job_exp_flips[tag]
            || m_fin_reads != job_reads[tag] || m_fin_step != fin_step_of(tag)) begin
          fail($sformatf(
               "tag %0d: completion status %0d step %0d reads %0d flips %0d, expected %0d %0d %0d %0d",
               tag, m_fin_status, m_fin_step, m_fin_reads, m_fin_flips, job_exp_status[tag],
               fin_step_of(tag), job_reads[tag], job_exp_flips[tag]));
        end
        close_ladder(tag, m_fin_status);
        if (m_fin_status == `PLS_ST_READ_ERROR) read_errors_seen++;
        if (job_expect_rbreq[tag]) fail($sformatf("tag %0d: completed before rebuild", tag));
        status_count[m_fin_status]++;
      end
      job_active[tag] = 0;
      jobs_done++;
    end

    if (m_mdone_valid && m_mdone_ready) begin
      automatic int tag = m_mdone_tag;
      mdones_seen++;
      if (!job_active[tag] || !job_member[tag] || !job_expect_fin[tag]) begin
        fail($sformatf("tag %0d: member report status %0d not expected", tag, m_mdone_status));
      end else begin
        if (m_mdone_status != job_exp_status[tag] || m_mdone_flips != job_exp_flips[tag]) begin
          fail($sformatf("tag %0d: member report status %0d flips %0d, expected %0d %0d", tag,
                         m_mdone_status, m_mdone_flips, job_exp_status[tag],
                         job_exp_flips[tag]));
        end
        close_ladder(tag, m_mdone_status);
        if (m_mdone_status == `PLS_ST_READ_ERROR) read_errors_seen++;
        rebuild_member_done(tag, m_mdone_status, m_mdone_flips);
      end
      job_expect_fin[tag] = 0;
    end
  end

  // Bookkeeping of a ladder that ended: the read ID of a timed-out read, the sticky entry of
  // an OK read and the work that must be over.
  function automatic void close_ladder(input int tag, input int status);
    automatic int die = job_member[tag] ? job_mdie[tag] : job_die[tag];
    if (job_wait_timeout[tag] && check_fin_bound && job_reach_cycle[tag] >= 0
        && cycle - job_reach_cycle[tag] > timeout_latency_max) begin
      timeout_latency_max = cycle - job_reach_cycle[tag];
    end
    if (job_wait_timeout[tag] && check_fin_bound && job_reach_cycle[tag] >= 0
        && read_errors_seen - job_reach_errors[tag] > timeout_ahead_max) begin
      timeout_ahead_max = read_errors_seen - job_reach_errors[tag];
    end
    if (job_wait_timeout[tag] && job_reach_cycle[tag] < 0) begin
      fail($sformatf("tag %0d: timed out before READ_TIMEOUT counted cycles", tag));
    end
    if (job_wait_timeout[tag] && !job_late_dropped[tag]) begin
      rid_out[tag] = 0;
      rid_due[tag][job_gen[tag]] = (job_soft[tag] ? 7 : 1) - job_accepted[tag];
      if (job_soft[tag] && job_outcome[tag] != O_STREAM_LOST) free_slot(tag);
    end
    job_wait_timeout[tag] = 0;
    if (status == `PLS_ST_OK && !job_rebuilt[tag]) begin
      automatic int found = -1;
      foreach (sticky_unmatched[job_mode[tag]][die][index]) begin
        if (found < 0 && sticky_unmatched[job_mode[tag]][die][index] == job_entry[tag]) begin
          found = index;
        end
      end
      if (found < 0) begin
        fail($sformatf("tag %0d: sticky entry of die %0d not written with %0d", tag, die,
                       job_entry[tag]));
      end else begin
        sticky_unmatched[job_mode[tag]][die].delete(found);
      end
    end
    if (job_expect_read[tag] || job_expect_dec[tag] || job_expect_rel[tag]) begin
      fail($sformatf("tag %0d: ladder ended with work outstanding", tag));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // REBUILD UNIT
  // One job at a time in request order. Members are the other dies of the mask, in increasing
  // order. The final check is passed unless rebuild_final_fail is set.
  typedef struct {
    int tag;
    int die;
    logic [`PLS_DIES-1:0] mask;
  } rebuild_request_t;
  rebuild_request_t rebuild_queue[$];
  bit rebuild_busy = 0;
  int rebuild_tag;
  int rebuild_members[$];
  int rebuild_flips;
  longint rebuild_go_cycle;
  bit rebuild_final_fail = 0;
  int rebuild_ready_pct = 100;
  int rebuild_delay_max = 10;
  int rebuild_requests = 0;
  int rebuild_refused = 0;
  int rebuild_order[$];  // tags in the order their rebuild requests arrived
  typedef enum int {
    RB_START,
    RB_MEMBER,
    RB_WAIT,
    RB_DONE
  } rebuild_next_t;
  rebuild_next_t rebuild_next;
  int rebuild_status;

  function automatic void rebuild_member_done(input int tag, input int status, input int flips);
    if (!rebuild_busy || tag != rebuild_tag) begin
      fail($sformatf("tag %0d: member report outside its rebuild", tag));
      return;
    end
    rebuild_go_cycle = cycle + $urandom_range(0, rebuild_delay_max);
    if (status == `PLS_ST_OK) begin
      rebuild_flips = (rebuild_flips + flips > 16'hFFFF) ? 16'hFFFF : rebuild_flips + flips;
      if (rebuild_members.size() > 0) begin
        rebuild_next = RB_MEMBER;
      end else begin
        rebuild_next = RB_DONE;
        rebuild_status = rebuild_final_fail ? `PLS_ST_UNCORRECTABLE : `PLS_ST_OK;
      end
    end else begin
      rebuild_next = RB_DONE;
      rebuild_status = (status == `PLS_ST_READ_ERROR) ? `PLS_ST_READ_ERROR
          : `PLS_ST_UNCORRECTABLE;
    end
  endfunction

  always @(posedge clk) begin
    m_rbreq_ready <= ($urandom_range(99) < rebuild_ready_pct);
    if (!rst_n) begin
      s_mstart_valid <= 1'b0;
      s_rbdone_valid <= 1'b0;
      rebuild_queue.delete();
      rebuild_busy = 0;
    end else begin
      if (m_rbreq_valid && m_rbreq_ready) begin
        automatic int tag = m_rbreq_tag;
        automatic rebuild_request_t request;
        if (!job_active[tag] || !job_expect_rbreq[tag]) begin
          fail($sformatf("tag %0d: unexpected rebuild request", tag));
        end else if (m_rbreq_die != job_die[tag] || (m_rbreq_mask !== job_mask[tag]
                     && !mask_near(m_rbreq_mask, job_mask_cycle[tag]))) begin
          fail($sformatf("tag %0d: rebuild request die %0d mask %h", tag, m_rbreq_die,
                         m_rbreq_mask));
        end
        if (m_rbreq_fmt !== job_fmt[tag]) fail($sformatf("tag %0d: rebuild request format", tag));
        if (job_fmt[tag]) fmt_2k_rebuilds++;
        job_expect_rbreq[tag] = 0;
        request.tag = tag;
        request.die = m_rbreq_die;
        request.mask = m_rbreq_mask;
        rebuild_queue.push_back(request);
        rebuild_order.push_back(tag);
        rebuild_requests++;
      end
      if (s_mstart_valid && s_mstart_ready) begin
        automatic int tag = s_mstart_tag;
        s_mstart_valid <= 1'b0;
        job_member[tag] = 1;
        job_member_started[tag] = 1;
        job_mdie[tag] = s_mstart_die;
        start_ladder(tag, s_mstart_die);
        members_started++;
        issue_next(tag);
        rebuild_next = RB_WAIT;
      end
      if (s_rbdone_valid && s_rbdone_ready) begin
        automatic int tag = s_rbdone_tag;
        s_rbdone_valid <= 1'b0;
        job_member[tag] = 0;
        job_rebuilt[tag] = 1;
        expect_fin(tag, s_rbdone_status, (s_rbdone_status == `PLS_ST_OK) ? s_rbdone_flips : 0);
        rebuild_busy = 0;
      end
      if (!rebuild_busy && rebuild_queue.size() > 0) begin
        automatic rebuild_request_t request = rebuild_queue.pop_front();
        rebuild_busy = 1;
        rebuild_tag = request.tag;
        rebuild_flips = 0;
        rebuild_members.delete();
        for (int die = 0; die < `PLS_DIES; die++) begin
          if (request.mask[die] && die != request.die) rebuild_members.push_back(die);
        end
        rebuild_go_cycle = cycle + $urandom_range(0, rebuild_delay_max);
        if (!request.mask[request.die] || rebuild_members.size() == 0) begin
          rebuild_refused++;
          rebuild_next = RB_DONE;
          rebuild_status = `PLS_ST_UNCORRECTABLE;
        end else begin
          rebuild_next = RB_MEMBER;
        end
      end
      if (rebuild_busy && cycle >= rebuild_go_cycle && !s_mstart_valid && !s_rbdone_valid) begin
        if (rebuild_next == RB_MEMBER) begin
          s_mstart_valid <= 1'b1;
          s_mstart_tag <= `PLS_TAG_W'(rebuild_tag);
          s_mstart_die <= `PLS_DIE_W'(rebuild_members.pop_front());
          rebuild_next = RB_WAIT;
        end else if (rebuild_next == RB_DONE) begin
          s_rbdone_valid <= 1'b1;
          s_rbdone_tag <= `PLS_TAG_W'(rebuild_tag);
          s_rbdone_status <= `PLS_STATUS_W'(rebuild_status);
          s_rbdone_flips <= `PLS_FLIPS_W'(rebuild_flips);
          rebuild_next = RB_WAIT;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // PATHS OF THE EVENT PIPELINE
  // Counted only to show that a test reached them; expected values never come from here.
  int seen_hold = 0;
  int seen_forward_e2 = 0;
  int seen_forward_w = 0;
  int seen_forward_cap = 0;
  int seen_collision = 0;

  always @(posedge clk) begin
    if (rst_n && dut.e1_valid) begin
      if (dut.u_front.hold) seen_hold++;
      if (dut.u_front.u_state.e2_we_reg && dut.e2_tag == dut.e1_tag) seen_forward_e2++;
      else if (dut.u_front.u_state.cap_valid_reg) seen_forward_cap++;
      else if (dut.u_front.u_state.w_valid_reg && dut.u_front.u_state.w_tag_reg == dut.e1_tag)
        seen_forward_w++;
    end
    if (rst_n && dut.e0_load && !dut.u_front.u_state.job_rd_en) seen_collision++;
  end

  // Events of one tag decided one to four cycles apart in E1.
  longint decided_cycle[`PLS_TAGS];
  int decided_apart[5];

  initial foreach (decided_cycle[tag]) decided_cycle[tag] = -100;

  always @(posedge clk) begin
    if (rst_n && dut.e1_active) begin
      if (cycle - decided_cycle[dut.e1_tag] <= 4) begin
        decided_apart[cycle-decided_cycle[dut.e1_tag]]++;
      end
      decided_cycle[dut.e1_tag] = cycle;
    end
  end

  // Events of one tag taken one and two cycles apart, timer events included, and events taken
  // in the cycle their tag's lookup is answered.
  longint port_event_cycle[`PLS_TAGS];
  int close_events[3];
  int lookup_meets_event = 0;

  initial foreach (port_event_cycle[tag]) port_event_cycle[tag] = -100;

  always @(posedge clk) begin
    automatic int taken_tag = -1;
    if (dut.u_front.take_timer) taken_tag = dut.timer_ev_tag;
    else if (s_rdone_valid && s_rdone_ready) taken_tag = s_rdone_tag;
    else if (s_dd_valid && s_dd_ready) taken_tag = s_dd_tag;
    else if (s_rbdone_valid && s_rbdone_ready) taken_tag = s_rbdone_tag;
    else if (s_mstart_valid && s_mstart_ready) taken_tag = s_mstart_tag;
    else if (dut.u_front.take_grant) taken_tag = dut.grant_ev_tag;
    else if (s_res_valid && s_res_ready) taken_tag = s_res_rid[`PLS_TAG_W-1:0];
    else if (s_new_valid && s_new_ready) taken_tag = s_new_tag;
    if (rst_n && taken_tag >= 0) begin
      if (cycle - port_event_cycle[taken_tag] <= 2) begin
        close_events[cycle-port_event_cycle[taken_tag]]++;
      end
      port_event_cycle[taken_tag] = cycle;
    end
    if (rst_n && hdr_resp_valid && taken_tag >= 0 && dut.u_rid.lk_tag == taken_tag) begin
      lookup_meets_event++;
    end
  end

  // ---------------------------------------------------------------------------------------
  // RESET CHECKS
  always @(posedge clk) begin
    if (!rst_n) begin
      if (m_fin_valid || m_rd_valid || m_dec_valid || m_rel_valid || m_byp_valid || s_new_ready
          || s_res_ready
          || s_dd_ready || s_rdone_ready || hdr_resp_valid || hd_discard_valid || sticky_wr_en
          || err_no_read_id || m_rbreq_valid || m_mdone_valid || s_mstart_ready
          || s_rbdone_ready) begin
        fail("a valid or ready output is high in reset");
      end
    end
  end

  task automatic reset_models();
    s_new_valid <= 1'b0;
    submit_queue.delete();
    packets.delete();
    dones.delete();
    releases.delete();
    for (int tag = 0; tag < `PLS_TAGS; tag++) begin
      job_active[tag] = 0;
      rid_out[tag] = 0;
      rid_last[tag] = 3;  // generations restart, the first read takes generation 0
      job_bf[tag] = 0;
      for (int gen = 0; gen < 4; gen++) rid_due[tag][gen] = 0;
    end
    for (int slot = 0; slot < `PLS_SLOTS; slot++) slot_held[slot] = 0;
    for (int die = 0; die < `PLS_DIES; die++) begin
      sticky_unmatched[0][die].delete();
      sticky_unmatched[1][die].delete();
    end
    soft_waiting = 0;
    rebuild_order.delete();
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    reset_models();
    s_new_valid <= 1'b0;
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------
  // STIMULUS HELPERS
  task automatic submit(input int tag, input int die, input int block_class,
                        input int outcomes[$]);
    submit_mode(tag, die, block_class, $urandom_range(99) < qlc_pct, outcomes);
  endtask

  task automatic submit_mode(input int tag, input int die, input int block_class, input bit mode,
                             input int outcomes[$]);
    job_request_t request;
    request.tag = tag;
    request.die = die;
    request.block_class = block_class;
    request.mode = mode;
    // Drawn only where a test asks for 2 KiB jobs, so the other tests keep their stimulus.
    request.fmt = (fmt_force >= 0) ? fmt_force[0]
        : (fmt_2k_pct > 0 && $urandom_range(99) < fmt_2k_pct);
    for (int index = 0; index < MAX_READS; index++) begin
      request.script[index] = (index < outcomes.size()) ? outcomes[index] : O_BYPASS;
    end
    submit_queue.push_back(request);
  endtask

  task automatic submit_random(input int tag, input int allow_lost);
    int outcomes[$];
    for (int index = 0; index < MAX_READS; index++) begin
      automatic int outcome = $urandom_range(OUTCOMES - 1);
      if (!allow_lost && (outcome == O_LOST)) outcome = O_ABOVE;
      outcomes.push_back(outcome);
    end
    submit(tag, $urandom_range(`PLS_DIES - 1), $urandom_range(3), outcomes);
  endtask

  task automatic wait_idle(input int limit);
    automatic int waited = 0;
    automatic bit busy = 1;
    while (busy && waited < limit) begin
      @(posedge clk);
      waited++;
      busy = submit_queue.size() > 0;
      for (int tag = 0; tag < `PLS_TAGS; tag++) busy |= job_active[tag];
    end
    if (busy) fail($sformatf("jobs still open after %0d cycles", limit));
  endtask

  task automatic wait_tag_done(input int tag, input int limit);
    automatic int waited = 0;
    @(posedge clk);
    while ((job_active[tag] || (submit_queue.size() > 0 && submit_queue[0].tag == tag))
           && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (job_active[tag]) fail($sformatf("tag %0d still open after %0d cycles", tag, limit));
  endtask

  task automatic pulse_retire(input int tag);
    @(posedge clk);
    retire_valid <= 1'b1;
    retire_tag   <= `PLS_TAG_W'(tag);
    @(posedge clk);
    retire_valid <= 1'b0;
    note_retire(tag);
    for (int gen = 0; gen < 4; gen++) rid_due[tag][gen] = 0;
  endtask

  // ---------------------------------------------------------------------------------------
  // TESTS
  task automatic test_decisions();
    // Each row: outcomes of the reads of one job.
    cfg_retry_limit = 3;
    submit(1, 0, 0, '{O_BYPASS});
    submit(2, 1, 1, '{O_ERASED});
    submit(3, 2, 2, '{O_ERASED_LOW});
    submit(4, 3, 3, '{O_CRC_BAD, O_BYPASS});
    submit(5, 4, 0, '{O_ABOVE, O_DECODE_OK});
    submit(6, 5, 1, '{O_AT_CEILING});
    submit(7, 6, 2, '{O_DECODE_OK});
    submit(8, 7, 3, '{O_NO_CONVERGE, O_RELEASE_FAIL, O_AT_CEILING});
    submit(9, 8, 0, '{O_BAD_LENGTH});
    submit(10, 9, 1, '{O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE});
    submit(11, 10, 2, '{O_CRC_BAD, O_NO_CONVERGE, O_RELEASE_FAIL, O_ERASED});
    submit(12, 11, 3, '{O_WRONG_SENSE});
    submit(16, 15, 0, '{O_ZEROS_ABOVE});
    submit(17, 16, 1, '{O_ABOVE, O_ZEROS_ABOVE});
    wait_idle(20000);
    // Sticky entries near the end of the table wrap the walk to entry 0.
    sticky[0][12] = 5'd30;
    submit(13, 12, 1, '{O_ABOVE, O_CRC_BAD, O_ABOVE, O_DECODE_OK});
    wait_idle(20000);
    // The next job of die 12 starts where the last one succeeded.
    submit(13, 12, 1, '{O_BYPASS});
    cfg_retry_limit = 0;
    submit(14, 13, 0, '{O_ABOVE});
    wait_idle(20000);
    cfg_retry_limit = 31;
    submit(15, 14, 2, '{O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE,
                        O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE,
                        O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE,
                        O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE,
                        O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE});
    wait_idle(40000);
  endtask

  // Timeout, then a new job on the tag, then the late packet (DR3).
  task automatic test_timeout();
    int old_gen;
    cfg_read_timeout = 300;
    count_en_pct = 50;
    submit(20, 3, 1, '{O_LOST});
    submit(21, 4, 2, '{O_DECODE_OK});
    wait_tag_done(20, 5000);
    old_gen = job_gen[20];
    // New job on the same tag: the lost generation is skipped.
    submit(20, 3, 1, '{O_NO_CONVERGE, O_DECODE_OK});
    repeat (3) @(posedge clk);
    send_late_packet(20, old_gen);
    wait_idle(20000);
    if (rid_due[20][old_gen] != 0) fail("late packet did not count the generation down");
    // The generation is usable again and the walk goes on around it.
    submit(20, 3, 1, '{O_BYPASS});
    submit(20, 3, 1, '{O_BYPASS});
    submit(20, 3, 1, '{O_BYPASS});
    wait_idle(20000);
  endtask

  // A passing bit-flipping result ends the step as a passing release of a decoded codeword
  // does: OK, its flips, and the sticky entry of the read. It can end any walk read, also
  // after a decode that did not converge, and it meets the other events in random traffic.
  task automatic test_bf_pass();
    cfg_retry_limit = 3;
    submit(1, 0, 0, '{O_BF_PASS});
    submit(2, 1, 1, '{O_ABOVE, O_BF_PASS});
    submit(3, 2, 2, '{O_NO_CONVERGE, O_RELEASE_FAIL, O_BF_PASS});
    submit(4, 3, 3, '{O_CRC_BAD, O_BF_PASS});
    wait_idle(20000);
    // The next job of die 1 starts at the entry that the pass wrote.
    submit(5, 1, 1, '{O_BF_PASS});
    wait_idle(20000);
    if (bf_passes != 5) fail($sformatf("%0d bit-flipping passes of 5", bf_passes));
    bf_pass_pct = 50;
    test_random(400, 1);
    if (bf_passes < 20) fail($sformatf("only %0d bit-flipping passes", bf_passes));
  endtask

  int stalled_timeouts = 0;

  always @(posedge clk) begin
    if (rst_n && dut.e1_active && dut.u_front.e1_kind_reg == `PLS_EV_TIMER && dut.rid_cmd_valid
        && dut.rid_cmd_op == `PLS_CMD_ABANDON && !sense_count_en) begin
      stalled_timeouts++;
    end
  end

  // The timer counts only cycles with sense_count_en (DR5).
  task automatic test_count_enable();
    cfg_read_timeout = 200;
    count_en_forced = 0;
    submit(30, 1, 0, '{O_LOST});
    repeat (1500) @(posedge clk);
    if (!job_active[30]) fail("read timed out while the sense port was back-pressured");
    // The port stalls again as the read has counted its cycles, and the timeout still comes.
    count_en_forced = 1;
    wait (job_reach_cycle[30] >= 0);
    count_en_forced = 0;
    wait_tag_done(30, 100);
    if (stalled_timeouts != 1) fail("no timeout was taken while the sense port stalled");
    // The count starts at the request handshake. The port was ready before it and stalls with
    // one counted cycle left, so the read must wait.
    count_en_forced = 1;
    submit(30, 1, 0, '{O_LOST});
    wait (job_active[30] && job_wait_timeout[30]
          && timer_count - job_start_count[30] >= cfg_read_timeout - 2);
    count_en_forced = 0;
    repeat (100) @(posedge clk);
    if (!job_active[30]) fail("read timed out before READ_TIMEOUT counted cycles");
    count_en_forced = 1;
    wait_tag_done(30, 100);
    count_en_forced = -1;
    count_en_pct = 30;
    submit(30, 1, 0, '{O_LOST});
    wait_idle(5000);
  endtask

  // READ_TIMEOUT = 0 means 2^32 - 1 counted cycles (DR6).
  task automatic test_timeout_zero();
    automatic longint skip = 64'hFFFF_FFFF - 40;
    cfg_read_timeout = 0;
    count_en_forced = 1;
    submit(31, 2, 3, '{O_LOST});
    wait (job_active[31] && job_wait_timeout[31]);
    repeat (20) @(posedge clk);
    if (!job_active[31]) fail("READ_TIMEOUT 0 timed out at once");
    // The count is moved on in both the design and the reference, which stands for
    // 2^32 - 41 counted cycles that are not simulated.
    @(negedge clk);
    dut.u_timer.count_reg = dut.u_timer.count_reg + skip;
    job_start_count[31] = job_start_count[31] - skip;
    wait_idle(400);
  endtask

  // Many reads time out close together; queued timer events meet their own tags again.
  task automatic test_timeout_burst();
    cfg_read_timeout = 100;
    count_en_forced = 1;
    for (int tag = 0; tag < 24; tag++) submit(tag, tag % 32, tag % 4, '{O_LOST});
    wait_idle(5000);
    for (int tag = 0; tag < 48; tag++) submit(63 - tag, tag % 32, tag % 4, '{O_LOST});
    wait_idle(5000);
    // Completions held back stall the engine, so timer events queue for several scans and
    // meet their own tags again. The completion bound is not checked while they are held.
    // Once the completions go again, the queued events are taken one per cycle, and a tag
    // meets itself only where its take falls on the scan of its own group, so the hold is
    // lengthened by one cycle in each of eight rounds to move the scan through every group.
    check_fin_bound = 0;
    for (int shift = 0; shift < 8; shift++) begin
      for (int tag = 0; tag < 32; tag++) pulse_retire(tag);
      for (int tag = 0; tag < 32; tag++) submit(tag, tag, tag % 4, '{O_LOST});
      wait (job_active[31] && job_wait_timeout[31]);
      repeat (80) @(posedge clk);
      m_fin_ready <= 1'b0;
      repeat (300 + shift) @(posedge clk);
      m_fin_ready <= 1'b1;
      wait_idle(5000);
    end
    if (seen_forward_e2 == 0) fail("no timer event met its own tag in E2");
    if (seen_forward_w == 0 || seen_collision == 0) begin
      fail("no timer event met its own tag's last write or its table write");
    end
    if (decided_apart[1] == 0 || decided_apart[2] == 0) begin
      fail("no two events of one tag decided one and two cycles apart");
    end
  endtask

  // Every read of the table reaches READ_TIMEOUT in one cycle, because the sense port stalls
  // while they start. Then two groups of reads reach it close together although they started
  // apart, because READ_TIMEOUT is lowered between the groups.
  task automatic wait_reads_started(input int reads);
    automatic int started = 0;
    while (started < reads) begin
      @(posedge clk);
      started = 0;
      for (int tag = 0; tag < `PLS_TAGS; tag++) started += job_active[tag] && job_wait_timeout[tag];
    end
  endtask

  task automatic test_timeout_together();
    automatic longint group_start;
    cfg_read_timeout = 100;
    count_en_forced = 0;
    for (int tag = 0; tag < `PLS_TAGS; tag++) submit(tag, tag % `PLS_DIES, tag % 4, '{O_LOST});
    wait_reads_started(`PLS_TAGS);
    repeat (20) @(posedge clk);
    count_en_forced = 1;
    wait_idle(5000);
    if (timeout_ahead_max != TIMER_EVENTS_AHEAD) begin
      fail($sformatf("at most %0d reads ended READ_ERROR ahead of a timed-out read, %0d expected",
                     timeout_ahead_max, TIMER_EVENTS_AHEAD));
    end
    cfg_read_timeout = 400;
    group_start = timer_count;
    for (int tag = 32; tag < `PLS_TAGS; tag++) submit(tag, tag % `PLS_DIES, tag % 4, '{O_LOST});
    wait_reads_started(32);
    cfg_read_timeout = 400 - 32'(timer_count - group_start);
    for (int tag = 0; tag < 32; tag++) submit(tag, tag % `PLS_DIES, tag % 4, '{O_LOST});
    wait_idle(5000);
    // Malformed packets and timeouts together, with completions not back-pressured
    count_en_forced = 0;
    cfg_read_timeout = 60;
    for (int tag = 0; tag < `PLS_TAGS; tag++) begin
      submit(tag, tag % `PLS_DIES, tag % 4, '{(tag % 3 == 0) ? O_WRONG_SENSE : O_LOST});
    end
    repeat (400) @(posedge clk);
    count_en_forced = 1;
    wait_idle(5000);
  endtask

  // Malformed packet: wrong sense fails the read and abandons its generation.
  task automatic test_malformed();
    int old_gen;
    submit(40, 5, 0, '{O_WRONG_SENSE});
    wait_tag_done(40, 5000);
    old_gen = job_gen[40];
    if (rid_due[40][old_gen] != 1) fail("wrong-sense read not abandoned");
    send_late_packet(40, old_gen);
    submit(40, 5, 0, '{O_BAD_LENGTH});
    wait_idle(5000);
    submit(40, 5, 0, '{O_CRC_BAD, O_BYPASS});
    wait_idle(5000);
  endtask

  // Four lost reads use up the tag's generations, then ID_RETIRE frees them.
  task automatic test_read_ids();
    cfg_read_timeout = 60;
    for (int job = 0; job < 4; job++) begin
      submit(50, 6, 1, '{O_LOST});
      wait_tag_done(50, 2000);
    end
    submit(50, 6, 1, '{O_BYPASS});
    wait_tag_done(50, 2000);
    if (no_id_seen != 1 || no_id_expected != 1) fail("no-read-ID error not raised once");
    // With three generations abandoned, the walk keeps to the one left.
    pulse_retire(50);
    for (int job = 0; job < 3; job++) begin
      submit(50, 6, 1, '{O_LOST});
      wait_tag_done(50, 2000);
    end
    cfg_retry_limit = 5;
    submit(50, 6, 1, '{O_ABOVE, O_CRC_BAD, O_ABOVE, O_DECODE_OK});
    wait_tag_done(50, 5000);
    // One late packet makes one generation usable again.
    send_late_packet(50, 0);
    repeat (40) @(posedge clk);
    if (rid_due[50][0] != 0) fail("late packet did not free its generation");
    submit(50, 6, 1, '{O_DECODE_OK});
    wait_idle(5000);
    pulse_retire(50);
    submit(50, 6, 1, '{O_BYPASS});
    wait_idle(5000);
    if (no_id_seen != 1) fail("no-read-ID error raised again");
  endtask

  int all_slots_busy = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_slots.free_reg == '0) all_slots_busy++;
  end

  // More hard packets than slots, with decodes held long. A rebuild member decodes in slot 7
  // while the job reads hold the other seven.
  task automatic test_slots();
    dd_min = 300;
    dd_max = 400;
    cfg_rebuild_en = 1;
    cfg_retry_limit = 0;
    cfg_stripe_mask = 32'h0000_3000;
    submit(12, 12, 0, '{O_ABOVE, O_DECODE_OK});
    wait (job_member_started[12] && job_slot[12] == `PLS_MEMBER_SLOT);
    for (int tag = 0; tag < 12; tag++) submit(tag, tag, tag % 4, '{O_DECODE_OK});
    wait_idle(20000);
    if (retries == 0) fail("no RETRY answer with every slot taken");
    if (all_slots_busy == 0) fail("the eight slots were never all held");
    dd_min = 2;
    dd_max = 30;
  endtask

  // Stray packets of finished reads of busy tags, looked up while their jobs have events.
  bit strays_on = 0;
  int strays = 0;

  always @(posedge clk) begin
    if (strays_on && rst_n && $urandom_range(3) == 0) begin
      automatic int tag = $urandom_range(7);
      if (job_active[tag] && !rid_out[tag] && job_reads[tag] > 0
          && (packets.size() == 0 || packets[0].tag != tag)) begin
        automatic packet_t packet;
        packet.tag = tag;
        packet.gen = rid_last[tag];
        packet.sense = 0;
        packet.outcome = O_BYPASS;
        packet.late = 0;
        packet.bad = 0;
        packet.is_soft = 0;
        packet.busy = 0;
        packet.serial = -1;
        packet.strike = 0;
        packet.ready_cycle = cycle;
        packets.push_front(packet);
        strays++;
      end
    end
  end

  // Neighbours that answer at once, so events on one tag follow each other closely.
  task automatic test_back_to_back();
    int holds;
    packet_min = 0;
    packet_max = 1;
    dd_min = 0;
    dd_max = 1;
    rdone_min = 0;
    rdone_max = 1;
    cfg_retry_limit = 4;
    for (int round = 0; round < 60; round++) begin
      for (int tag = 0; tag < 4; tag++) begin
        int outcomes[$];
        for (int index = 0; index < 6; index++) begin
          automatic int outcome = $urandom_range(O_RELEASE_FAIL);
          outcomes.push_back(outcome);
        end
        submit(tag + 4 * (round % 2), tag, tag, outcomes);
      end
      strays_on = (round >= 30);
      wait_idle(5000);
    end
    strays_on = 0;
    // Strays meet an event of their tag only on some seeds. The results of a soft read offered
    // as its next sense is looked up wait behind that lookup on every seed, six in all.
    holds = seen_hold;
    cfg_soft_en = 1;
    cfg_retry_limit = 0;
    packet_min = 10;
    packet_max = 14;
    result_hold = 2;
    submit(3, 3, 0, '{O_ABOVE, O_DECODE_OK});
    wait_idle(5000);
    wait (!held_valid);
    result_hold = 0;
    if (seen_hold - holds < 6) begin
      fail($sformatf("%0d soft results held behind a lookup, expected 6", seen_hold - holds));
    end
  endtask

  // Events of a few hot tags close together: zero-latency neighbours, the next job of a hot tag
  // waiting at the port for its completion, duplicate lookups next to results, and packets
  // that race their read's timeout, while other tags keep the engine busy.
  task automatic test_same_tag_burst(input int jobs);
    localparam int HOT_TAGS = 4;
    localparam int BUSY_TAGS = 12;  // other tags active at most, so only late packets time out
    automatic int submitted = 0;
    int menu[$];
    menu = '{O_BYPASS, O_DECODE_OK, O_ABOVE, O_CRC_BAD, O_NO_CONVERGE, O_RELEASE_FAIL,
             O_AT_CEILING, O_ERASED, O_LATE, O_LATE, O_LATE};
    packet_any_order = 1;
    packet_min = 0;
    qlc_pct = 50;
    packet_max = 2;
    dd_min = 0;
    dd_max = 1;
    rdone_min = 0;
    rdone_max = 1;
    echo_pct = 70;
    count_en_forced = 1;
    cfg_read_timeout = 200;
    cfg_retry_limit = 3;
    strays_on = 1;
    while (submitted < jobs && errors == 0) begin
      automatic int busy = 0;
      // In the second half completions are back-pressured, so a timer event can wait while the
      // late packet is accepted and its result arrives. The completion bound is not checked then.
      if (submitted == jobs / 2) begin
        check_fin_bound = 0;
        fin_ready_pct = 40;
      end
      for (int tag = HOT_TAGS * 2; tag < `PLS_TAGS; tag++) busy += job_active[tag];
      if (submit_queue.size() < 2) begin
        automatic bit hot = $urandom_range(1) || busy >= BUSY_TAGS;
        automatic int tag = hot ? $urandom_range(HOT_TAGS - 1)
            : $urandom_range(HOT_TAGS * 2, `PLS_TAGS - 1);
        automatic bit queued = 0;
        foreach (submit_queue[index]) queued |= (submit_queue[index].tag == tag);
        if (!queued && (hot || !job_active[tag])) begin
          int outcomes[$];
          for (int index = 0; index < 6; index++) begin
            outcomes.push_back(menu[$urandom_range(menu.size() - 1)]);
          end
          submit(tag, $urandom_range(`PLS_DIES - 1), $urandom_range(3), outcomes);
          submitted++;
        end
      end
      @(posedge clk);
    end
    fin_ready_pct = 100;
    m_fin_ready <= 1'b1;
    wait_idle(50000);
    strays_on = 0;
    if (seen_hold == 0) fail("no event was held behind a lookup of its tag");
    if (late_accepted == 0 || late_dropped == 0) fail("late packets did not both win and lose");
    if (decided_apart[2] == 0 || decided_apart[3] == 0 || decided_apart[4] == 0) begin
      fail("events of one tag were not decided two, three and four cycles apart");
    end
  endtask

  task automatic test_random(input int jobs, input bit with_reset);
    automatic int submitted = 0;
    qlc_pct = 50;
    rd_ready_pct = 70;
    dec_ready_pct = 60;
    rel_ready_pct = 60;
    byp_ready_pct = 60;
    count_en_pct = 80;
    // Long enough that only lost packets time out while every channel queues behind the
    // one sense stream.
    cfg_read_timeout = 20000;
    cfg_retry_limit = 4;
    while (submitted < jobs) begin
      automatic int tag = $urandom_range(`PLS_TAGS - 1);
      automatic bit queued = 0;
      foreach (submit_queue[index]) queued |= (submit_queue[index].tag == tag);
      if (!job_active[tag] && !queued) begin
        submit_random(tag, 1);
        submitted++;
      end
      @(posedge clk);
      if (with_reset && submitted == jobs / 2) begin
        repeat ($urandom_range(50, 400)) @(posedge clk);
        // Reset in mid-traffic; a job waits at the port and a stray packet comes at once.
        submit_random(63, 0);
        rst_n <= 1'b0;
        repeat (reset_cycles > 0 ? reset_cycles : 4) @(posedge clk);
        reset_models();
        submit_random(63, 0);
        rst_n <= 1'b1;
        send_late_packet(62, 1);
        submitted++;
      end
      // Lost packets may use up a tag's generations, so firmware retires now and then.
      if ($urandom_range(999) == 0) begin
        automatic int retire = $urandom_range(`PLS_TAGS - 1);
        pulse_retire(retire);
      end
    end
    wait_idle(200000);
  endtask

  // ---------------------------------------------------------------------------------------
  // SOFT STEP AND REBUILD TESTS
  function automatic void fill_walk(ref int outcomes[$], input int reads, input int outcome);
    for (int index = 0; index < reads; index++) outcomes.push_back(outcome);
  endfunction

  // Soft read at the centre entry, decided on sense 6 from sense 0, for every result row.
  task automatic test_soft_decisions();
    int menu[$];
    menu = '{O_BYPASS, O_DECODE_OK, O_ABOVE, O_AT_CEILING, O_ERASED, O_ERASED_LOW, O_CRC_BAD,
             O_NO_CONVERGE, O_RELEASE_FAIL};
    cfg_soft_en = 1;
    cfg_retry_limit = 3;
    foreach (menu[index]) begin
      int outcomes[$];
      // Hard reads fail with drawn weights, so the centre is one of the four entries.
      for (int read = 0; read < 4; read++) outcomes.push_back(read % 2 ? O_NO_CONVERGE : O_RELEASE_FAIL);
      outcomes.push_back(menu[index]);
      submit(index, index, index % 4, outcomes);
    end
    wait_idle(40000);
    // Weight above the ceiling on every hard read: the earliest of equal weights is the centre.
    for (int tag = 10; tag < 14; tag++) begin
      int outcomes[$];
      fill_walk(outcomes, 4, O_ABOVE);
      outcomes.push_back(O_DECODE_OK);
      submit(tag, tag, tag % 4, outcomes);
    end
    wait_idle(40000);
    // No retry walk: the soft read follows the sticky read.
    cfg_retry_limit = 0;
    submit(20, 20, 1, '{O_CRC_BAD, O_DECODE_OK});
    submit(21, 21, 2, '{O_ABOVE, O_BYPASS});
    wait_idle(20000);
    // The whole table walked, then the soft read: 33 reads.
    cfg_retry_limit = 31;
    begin
      int outcomes[$];
      fill_walk(outcomes, 32, O_ABOVE);
      outcomes.push_back(O_DECODE_OK);
      submit(23, 23, 0, outcomes);
    end
    wait_idle(40000);
    // SOFT_EN off: the walk ends the job.
    cfg_soft_en = 0;
    cfg_retry_limit = 2;
    submit(22, 22, 3, '{O_ABOVE, O_ABOVE, O_ABOVE});
    wait_idle(20000);
    if (soft_reads_done != 16) fail($sformatf("%0d soft reads decided", soft_reads_done));
    if (max_reads != 33) fail($sformatf("most reads of a job %0d, expected 33", max_reads));
  endtask

  // Malformed and wrong-index packets at sense 0, a middle sense and sense 6.
  task automatic test_soft_faults();
    int senses[$];
    senses = '{0, 3, 6};
    cfg_soft_en = 1;
    cfg_retry_limit = 1;
    cfg_read_timeout = 400;
    foreach (senses[index]) begin
      soft_fault_sense = senses[index];
      submit(2 * index, 2 * index, 0, '{O_ABOVE, O_ABOVE, O_BAD_LENGTH});
      wait_idle(20000);
      submit(2 * index + 1, 2 * index + 1, 1, '{O_ABOVE, O_ABOVE, O_WRONG_SENSE});
      wait_idle(20000);
      // Lost packets from that sense on hold the generation, which a retire frees.
      submit(10 + index, 10 + index, 2, '{O_ABOVE, O_ABOVE, O_LOST});
      wait_idle(20000);
    end
    for (int tag = 0; tag < 16; tag++) pulse_retire(tag);
    soft_fault_sense = -1;
    cfg_read_timeout = 20000;
    for (int tag = 0; tag < 16; tag++) begin
      submit(tag, tag, tag % 4, '{O_ABOVE, O_ABOVE, O_DECODE_OK});
    end
    wait_idle(40000);
    if (fails != 3) fail($sformatf("%0d wrong-index answers, expected 3", fails));
  endtask

  // A timeout while a soft packet streams: its slot and set stay held until its result.
  task automatic test_soft_stream_timeout();
    int slot;
    int set;
    longint fin_cycle;
    cfg_soft_en = 1;
    cfg_retry_limit = 0;
    cfg_read_timeout = 300;
    count_en_forced = 1;
    stream_stall = 900;
    soft_fault_sense = 2;
    submit(5, 5, 0, '{O_ABOVE, O_STREAM_LOST});
    wait (job_active[5] && job_soft[5] && job_accepted[5] == 3);
    slot = job_slot[5];
    set  = job_set[5];
    wait (!job_active[5]);
    fin_cycle = cycle;
    while (stream_results == 0) begin
      @(posedge clk);
      if (dut.u_slots.free_reg[slot] || dut.u_slots.set_free_reg[set]) begin
        fail("slot or set freed while a packet of the read streams");
        break;
      end
    end
    repeat (4) @(posedge clk);
    if (!dut.u_slots.free_reg[slot] || !dut.u_slots.set_free_reg[set]) begin
      fail("slot or set not freed after the streaming packet's result");
    end
    if (cycle - fin_cycle < 200) fail("the streaming packet ended before the test wanted");
    wait_idle(20000);
    stream_stall = 0;
    soft_fault_sense = -1;
    pulse_retire(5);
    submit(5, 5, 0, '{O_ABOVE, O_BYPASS});
    wait_idle(20000);
  endtask

  // The last sense of a soft read is looked up behind a bad-length sense, and its result is held
  // until the next job of the tag has issued its read at the same generation, the other three
  // being held by lost packets.
  task automatic test_stale_result();
    localparam int TAG = 9;
    int soft_gen;
    cfg_soft_en = 1;
    cfg_retry_limit = 0;
    cfg_read_timeout = 200;
    count_en_forced = 1;
    for (int job = 0; job < 3; job++) begin
      submit(TAG, 3, 1, '{O_LOST});
      wait_tag_done(TAG, 2000);
    end
    cfg_read_timeout = 20000;
    soft_fault_sense = 5;
    send_after_fault = 1;
    result_hold = 150;
    submit(TAG, 3, 1, '{O_ABOVE, O_BAD_LENGTH});
    wait_tag_done(TAG, 5000);
    soft_gen = job_gen[TAG];
    if (!held_valid || held_packet.sense != 6) fail("no sense-6 result held past the read's end");
    submit(TAG, 3, 1, '{O_DECODE_OK});
    wait (!held_valid);
    if (job_gen[TAG] != soft_gen || job_serial[TAG] == held_packet.serial) begin
      fail("the next read did not reuse the soft read's generation");
    end
    wait_idle(5000);
    if (stale_results != 1) fail($sformatf("%0d stale results, expected 1", stale_results));
    wait (!held_valid);
    result_hold = 0;
    send_after_fault = 0;
    soft_fault_sense = -1;
    pulse_retire(TAG);
    submit(TAG, 3, 1, '{O_ABOVE, O_BYPASS});
    wait_idle(20000);
  endtask

  // A bad-length soft sense whose result is held until the next sense, with a wrong index, has
  // failed the read. The result ends the job first, and the failure's timer event then finds the
  // read over and only clears the failure.
  int fail_after_end = 0;

  always @(posedge clk) begin
    if (rst_n && dut.e1_active && dut.u_front.e1_kind_reg == `PLS_EV_TIMER
        && dut.u_front.u_decide.view_fail && dut.u_front.u_decide.view_gen == dut.u_front.e1_gen_reg
        && !dut.u_front.u_decide.read_live) begin
      fail_after_end++;
    end
  end

  task automatic test_fail_after_end();
    cfg_soft_en = 1;
    cfg_retry_limit = 0;
    cfg_read_timeout = 20000;
    count_en_forced = 1;
    packet_min = 10;
    packet_max = 14;
    wrong_after_fault = 1;
    // The result is offered in the cycle of the next lookup, so the engine takes it in the
    // cycle the lookup's failure reaches the timer.
    result_hold = 3;
    for (int fault = 0; fault <= 4; fault++) begin
      soft_fault_sense = fault;
      submit(12, 12, fault % 4, '{O_ABOVE, O_BAD_LENGTH});
      wait_idle(5000);
      wait (!held_valid);
      pulse_retire(12);
      if (fail_after_end != fault + 1 || decided_apart[1] != fault + 1) begin
        fail($sformatf("bad sense %0d: no failure event in the cycle after the read ended", fault));
      end
    end
    result_hold = 0;
    wrong_after_fault = 0;
    soft_fault_sense = -1;
    packet_min = 4;
    packet_max = 20;
    submit(12, 12, 0, '{O_ABOVE, O_BYPASS});
    wait_idle(20000);
  endtask

  // ID_RETIRE in the cycle that a lookup fails a read of its tag, and in the cycle that the
  // engine abandons a read of its tag on a timeout: the generations abandoned before are freed
  // and the one abandoned in that cycle is kept.
  int retire_lookups = 0;
  int retire_commands = 0;

  always @(posedge clk) begin
    if (rst_n && retire_valid && dut.u_rid.hdr_q_valid_reg && dut.u_rid.lk_tag == retire_tag) begin
      retire_lookups++;
    end
    if (rst_n && retire_valid && (dut.u_rid.cmd_valid || dut.u_rid.cmd_result)
        && dut.u_rid.cmd_tag == retire_tag) begin
      retire_commands++;
    end
  end

  task automatic retire_now(input int tag, input int kept_gen);
    retire_valid <= 1'b1;
    retire_tag   <= `PLS_TAG_W'(tag);
    @(posedge clk);
    retire_valid <= 1'b0;
    for (int gen = 0; gen < 4; gen++) if (gen != kept_gen) rid_due[tag][gen] = 0;
  endtask

  task automatic test_retire_same_cycle();
    cfg_read_timeout = 200;
    count_en_forced = 1;
    for (int round = 0; round < 4; round++) begin
      automatic int tag = 20 + round % 2;
      int kept_gen;
      // Three lost reads hold three generations. The fourth read fails on its index, or is lost.
      for (int job = 0; job < 3; job++) begin
        submit(tag, 5, 2, '{O_LOST});
        wait_tag_done(tag, 2000);
      end
      if (tag == 20) begin
        submit(tag, 5, 2, '{O_WRONG_SENSE});
        do @(posedge clk); while (!(hdr_valid && hdr_rid[`PLS_TAG_W-1:0] == tag));
        kept_gen = hdr_rid[`PLS_RID_W-1:`PLS_TAG_W];
      end else begin
        submit(tag, 5, 2, '{O_LOST});
        do @(posedge clk); while (!(dut.u_front.take_timer && dut.timer_ev_tag == tag));
        kept_gen = dut.timer_ev_gen;
      end
      retire_now(tag, kept_gen);
      wait_tag_done(tag, 2000);
      if (rid_due[tag][kept_gen] != 1) fail("the generation abandoned with the retire was freed");
      // Four reads walk the three freed generations and pass the held one.
      for (int job = 0; job < 4; job++) begin
        submit(tag, 5, 2, '{O_BYPASS});
        wait_tag_done(tag, 2000);
      end
      pulse_retire(tag);
    end
    wait_idle(5000);
    if (retire_lookups != 2 || retire_commands != 2) begin
      fail($sformatf("retires met %0d lookups and %0d commands, expected 2 and 2", retire_lookups,
                     retire_commands));
    end
    if (no_id_seen != 0) fail("a read ID ran out");
  endtask

  // A late first beat is looked up in the cycle that the timer abandons its read, alone and with
  // ID_RETIRE of the tag in that cycle. The lookup must see the read abandoned, so the packet is
  // dropped and counts its generation down, and the retire frees only the generations abandoned
  // before.
  int lookup_commands = 0;
  int lookup_command_retires = 0;

  always @(posedge clk) begin
    automatic int tag = hdr_rid[`PLS_TAG_W-1:0];
    if (rst_n && hdr_valid && (dut.u_rid.cmd_valid || dut.u_rid.cmd_result)
        && dut.u_rid.cmd_tag == tag
        && !(dut.u_rid.hdr_q_valid_reg && dut.u_rid.lk_tag == tag)) begin
      lookup_commands++;
      if (retire_valid && retire_tag == tag) lookup_command_retires++;
    end
  end

  task automatic test_lookup_meets_command();
    cfg_read_timeout = 200;
    count_en_forced = 1;
    for (int round = 0; round < 4; round++) begin
      automatic int tag = 40 + round;
      automatic bit with_retire = round[0];
      automatic int commands = lookup_commands;
      automatic int retires = lookup_command_retires;
      automatic int dropped = late_dropped;
      automatic int answers = struck_answers;
      int kept_gen;
      // Three lost reads hold three generations, and the late read takes the fourth.
      if (with_retire) begin
        for (int job = 0; job < 3; job++) begin
          submit(tag, 6, round, '{O_LOST});
          wait_tag_done(tag, 2000);
        end
      end
      strike_late = 1;
      submit(tag, 6, round, '{O_LATE});
      if (with_retire) begin
        do @(posedge clk); while (!(dut.u_front.take_timer && dut.timer_ev_tag == tag));
        kept_gen = dut.timer_ev_gen;
        retire_now(tag, kept_gen);
      end
      wait_tag_done(tag, 2000);
      strike_late = 0;
      if (struck_answers != answers + 1 || late_dropped != dropped + 1) begin
        fail($sformatf("tag %0d: late first beat not dropped at its timeout", tag));
      end
      if (lookup_commands == commands) fail($sformatf("tag %0d: lookup met no command", tag));
      if (with_retire && lookup_command_retires == retires) begin
        fail($sformatf("tag %0d: lookup and command met no retire", tag));
      end
      for (int gen = 0; gen < 4; gen++) begin
        if (rid_due[tag][gen] != 0) fail($sformatf("tag %0d: generation %0d still held", tag, gen));
      end
      // Every generation is usable again, which the reads check one by one.
      for (int job = 0; job < 4; job++) begin
        submit(tag, 6, round, '{O_BYPASS});
        wait_tag_done(tag, 2000);
      end
    end
    wait_idle(5000);
    $display("lookup_meets_command: lookups met %0d commands, %0d of them with a retire",
             lookup_commands, lookup_command_retires);
    if (lookup_commands == 0 || lookup_command_retires == 0) begin
      fail($sformatf("lookups met %0d commands, %0d of them with a retire", lookup_commands,
                     lookup_command_retires));
    end
    if (no_id_seen != 0) fail("a read ID ran out");
  endtask

  // Both sets busy: jobs park in arrival order and wake as sets free, a full job table too.
  int soft_order[$];  // tags in the order they reached the soft step
  int soft_request_order[$];

  task automatic test_soft_queue(input int tags);
    automatic int mismatches = 0;
    cfg_soft_en = 1;
    cfg_retry_limit = 1;
    dd_min = 200;
    dd_max = 400;
    for (int tag = 0; tag < tags; tag++) begin
      int outcomes[$];
      fill_walk(outcomes, 2, O_ABOVE);
      outcomes.push_back((tag % 5 == 4) ? O_NO_CONVERGE : O_DECODE_OK);
      submit(tag, tag % 32, tag % 4, outcomes);
    end
    wait_idle(400000);
    if (soft_order.size() != tags || soft_request_order.size() != tags) begin
      fail($sformatf("%0d jobs reached the soft step, %0d soft reads", soft_order.size(),
                     soft_request_order.size()));
    end
    foreach (soft_order[index]) begin
      if (index < soft_request_order.size() && soft_order[index] != soft_request_order[index]) begin
        mismatches++;
      end
    end
    if (mismatches != 0) fail($sformatf("%0d soft reads out of arrival order", mismatches));
    if (max_wait_level < 10) fail($sformatf("wait queue reached only %0d", max_wait_level));
    dd_min = 2;
    dd_max = 30;
  endtask

  // Every job slot held by slow decodes: a freed slot goes to the waiting soft read, and a hard
  // first beat in that cycle waits for the next slot.
  localparam int ClaimRounds = 20;
  int claim_rounds = 0;

  task automatic test_soft_claim();
    cfg_soft_en = 1;
    cfg_retry_limit = 0;
    dd_min = 300;
    dd_max = 500;
    cfg_read_timeout = 100000;
    retry_delay = 2;
    packet_any_order = 1;
    // Completions held back stall the engine, so a claim lasts until the grant event is taken.
    check_fin_bound = 0;
    fin_ready_pct = 15;
    // Whether a round meets the case depends on the seed, so rounds go on until it has.
    for (int round = 0; round < 3 || (claim_retries == 0 && round < ClaimRounds); round++) begin
      for (int tag = 0; tag < 60; tag++) begin
        if (tag % 4 == 3) submit(tag, tag % 32, tag % 4, '{O_CRC_BAD, O_BYPASS});
        else submit(tag, tag % 32, tag % 4, '{O_DECODE_OK});
      end
      wait_idle(400000);
      claim_rounds = round + 1;
    end
    if (claim_retries == 0) begin
      fail($sformatf("no first beat met a grant on the freed slot in %0d rounds", claim_rounds));
      $error("soft_claim did not reach its case");
    end
    dd_min = 2;
    dd_max = 30;
    retry_delay = 4;
    packet_any_order = 0;
    fin_ready_pct = 100;
    m_fin_ready <= 1'b1;
  endtask

  // A member reaches its soft step while both sets are held and an older job waits, and takes
  // the first set that frees.
  int members_ahead = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_wait.ev_valid && dut.u_wait.ev_ready && dut.u_wait.serve_member
        && dut.u_wait.job_level != 0) begin
      members_ahead++;
    end
  end

  task automatic test_member_ahead();
    localparam int PARENT = 40;
    cfg_soft_en = 1;
    cfg_rebuild_en = 1;
    cfg_retry_limit = 0;
    cfg_stripe_mask = 32'h0000_0300;
    dd_min = 600;
    dd_max = 700;
    // The parent's soft read fails without a decode, and its member decodes at the soft step.
    submit(PARENT, 8, 1, '{O_ABOVE, O_CRC_BAD, O_ABOVE, O_DECODE_OK});
    wait (job_soft[PARENT] && rid_out[PARENT]);
    // Two jobs take the sets for long decodes, and a third waits before the member arrives.
    for (int tag = 41; tag < 44; tag++) submit(tag, tag % 32, tag % 4, '{O_ABOVE, O_DECODE_OK});
    wait_idle(20000);
    if (members_ahead == 0) fail("no member was granted a set ahead of a waiting job");
    if (soft_order.size() != 4 || soft_request_order.size() != 4) begin
      fail($sformatf("%0d jobs reached the soft step, %0d soft reads", soft_order.size(),
                     soft_request_order.size()));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // BOUNDED WAITS AT THE SOFT STEP
  // Jobs wait at the soft step in arrival order, the oldest being the head of the job queue.
  // Each member soft read issued while a head waits and the reference holds one of slots 0 to 6
  // free counts against that head. A set was free at the member's grant, because the member
  // took it, and the head wants only a set.
  localparam int JobPassBound = 1;
  localparam int FirstBeatPassBound = `PLS_SOFT_SETS;
  int soft_waiters[$];
  int head_passes = 0;
  int head_passes_max = 0;
  int member_soft_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      soft_waiters.delete();
      head_passes = 0;
    end else if (m_rd_valid && m_rd_ready && m_rd_soft) begin
      automatic int tag = m_rd_id[`PLS_TAG_W-1:0];
      automatic int held = 0;
      for (int slot = 0; slot < `PLS_MEMBER_SLOT; slot++) held += slot_held[slot];
      if (job_member[tag]) begin
        member_soft_reads++;
        if (soft_waiters.size() > 0 && held < `PLS_MEMBER_SLOT) begin
          head_passes++;
          if (head_passes > head_passes_max) head_passes_max = head_passes;
          if (head_passes > JobPassBound) begin
            fail($sformatf("tag %0d at the head of the soft wait passed by %0d members",
                           soft_waiters[0], head_passes));
          end
        end
      end else begin
        foreach (soft_waiters[index]) begin
          if (soft_waiters[index] == tag) begin
            if (index == 0) head_passes = 0;
            soft_waiters.delete(index);
            break;
          end
        end
      end
    end
  end

  // A hard first beat answered RETRY counts the soft reads issued until it is accepted. The
  // ingest model looks up nothing else meanwhile.
  int beat_tag = -1;
  bit beat_waiting = 0;
  int beat_passes = 0;
  int beat_passes_max = 0;
  int beat_retries = 0;

  function automatic void note_answer(input int tag, input logic [1:0] action);
    if (tag != beat_tag) begin
      beat_waiting = 0;
    end else if (action == `PLS_HDR_RETRY) begin
      if (!beat_waiting) beat_passes = 0;
      beat_waiting = 1;
      beat_retries++;
    end else begin
      beat_waiting = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && beat_waiting && m_rd_valid && m_rd_ready && m_rd_soft) begin
      beat_passes++;
      if (beat_passes > beat_passes_max) beat_passes_max = beat_passes;
      if (beat_passes > FirstBeatPassBound) begin
        fail($sformatf("first beat of tag %0d passed by %0d soft reads", beat_tag, beat_passes));
      end
    end
  end

  // A member reaches its soft step while both sets hold long soft decodes and a job waits. The
  // first set to free goes to the member, and the second to the job, although the stripe's next
  // member comes to its soft step while the other set is still held.
  task automatic test_member_pass();
    localparam int PARENT = 40;
    localparam int WAITER = 43;
    int outcomes[$];
    cfg_soft_en = 1;
    cfg_rebuild_en = 1;
    cfg_retry_limit = 0;
    cfg_read_timeout = 100000;
    cfg_stripe_mask = 32'h0000_0700;
    dd_cycles[41] = 1500;
    dd_cycles[42] = 2500;
    dd_cycles[WAITER] = 1500;
    dd_cycles[PARENT] = 20;
    // The parent's soft read fails without a decode, and each of its two members decodes at
    // its soft step.
    outcomes = '{O_ABOVE, O_CRC_BAD, O_ABOVE, O_DECODE_OK, O_ABOVE, O_DECODE_OK};
    submit(PARENT, 8, 1, outcomes);
    wait (job_soft[PARENT] && rid_out[PARENT]);
    for (int tag = 41; tag <= WAITER; tag++) begin
      submit(tag, tag % 32, tag % 4, '{O_ABOVE, O_DECODE_OK});
    end
    wait_idle(40000);
    dd_cycles.delete();
    if (head_passes_max != JobPassBound || member_soft_reads != 2) begin
      fail($sformatf("head of the soft wait passed by at most %0d members with room, %0d aimed, %0d member soft reads",
                     head_passes_max, JobPassBound, member_soft_reads));
    end
    if (soft_request_order.size() != 4 || soft_request_order[3] != WAITER) begin
      fail("the waiting job did not take the last job soft read");
    end
  endtask

  // Decode and release results of chosen tags are held and then let go together, so that
  // they reach the sequencer as one burst of events.
  function automatic bit result_queued(input int tag, input bit decode);
    if (decode) begin
      foreach (dones[index]) if (dones[index].tag == tag) return 1;
    end else begin
      foreach (releases[index]) if (releases[index].tag == tag) return 1;
    end
    return 0;
  endfunction

  function automatic void let_go(input int tag, input bit decode);
    if (decode) begin
      dd_held.delete(tag);
      foreach (dones[index]) if (dones[index].tag == tag) dones[index].ready_cycle = cycle;
    end else begin
      rdone_held.delete(tag);
      foreach (releases[index]) begin
        if (releases[index].tag == tag) releases[index].ready_cycle = cycle;
      end
    end
  endfunction

  task automatic wait_queued(input int decode_tags[$], input int release_tags[$],
                             input int limit);
    automatic bit ready = 0;
    for (int waited = 0; !ready && waited < limit; waited++) begin
      @(posedge clk);
      ready = 1;
      foreach (decode_tags[index]) ready &= result_queued(decode_tags[index], 1);
      foreach (release_tags[index]) ready &= result_queued(release_tags[index], 0);
    end
    if (!ready) fail($sformatf("held results not all queued after %0d cycles", limit));
  endtask

  // Soft reads in issue order, a member read as 1000 plus its parent tag
  int soft_read_log[$];
  int member_joins_at_grant = 0;  // member pushes while the job head's grant event waits

  always @(posedge clk) begin
    if (rst_n && m_rd_valid && m_rd_ready && m_rd_soft) begin
      automatic int tag = m_rd_id[`PLS_TAG_W-1:0];
      soft_read_log.push_back(job_member[tag] ? 1000 + tag : tag);
    end
    if (rst_n && dut.u_wait.push_valid && dut.u_wait.push_member && dut.u_wait.ev_valid
        && !dut.u_wait.ev_ready && !dut.u_wait.serve_member) begin
      member_joins_at_grant++;
    end
  end

  // Each member of one stripe fails its sticky decode in a burst of results that first frees
  // room for the waiting job head, so the member joins its queue while the head's grant event
  // is presented and held back by the burst. The first member passes the head. The second
  // finds the head passed, so the head takes the next grant.
  task automatic test_passed_head();
    localparam int PARENT = 40;
    localparam int HEAD = 43;
    localparam int FirstFillers = 44;  // 44 and 45 hold releases, 46 and 47 decodes
    localparam int SecondFillers = 48;  // 48 to 51 hold decodes
    int expected[$];
    string order = "";
    cfg_soft_en = 1;
    cfg_rebuild_en = 1;
    cfg_retry_limit = 0;
    cfg_read_timeout = 100000;
    cfg_stripe_mask = 32'h0000_0700;
    dd_held[PARENT] = 1;
    rdone_held[41] = 1;
    rdone_held[42] = 1;
    // The parent's soft read fails without a decode. Each member fails its sticky decode and
    // decodes at its soft step.
    submit(PARENT, 8, 1, '{O_ABOVE, O_CRC_BAD, O_NO_CONVERGE, O_DECODE_OK, O_NO_CONVERGE,
                           O_DECODE_OK});
    wait (job_soft[PARENT] && rid_out[PARENT]);
    // Jobs 41 and 42 hold both sets, the head waits, and the fillers leave one job slot free.
    for (int tag = 41; tag <= HEAD; tag++) begin
      submit(tag, tag % 32, tag % 4, '{O_ABOVE, O_DECODE_OK});
    end
    for (int tag = FirstFillers; tag < FirstFillers + 4; tag++) begin
      rdone_held[tag] = 1;
      if (tag >= FirstFillers + 2) dd_held[tag] = 1;
      submit(tag, tag % 32, tag % 4, '{O_DECODE_OK});
    end
    wait_queued('{PARENT, FirstFillers + 2, FirstFillers + 3},
                '{41, 42, FirstFillers, FirstFillers + 1}, 20000);
    repeat (20) @(posedge clk);
    if (soft_waiters.size() != 1 || soft_waiters[0] != HEAD) fail("the head is not waiting");

    // First burst: a set frees, then the first member's decode and four more results.
    rdone_held[PARENT] = 1;
    let_go(41, 0);
    let_go(PARENT, 1);
    @(posedge clk);
    let_go(FirstFillers, 0);
    let_go(FirstFillers + 1, 0);
    let_go(FirstFillers + 2, 1);
    let_go(FirstFillers + 3, 1);
    while (member_soft_reads < 1) @(posedge clk);

    // Every job slot is taken before the first member's release frees its set.
    for (int tag = SecondFillers; tag < SecondFillers + 4; tag++) begin
      dd_held[tag] = 1;
      submit(tag, tag % 32, tag % 4, '{O_DECODE_OK});
    end
    wait_queued('{SecondFillers, SecondFillers + 1, SecondFillers + 2, SecondFillers + 3},
                '{PARENT, FirstFillers + 2, FirstFillers + 3}, 20000);
    dd_held[PARENT] = 1;
    let_go(PARENT, 0);
    wait_queued('{PARENT}, '{}, 20000);
    repeat (20) @(posedge clk);
    if (soft_waiters.size() != 1 || soft_waiters[0] != HEAD) fail("the head is not waiting");

    // Second burst: a job slot frees, then the second member's decode and more results.
    let_go(FirstFillers + 2, 0);
    let_go(PARENT, 1);
    @(posedge clk);
    let_go(FirstFillers + 3, 0);
    for (int tag = SecondFillers; tag < SecondFillers + 4; tag++) let_go(tag, 1);
    repeat (200) @(posedge clk);
    let_go(42, 0);
    wait_idle(40000);
    dd_held.delete();
    rdone_held.delete();

    foreach (soft_read_log[index]) order = {order, $sformatf(" %0d", soft_read_log[index])};
    $display("passed_head: members joined at the head's grant event %0d times, soft reads%s",
             member_joins_at_grant, order);
    if (member_joins_at_grant < 2) begin
      fail($sformatf("members joined at the head's grant event %0d times, 2 aimed",
                     member_joins_at_grant));
    end
    expected = '{PARENT, 41, 42, 1000 + PARENT, HEAD, 1000 + PARENT};
    if (soft_read_log != expected) fail({"soft reads out of the expected order:", order});
    if (head_passes_max != JobPassBound || member_soft_reads != 2) begin
      fail($sformatf("head passed by at most %0d members with room, %0d member soft reads",
                     head_passes_max, member_soft_reads));
    end
  endtask

  // SOFT_EN is 0 when the parent's walk fails and 1 when its member's walk fails, so the member
  // is the first soft read since reset and waits with the job queue empty.
  task automatic test_member_soft_first();
    localparam int PARENT = 20;
    cfg_soft_en = 0;
    cfg_rebuild_en = 1;
    cfg_retry_limit = 0;
    cfg_stripe_mask = 32'h0000_0300;
    submit(PARENT, 8, 1, '{O_ABOVE, O_ABOVE, O_DECODE_OK});
    wait (rebuild_requests == 1);
    cfg_soft_en = 1;
    wait_idle(20000);
    if (member_soft_reads != 1 || soft_read_log.size() != 1) begin
      fail($sformatf("%0d soft reads, %0d of them by members, 1 member read aimed",
                     soft_read_log.size(), member_soft_reads));
    end
  endtask

  // A hard first beat waits while every job slot is held, two soft decodes hold both sets and
  // two jobs wait at the soft step. As each soft decode ends, its slot and set go to a waiting
  // job ahead of the beat, whose senses then queue behind the beat, so no third grant passes.
  task automatic test_first_beat_passes();
    localparam int BEAT = 20;
    automatic int held = 0;
    cfg_soft_en = 1;
    cfg_retry_limit = 0;
    cfg_read_timeout = 100000;
    retry_delay = 1;
    dd_cycles[1] = 1200;
    dd_cycles[2] = 1600;
    for (int tag = 1; tag <= 4; tag++) submit(tag, tag, 0, '{O_ABOVE, O_DECODE_OK});
    wait (soft_reads_done == 2);
    for (int tag = 10; tag < 15; tag++) begin
      dd_cycles[tag] = 4000;
      submit(tag, tag, 1, '{O_DECODE_OK});
    end
    while (held < `PLS_MEMBER_SLOT) begin
      @(posedge clk);
      held = 0;
      for (int slot = 0; slot < `PLS_MEMBER_SLOT; slot++) held += slot_held[slot];
      for (int tag = 1; tag <= 2; tag++) held += job_soft[tag] && job_slot[tag] < 0;
    end
    beat_tag = BEAT;
    submit(BEAT, BEAT, 2, '{O_DECODE_OK});
    wait_idle(40000);
    dd_cycles.delete();
    retry_delay = 4;
    $display("first beat: passed by %0d soft reads, %0d RETRY answers", beat_passes_max,
             beat_retries);
    if (beat_passes_max != FirstBeatPassBound) begin
      fail($sformatf("first beat passed by at most %0d grants, %0d aimed", beat_passes_max,
                     FirstBeatPassBound));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // NEW JOB BEHIND A BURST OF EVENTS
  // 56 lost reads reach READ_TIMEOUT together while four decodes end and release, and a new
  // job is presented as their timer events pend. Its wait is counted here, from the port, with
  // the completion port always ready, and is held to the 512 cycles of the interface note.
  localparam int EventWaitBound = 512;
  localparam int BurstTimeouts = 56;
  int new_wait = 0;
  int new_wait_endings = 0;  // completions handshaken while the new job waits
  int new_wait_max = 0;
  int new_wait_endings_max = 0;

  always @(posedge clk) begin
    if (!rst_n || !s_new_valid || s_new_ready) begin
      new_wait = 0;
      new_wait_endings = 0;
    end else begin
      new_wait++;
      if (m_fin_valid && m_fin_ready) new_wait_endings++;
      if (new_wait > new_wait_max) begin
        new_wait_max = new_wait;
        new_wait_endings_max = new_wait_endings;
      end
      if (new_wait > EventWaitBound) fail($sformatf("new job waited %0d cycles", new_wait));
    end
  end

  // Cell modes: the start entry from the sticky table of the job's mode, the sticky write to
  // that table only, zero levels 8 to 15 in a TLC read and the parent's mode for members.
  function automatic void expect_first_read(input int tag, input int block_class, input int entry,
                                            input bit mode);
    logic [`PLS_OFFSETS_W-1:0] want;
    want = table_offsets(block_class, entry);
    if (mode == `PLS_MODE_TLC) want[`PLS_OFFSETS_W-1:56] = '0;
    if (first_rd_offsets[tag] !== want) begin
      fail($sformatf("tag %0d: first read %h, expected entry %0d in mode %0d", tag,
                     first_rd_offsets[tag], entry, mode));
    end
  endfunction

  function automatic void expect_sticky(input int mode, input int die, input int entry);
    if (sticky[mode][die] != entry) begin
      fail($sformatf("sticky table %0d die %0d holds %0d, expected %0d", mode, die,
                     sticky[mode][die], entry));
    end
  endfunction

  task automatic test_modes();
    int member_script[$];
    cfg_soft_en = 0;
    cfg_rebuild_en = 0;
    cfg_retry_limit = 3;
    sticky[0][5] = 5'd3;
    sticky[1][5] = 5'd17;

    // Each mode starts from its own table, and a TLC read sends zero levels 8 to 15.
    submit_mode(1, 5, 2, `PLS_MODE_TLC, '{O_BYPASS});
    submit_mode(2, 5, 2, `PLS_MODE_QLC, '{O_BYPASS});
    wait_idle(5000);
    expect_first_read(1, 2, 3, `PLS_MODE_TLC);
    expect_first_read(2, 2, 17, `PLS_MODE_QLC);
    if (first_rd_offsets[2][`PLS_OFFSETS_W-1:56] == '0) fail("QLC entry without levels 8 to 15");

    // An OK completion writes the table of its mode only.
    submit_mode(3, 5, 1, `PLS_MODE_QLC, '{O_ABOVE, O_DECODE_OK});
    wait_idle(5000);
    expect_sticky(1, 5, 18);
    expect_sticky(0, 5, 3);
    submit_mode(4, 5, 1, `PLS_MODE_TLC, '{O_ABOVE, O_ABOVE, O_DECODE_OK});
    wait_idle(5000);
    expect_sticky(0, 5, 5);
    expect_sticky(1, 5, 18);

    // Alternating modes on one die each start from their last good entry.
    for (int round = 0; round < 3; round++) begin
      submit_mode(5, 5, 3, `PLS_MODE_QLC, '{O_BYPASS});
      wait_idle(5000);
      submit_mode(6, 5, 3, `PLS_MODE_TLC, '{O_DECODE_OK});
      wait_idle(5000);
      expect_first_read(5, 3, 18, `PLS_MODE_QLC);
      expect_first_read(6, 3, 5, `PLS_MODE_TLC);
    end

    // Rebuild members start at their die's entry in the parent's table and write only it.
    if (REBUILD_BUILT) begin
      cfg_rebuild_en = 1;
      cfg_retry_limit = 1;
      cfg_stripe_mask = 32'h0000_0700;
      sticky[0][8] = 5'd1;
      sticky[1][8] = 5'd11;
      sticky[0][9] = 5'd2;
      sticky[1][9] = 5'd7;
      sticky[0][10] = 5'd4;
      sticky[1][10] = 5'd21;
      member_script = '{O_ABOVE, O_ABOVE, O_ABOVE, O_DECODE_OK, O_ABOVE, O_DECODE_OK};
      // A job of the other mode follows each parent, so the new-job port shows the other mode
      // while the members start.
      submit_mode(7, 8, 0, `PLS_MODE_QLC, member_script);
      submit_mode(9, 20, 0, `PLS_MODE_TLC, '{O_BYPASS});
      wait_idle(20000);
      expect_sticky(1, 9, 8);
      expect_sticky(1, 10, 22);
      expect_sticky(0, 9, 2);
      expect_sticky(0, 10, 4);
      expect_sticky(1, 8, 11);
      submit_mode(8, 8, 0, `PLS_MODE_TLC, member_script);
      submit_mode(9, 20, 0, `PLS_MODE_QLC, '{O_BYPASS});
      wait_idle(20000);
      expect_sticky(0, 9, 3);
      expect_sticky(0, 10, 5);
      expect_sticky(1, 9, 8);
      expect_sticky(1, 10, 22);
      expect_sticky(0, 8, 1);
      if (qlc_member_reads != 4) fail($sformatf("%0d QLC member reads, expected 4",
                                                 qlc_member_reads));
    end
    if (qlc_sticky_writes == 0) fail("no QLC sticky write");
  endtask

  // CODEWORD FORMATS
  // A 2 KiB job compares its results with SYN_CEILING >> 1 and ERASED_THRESHOLD >> 1, with the
  // same rules at equality, and every request of the job carries its format, member reads
  // included. Odd settings show that the shift rounds down.
  task automatic test_formats();
    int member_script[$];
    cfg_soft_en = 0;
    cfg_rebuild_en = 0;
    cfg_retry_limit = 3;
    for (int round = 0; round < 2; round++) begin
      cfg_syn_ceiling = (round == 0) ? 16'd101 : 16'd100;
      cfg_erased_threshold = (round == 0) ? 16'd41 : 16'd40;
      for (int fmt = 1; fmt >= 0; fmt--) begin
        fmt_force = fmt;
        // At and one above the halved values for 2 KiB, the full values for 4 KiB
        submit(1, 0, 0, '{O_AT_CEILING});
        submit(2, 1, 1, '{O_ABOVE, O_AT_CEILING});
        submit(3, 2, 2, '{O_ERASED});
        submit(4, 3, 3, '{O_ZEROS_ABOVE});
        submit(5, 4, 0, '{O_ERASED_LOW});
        // The full setting: a 2 KiB read skips at SYN_CEILING and decodes at
        // ERASED_THRESHOLD, a 4 KiB read does the opposite.
        submit(6, 5, 1, '{O_FULL_CEILING, O_DECODE_OK});
        submit(7, 6, 2, '{O_FULL_THRESHOLD, O_DECODE_OK});
        submit(8, 7, 3, '{O_CRC_BAD, O_FULL_CEILING, O_FULL_CEILING, O_FULL_THRESHOLD});
        submit(9, 8, 0, '{O_BYPASS});
        submit(10, 9, 1, '{O_NO_CONVERGE, O_RELEASE_FAIL, O_BAD_LENGTH});
        wait_idle(40000);
      end
    end

    // Both formats mixed in one stream, each job with its own ceiling
    fmt_force = -1;
    fmt_2k_pct = 50;
    cfg_syn_ceiling = 16'd77;
    cfg_erased_threshold = 16'd33;
    for (int tag = 0; tag < 40; tag++) begin
      int outcomes[$];
      for (int index = 0; index < 4; index++) begin
        automatic int pick = $urandom_range(0, 7);
        outcomes.push_back((pick == 0) ? O_AT_CEILING : (pick == 1) ? O_ABOVE
            : (pick == 2) ? O_FULL_CEILING : (pick == 3) ? O_FULL_THRESHOLD
            : (pick == 4) ? O_ZEROS_ABOVE : (pick == 5) ? O_ERASED : (pick == 6) ? O_DECODE_OK
            : O_NO_CONVERGE);
      end
      submit(tag, tag % 32, tag % 4, outcomes);
    end
    wait_idle(100000);

    // Soft reads and rebuild members of 2 KiB parents, each parent followed by a job of the
    // other format, so the new-job port shows the other format while the members run.
    cfg_syn_ceiling = 16'd100;
    cfg_erased_threshold = 16'd40;
    fmt_2k_pct = 0;
    if (SOFT_BUILT) begin
      cfg_soft_en = 1;
      fmt_force = 1;
      submit(11, 3, 0, '{O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_AT_CEILING});
      submit(12, 4, 1, '{O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_ERASED});
      submit(13, 5, 2, '{O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_FULL_THRESHOLD});
      fmt_force = 0;
      submit(14, 6, 3, '{O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE, O_FULL_THRESHOLD});
      wait_idle(40000);
      cfg_soft_en = 0;
    end
    if (REBUILD_BUILT) begin
      cfg_rebuild_en = 1;
      cfg_retry_limit = 1;
      cfg_stripe_mask = 32'h0000_0700;
      member_script = '{O_ABOVE, O_ABOVE, O_FULL_CEILING, O_DECODE_OK, O_AT_CEILING,
                        O_FULL_THRESHOLD};
      fmt_force = 1;
      submit(20, 8, 0, member_script);
      fmt_force = 0;
      submit(21, 20, 0, '{O_BYPASS});
      fmt_force = 0;
      submit(22, 8, 0, member_script);
      fmt_force = 1;
      submit(23, 20, 0, '{O_BYPASS});
      wait_idle(40000);
      if (fmt_2k_member_reads == 0 || fmt_2k_rebuilds == 0) begin
        fail($sformatf("%0d 2 KiB member reads, %0d 2 KiB rebuild requests",
                       fmt_2k_member_reads, fmt_2k_rebuilds));
      end
    end
    fmt_force = -1;
    if (fmt_2k_reads == 0 || fmt_2k_decodes == 0 || fmt_2k_releases == 0 || fmt_2k_accepts == 0)
      fail("2 KiB reads, decodes, releases or header answers missing");
    if (SOFT_BUILT && fmt_2k_soft_reads == 0) fail("no 2 KiB soft read");
  endtask

  // Soft reads of TLC and QLC jobs interleaved, each with the step of its mode: first with fixed
  // steps, then with both settings changing in every cycle, then with one SOFT_DELTA_QLC write
  // at zero, one or two cycles after the table read of a QLC soft read.
  localparam int StepJobs = 32;
  localparam int StepWrites = 12;

  task automatic test_soft_step();
    int fixed_tlc;
    int fixed_qlc;
    cfg_soft_en = 1;
    cfg_rebuild_en = 0;
    cfg_retry_limit = 0;
    rd_ready_pct = 60;
    @(posedge clk);
    cfg_soft_delta <= 8'd5;
    cfg_soft_delta_qlc <= 8'd2;
    @(posedge clk);

    // Fixed steps, with hard reads of both modes in between.
    for (int tag = 0; tag < StepJobs; tag++) begin
      automatic bit mode = tag % 2;
      if (tag % 4 < 2) submit_mode(tag, tag, tag % 4, mode, '{O_ABOVE, O_DECODE_OK});
      else submit_mode(tag, tag, tag % 4, mode, '{O_BYPASS});
    end
    wait_idle(100000);
    fixed_tlc = soft_steps_checked[`PLS_MODE_TLC];
    fixed_qlc = soft_steps_checked[`PLS_MODE_QLC];
    if (fixed_tlc != StepJobs / 4 || fixed_qlc != StepJobs / 4) begin
      fail($sformatf("fixed steps: %0d TLC and %0d QLC soft reads, expected %0d each", fixed_tlc,
                     fixed_qlc, StepJobs / 4));
    end

    // Both settings change in every cycle, to different values for the two modes.
    step_sweep = 1;
    for (int tag = 0; tag < StepJobs; tag++) begin
      submit_mode(tag, tag, tag % 4, (tag / 2) % 2, '{O_ABOVE, O_DECODE_OK});
    end
    wait_idle(200000);
    step_sweep = 0;
    if (soft_steps_checked[`PLS_MODE_TLC] - fixed_tlc != StepJobs / 2
        || soft_steps_checked[`PLS_MODE_QLC] - fixed_qlc != StepJobs / 2) begin
      fail($sformatf("changing steps: %0d TLC and %0d QLC soft reads, expected %0d each",
                     soft_steps_checked[`PLS_MODE_TLC] - fixed_tlc,
                     soft_steps_checked[`PLS_MODE_QLC] - fixed_qlc, StepJobs / 2));
    end

    // One write per QLC soft read, placed around its sampling cycle. A TLC job runs alongside.
    rd_ready_pct = 100;
    for (int trial = 0; trial < StepWrites; trial++) begin
      step_write_delay = trial % 3;
      submit_mode(2 * trial, trial, trial % 4, `PLS_MODE_QLC, '{O_ABOVE, O_DECODE_OK});
      submit_mode(2 * trial + 1, trial + 1, trial % 4, `PLS_MODE_TLC, '{O_ABOVE, O_DECODE_OK});
      wait_idle(20000);
      step_write_delay = -1;
    end
    $display("soft step: %0d TLC and %0d QLC soft reads checked, SOFT_DELTA_QLC written in the sampling cycle %0d times and one cycle later %0d times",
             soft_steps_checked[`PLS_MODE_TLC], soft_steps_checked[`PLS_MODE_QLC],
             step_write_seen, step_write_unseen);
    if (step_write_seen < StepWrites / 3 || step_write_unseen < StepWrites / 3) begin
      fail($sformatf("writes next to the sampling cycle: %0d seen, %0d just missed",
                     step_write_seen, step_write_unseen));
    end
  endtask

  task automatic test_event_wait();
    cfg_read_timeout = 200;
    rdone_min = 2;
    rdone_max = 4;
    for (int round = 0; round < 8; round++) begin
      count_en_forced = 0;
      for (int tag = 0; tag < BurstTimeouts; tag++) begin
        submit(tag, tag % `PLS_DIES, tag % 4, '{O_LOST});
      end
      wait_reads_started(BurstTimeouts);
      for (int tag = BurstTimeouts; tag < BurstTimeouts + 4; tag++) begin
        dd_cycles[tag] = 190 + 2 * round;
        submit(tag, tag % `PLS_DIES, tag % 4, '{O_DECODE_OK});
      end
      count_en_forced = 1;
      repeat (200 + round) @(posedge clk);
      submit(63, 3, 1, '{O_BYPASS});
      wait_idle(5000);
      // The lost reads keep their packets due, so their IDs are retired for the next round.
      for (int tag = 0; tag < BurstTimeouts; tag++) pulse_retire(tag);
    end
    dd_cycles.delete();
    rdone_min = 2;
    rdone_max = 20;
    $display("METRIC seq_new_job_wait_cycles %0d", new_wait_max);
    $display("new job: longest wait %0d cycles with %0d completions meanwhile, bound %0d",
             new_wait_max, new_wait_endings_max, EventWaitBound);
    if (new_wait_endings_max < BurstTimeouts / 2) begin
      fail($sformatf("the longest new-job wait saw only %0d completions", new_wait_endings_max));
    end
  endtask

  // Rebuild: refused masks, members that pass, members that fail with each status.
  task automatic test_rebuild_events();
    int outcomes[$];
    cfg_soft_en = 0;
    cfg_rebuild_en = 1;
    cfg_retry_limit = 1;
    cfg_read_timeout = 400;
    // Refused: the job's die is not in the mask, or no other die is.
    cfg_stripe_mask = 32'h0000_00F0;
    submit(1, 2, 0, '{O_ABOVE, O_ABOVE});
    wait_idle(20000);
    cfg_stripe_mask = 32'h0000_0004;
    submit(1, 2, 0, '{O_ABOVE, O_ABOVE});
    wait_idle(20000);
    if (rebuild_refused != 2) fail("refused rebuilds not reported");
    // Members OK: dies 1, 3 and 6 for a job of die 4.
    cfg_stripe_mask = 32'h0000_005A;
    outcomes = '{O_ABOVE, O_ABOVE, O_BYPASS, O_ABOVE, O_DECODE_OK, O_NO_CONVERGE,
                 O_AT_CEILING};
    submit(2, 4, 1, outcomes);
    wait_idle(20000);
    if (sticky[0][4] != 5'(4 * 7)) fail("rebuild wrote the job's own sticky entry");
    // The final check fails.
    rebuild_final_fail = 1;
    submit(3, 4, 1, '{O_ABOVE, O_ABOVE, O_BYPASS, O_BYPASS, O_BYPASS});
    wait_idle(20000);
    rebuild_final_fail = 0;
    // Member ERASED, UNCORRECTABLE, READ_ERROR by timeout and by length.
    submit(4, 4, 2, '{O_ABOVE, O_ABOVE, O_BYPASS, O_ERASED});
    wait_idle(20000);
    submit(5, 4, 2, '{O_ABOVE, O_ABOVE, O_ABOVE, O_ABOVE});
    wait_idle(20000);
    submit(6, 4, 3, '{O_ABOVE, O_ABOVE, O_DECODE_OK, O_ABOVE, O_LOST});
    wait_idle(20000);
    submit(7, 4, 3, '{O_ABOVE, O_ABOVE, O_BAD_LENGTH});
    wait_idle(20000);
    submit(8, 4, 0, '{O_ABOVE, O_ABOVE, O_WRONG_SENSE});
    wait_idle(20000);
    // Several jobs wait for the rebuild unit, with members reading soft.
    cfg_soft_en = 1;
    cfg_stripe_mask = 32'h0000_0F00;
    for (int tag = 10; tag < 14; tag++) begin
      outcomes.delete();
      fill_walk(outcomes, 2, O_ABOVE);
      outcomes.push_back(O_NO_CONVERGE);
      for (int member = 0; member < 3; member++) begin
        outcomes.push_back(O_ABOVE);
        outcomes.push_back(O_ABOVE);
        outcomes.push_back((tag + member) % 3 == 0 ? O_BYPASS : O_DECODE_OK);
      end
      submit(tag, 8 + tag % 4, tag % 4, outcomes);
    end
    wait_idle(80000);
    if (members_started != 25 || mdones_seen != 25) begin
      fail($sformatf("%0d members started, %0d reported", members_started, mdones_seen));
    end
  endtask

  // The read bound: 33 reads at the job's die and at each of 31 members.
  task automatic test_read_bound();
    int outcomes[$];
    cfg_soft_en = 1;
    cfg_rebuild_en = 1;
    cfg_retry_limit = 31;
    cfg_stripe_mask = '1;
    packet_min = 0;
    packet_max = 1;
    for (int die = 0; die < 32; die++) begin
      fill_walk(outcomes, 32, O_ABOVE);
      outcomes.push_back(die == 0 ? O_NO_CONVERGE : O_DECODE_OK);
    end
    submit(9, 0, 2, outcomes);
    wait_idle(1000000);
    if (max_reads != 1056) fail($sformatf("most reads of a job %0d, expected 1056", max_reads));
  endtask

  // Random ladders with the soft step and rebuild over small stripes.
  task automatic test_random_ladders(input int jobs, input bit with_reset);
    automatic int submitted = 0;
    automatic bit reset_done = 0;
    int failing[$];
    qlc_pct = 50;
    failing = '{O_ABOVE, O_NO_CONVERGE, O_RELEASE_FAIL, O_CRC_BAD};
    rd_ready_pct = 70;
    dec_ready_pct = 60;
    rel_ready_pct = 60;
    byp_ready_pct = 60;
    rebuild_ready_pct = 70;
    count_en_pct = 80;
    cfg_read_timeout = 20000;
    cfg_retry_limit = 2;
    cfg_soft_en = 1;
    cfg_rebuild_en = 1;
    cfg_stripe_mask = 32'h0000_0311;
    mask_change_cycle.push_back(cycle);
    mask_change_value.push_back(cfg_stripe_mask);
    while (submitted < jobs || with_reset && !reset_done && submitted < 2 * jobs) begin
      automatic int tag = $urandom_range(`PLS_TAGS - 1);
      automatic bit queued = 0;
      foreach (submit_queue[index]) queued |= (submit_queue[index].tag == tag);
      if (!job_active[tag] && !queued) begin
        int outcomes[$];
        int die;
        // Mostly failing reads, so that ladders reach the soft step and rebuild.
        for (int index = 0; index < 40; index++) begin
          automatic int outcome = $urandom_range(OUTCOMES - 1);
          if ($urandom_range(99) < 75) outcome = failing[$urandom_range(failing.size() - 1)];
          outcomes.push_back(outcome);
        end
        die = $urandom_range(`PLS_DIES - 1);
        // Most jobs read a die of the stripe, so that rebuild is entered.
        if ($urandom_range(3) != 0) begin
          while (!cfg_stripe_mask[die]) die = $urandom_range(`PLS_DIES - 1);
        end
        submit(tag, die, $urandom_range(3), outcomes);
        submitted++;
      end
      @(posedge clk);
      if ($urandom_range(199) == 0) begin
        cfg_stripe_mask = 32'($urandom_range(15)) << (4 * $urandom_range(7));
        cfg_stripe_mask |= 32'(1) << $urandom_range(31);
        mask_change_cycle.push_back(cycle);
        mask_change_value.push_back(cfg_stripe_mask);
      end
      // Jobs that all end before soft reads and members run together leave nothing to wait
      // for, so submitting goes on and the reset is tried again after the next job.
      if (with_reset && !reset_done && submitted >= jobs / 2) begin
        // Polled, because a wait on a function call need not wake when the variables that the
        // function reads change (Verilator never wakes it).
        while (!soft_and_member_live() && jobs_open()) @(posedge clk);
      end
      if (with_reset && !reset_done && submitted >= jobs / 2 && soft_and_member_live()) begin
        // Reset while soft reads stream and members run, then traffic again.
        reset_done = 1;
        reset_in_flight++;
        repeat ($urandom_range(0, 40)) @(posedge clk);
        rst_n <= 1'b0;
        repeat (reset_cycles > 0 ? reset_cycles : 3) @(posedge clk);
        reset_models();
        rst_n <= 1'b1;
        submitted++;
        // Read after the reset edge has updated the slots, which a one-cycle reset has just done
        fork
          begin
            @(negedge clk);
            if (!dut.u_slots.free_reg[0] || dut.u_slots.set_free_reg != 2'b11) begin
              fail("slots or sets held after reset");
            end
          end
        join_none
      end
      if ($urandom_range(999) == 0) pulse_retire($urandom_range(`PLS_TAGS - 1));
    end
    if (with_reset && !reset_done) fail("soft reads and members never ran together for the reset");
    wait_idle(400000);
    if ((soft_reads_done > 0) != SOFT_BUILT || (members_started > 0) != REBUILD_BUILT
        || (mdones_seen > 0) != REBUILD_BUILT) begin
      fail($sformatf("%0d soft reads and %0d members in a build with soft %0d, rebuild %0d",
                     soft_reads_done, members_started, SOFT_BUILT, REBUILD_BUILT));
    end
  endtask

  int reset_in_flight = 0;
  int claim_retries = 0;  // a hard first beat waited because the grant claimed the free slot

  always @(posedge clk) begin
    if (rst_n && hdr_resp_valid && hdr_resp_action == `PLS_HDR_RETRY
        && (dut.u_slots.free_reg[`PLS_MEMBER_SLOT-1:0] & ~dut.slot_claim[`PLS_MEMBER_SLOT-1:0])
        == '0 && dut.slot_claim[`PLS_MEMBER_SLOT-1:0] != '0) begin
      claim_retries++;
    end
  end

  function automatic bit jobs_open();
    automatic bit busy = submit_queue.size() > 0;
    for (int tag = 0; tag < `PLS_TAGS; tag++) busy |= job_active[tag];
    return busy;
  endfunction

  // A soft read with packets still due and a member ladder are both in flight.
  function automatic bit soft_and_member_live();
    automatic bit soft_live = 0;
    automatic bit member_live = 0;
    for (int tag = 0; tag < `PLS_TAGS; tag++) begin
      soft_live |= job_active[tag] && job_soft[tag] && rid_out[tag] && job_accepted[tag] > 0;
      member_live |= job_active[tag] && job_member[tag];
    end
    return (soft_live || !SOFT_BUILT) && (member_live || !REBUILD_BUILT);
  endfunction

  // Soft-step entry order, soft read order, queue depth and the most reads of a job.
  int max_wait_level = 0;
  int max_reads = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_wait.job_level > max_wait_level) max_wait_level = dut.u_wait.job_level;
    if (m_fin_valid && m_fin_ready && m_fin_reads > max_reads) max_reads = m_fin_reads;
    if (m_rd_valid && m_rd_ready && m_rd_soft && !job_member[m_rd_id[`PLS_TAG_W-1:0]]) begin
      soft_request_order.push_back(m_rd_id[`PLS_TAG_W-1:0]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // CLEAN RESULT BEHIND A BURST OF EVENTS
  // The architecture gives the sequencer 6 of the 24 cycles from the last input beat to the
  // first output beat, from the ingest result to the release request. Each clean result is
  // timed here from the cycle it is presented to the first cycle of its release request.
  localparam int ResultReleaseBound = 6;
  localparam int BurstLost = 40;
  localparam int CleanTag = 63;
  bit check_release_bound = 0;
  bit result_offered_last = 0;
  longint clean_presented[int];
  int clean_burst[int];  // events waiting when the result was presented
  int clean_latency_max = -1;
  int clean_burst_max[2];  // most timer events, most decode and release results met
  int clean_releases = 0;

  // Events that wait at the sequencer or are let go to it, counted from the neighbours.
  function automatic int events_waiting(input bit timers);
    automatic int count = int'(s_dd_valid) + int'(s_rdone_valid);
    if (timers) return $countones(dut.u_timer.pending_reg);
    foreach (dones[index]) count += dones[index].ready_cycle <= cycle;
    foreach (releases[index]) count += releases[index].ready_cycle <= cycle;
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      result_offered_last <= 1'b0;
      clean_presented.delete();
    end else begin
      result_offered_last <= s_res_valid && !s_res_ready;
      if (s_res_valid && !result_offered_last && s_res_good && s_res_sense == 0
          && s_res_weight == 0 && s_res_crc_ok) begin
        automatic int tag = s_res_rid[`PLS_TAG_W-1:0];
        clean_presented[tag] = cycle;
        clean_burst[tag] = events_waiting(1) + 1000 * events_waiting(0);
      end
      if (m_byp_valid && clean_presented.exists(m_byp_tag)) begin
        automatic int tag = m_byp_tag;
        automatic longint latency = cycle - clean_presented[tag];
        clean_presented.delete(tag);
        if (check_release_bound) begin
          clean_releases++;
          if (latency > clean_latency_max) clean_latency_max = int'(latency);
          if (clean_burst[tag] % 1000 > clean_burst_max[0]) clean_burst_max[0] = clean_burst[tag] % 1000;
          if (clean_burst[tag] / 1000 > clean_burst_max[1]) clean_burst_max[1] = clean_burst[tag] / 1000;
          if (latency > ResultReleaseBound) begin
            fail($sformatf("tag %0d: release request %0d cycles after its clean result, bound %0d",
                           tag, latency, ResultReleaseBound));
          end
        end
      end
    end
  end

  function automatic void open_result_gate(input int tag);
    result_gated.delete(tag);
    gate_reached = 0;
  endfunction

  // Forty lost reads start while the count stands, so they reach READ_TIMEOUT in one cycle,
  // and the clean result of tag 63 is let go some cycles later. In the mixed rounds, three
  // decode results and three release results are let go with the timeouts as well. Every
  // other round has a 2 KiB codeword.
  task automatic clean_result_round(input int delay, input bit mixed, input bit fmt_2k);
    cfg_read_timeout = 200;
    count_en_forced = 0;
    for (int tag = 0; tag < BurstLost; tag++) submit(tag, tag % `PLS_DIES, tag % 4, '{O_LOST});
    if (mixed) begin
      for (int tag = BurstLost; tag < BurstLost + 6; tag++) begin
        if (tag < BurstLost + 3) dd_held[tag] = 1;
        else rdone_held[tag] = 1;
        submit(tag, tag % `PLS_DIES, tag % 4, '{O_DECODE_OK});
      end
      wait_queued('{BurstLost, BurstLost + 1, BurstLost + 2},
                  '{BurstLost + 3, BurstLost + 4, BurstLost + 5}, 20000);
    end
    result_gated[CleanTag] = 1;
    fmt_force = fmt_2k;
    submit(CleanTag, 3, 1, '{O_BYPASS});
    fmt_force = -1;
    wait_reads_started(BurstLost);
    wait (gate_reached);
    count_en_forced = 1;
    wait (job_reach_cycle[0] >= 0);
    repeat (delay) @(posedge clk);
    if (mixed) begin
      for (int tag = BurstLost; tag < BurstLost + 6; tag++) let_go(tag, tag < BurstLost + 3);
    end
    open_result_gate(CleanTag);
    wait_idle(5000);
    for (int tag = 0; tag < BurstLost; tag++) pulse_retire(tag);
  endtask

  task automatic test_clean_result_wait();
    check_release_bound = 1;
    for (int round = 0; round < 8; round++) clean_result_round(3 * round, 0, round[0]);
    for (int round = 0; round < 4; round++) clean_result_round(round, 1, round[0]);
    dd_held.delete();
    rdone_held.delete();
    $display("METRIC seq_clean_release_cycles %0d", clean_latency_max);
    $display("clean results: %0d released, longest %0d cycles to the release request, bound %0d, up to %0d timer events and %0d decode and release results waiting",
             clean_releases, clean_latency_max, ResultReleaseBound, clean_burst_max[0],
             clean_burst_max[1]);
    if (clean_releases != 12) fail($sformatf("%0d clean releases of 12", clean_releases));
    if (clean_burst_max[0] < BurstLost / 2 || clean_burst_max[1] < 4) begin
      fail("the clean results met too few waiting events");
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // RELEASES AS READ PASS HELD DECODED RELEASES
  // A clean result taken in E0 is decided in E1 and pushed in E2, and the queue presents its
  // head two cycles after the push, so its release as read is presented 4 cycles after the
  // take. The decoded releases wait at m_rel all the while.
  localparam int BypassReleaseBound = 4;
  localparam int HeldDecoded = 2;  // tags 0 and 1
  localparam int FirstPassing = 8;
  localparam int Passing = 12;  // tags 8 to 19
  bit watch_bypass = 0;
  int bypass_order[$];  // clean results in the order they were taken
  longint bypass_taken[$];
  int bypass_seen = 0;
  int bypass_latency_max = -1;

  always @(posedge clk) begin
    if (rst_n && watch_bypass) begin
      if (m_byp_valid && m_byp_ready) begin
        if (bypass_order.size() == 0) begin
          fail($sformatf("tag %0d: release as read with no clean result taken", m_byp_tag));
        end else begin
          automatic int tag = bypass_order.pop_front();
          automatic longint latency = cycle - bypass_taken.pop_front();
          bypass_seen++;
          if (latency > bypass_latency_max) bypass_latency_max = int'(latency);
          if (m_byp_tag != tag) begin
            fail($sformatf("release as read of tag %0d, expected tag %0d", m_byp_tag, tag));
          end
          if (latency > BypassReleaseBound) begin
            fail($sformatf("tag %0d: release as read %0d cycles after its result, bound %0d",
                           tag, latency, BypassReleaseBound));
          end
          if (!m_rel_valid || m_rel_tag >= HeldDecoded) begin
            fail($sformatf("tag %0d: no decoded release held at m_rel", tag));
          end
        end
      end
      if (s_res_valid && s_res_ready && s_res_sense == 0
          && s_res_rid[`PLS_TAG_W-1:0] >= FirstPassing) begin
        bypass_order.push_back(int'(s_res_rid[`PLS_TAG_W-1:0]));
        bypass_taken.push_back(cycle);
      end
    end
  end

  task automatic test_byp_not_behind_decoded();
    automatic int waited = 0;
    packet_min = 0;
    packet_max = 1;
    cfg_retry_limit = 2;
    rel_ready_pct = 0;
    for (int tag = 0; tag < HeldDecoded; tag++) submit(tag, tag, tag % 4, '{O_DECODE_OK});
    while (!(job_expect_rel[0] && job_expect_rel[1]) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    if (!m_rel_valid || m_rel_tag >= HeldDecoded) fail("no decoded release waits at m_rel");
    watch_bypass = 1;
    for (int tag = FirstPassing; tag < FirstPassing + Passing; tag++) begin
      submit(tag, tag % `PLS_DIES, tag % 4, '{O_BYPASS});
    end
    waited = 0;
    while (bypass_seen < Passing && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    watch_bypass = 0;
    $display("METRIC seq_bypass_release_cycles %0d", bypass_latency_max);
    $display("releases as read: %0d of %0d passed %0d held decoded releases, longest %0d cycles from the result, bound %0d",
             bypass_seen, Passing, HeldDecoded, bypass_latency_max, BypassReleaseBound);
    if (bypass_seen != Passing) fail($sformatf("%0d releases as read of %0d", bypass_seen, Passing));
    rel_ready_pct = 100;
    wait_idle(5000);
  endtask

  // ---------------------------------------------------------------------------------------
  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "decisions";
    void'($value$plusargs("debug_tag=%d", debug_tag));
    void'($value$plusargs("fmt_2k_pct=%d", fmt_2k_pct));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    for (int die = 0; die < `PLS_DIES; die++) begin
      sticky[0][die] = 5'(die * 7);
      sticky[1][die] = 5'(die * 11 + 3);
    end
    reset_models();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    case (test_name)
      "decisions": test_decisions();
      "timeout": test_timeout();
      "count_enable": test_count_enable();
      "timeout_zero": test_timeout_zero();
      "timeout_burst": test_timeout_burst();
      "timeout_together": test_timeout_together();
      "malformed": test_malformed();
      "read_ids": test_read_ids();
      "slots": test_slots();
      "back_to_back": test_back_to_back();
      "same_tag_burst": test_same_tag_burst(1500);
      "random": test_random(600, 0);
      "soft_decisions": test_soft_decisions();
      "soft_faults": test_soft_faults();
      "soft_stream_timeout": test_soft_stream_timeout();
      "soft_queue": test_soft_queue(24);
      "soft_full_table": test_soft_queue(64);
      "soft_claim": test_soft_claim();
      "stale_result": test_stale_result();
      "fail_after_end": test_fail_after_end();
      "retire_same_cycle": test_retire_same_cycle();
      "rebuild_events": test_rebuild_events();
      "member_ahead": test_member_ahead();
      "member_pass": test_member_pass();
      "passed_head": test_passed_head();
      "member_soft_first": test_member_soft_first();
      "event_wait": test_event_wait();
      "first_beat_passes": test_first_beat_passes();
      "lookup_meets_command": test_lookup_meets_command();
      "read_bound": test_read_bound();
      "random_ladders": test_random_ladders(500, 0);
      "reset_ladders": test_random_ladders(500, 1);
      "reset": test_random(600, 1);
      "bf_pass": test_bf_pass();
      "modes": test_modes();
      "soft_step": test_soft_step();
      "formats": test_formats();
      "clean_result_wait": test_clean_result_wait();
      "byp_not_behind_decoded": test_byp_not_behind_decoded();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (50) @(posedge clk);
    if (m_fin_valid) fail("completion left after the last job");
    $display("%s: %0d jobs, %0d completions (ok %0d erased %0d uncorrectable %0d read error %0d)",
             test_name, jobs_started, jobs_done, status_count[0], status_count[1],
             status_count[2], status_count[3]);
    $display("%s: %0d decodes, %0d releases, %0d drops, %0d fails, %0d retries", test_name,
             decodes, releases_seen, drops, fails, retries);
    $display("%s: %0d bit-flipping passes of %0d requests", test_name, bf_passes, bf_requests);
    $display("%s: pipeline hold %0d, forward from E2 %0d, from the held copy %0d, from the last write %0d, table collision %0d, strays %0d",
             test_name, seen_hold, seen_forward_e2, seen_forward_cap, seen_forward_w,
             seen_collision, strays);
    $display("%s: same tag taken 1 apart %0d, 2 apart %0d, lookup next to an event %0d, duplicate lookups %0d, late packets accepted %0d dropped %0d",
             test_name, close_events[1], close_events[2], lookup_meets_event, echoes,
             late_accepted, late_dropped);
    $display("%s: same tag decided 1 apart %0d, 2 apart %0d, 3 apart %0d, 4 apart %0d", test_name,
             decided_apart[1], decided_apart[2], decided_apart[3], decided_apart[4]);
    $display("%s: soft reads %0d issued %0d decided, wait queue max %0d, rebuild requests %0d refused %0d, members %0d reported %0d, most reads %0d, resets in flight %0d",
             test_name, soft_reads_issued, soft_reads_done, max_wait_level, rebuild_requests,
             rebuild_refused, members_started, mdones_seen, max_reads, reset_in_flight);
    $display("%s: first beats held back by a grant's claim %0d in %0d rounds", test_name,
             claim_retries, claim_rounds);
    $display("%s: QLC reads %0d, QLC member reads %0d, QLC sticky writes %0d", test_name,
             qlc_reads, qlc_member_reads, qlc_sticky_writes);
    $display("%s: 2 KiB reads %0d (member %0d, soft %0d), accepts %0d, decodes %0d",
             test_name, fmt_2k_reads, fmt_2k_member_reads, fmt_2k_soft_reads, fmt_2k_accepts,
             fmt_2k_decodes);
    $display("%s: 2 KiB releases %0d, rebuilds %0d, reads past a retire %0d", test_name,
             fmt_2k_releases, fmt_2k_rebuilds, retire_straddles);
    if (timeout_latency_max >= 0) begin
      $display("METRIC seq_timeout_completion_cycles %0d", timeout_latency_max);
      $display("METRIC seq_timeout_read_errors_ahead %0d", timeout_ahead_max);
    end
    if (no_id_seen != no_id_expected) fail("no-read-ID errors differ from the reference");
    if (errors == 0 && jobs_done > 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL %s: time limit", test_name);
    $finish;
  end

endmodule
