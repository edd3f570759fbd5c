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
    output wire [  `PLS_TAG_W-1:0] lookup_tag,
    input  wire [  `PLS_DIE_W-1:0] lookup_die,
    input  wire [`PLS_BLOCK_W-1:0] lookup_block,
    input  wire [ `PLS_PAGE_W-1:0] lookup_page,
    input  wire [   `PLS_CW_W-1:0] lookup_cw,
    input  wire [`PLS_CLASS_W-1:0] lookup_class,
    input  wire                    lookup_mode,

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
    output wire                    m_rel_bypass,
    output wire [ `PLS_SLOT_W-1:0] m_rel_slot,
    output wire [ `PLS_CORE_W-1:0] m_rel_core,
    output wire                    m_rel_half,
    input  wire                    s_rdone_valid,
    output wire                    s_rdone_ready,
    input  wire [  `PLS_TAG_W-1:0] s_rdone_tag,
    input  wire                    s_rdone_pass,
    input  wire [`PLS_FLIPS_W-1:0] s_rdone_flips,
    output wire                    m_rel_member,

    // REBUILD
    output wire                     m_rbreq_valid,
    input  wire                     m_rbreq_ready,
    output wire [   `PLS_TAG_W-1:0] m_rbreq_tag,
    output wire [   `PLS_DIE_W-1:0] m_rbreq_die,
    output wire [    `PLS_DIES-1:0] m_rbreq_mask,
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

  // QUEUES
  localparam integer FIN_DEPTH = 4;
  localparam integer FIN_ADDR_W = 2;
  localparam integer FIN_W = `PLS_TAG_W + `PLS_STATUS_W + `PLS_STEP_W + `PLS_READS_W + `PLS_FLIPS_W;
  localparam integer MDONE_DEPTH = 4;
  localparam integer MDONE_ADDR_W = 2;
  localparam integer MDONE_W = `PLS_TAG_W + `PLS_STATUS_W + `PLS_FLIPS_W;
  localparam integer RBREQ_DEPTH = `PLS_TAGS;  // one request per tag at most
  localparam integer RBREQ_ADDR_W = `PLS_TAG_W;
  localparam integer RBREQ_W = `PLS_TAG_W + `PLS_DIE_W + `PLS_DIES;
  localparam integer SLOT_QUEUE_DEPTH = `PLS_SLOTS;  // one request per slot at most
  localparam integer SLOT_QUEUE_ADDR_W = `PLS_SLOT_W;
  localparam integer DEC_W = `PLS_TAG_W + `PLS_SLOT_W + 1 + 1 + `PLS_CLASS_W + 1 + `PLS_WEIGHT_W;
  localparam integer REL_W = `PLS_TAG_W + 1 + `PLS_SLOT_W + `PLS_CORE_W + 1 + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = cfg_enable ^ (^lookup_class) ^ (^s_dd_layers);
  /* verilator lint_on UNUSEDSIGNAL */

  // E0 ARBITRATION
  // Timer events go first, so a timeout ends its job in bounded time.
  wire timer_ev_valid;
  wire [`PLS_TAG_W-1:0] timer_ev_tag;
  wire [`PLS_GEN_W-1:0] timer_ev_gen;
  wire timer_ev_ready;
  wire grant_ev_valid;
  wire [`PLS_TAG_W-1:0] grant_ev_tag;
  wire grant_ev_ready;
  wire [FIN_ADDR_W:0] fin_level;
  wire [MDONE_ADDR_W:0] mdone_level;
  wire fin_stall;
  wire hold;
  wire e1_advance;
  wire e0_open;
  wire take_timer;
  wire take_release;
  wire take_decode;
  wire take_rbdone;
  wire take_mstart;
  wire take_grant;
  wire take_result;
  wire take_new;
  wire e0_load;
  reg [2:0] e0_kind;
  reg [`PLS_TAG_W-1:0] e0_tag;

  reg e1_valid_reg;
  reg [2:0] e1_kind_reg;
  reg [`PLS_TAG_W-1:0] e1_tag_reg;
  reg [`PLS_GEN_W-1:0] e1_gen_reg;
  reg [`PLS_SENSE_W-1:0] e1_res_sense_reg;
  reg e1_res_good_reg;
  reg [`PLS_SLOT_W-1:0] e1_res_slot_reg;
  reg e1_res_erased_reg;
  reg e1_res_zero_reg;
  reg e1_res_crc_ok_reg;
  reg e1_res_above_reg;
  reg [`PLS_WEIGHT_W-1:0] e1_res_weight_reg;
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

  // The fin and mdone queues must take what E1 and E2 may still push.
  assign fin_stall = fin_level > FIN_DEPTH[FIN_ADDR_W:0] - 3'd3
      || mdone_level > MDONE_DEPTH[MDONE_ADDR_W:0] - 3'd3;
  assign e1_advance = !e1_valid_reg || !hold;
  assign e0_open = rst_n && e1_advance && !fin_stall;
  assign take_timer = e0_open && timer_ev_valid;
  assign take_release = e0_open && !timer_ev_valid && s_rdone_valid;
  assign take_decode = e0_open && !timer_ev_valid && !s_rdone_valid && s_dd_valid;
  assign take_rbdone = s_rbdone_ready && s_rbdone_valid;
  assign take_mstart = s_mstart_ready && s_mstart_valid;
  assign take_grant = grant_ev_ready && grant_ev_valid;
  assign take_result = s_res_ready && s_res_valid;
  assign take_new = s_new_ready && s_new_valid;
  assign e0_load = take_timer || take_release || take_decode || take_rbdone || take_mstart
      || take_grant || take_result || take_new;
  assign timer_ev_ready = take_timer;
  assign s_rdone_ready = rst_n && e0_open && !timer_ev_valid;
  assign s_dd_ready = rst_n && e0_open && !timer_ev_valid && !s_rdone_valid;
  assign s_rbdone_ready = s_dd_ready && !s_dd_valid;
  assign s_mstart_ready = s_rbdone_ready && !s_rbdone_valid;
  assign grant_ev_ready = s_mstart_ready && !s_mstart_valid;
  assign s_res_ready = grant_ev_ready && !grant_ev_valid;
  assign s_new_ready = s_res_ready && !s_res_valid;

  always @* begin
    e0_kind = `PLS_EV_NEW;
    e0_tag  = s_new_tag;
    if (timer_ev_valid) begin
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
    end else if (s_res_valid) begin
      e0_kind = `PLS_EV_RESULT;
      e0_tag  = s_res_rid[`PLS_TAG_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
    end else if (e1_advance) begin
      e1_valid_reg <= e0_load;
    end
  end

  // Thresholds are compared as the result is taken. A member start uses the new-job die.
  always @(posedge clk) begin
    if (e0_load) begin
      e1_kind_reg         <= e0_kind;
      e1_tag_reg          <= e0_tag;
      e1_gen_reg          <= take_timer ? timer_ev_gen : s_res_rid[`PLS_RID_W-1:`PLS_TAG_W];
      e1_res_sense_reg    <= s_res_sense;
      e1_res_good_reg     <= s_res_good;
      e1_res_slot_reg     <= s_res_slot;
      e1_res_erased_reg   <= s_res_zeros <= cfg_erased_threshold;
      e1_res_zero_reg     <= s_res_weight == {`PLS_WEIGHT_W{1'b0}};
      e1_res_crc_ok_reg   <= s_res_crc_ok;
      e1_res_above_reg    <= s_res_weight > cfg_syn_ceiling;
      e1_res_weight_reg   <= s_res_weight;
      e1_dd_core_reg      <= s_dd_core;
      e1_dd_half_reg      <= s_dd_half;
      e1_dd_converged_reg <= s_dd_reason == `PLS_STOP_CONVERGED;
      e1_rdone_pass_reg   <= s_rdone_pass;
      e1_rdone_flips_reg  <= s_rdone_flips;
      e1_rb_status_reg    <= s_rbdone_status;
      e1_rb_flips_reg     <= s_rbdone_flips;
      e1_new_die_reg      <= take_mstart ? s_mstart_die : s_new_die;
      e1_new_class_reg    <= s_new_class;
      e1_new_mode_reg     <= s_new_mode;
    end
  end

  // JOB STATE TABLE
  // The state is written back from E2. E1 takes the newest copy from E2, from the value it
  // captured while held, from the write of the cycle before, or from the table, in that order.
  reg                   e2_we_reg;
  reg  [`PLS_TAG_W-1:0] e2_tag_reg;
  reg  [`PLS_ROW_W-1:0] e2_job_reg;
  reg                   w_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`PLS_TAG_W-1:0] w_tag_reg;  // watched by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [`PLS_ROW_W-1:0] w_job_reg;
  reg                   cap_valid_reg;
  reg  [`PLS_ROW_W-1:0] cap_job_reg;
  wire [`PLS_ROW_W-1:0] job_rd_data;
  wire                  job_rd_en;
  reg  [`PLS_ROW_W-1:0] job_cur;

  // A read of the entry being written is left out and served by the write-back copy.
  assign job_rd_en = e0_load && !(e2_we_reg && e2_tag_reg == e0_tag);

  pls_ram_1r1w #(
      .WIDTH (`PLS_ROW_W),
      .DEPTH (`PLS_TAGS),
      .ADDR_W(`PLS_TAG_W)
  ) u_job_table (
      .clk    (clk),
      .wr_en  (e2_we_reg),
      .wr_addr(e2_tag_reg),
      .wr_data(e2_job_reg),
      .rd_en  (job_rd_en),
      .rd_addr(e0_tag),
      .rd_data(job_rd_data)
  );

  // The tag compares of the copy select are made a cycle ahead, against E1's next tag.
  wire [`PLS_TAG_W-1:0] e1_next_tag = e0_load ? e0_tag : e1_tag_reg;
  reg                   e2_same_tag_reg;
  reg                   w_same_tag_reg;

  always @(posedge clk) begin
    e2_same_tag_reg <= e1_tag_reg == e1_next_tag;
    w_same_tag_reg  <= e2_tag_reg == e1_next_tag;
  end

  always @* begin
    if (e2_we_reg && e2_same_tag_reg) begin
      job_cur = e2_job_reg;
    end else if (cap_valid_reg) begin
      job_cur = cap_job_reg;
    end else if (w_valid_reg && w_same_tag_reg) begin
      job_cur = w_job_reg;
    end else begin
      job_cur = job_rd_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg   <= 1'b0;
      cap_valid_reg <= 1'b0;
    end else begin
      w_valid_reg   <= e2_we_reg;
      cap_valid_reg <= e1_valid_reg && hold;
    end
  end

  always @(posedge clk) begin
    w_tag_reg   <= e2_tag_reg;
    w_job_reg   <= e2_job_reg;
    cap_job_reg <= job_cur;
  end

  // E1 DECISION
  wire view_outstanding;
  wire [`PLS_GEN_W-1:0] view_gen;
  wire view_fail;
  wire view_stale;
  wire view_issue_ok;
  wire [`PLS_GEN_W-1:0] view_issue_gen;
  wire [`PLS_ENTRY_W-1:0] new_sticky_tlc = sticky_table[e1_new_die_reg*`PLS_ENTRY_W+:`PLS_ENTRY_W];
  wire [`PLS_ENTRY_W-1:0] new_sticky_qlc =
      sticky_qlc_table[e1_new_die_reg*`PLS_ENTRY_W+:`PLS_ENTRY_W];
  wire e1_active = e1_valid_reg && !hold;
  wire [`PLS_SLOT_W-1:0] grant_slot;
  wire grant_set;
  reg [`PLS_CLASS_W*`PLS_TAGS-1:0] rclass_reg;

  wire [`PLS_ROW_W-1:0] nx_job;
  wire nx_we;
  wire fin_push;
  wire [`PLS_STATUS_W-1:0] fin_status;
  wire [`PLS_STEP_W-1:0] fin_step;
  wire [`PLS_FLIPS_W-1:0] fin_flips;
  wire mdone_push;
  wire [`PLS_STATUS_W-1:0] end_status;
  wire [`PLS_FLIPS_W-1:0] end_flips;
  wire read_push;
  wire dec_push;
  wire rel_push;
  wire rel_bypass;
  wire discard;
  wire sticky_write;
  wire no_read_id;
  wire wait_push;
  wire rbreq_push;
  wire grant_alloc;
  wire grant_done;
  wire rid_cmd_valid;
  wire [1:0] rid_cmd_op;
  wire result_done;
  wire slot_release;
  wire [`PLS_SLOT_W-1:0] slot_release_slot;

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

  // E2 OUTPUT REGISTERS
  reg                     e2_fin_reg;
  reg [`PLS_STATUS_W-1:0] e2_fin_status_reg;
  reg [  `PLS_STEP_W-1:0] e2_fin_step_reg;
  reg [ `PLS_READS_W-1:0] e2_fin_reads_reg;
  reg [ `PLS_FLIPS_W-1:0] e2_fin_flips_reg;
  reg                     e2_mdone_reg;
  reg [`PLS_STATUS_W-1:0] e2_mdone_status_reg;
  reg [ `PLS_FLIPS_W-1:0] e2_mdone_flips_reg;
  reg                     e2_read_reg;
  reg [   `PLS_GEN_W-1:0] e2_read_gen_reg;
  reg [ `PLS_ENTRY_W-1:0] e2_read_entry_reg;
  reg [ `PLS_CLASS_W-1:0] e2_read_class_reg;
  reg                     e2_dec_reg;
  reg [ `PLS_CLASS_W-1:0] e2_dec_rclass_reg;
  reg [`PLS_WEIGHT_W-1:0] e2_dec_weight_reg;
  reg                     e2_rel_reg;
  reg                     e2_rel_bypass_reg;
  reg                     e2_discard_reg;
  reg                     e2_sticky_reg;
  reg                     e2_no_read_id_reg;
  reg                     e2_wait_reg;
  reg                     e2_rbreq_reg;
  reg [    `PLS_DIES-1:0] e2_rbreq_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e2_we_reg         <= 1'b0;
      e2_fin_reg        <= 1'b0;
      e2_mdone_reg      <= 1'b0;
      e2_read_reg       <= 1'b0;
      e2_dec_reg        <= 1'b0;
      e2_rel_reg        <= 1'b0;
      e2_discard_reg    <= 1'b0;
      e2_sticky_reg     <= 1'b0;
      e2_no_read_id_reg <= 1'b0;
      e2_wait_reg       <= 1'b0;
      e2_rbreq_reg      <= 1'b0;
    end else begin
      e2_we_reg         <= e1_active && nx_we;
      e2_fin_reg        <= e1_active && fin_push;
      e2_mdone_reg      <= e1_active && mdone_push;
      e2_read_reg       <= e1_active && read_push;
      e2_dec_reg        <= e1_active && dec_push;
      e2_rel_reg        <= e1_active && rel_push;
      e2_discard_reg    <= e1_active && discard;
      e2_sticky_reg     <= e1_active && sticky_write;
      e2_no_read_id_reg <= e1_active && no_read_id;
      e2_wait_reg       <= e1_active && wait_push;
      e2_rbreq_reg      <= e1_active && rbreq_push;
    end
  end

  // STRIPE_MASK is sampled as the ladder reaches the rebuild step.
  always @(posedge clk) begin
    e2_tag_reg          <= e1_tag_reg;
    e2_job_reg          <= nx_job;
    e2_fin_status_reg   <= fin_status;
    e2_fin_step_reg     <= fin_step;
    e2_fin_reads_reg    <= nx_job[`PLS_ROW_READS+:`PLS_READS_W];
    e2_fin_flips_reg    <= fin_flips;
    e2_mdone_status_reg <= end_status;
    e2_mdone_flips_reg  <= end_flips;
    e2_read_gen_reg     <= view_issue_gen;
    e2_read_entry_reg   <= nx_job[`PLS_ROW_ENTRY+:`PLS_ENTRY_W];
    e2_read_class_reg   <= nx_job[`PLS_ROW_CLASS+:`PLS_CLASS_W];
    e2_dec_rclass_reg   <= rclass_reg[e1_tag_reg*`PLS_CLASS_W+:`PLS_CLASS_W];
    e2_dec_weight_reg   <= e1_res_weight_reg;  // 0 for a soft read, decided on sense 6
    e2_rel_bypass_reg   <= rel_bypass;
    e2_rbreq_mask_reg   <= cfg_stripe_mask;
  end

  wire [`PLS_SLOT_W-1:0] e2_slot = e2_job_reg[`PLS_ROW_SLOT+:`PLS_SLOT_W];
  wire [ `PLS_DIE_W-1:0] e2_die = e2_job_reg[`PLS_ROW_DIE+:`PLS_DIE_W];
  wire                   e2_soft = e2_job_reg[`PLS_ROW_SOFT];
  wire                   e2_set = e2_job_reg[`PLS_ROW_SET];
  wire                   e2_member = e2_job_reg[`PLS_ROW_MEMBER];

  assign sticky_wr_en     = rst_n && e2_sticky_reg;
  assign sticky_wr_die    = e2_die;
  assign sticky_wr_entry  = e2_job_reg[`PLS_ROW_ENTRY+:`PLS_ENTRY_W];
  assign sticky_wr_mode   = e2_job_reg[`PLS_ROW_MODE];
  assign err_no_read_id   = rst_n && e2_no_read_id_reg;
  assign hd_discard_valid = rst_n && e2_discard_reg;
  assign hd_discard_core  = e2_job_reg[`PLS_ROW_CORE+:`PLS_CORE_W];
  assign hd_discard_half  = e2_job_reg[`PLS_ROW_HALF];

  // READ IDS, SLOTS AND SETS
  wire [`PLS_SLOTS-1:0] slot_free;
  wire [`PLS_SOFT_SETS-1:0] set_free;
  wire [`PLS_SLOTS-1:0] slot_claim;
  wire slot_alloc_valid;
  wire [`PLS_SLOT_W-1:0] slot_alloc_slot;
  wire lookup_active;
  wire [`PLS_TAG_W-1:0] lookup_active_tag;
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

  // An event on the tag being looked up waits one cycle, so the lookup is applied first.
  assign hold = e1_valid_reg && lookup_active && lookup_active_tag == e1_tag_reg;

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
      .lookup_active    (lookup_active),
      .lookup_active_tag(lookup_active_tag),
      .slot_free        (slot_free & ~slot_claim),
      .slot_alloc_valid (slot_alloc_valid),
      .slot_alloc_slot  (slot_alloc_slot),
      .retire_valid     (retire_valid),
      .retire_tag       (retire_tag),
      .cmd_load         (e0_load),
      .cmd_load_tag     (e0_tag),
      .cmd_next_valid   (e1_advance ? e0_load : e1_valid_reg),
      .cmd_valid        (e1_active && rid_cmd_valid),
      .cmd_op           (rid_cmd_op),
      .cmd_soft         (nx_job[`PLS_ROW_SOFT]),
      .cmd_member       (nx_job[`PLS_ROW_MEMBER]),
      .cmd_set          (nx_job[`PLS_ROW_SET]),
      .cmd_slot         (nx_job[`PLS_ROW_SLOT+:`PLS_SLOT_W]),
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
      .result_slot  (e1_res_slot_reg),
      .release_valid(e1_active && slot_release),
      .release_slot (slot_release_slot)
  );

  // SOFT WAIT QUEUES
  pls_seq_wait u_wait (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (SOFT_BUILT && e2_wait_reg),
      .push_tag    (e2_tag_reg),
      .push_member (e2_member),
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
  wire                  start_valid;
  wire [`PLS_TAG_W-1:0] start_tag;
  wire [`PLS_GEN_W-1:0] start_gen;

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
      .issue_tag       (e1_tag_reg),
      .fail_valid      (fail_valid),
      .fail_tag        (fail_tag),
      .ev_valid        (timer_ev_valid),
      .ev_ready        (timer_ev_ready),
      .ev_tag          (timer_ev_tag),
      .ev_gen          (timer_ev_gen)
  );

  // READ REQUESTS
  wire                    rclass_valid;
  wire [  `PLS_TAG_W-1:0] rclass_tag;
  wire [`PLS_CLASS_W-1:0] rclass_value;

  pls_seq_read_out u_read_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_soft_delta (cfg_soft_delta),
      .s_valid        (e2_read_reg),
      .s_tag          (e2_tag_reg),
      .s_gen          (e2_read_gen_reg),
      .s_entry        (e2_read_entry_reg),
      .s_class        (e2_read_class_reg),
      .s_soft         (e2_soft),
      .s_member       (e2_member),
      .s_die          (e2_die),
      .rt_rd_en       (rt_rd_en),
      .rt_rd_class    (rt_rd_class),
      .rt_rd_entry    (rt_rd_entry),
      .rt_rd_offsets  (rt_rd_offsets),
      .rt_rd_rclass   (rt_rd_rclass),
      .lookup_tag     (lookup_tag),
      .lookup_die     (lookup_die),
      .lookup_block   (lookup_block),
      .lookup_page    (lookup_page),
      .lookup_cw      (lookup_cw),
      .lookup_mode    (lookup_mode),
      .rclass_valid   (rclass_valid),
      .rclass_tag     (rclass_tag),
      .rclass_value   (rclass_value),
      .m_rd_valid     (m_rd_valid),
      .m_rd_ready     (m_rd_ready),
      .m_rd_id        (m_rd_id),
      .m_rd_die       (m_rd_die),
      .m_rd_block     (m_rd_block),
      .m_rd_page      (m_rd_page),
      .m_rd_cw        (m_rd_cw),
      .m_rd_soft      (m_rd_soft),
      .m_rd_soft_delta(m_rd_soft_delta),
      .m_rd_offsets   (m_rd_offsets),
      .m_rd_mode      (m_rd_mode),
      .start_valid    (start_valid),
      .start_tag      (start_tag),
      .start_gen      (start_gen)
  );

  // Retry class of each tag's latest read, for its decode request.
  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < `PLS_TAGS; tag_index = tag_index + 1) begin : g_rclass
      always @(posedge clk) begin
        if (!rst_n) begin
          rclass_reg[tag_index*`PLS_CLASS_W+:`PLS_CLASS_W] <= {`PLS_CLASS_W{1'b0}};
        end else if (rclass_valid && rclass_tag == tag_index) begin
          rclass_reg[tag_index*`PLS_CLASS_W+:`PLS_CLASS_W] <= rclass_value;
        end
      end
    end
  endgenerate

  // OUTPUT QUEUES
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       fin_s_ready;  // the fin stall keeps room
  wire                       mdone_s_ready;  // the fin stall keeps room
  wire                       rbreq_s_ready;  // one request per tag at most
  wire                       dec_s_ready;  // one request per slot at most
  wire                       rel_s_ready;  // one request per slot at most
  wire [SLOT_QUEUE_ADDR_W:0] dec_level;  // watched by the bound checker
  wire [SLOT_QUEUE_ADDR_W:0] rel_level;  // watched by the bound checker
  wire [     RBREQ_ADDR_W:0] rbreq_level;  // watched by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  pls_seq_fifo #(
      .WIDTH (FIN_W),
      .DEPTH (FIN_DEPTH),
      .ADDR_W(FIN_ADDR_W)
  ) u_fin_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(e2_fin_reg),
      .s_ready(fin_s_ready),
      .s_data({e2_tag_reg, e2_fin_status_reg, e2_fin_step_reg, e2_fin_reads_reg, e2_fin_flips_reg}),
      .m_valid(m_fin_valid),
      .m_ready(m_fin_ready),
      .m_data({m_fin_tag, m_fin_status, m_fin_step, m_fin_reads, m_fin_flips}),
      .level(fin_level)
  );

  pls_seq_fifo #(
      .WIDTH (MDONE_W),
      .DEPTH (MDONE_DEPTH),
      .ADDR_W(MDONE_ADDR_W)
  ) u_mdone_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(e2_mdone_reg),
      .s_ready(mdone_s_ready),
      .s_data ({e2_tag_reg, e2_mdone_status_reg, e2_mdone_flips_reg}),
      .m_valid(m_mdone_valid),
      .m_ready(m_mdone_ready),
      .m_data ({m_mdone_tag, m_mdone_status, m_mdone_flips}),
      .level  (mdone_level)
  );

  pls_seq_fifo #(
      .WIDTH (RBREQ_W),
      .DEPTH (RBREQ_DEPTH),
      .ADDR_W(RBREQ_ADDR_W)
  ) u_rbreq_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(e2_rbreq_reg),
      .s_ready(rbreq_s_ready),
      .s_data ({e2_tag_reg, e2_die, e2_rbreq_mask_reg}),
      .m_valid(m_rbreq_valid),
      .m_ready(m_rbreq_ready),
      .m_data ({m_rbreq_tag, m_rbreq_die, m_rbreq_mask}),
      .level  (rbreq_level)
  );

  pls_seq_fifo #(
      .WIDTH (DEC_W),
      .DEPTH (SLOT_QUEUE_DEPTH),
      .ADDR_W(SLOT_QUEUE_ADDR_W)
  ) u_dec_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(e2_dec_reg),
      .s_ready(dec_s_ready),
      .s_data({
        e2_tag_reg, e2_slot, e2_soft, e2_set, e2_dec_rclass_reg, e2_member, e2_dec_weight_reg
      }),
      .m_valid(m_dec_valid),
      .m_ready(m_dec_ready),
      .m_data({
        m_dec_tag, m_dec_slot, m_dec_soft, m_dec_set, m_dec_rclass, m_dec_member, m_dec_weight
      }),
      .level(dec_level)
  );

  pls_seq_fifo #(
      .WIDTH (REL_W),
      .DEPTH (SLOT_QUEUE_DEPTH),
      .ADDR_W(SLOT_QUEUE_ADDR_W)
  ) u_rel_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(e2_rel_reg),
      .s_ready(rel_s_ready),
      .s_data({
        e2_tag_reg, e2_rel_bypass_reg, e2_slot, hd_discard_core, hd_discard_half, e2_member
      }),
      .m_valid(m_rel_valid),
      .m_ready(m_rel_ready),
      .m_data({m_rel_tag, m_rel_bypass, m_rel_slot, m_rel_core, m_rel_half, m_rel_member}),
      .level(rel_level)
  );

endmodule
