// Front of the recovery sequencer's event pipeline: E0 arbitration, E1 registers and decision.

`include "pls_defs.vh"
`include "pls_seq_row.vh"

module pls_seq_front (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION AND TABLES
    input wire                              cfg_soft_en,
    input wire                              cfg_rebuild_en,
    input wire [          `PLS_ENTRY_W-1:0] cfg_retry_limit,
    input wire [         `PLS_WEIGHT_W-1:0] cfg_syn_ceiling,
    input wire [          `PLS_COUNT_W-1:0] cfg_erased_threshold,
    input wire [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_table,
    input wire [`PLS_DIES*`PLS_ENTRY_W-1:0] sticky_qlc_table,

    // EVENT SOURCES
    input  wire                     timer_ev_valid,
    output wire                     timer_ev_ready,
    input  wire [   `PLS_TAG_W-1:0] timer_ev_tag,
    input  wire [   `PLS_GEN_W-1:0] timer_ev_gen,
    input  wire                     s_rdone_valid,
    output wire                     s_rdone_ready,
    input  wire [   `PLS_TAG_W-1:0] s_rdone_tag,
    input  wire                     s_rdone_pass,
    input  wire [ `PLS_FLIPS_W-1:0] s_rdone_flips,
    input  wire                     s_dd_valid,
    output wire                     s_dd_ready,
    input  wire [   `PLS_TAG_W-1:0] s_dd_tag,
    input  wire [  `PLS_CORE_W-1:0] s_dd_core,
    input  wire                     s_dd_half,
    input  wire [`PLS_REASON_W-1:0] s_dd_reason,
    input  wire                     s_rbdone_valid,
    output wire                     s_rbdone_ready,
    input  wire [   `PLS_TAG_W-1:0] s_rbdone_tag,
    input  wire [`PLS_STATUS_W-1:0] s_rbdone_status,
    input  wire [ `PLS_FLIPS_W-1:0] s_rbdone_flips,
    input  wire                     s_mstart_valid,
    output wire                     s_mstart_ready,
    input  wire [   `PLS_TAG_W-1:0] s_mstart_tag,
    input  wire [   `PLS_DIE_W-1:0] s_mstart_die,
    input  wire                     grant_ev_valid,
    output wire                     grant_ev_ready,
    input  wire [   `PLS_TAG_W-1:0] grant_ev_tag,
    input  wire                     s_res_valid,
    output wire                     s_res_ready,
    input  wire [   `PLS_RID_W-1:0] s_res_rid,
    input  wire [ `PLS_SENSE_W-1:0] s_res_sense,
    input  wire                     s_res_good,
    input  wire [  `PLS_SLOT_W-1:0] s_res_slot,
    input  wire [`PLS_WEIGHT_W-1:0] s_res_weight,
    input  wire [ `PLS_COUNT_W-1:0] s_res_zeros,
    input  wire                     s_res_crc_ok,
    input  wire                     s_new_valid,
    output wire                     s_new_ready,
    input  wire [   `PLS_TAG_W-1:0] s_new_tag,
    input  wire [   `PLS_DIE_W-1:0] s_new_die,
    input  wire [ `PLS_CLASS_W-1:0] s_new_class,
    input  wire                     s_new_mode,
    input  wire                     s_new_fmt,

    // STALLS
    input wire                  fin_stall,
    input wire                  lookup_active,
    input wire [`PLS_TAG_W-1:0] lookup_active_tag,

    // E0
    output wire                  e0_load,
    output reg  [`PLS_TAG_W-1:0] e0_tag,
    output wire                  e1_advance,

    // READ-ID VIEW AND GRANT
    input wire                   view_outstanding,
    input wire [ `PLS_GEN_W-1:0] view_gen,
    input wire                   view_fail,
    input wire                   view_stale,
    input wire                   view_issue_ok,
    input wire [ `PLS_GEN_W-1:0] view_issue_gen,
    input wire [`PLS_SLOT_W-1:0] grant_slot,
    input wire                   grant_set,

    // E1
    output reg                      e1_valid_reg,
    output wire                     e1_active,
    output reg  [   `PLS_TAG_W-1:0] e1_tag_reg,
    output reg  [  `PLS_SLOT_W-1:0] e1_res_slot_reg,
    output reg  [`PLS_WEIGHT_W-1:0] e1_res_weight_reg,

    // NEXT ROW AND ACTIONS
    output wire [   `PLS_ROW_W-1:0] nx_job,
    output wire                     fin_push,
    output wire [`PLS_STATUS_W-1:0] fin_status,
    output wire [  `PLS_STEP_W-1:0] fin_step,
    output wire [ `PLS_FLIPS_W-1:0] fin_flips,
    output wire                     mdone_push,
    output wire [`PLS_STATUS_W-1:0] end_status,
    output wire [ `PLS_FLIPS_W-1:0] end_flips,
    output wire                     read_push,
    output wire                     dec_push,
    output wire                     rel_push,
    output wire                     rel_bypass,
    output wire                     discard,
    output wire                     sticky_write,
    output wire                     no_read_id,
    output wire                     wait_push,
    output wire                     rbreq_push,
    output wire                     grant_alloc,
    output wire                     grant_done,
    output wire                     rid_cmd_valid,
    output wire [              1:0] rid_cmd_op,
    output wire                     result_done,
    output wire                     slot_release,
    output wire [  `PLS_SLOT_W-1:0] slot_release_slot,

    // ROW IN E2
    output wire [`PLS_TAG_W-1:0] e2_tag,
    output wire [`PLS_ROW_W-1:0] e2_job
);

  // E0 ARBITRATION
  // Ingest results go first, so a burst of other events cannot hold an error-free codeword
  // past its latency, and they come at most once per packet. Timer events follow, so a
  // timeout ends its job in bounded time.
  wire e0_open;
  wire take_result;
  wire take_timer;
  wire take_release;
  wire take_decode;
  wire take_rbdone;
  wire take_mstart;
  wire take_grant;
  wire take_new;
  reg [2:0] e0_kind;
  wire hold;

  assign e1_advance = !e1_valid_reg || !hold;
  assign e0_open = rst_n && e1_advance && !fin_stall;
  assign take_result = s_res_ready && s_res_valid;
  assign take_timer = timer_ev_ready && timer_ev_valid;
  assign take_release = s_rdone_ready && s_rdone_valid;
  assign take_decode = s_dd_ready && s_dd_valid;
  assign take_rbdone = s_rbdone_ready && s_rbdone_valid;
  assign take_mstart = s_mstart_ready && s_mstart_valid;
  assign take_grant = grant_ev_ready && grant_ev_valid;
  assign take_new = s_new_ready && s_new_valid;
  assign e0_load = take_result || take_timer || take_release || take_decode || take_rbdone
      || take_mstart || take_grant || take_new;
  assign s_res_ready = e0_open;
  assign timer_ev_ready = s_res_ready && !s_res_valid;
  assign s_rdone_ready = timer_ev_ready && !timer_ev_valid;
  assign s_dd_ready = s_rdone_ready && !s_rdone_valid;
  assign s_rbdone_ready = s_dd_ready && !s_dd_valid;
  assign s_mstart_ready = s_rbdone_ready && !s_rbdone_valid;
  assign grant_ev_ready = s_mstart_ready && !s_mstart_valid;
  assign s_new_ready = grant_ev_ready && !grant_ev_valid;

  always @* begin
    e0_kind = `PLS_EV_NEW;
    e0_tag  = s_new_tag;
    if (s_res_valid) begin
      e0_kind = `PLS_EV_RESULT;
      e0_tag  = s_res_rid[`PLS_TAG_W-1:0];
    end else if (timer_ev_valid) begin
      e0_kind = `PLS_EV_TIMER;
      e0_tag  = timer_ev_tag;
    end else if (s_rdone_valid) begin
      e0_kind = `PLS_EV_RELEASE;
      e0_tag  = s_rdone_tag;
    end else if (s_dd_valid) begin
      e0_kind = `PLS_EV_DECODE;
      e0_tag  = s_dd_tag;
    end else if (s_rbdone_valid) begin
      e0_kind = `PLS_EV_RBDONE;
      e0_tag  = s_rbdone_tag;
    end else if (s_mstart_valid) begin
      e0_kind = `PLS_EV_MSTART;
      e0_tag  = s_mstart_tag;
    end else if (grant_ev_valid) begin
      e0_kind = `PLS_EV_GRANT;
      e0_tag  = grant_ev_tag;
    end
  end

  // E1 EVENT REGISTERS
  reg [2:0] e1_kind_reg;
  reg [`PLS_GEN_W-1:0] e1_gen_reg;
  reg [`PLS_SENSE_W-1:0] e1_res_sense_reg;
  reg e1_res_good_reg;
  reg e1_res_erased_reg;
  reg e1_res_zero_reg;
  reg e1_res_crc_ok_reg;
  reg e1_res_above_reg;
  reg e1_res_erased_2k_reg;
  reg e1_res_above_2k_reg;
  reg [`PLS_CORE_W-1:0] e1_dd_core_reg;
  reg e1_dd_half_reg;
  reg e1_dd_converged_reg;
  reg e1_rdone_pass_reg;
  reg [`PLS_FLIPS_W-1:0] e1_rdone_flips_reg;
  reg [`PLS_STATUS_W-1:0] e1_rb_status_reg;
  reg [`PLS_FLIPS_W-1:0] e1_rb_flips_reg;
  reg [`PLS_DIE_W-1:0] e1_new_die_reg;
  reg [`PLS_CLASS_W-1:0] e1_new_class_reg;
  reg e1_new_mode_reg;
  reg e1_new_fmt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
    end else if (e1_advance) begin
      e1_valid_reg <= e0_load;
    end
  end

  // Thresholds are compared as the result is taken, against the setting and against half of it
  // for a 2 KiB codeword, and the job's format picks one in E1. A member start uses the new-job
  // die.
  wire [`PLS_WEIGHT_W-1:0] syn_ceiling_2k = cfg_syn_ceiling >> 1;
  wire [ `PLS_COUNT_W-1:0] erased_threshold_2k = cfg_erased_threshold >> 1;

  always @(posedge clk) begin
    if (e0_load) begin
      e1_kind_reg          <= e0_kind;
      e1_tag_reg           <= e0_tag;
      e1_gen_reg           <= take_timer ? timer_ev_gen : s_res_rid[`PLS_RID_W-1:`PLS_TAG_W];
      e1_res_sense_reg     <= s_res_sense;
      e1_res_good_reg      <= s_res_good;
      e1_res_slot_reg      <= s_res_slot;
      e1_res_erased_reg    <= s_res_zeros <= cfg_erased_threshold;
      e1_res_zero_reg      <= s_res_weight == {`PLS_WEIGHT_W{1'b0}};
      e1_res_crc_ok_reg    <= s_res_crc_ok;
      e1_res_above_reg     <= s_res_weight > cfg_syn_ceiling;
      e1_res_erased_2k_reg <= s_res_zeros <= erased_threshold_2k;
      e1_res_above_2k_reg  <= s_res_weight > syn_ceiling_2k;
      e1_res_weight_reg    <= s_res_weight;
      e1_dd_core_reg       <= s_dd_core;
      e1_dd_half_reg       <= s_dd_half;
      e1_dd_converged_reg  <= s_dd_reason == `PLS_STOP_CONVERGED;
      e1_rdone_pass_reg    <= s_rdone_pass;
      e1_rdone_flips_reg   <= s_rdone_flips;
      e1_rb_status_reg     <= s_rbdone_status;
      e1_rb_flips_reg      <= s_rbdone_flips;
      e1_new_die_reg       <= take_mstart ? s_mstart_die : s_new_die;
      e1_new_class_reg     <= s_new_class;
      e1_new_mode_reg      <= s_new_mode;
      e1_new_fmt_reg       <= s_new_fmt;
    end
  end

  // An event on the tag being looked up waits one cycle, so the lookup is applied first.
  assign hold = e1_valid_reg && lookup_active && lookup_active_tag == e1_tag_reg;
  assign e1_active = e1_valid_reg && !hold;

  // JOB STATE TABLE
  wire [`PLS_ROW_W-1:0] job_cur;
  wire                  nx_we;

  pls_seq_state u_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .e0_load   (e0_load),
      .e0_tag    (e0_tag),
      .e1_valid  (e1_valid_reg),
      .e1_active (e1_active),
      .hold      (hold),
      .e1_tag    (e1_tag_reg),
      .job_cur   (job_cur),
      .nx_we     (nx_we),
      .nx_job    (nx_job),
      .e2_tag_reg(e2_tag),
      .e2_job_reg(e2_job)
  );

  // E1 DECISION
  wire [`PLS_ENTRY_W-1:0] new_sticky_tlc = sticky_table[e1_new_die_reg*`PLS_ENTRY_W+:`PLS_ENTRY_W];
  wire [`PLS_ENTRY_W-1:0] new_sticky_qlc =
      sticky_qlc_table[e1_new_die_reg*`PLS_ENTRY_W+:`PLS_ENTRY_W];

  pls_seq_decide u_decide (
      .cfg_soft_en      (cfg_soft_en),
      .cfg_rebuild_en   (cfg_rebuild_en),
      .cfg_retry_limit  (cfg_retry_limit),
      .kind             (e1_kind_reg),
      .gen              (e1_gen_reg),
      .res_sense        (e1_res_sense_reg),
      .res_good         (e1_res_good_reg),
      .res_slot         (e1_res_slot_reg),
      .res_erased       (e1_res_erased_reg),
      .res_zero         (e1_res_zero_reg),
      .res_crc_ok       (e1_res_crc_ok_reg),
      .res_above        (e1_res_above_reg),
      .res_erased_2k    (e1_res_erased_2k_reg),
      .res_above_2k     (e1_res_above_2k_reg),
      .res_weight       (e1_res_weight_reg),
      .dd_core          (e1_dd_core_reg),
      .dd_half          (e1_dd_half_reg),
      .dd_converged     (e1_dd_converged_reg),
      .rdone_pass       (e1_rdone_pass_reg),
      .rdone_flips      (e1_rdone_flips_reg),
      .rb_status        (e1_rb_status_reg),
      .rb_flips         (e1_rb_flips_reg),
      .new_die          (e1_new_die_reg),
      .new_class        (e1_new_class_reg),
      .new_mode         (e1_new_mode_reg),
      .new_fmt          (e1_new_fmt_reg),
      .new_sticky_tlc   (new_sticky_tlc),
      .new_sticky_qlc   (new_sticky_qlc),
      .grant_slot       (grant_slot),
      .grant_set        (grant_set),
      .job_cur          (job_cur),
      .view_outstanding (view_outstanding),
      .view_gen         (view_gen),
      .view_fail        (view_fail),
      .view_stale       (view_stale),
      .view_issue_ok    (view_issue_ok),
      .view_issue_gen   (view_issue_gen),
      .nx_job           (nx_job),
      .nx_we            (nx_we),
      .fin_push         (fin_push),
      .fin_status       (fin_status),
      .fin_step         (fin_step),
      .fin_flips        (fin_flips),
      .mdone_push       (mdone_push),
      .end_status       (end_status),
      .end_flips        (end_flips),
      .read_push        (read_push),
      .dec_push         (dec_push),
      .rel_push         (rel_push),
      .rel_bypass       (rel_bypass),
      .discard          (discard),
      .sticky_write     (sticky_write),
      .no_read_id       (no_read_id),
      .wait_push        (wait_push),
      .rbreq_push       (rbreq_push),
      .grant_alloc      (grant_alloc),
      .grant_done       (grant_done),
      .rid_cmd_valid    (rid_cmd_valid),
      .rid_cmd_op       (rid_cmd_op),
      .result_done      (result_done),
      .slot_release     (slot_release),
      .slot_release_slot(slot_release_slot)
  );

endmodule
