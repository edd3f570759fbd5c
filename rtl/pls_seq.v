// Recovery sequencer: walks each job's escalation ladder, one event per cycle.

`include "pls_defs.vh"
`include "pls_seq_row.vh"

/* verilator lint_off UNUSEDPARAM */
// The sequencer has no datapath, and the sizes are kept for a common parameter list.
module pls_seq #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4
) (
    /* verilator lint_on UNUSEDPARAM */
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire                     cfg_enable,
    input wire                     cfg_soft_en,
    input wire                     cfg_rebuild_en,
    input wire [`PLS_WEIGHT_W-1:0] cfg_syn_ceiling,
    input wire [ `PLS_COUNT_W-1:0] cfg_erased_threshold,
    input wire [ `PLS_ENTRY_W-1:0] cfg_retry_limit,
    input wire [`PLS_OFFSET_W-1:0] cfg_soft_delta,
    input wire [`PLS_OFFSET_W-1:0] cfg_soft_delta_qlc,
    input wire [             31:0] cfg_read_timeout,
    input wire [    `PLS_DIES-1:0] cfg_stripe_mask,

    // TABLES
    output wire                              rt_rd_en,
    output wire [          `PLS_CLASS_W-1:0] rt_rd_class,
    output wire [          `PLS_ENTRY_W-1:0] rt_rd_entry,
    input  wire [        `PLS_OFFSETS_W-1:0] rt_rd_offsets,
    input  wire [          `PLS_CLASS_W-1:0] rt_rd_rclass,
    input  wire [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_table,
    input  wire [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_qlc_table,
    output wire                              sticky_wr_en,
    output wire                              sticky_wr_mode,
    output wire [            `PLS_DIE_W-1:0] sticky_wr_die,
    output wire [          `PLS_ENTRY_W-1:0] sticky_wr_entry,
    input  wire                              retire_valid,
    input  wire [            `PLS_TAG_W-1:0] retire_tag,
    output wire                              err_no_read_id,

    // NEW JOBS AND DESCRIPTORS
    input  wire                    s_new_valid,
    output wire                    s_new_ready,
    input  wire [  `PLS_TAG_W-1:0] s_new_tag,
    input  wire [  `PLS_DIE_W-1:0] s_new_die,
    input  wire [`PLS_CLASS_W-1:0] s_new_class,
    input  wire                    s_new_mode,
    input  wire                    s_new_fmt,
    output wire [  `PLS_TAG_W-1:0] lookup_tag,
    input  wire [  `PLS_DIE_W-1:0] lookup_die,
    input  wire [`PLS_BLOCK_W-1:0] lookup_block,
    input  wire [ `PLS_PAGE_W-1:0] lookup_page,
    input  wire [   `PLS_CW_W-1:0] lookup_cw,
    input  wire [`PLS_CLASS_W-1:0] lookup_class,
    input  wire                    lookup_mode,
    input  wire                    lookup_fmt,

    // COMPLETIONS
    output wire                     m_fin_valid,
    input  wire                     m_fin_ready,
    output wire [   `PLS_TAG_W-1:0] m_fin_tag,
    output wire [`PLS_STATUS_W-1:0] m_fin_status,
    output wire [  `PLS_STEP_W-1:0] m_fin_step,
    output wire [ `PLS_READS_W-1:0] m_fin_reads,
    output wire [ `PLS_FLIPS_W-1:0] m_fin_flips,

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

    // INGEST
    input  wire                     sense_count_en,
    input  wire                     hdr_valid,
    input  wire [   `PLS_RID_W-1:0] hdr_rid,
    input  wire [ `PLS_SENSE_W-1:0] hdr_sense,
    output wire                     hdr_resp_valid,
    output wire [              1:0] hdr_resp_action,
    output wire [  `PLS_SLOT_W-1:0] hdr_resp_slot,
    output wire                     hdr_resp_soft,
    output wire                     hdr_resp_set,
    output wire                     hdr_resp_fmt,
    input  wire                     s_res_valid,
    output wire                     s_res_ready,
    input  wire [   `PLS_RID_W-1:0] s_res_rid,
    input  wire [ `PLS_SENSE_W-1:0] s_res_sense,
    input  wire                     s_res_good,
    input  wire [  `PLS_SLOT_W-1:0] s_res_slot,
    input  wire [`PLS_WEIGHT_W-1:0] s_res_weight,
    input  wire [ `PLS_COUNT_W-1:0] s_res_zeros,
    input  wire                     s_res_crc_ok,

    // DECODE
    output wire                         m_dec_valid,
    input  wire                         m_dec_ready,
    output wire [       `PLS_TAG_W-1:0] m_dec_tag,
    output wire [      `PLS_SLOT_W-1:0] m_dec_slot,
    output wire                         m_dec_soft,
    output wire                         m_dec_set,
    output wire [     `PLS_CLASS_W-1:0] m_dec_rclass,
    output wire                         m_dec_member,
    output wire [    `PLS_WEIGHT_W-1:0] m_dec_weight,
    output wire                         m_dec_fmt,
    input  wire                         s_dd_valid,
    output wire                         s_dd_ready,
    input  wire [       `PLS_TAG_W-1:0] s_dd_tag,
    input  wire [      `PLS_CORE_W-1:0] s_dd_core,
    input  wire                         s_dd_half,
    input  wire [    `PLS_REASON_W-1:0] s_dd_reason,
    input  wire [`PLS_LAYERS_RUN_W-1:0] s_dd_layers,
    output wire                         hd_discard_valid,
    output wire [      `PLS_CORE_W-1:0] hd_discard_core,
    output wire                         hd_discard_half,

    // RELEASE
    output wire                    m_rel_valid,
    input  wire                    m_rel_ready,
    output wire [  `PLS_TAG_W-1:0] m_rel_tag,
    output wire [ `PLS_SLOT_W-1:0] m_rel_slot,
    output wire [ `PLS_CORE_W-1:0] m_rel_core,
    output wire                    m_rel_half,
    input  wire                    s_rdone_valid,
    output wire                    s_rdone_ready,
    input  wire [  `PLS_TAG_W-1:0] s_rdone_tag,
    input  wire                    s_rdone_pass,
    input  wire [`PLS_FLIPS_W-1:0] s_rdone_flips,
    output wire                    m_rel_member,
    output wire                    m_rel_fmt,

    // RELEASE AS READ
    output wire                   m_byp_valid,
    input  wire                   m_byp_ready,
    output wire [ `PLS_TAG_W-1:0] m_byp_tag,
    output wire [`PLS_SLOT_W-1:0] m_byp_slot,
    output wire                   m_byp_member,
    output wire                   m_byp_fmt,

    // REBUILD
    output wire                     m_rbreq_valid,
    input  wire                     m_rbreq_ready,
    output wire [   `PLS_TAG_W-1:0] m_rbreq_tag,
    output wire [   `PLS_DIE_W-1:0] m_rbreq_die,
    output wire [    `PLS_DIES-1:0] m_rbreq_mask,
    output wire                     m_rbreq_fmt,
    input  wire                     s_mstart_valid,
    output wire                     s_mstart_ready,
    input  wire [   `PLS_TAG_W-1:0] s_mstart_tag,
    input  wire [   `PLS_DIE_W-1:0] s_mstart_die,
    output wire                     m_mdone_valid,
    input  wire                     m_mdone_ready,
    output wire [   `PLS_TAG_W-1:0] m_mdone_tag,
    output wire [`PLS_STATUS_W-1:0] m_mdone_status,
    output wire [ `PLS_FLIPS_W-1:0] m_mdone_flips,
    input  wire                     s_rbdone_valid,
    output wire                     s_rbdone_ready,
    input  wire [   `PLS_TAG_W-1:0] s_rbdone_tag,
    input  wire [`PLS_STATUS_W-1:0] s_rbdone_status,
    input  wire [ `PLS_FLIPS_W-1:0] s_rbdone_flips
);

  // BUILD
`ifdef PLS_NO_SOFT
  localparam SOFT_BUILT = 1'b0;
`else
  localparam SOFT_BUILT = 1'b1;
`endif

  /* verilator lint_off UNUSEDSIGNAL */
  wire                     unused_inputs = cfg_enable ^ (^lookup_class) ^ (^s_dd_layers);
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENT PIPELINE, E0 AND E1
  wire                     timer_ev_valid;
  wire [   `PLS_TAG_W-1:0] timer_ev_tag;
  wire [   `PLS_GEN_W-1:0] timer_ev_gen;
  wire                     timer_ev_ready;
  wire                     grant_ev_valid;
  wire [   `PLS_TAG_W-1:0] grant_ev_tag;
  wire                     grant_ev_ready;
  wire                     fin_stall;
  wire                     lookup_active;
  wire [   `PLS_TAG_W-1:0] lookup_active_tag;
  wire                     view_outstanding;
  wire [   `PLS_GEN_W-1:0] view_gen;
  wire                     view_fail;
  wire                     view_stale;
  wire                     view_issue_ok;
  wire [   `PLS_GEN_W-1:0] view_issue_gen;
  wire [  `PLS_SLOT_W-1:0] grant_slot;
  wire                     grant_set;
  wire                     e0_load;
  wire [   `PLS_TAG_W-1:0] e0_tag;
  wire                     e1_advance;
  wire                     e1_valid;
  wire                     e1_active;
  wire [   `PLS_TAG_W-1:0] e1_tag;
  wire [  `PLS_SLOT_W-1:0] e1_res_slot;
  wire [`PLS_WEIGHT_W-1:0] e1_res_weight;
  wire [   `PLS_ROW_W-1:0] nx_job;
  wire                     fin_push;
  wire [`PLS_STATUS_W-1:0] fin_status;
  wire [  `PLS_STEP_W-1:0] fin_step;
  wire [ `PLS_FLIPS_W-1:0] fin_flips;
  wire                     mdone_push;
  wire [`PLS_STATUS_W-1:0] end_status;
  wire [ `PLS_FLIPS_W-1:0] end_flips;
  wire                     read_push;
  wire                     dec_push;
  wire                     rel_push;
  wire                     rel_bypass;
  wire                     discard;
  wire                     sticky_write;
  wire                     no_read_id;
  wire                     wait_push;
  wire                     rbreq_push;
  wire                     grant_alloc;
  wire                     grant_done;
  wire                     rid_cmd_valid;
  wire [              1:0] rid_cmd_op;
  wire                     result_done;
  wire                     slot_release;
  wire [  `PLS_SLOT_W-1:0] slot_release_slot;
  wire [   `PLS_TAG_W-1:0] e2_tag;
  wire [   `PLS_ROW_W-1:0] e2_job;

  pls_seq_front u_front (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_soft_en         (cfg_soft_en),
      .cfg_rebuild_en      (cfg_rebuild_en),
      .cfg_retry_limit     (cfg_retry_limit),
      .cfg_syn_ceiling     (cfg_syn_ceiling),
      .cfg_erased_threshold(cfg_erased_threshold),
      .sticky_table        (sticky_table),
      .sticky_qlc_table    (sticky_qlc_table),
      .timer_ev_valid      (timer_ev_valid),
      .timer_ev_ready      (timer_ev_ready),
      .timer_ev_tag        (timer_ev_tag),
      .timer_ev_gen        (timer_ev_gen),
      .s_rdone_valid       (s_rdone_valid),
      .s_rdone_ready       (s_rdone_ready),
      .s_rdone_tag         (s_rdone_tag),
      .s_rdone_pass        (s_rdone_pass),
      .s_rdone_flips       (s_rdone_flips),
      .s_dd_valid          (s_dd_valid),
      .s_dd_ready          (s_dd_ready),
      .s_dd_tag            (s_dd_tag),
      .s_dd_core           (s_dd_core),
      .s_dd_half           (s_dd_half),
      .s_dd_reason         (s_dd_reason),
      .s_rbdone_valid      (s_rbdone_valid),
      .s_rbdone_ready      (s_rbdone_ready),
      .s_rbdone_tag        (s_rbdone_tag),
      .s_rbdone_status     (s_rbdone_status),
      .s_rbdone_flips      (s_rbdone_flips),
      .s_mstart_valid      (s_mstart_valid),
      .s_mstart_ready      (s_mstart_ready),
      .s_mstart_tag        (s_mstart_tag),
      .s_mstart_die        (s_mstart_die),
      .grant_ev_valid      (grant_ev_valid),
      .grant_ev_ready      (grant_ev_ready),
      .grant_ev_tag        (grant_ev_tag),
      .s_res_valid         (s_res_valid),
      .s_res_ready         (s_res_ready),
      .s_res_rid           (s_res_rid),
      .s_res_sense         (s_res_sense),
      .s_res_good          (s_res_good),
      .s_res_slot          (s_res_slot),
      .s_res_weight        (s_res_weight),
      .s_res_zeros         (s_res_zeros),
      .s_res_crc_ok        (s_res_crc_ok),
      .s_new_valid         (s_new_valid),
      .s_new_ready         (s_new_ready),
      .s_new_tag           (s_new_tag),
      .s_new_die           (s_new_die),
      .s_new_class         (s_new_class),
      .s_new_mode          (s_new_mode),
      .s_new_fmt           (s_new_fmt),
      .fin_stall           (fin_stall),
      .lookup_active       (lookup_active),
      .lookup_active_tag   (lookup_active_tag),
      .e0_load             (e0_load),
      .e0_tag              (e0_tag),
      .e1_advance          (e1_advance),
      .view_outstanding    (view_outstanding),
      .view_gen            (view_gen),
      .view_fail           (view_fail),
      .view_stale          (view_stale),
      .view_issue_ok       (view_issue_ok),
      .view_issue_gen      (view_issue_gen),
      .grant_slot          (grant_slot),
      .grant_set           (grant_set),
      .e1_valid_reg        (e1_valid),
      .e1_active           (e1_active),
      .e1_tag_reg          (e1_tag),
      .e1_res_slot_reg     (e1_res_slot),
      .e1_res_weight_reg   (e1_res_weight),
      .nx_job              (nx_job),
      .fin_push            (fin_push),
      .fin_status          (fin_status),
      .fin_step            (fin_step),
      .fin_flips           (fin_flips),
      .mdone_push          (mdone_push),
      .end_status          (end_status),
      .end_flips           (end_flips),
      .read_push           (read_push),
      .dec_push            (dec_push),
      .rel_push            (rel_push),
      .rel_bypass          (rel_bypass),
      .discard             (discard),
      .sticky_write        (sticky_write),
      .no_read_id          (no_read_id),
      .wait_push           (wait_push),
      .rbreq_push          (rbreq_push),
      .grant_alloc         (grant_alloc),
      .grant_done          (grant_done),
      .rid_cmd_valid       (rid_cmd_valid),
      .rid_cmd_op          (rid_cmd_op),
      .result_done         (result_done),
      .slot_release        (slot_release),
      .slot_release_slot   (slot_release_slot),
      .e2_tag              (e2_tag),
      .e2_job              (e2_job)
  );

  // E2 ACTIONS, READ REQUESTS AND OUTPUT QUEUES
  wire                  e2_wait;
  wire                  start_valid;
  wire [`PLS_TAG_W-1:0] start_tag;
  wire [`PLS_GEN_W-1:0] start_gen;

  pls_seq_queues u_queues (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_soft_delta    (cfg_soft_delta),
      .cfg_soft_delta_qlc(cfg_soft_delta_qlc),
      .cfg_stripe_mask   (cfg_stripe_mask),
      .e1_active         (e1_active),
      .e1_tag            (e1_tag),
      .e1_res_weight     (e1_res_weight),
      .nx_job            (nx_job),
      .fin_push          (fin_push),
      .fin_status        (fin_status),
      .fin_step          (fin_step),
      .fin_flips         (fin_flips),
      .mdone_push        (mdone_push),
      .end_status        (end_status),
      .end_flips         (end_flips),
      .read_push         (read_push),
      .read_gen          (view_issue_gen),
      .dec_push          (dec_push),
      .rel_push          (rel_push),
      .rel_bypass        (rel_bypass),
      .discard           (discard),
      .sticky_write      (sticky_write),
      .no_read_id        (no_read_id),
      .wait_push         (wait_push),
      .rbreq_push        (rbreq_push),
      .e2_tag            (e2_tag),
      .e2_job            (e2_job),
      .fin_stall         (fin_stall),
      .sticky_wr_en      (sticky_wr_en),
      .sticky_wr_mode    (sticky_wr_mode),
      .sticky_wr_die     (sticky_wr_die),
      .sticky_wr_entry   (sticky_wr_entry),
      .err_no_read_id    (err_no_read_id),
      .hd_discard_valid  (hd_discard_valid),
      .hd_discard_core   (hd_discard_core),
      .hd_discard_half   (hd_discard_half),
      .e2_wait_reg       (e2_wait),
      .rt_rd_en          (rt_rd_en),
      .rt_rd_class       (rt_rd_class),
      .rt_rd_entry       (rt_rd_entry),
      .rt_rd_offsets     (rt_rd_offsets),
      .rt_rd_rclass      (rt_rd_rclass),
      .lookup_tag        (lookup_tag),
      .lookup_die        (lookup_die),
      .lookup_block      (lookup_block),
      .lookup_page       (lookup_page),
      .lookup_cw         (lookup_cw),
      .lookup_mode       (lookup_mode),
      .lookup_fmt        (lookup_fmt),
      .m_rd_valid        (m_rd_valid),
      .m_rd_ready        (m_rd_ready),
      .m_rd_id           (m_rd_id),
      .m_rd_die          (m_rd_die),
      .m_rd_block        (m_rd_block),
      .m_rd_page         (m_rd_page),
      .m_rd_cw           (m_rd_cw),
      .m_rd_soft         (m_rd_soft),
      .m_rd_soft_delta   (m_rd_soft_delta),
      .m_rd_offsets      (m_rd_offsets),
      .m_rd_mode         (m_rd_mode),
      .m_rd_fmt          (m_rd_fmt),
      .start_valid       (start_valid),
      .start_tag         (start_tag),
      .start_gen         (start_gen),
      .m_fin_valid       (m_fin_valid),
      .m_fin_ready       (m_fin_ready),
      .m_fin_tag         (m_fin_tag),
      .m_fin_status      (m_fin_status),
      .m_fin_step        (m_fin_step),
      .m_fin_reads       (m_fin_reads),
      .m_fin_flips       (m_fin_flips),
      .m_dec_valid       (m_dec_valid),
      .m_dec_ready       (m_dec_ready),
      .m_dec_tag         (m_dec_tag),
      .m_dec_slot        (m_dec_slot),
      .m_dec_soft        (m_dec_soft),
      .m_dec_set         (m_dec_set),
      .m_dec_rclass      (m_dec_rclass),
      .m_dec_member      (m_dec_member),
      .m_dec_weight      (m_dec_weight),
      .m_dec_fmt         (m_dec_fmt),
      .m_rel_valid       (m_rel_valid),
      .m_rel_ready       (m_rel_ready),
      .m_rel_tag         (m_rel_tag),
      .m_rel_slot        (m_rel_slot),
      .m_rel_core        (m_rel_core),
      .m_rel_half        (m_rel_half),
      .m_rel_member      (m_rel_member),
      .m_rel_fmt         (m_rel_fmt),
      .m_byp_valid       (m_byp_valid),
      .m_byp_ready       (m_byp_ready),
      .m_byp_tag         (m_byp_tag),
      .m_byp_slot        (m_byp_slot),
      .m_byp_member      (m_byp_member),
      .m_byp_fmt         (m_byp_fmt),
      .m_rbreq_valid     (m_rbreq_valid),
      .m_rbreq_ready     (m_rbreq_ready),
      .m_rbreq_tag       (m_rbreq_tag),
      .m_rbreq_die       (m_rbreq_die),
      .m_rbreq_mask      (m_rbreq_mask),
      .m_rbreq_fmt       (m_rbreq_fmt),
      .m_mdone_valid     (m_mdone_valid),
      .m_mdone_ready     (m_mdone_ready),
      .m_mdone_tag       (m_mdone_tag),
      .m_mdone_status    (m_mdone_status),
      .m_mdone_flips     (m_mdone_flips)
  );

  // READ IDS, SLOTS AND SETS
  wire [`PLS_SLOTS-1:0] slot_free;
  wire [`PLS_SOFT_SETS-1:0] set_free;
  wire [`PLS_SLOTS-1:0] slot_claim;
  wire slot_alloc_valid;
  wire [`PLS_SLOT_W-1:0] slot_alloc_slot;
  wire [`PLS_TAGS-1:0] outstanding;
  wire [`PLS_TAGS*`PLS_GEN_W-1:0] gens;
  wire fail_valid;
  wire [`PLS_TAG_W-1:0] fail_tag;
  wire rid_issue = e1_active && rid_cmd_valid && rid_cmd_op == `PLS_CMD_ISSUE;
  /* verilator lint_off UNUSEDSIGNAL */
  wire grant_ready;  // watched by the bound checker
  wire [`PLS_TAG_W:0] wait_job_level;  // watched by the bound checker
  wire [1:0] wait_member_level;  // watched by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  // A slot claimed by the wait queue head is hidden from the lookup, so the grant takes it.
  pls_seq_rid u_rid (
      .clk              (clk),
      .rst_n            (rst_n),
      .hdr_valid        (hdr_valid),
      .hdr_rid          (hdr_rid),
      .hdr_sense        (hdr_sense),
      .hdr_resp_valid   (hdr_resp_valid),
      .hdr_resp_action  (hdr_resp_action),
      .hdr_resp_slot    (hdr_resp_slot),
      .hdr_resp_soft    (hdr_resp_soft),
      .hdr_resp_set     (hdr_resp_set),
      .hdr_resp_fmt     (hdr_resp_fmt),
      .lookup_active    (lookup_active),
      .lookup_active_tag(lookup_active_tag),
      .slot_free        (slot_free & ~slot_claim),
      .slot_alloc_valid (slot_alloc_valid),
      .slot_alloc_slot  (slot_alloc_slot),
      .retire_valid     (retire_valid),
      .retire_tag       (retire_tag),
      .cmd_load         (e0_load),
      .cmd_load_tag     (e0_tag),
      .cmd_next_valid   (e1_advance ? e0_load : e1_valid),
      .cmd_valid        (e1_active && rid_cmd_valid),
      .cmd_op           (rid_cmd_op),
      .cmd_soft         (nx_job[`PLS_ROW_SOFT]),
      .cmd_member       (nx_job[`PLS_ROW_MEMBER]),
      .cmd_set          (nx_job[`PLS_ROW_SET]),
      .cmd_slot         (nx_job[`PLS_ROW_SLOT+:`PLS_SLOT_W]),
      .cmd_fmt          (nx_job[`PLS_ROW_FMT]),
      .cmd_result       (e1_active && result_done),
      .view_outstanding (view_outstanding),
      .view_gen         (view_gen),
      .view_fail        (view_fail),
      .view_stale       (view_stale),
      .view_issue_ok    (view_issue_ok),
      .view_issue_gen   (view_issue_gen),
      .outstanding      (outstanding),
      .gens             (gens),
      .fail_valid       (fail_valid),
      .fail_tag         (fail_tag)
  );

  pls_seq_slots u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .free         (slot_free),
      .set_free     (set_free),
      .alloc_valid  (slot_alloc_valid),
      .alloc_slot   (slot_alloc_slot),
      .accept_valid (hdr_resp_valid && hdr_resp_action == `PLS_HDR_ACCEPT),
      .accept_slot  (hdr_resp_slot),
      .grant_valid  (e1_active && grant_alloc),
      .grant_slot   (grant_slot),
      .grant_set    (grant_set),
      .result_valid (e1_active && result_done),
      .result_slot  (e1_res_slot),
      .release_valid(e1_active && slot_release),
      .release_slot (slot_release_slot)
  );

  // SOFT WAIT QUEUES
  pls_seq_wait u_wait (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (SOFT_BUILT && e2_wait),
      .push_tag    (e2_tag),
      .push_member (e2_job[`PLS_ROW_MEMBER]),
      .slot_free   (slot_free),
      .set_free    (set_free),
      .claim       (slot_claim),
      .grant_slot  (grant_slot),
      .grant_set   (grant_set),
      .grant_ready (grant_ready),
      .ev_valid    (grant_ev_valid),
      .ev_ready    (grant_ev_ready),
      .ev_tag      (grant_ev_tag),
      .done        (e1_active && grant_done),
      .job_level   (wait_job_level),
      .member_level(wait_member_level)
  );

  // READ TIMER
  pls_seq_timer u_timer (
      .clk             (clk),
      .rst_n           (rst_n),
      .sense_count_en  (sense_count_en),
      .cfg_read_timeout(cfg_read_timeout),
      .start_valid     (start_valid),
      .start_tag       (start_tag),
      .start_gen       (start_gen),
      .outstanding     (outstanding),
      .gens            (gens),
      .issue_valid     (rid_issue),
      .issue_tag       (e1_tag),
      .fail_valid      (fail_valid),
      .fail_tag        (fail_tag),
      .ev_valid        (timer_ev_valid),
      .ev_ready        (timer_ev_ready),
      .ev_tag          (timer_ev_tag),
      .ev_gen          (timer_ev_gen)
  );

endmodule
