// E2 action registers of the recovery sequencer and the queues they feed.

`include "pls_defs.vh"
`include "pls_seq_row.vh"

module pls_seq_queues (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire [`PLS_OFFSET_W-1:0] cfg_soft_delta,
    input wire [`PLS_OFFSET_W-1:0] cfg_soft_delta_qlc,
    input wire [    `PLS_DIES-1:0] cfg_stripe_mask,

    // ACTIONS OF THE EVENT IN E1
    input wire                     e1_active,
    input wire [   `PLS_TAG_W-1:0] e1_tag,
    input wire [`PLS_WEIGHT_W-1:0] e1_res_weight,
    /* verilator lint_off UNUSEDSIGNAL */  // the fields that E2 registers
    input wire [   `PLS_ROW_W-1:0] nx_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                     fin_push,
    input wire [`PLS_STATUS_W-1:0] fin_status,
    input wire [  `PLS_STEP_W-1:0] fin_step,
    input wire [ `PLS_FLIPS_W-1:0] fin_flips,
    input wire                     mdone_push,
    input wire [`PLS_STATUS_W-1:0] end_status,
    input wire [ `PLS_FLIPS_W-1:0] end_flips,
    input wire                     read_push,
    input wire [   `PLS_GEN_W-1:0] read_gen,
    input wire                     dec_push,
    input wire                     rel_push,
    input wire                     rel_bypass,
    input wire                     discard,
    input wire                     sticky_write,
    input wire                     no_read_id,
    input wire                     wait_push,
    input wire                     rbreq_push,

    // ROW IN E2
    input wire [`PLS_TAG_W-1:0] e2_tag,
    /* verilator lint_off UNUSEDSIGNAL */  // the fields that the queues carry
    input wire [`PLS_ROW_W-1:0] e2_job,
    /* verilator lint_on UNUSEDSIGNAL */

    // E2 ACTIONS
    output wire                    fin_stall,
    output wire                    sticky_wr_en,
    output wire                    sticky_wr_mode,
    output wire [  `PLS_DIE_W-1:0] sticky_wr_die,
    output wire [`PLS_ENTRY_W-1:0] sticky_wr_entry,
    output wire                    err_no_read_id,
    output wire                    hd_discard_valid,
    output wire [ `PLS_CORE_W-1:0] hd_discard_core,
    output wire                    hd_discard_half,
    output reg                     e2_wait_reg,

    // TABLE LOOKUPS
    output wire                      rt_rd_en,
    output wire [  `PLS_CLASS_W-1:0] rt_rd_class,
    output wire [  `PLS_ENTRY_W-1:0] rt_rd_entry,
    input  wire [`PLS_OFFSETS_W-1:0] rt_rd_offsets,
    input  wire [  `PLS_CLASS_W-1:0] rt_rd_rclass,
    output wire [    `PLS_TAG_W-1:0] lookup_tag,
    input  wire [    `PLS_DIE_W-1:0] lookup_die,
    input  wire [  `PLS_BLOCK_W-1:0] lookup_block,
    input  wire [   `PLS_PAGE_W-1:0] lookup_page,
    input  wire [     `PLS_CW_W-1:0] lookup_cw,
    input  wire                      lookup_mode,
    input  wire                      lookup_fmt,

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
    output wire                      start_valid,
    output wire [    `PLS_TAG_W-1:0] start_tag,
    output wire [    `PLS_GEN_W-1:0] start_gen,

    // COMPLETIONS
    output wire                     m_fin_valid,
    input  wire                     m_fin_ready,
    output wire [   `PLS_TAG_W-1:0] m_fin_tag,
    output wire [`PLS_STATUS_W-1:0] m_fin_status,
    output wire [  `PLS_STEP_W-1:0] m_fin_step,
    output wire [ `PLS_READS_W-1:0] m_fin_reads,
    output wire [ `PLS_FLIPS_W-1:0] m_fin_flips,

    // DECODE
    output wire                     m_dec_valid,
    input  wire                     m_dec_ready,
    output wire [   `PLS_TAG_W-1:0] m_dec_tag,
    output wire [  `PLS_SLOT_W-1:0] m_dec_slot,
    output wire                     m_dec_soft,
    output wire                     m_dec_set,
    output wire [ `PLS_CLASS_W-1:0] m_dec_rclass,
    output wire                     m_dec_member,
    output wire [`PLS_WEIGHT_W-1:0] m_dec_weight,
    output wire                     m_dec_fmt,

    // RELEASE
    output wire                   m_rel_valid,
    input  wire                   m_rel_ready,
    output wire [ `PLS_TAG_W-1:0] m_rel_tag,
    output wire [`PLS_SLOT_W-1:0] m_rel_slot,
    output wire [`PLS_CORE_W-1:0] m_rel_core,
    output wire                   m_rel_half,
    output wire                   m_rel_member,
    output wire                   m_rel_fmt,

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
    output wire                     m_mdone_valid,
    input  wire                     m_mdone_ready,
    output wire [   `PLS_TAG_W-1:0] m_mdone_tag,
    output wire [`PLS_STATUS_W-1:0] m_mdone_status,
    output wire [ `PLS_FLIPS_W-1:0] m_mdone_flips
);

  // QUEUES
  localparam integer FIN_DEPTH = 8;
  localparam integer FIN_ADDR_W = 3;
  localparam integer FIN_W = `PLS_TAG_W + `PLS_STATUS_W + `PLS_STEP_W + `PLS_READS_W + `PLS_FLIPS_W;
  localparam integer MDONE_DEPTH = 4;
  localparam integer MDONE_ADDR_W = 2;
  localparam integer MDONE_W = `PLS_TAG_W + `PLS_STATUS_W + `PLS_FLIPS_W;
  localparam integer RBREQ_DEPTH = `PLS_TAGS;  // one request per tag at most
  localparam integer RBREQ_ADDR_W = `PLS_TAG_W;
  localparam integer RBREQ_W = `PLS_TAG_W + `PLS_DIE_W + `PLS_DIES + 1;
  localparam integer SLOT_QUEUE_DEPTH = `PLS_SLOTS;  // one request per slot at most
  localparam integer SLOT_QUEUE_ADDR_W = `PLS_SLOT_W;
  localparam integer DEC_FLAGS_W = 4;  // soft, set, member and format
  localparam integer DEC_W = `PLS_TAG_W + `PLS_SLOT_W + `PLS_CLASS_W + `PLS_WEIGHT_W + DEC_FLAGS_W;
  localparam integer REL_W = `PLS_TAG_W + `PLS_SLOT_W + `PLS_CORE_W + 1 + 1 + 1;
  localparam integer BYP_W = `PLS_TAG_W + `PLS_SLOT_W + 1 + 1;

  wire [  FIN_ADDR_W:0] fin_level;
  wire [MDONE_ADDR_W:0] mdone_level;

  // The fin and mdone queues must take what E1 and E2 may still push. A finish record stays
  // two cycles in its queue, so while the completion port is ready the fin queue holds two
  // records at most and never stalls E0, which would hold an ingest result.
  assign fin_stall = fin_level > FIN_DEPTH[FIN_ADDR_W:0] - 3'd3
      || mdone_level > MDONE_DEPTH[MDONE_ADDR_W:0] - 3'd3;

  // E2 OUTPUT REGISTERS
  reg                              e2_fin_reg;
  reg [         `PLS_STATUS_W-1:0] e2_fin_status_reg;
  reg [           `PLS_STEP_W-1:0] e2_fin_step_reg;
  reg [          `PLS_READS_W-1:0] e2_fin_reads_reg;
  reg [          `PLS_FLIPS_W-1:0] e2_fin_flips_reg;
  reg                              e2_mdone_reg;
  reg [         `PLS_STATUS_W-1:0] e2_mdone_status_reg;
  reg [          `PLS_FLIPS_W-1:0] e2_mdone_flips_reg;
  reg                              e2_read_reg;
  reg [            `PLS_GEN_W-1:0] e2_read_gen_reg;
  reg [          `PLS_ENTRY_W-1:0] e2_read_entry_reg;
  reg [          `PLS_CLASS_W-1:0] e2_read_class_reg;
  reg                              e2_dec_reg;
  reg [          `PLS_CLASS_W-1:0] e2_dec_rclass_reg;
  reg [         `PLS_WEIGHT_W-1:0] e2_dec_weight_reg;
  reg                              e2_rel_reg;
  reg                              e2_byp_reg;
  reg                              e2_discard_reg;
  reg                              e2_sticky_reg;
  reg                              e2_no_read_id_reg;
  reg                              e2_rbreq_reg;
  reg [             `PLS_DIES-1:0] e2_rbreq_mask_reg;
  reg [`PLS_CLASS_W*`PLS_TAGS-1:0] rclass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e2_fin_reg        <= 1'b0;
      e2_mdone_reg      <= 1'b0;
      e2_read_reg       <= 1'b0;
      e2_dec_reg        <= 1'b0;
      e2_rel_reg        <= 1'b0;
      e2_byp_reg        <= 1'b0;
      e2_discard_reg    <= 1'b0;
      e2_sticky_reg     <= 1'b0;
      e2_no_read_id_reg <= 1'b0;
      e2_wait_reg       <= 1'b0;
      e2_rbreq_reg      <= 1'b0;
    end else begin
      e2_fin_reg        <= e1_active && fin_push;
      e2_mdone_reg      <= e1_active && mdone_push;
      e2_read_reg       <= e1_active && read_push;
      e2_dec_reg        <= e1_active && dec_push;
      e2_rel_reg        <= e1_active && rel_push && !rel_bypass;
      e2_byp_reg        <= e1_active && rel_push && rel_bypass;
      e2_discard_reg    <= e1_active && discard;
      e2_sticky_reg     <= e1_active && sticky_write;
      e2_no_read_id_reg <= e1_active && no_read_id;
      e2_wait_reg       <= e1_active && wait_push;
      e2_rbreq_reg      <= e1_active && rbreq_push;
    end
  end

  // STRIPE_MASK is sampled as the ladder reaches the rebuild step.
  always @(posedge clk) begin
    e2_fin_status_reg   <= fin_status;
    e2_fin_step_reg     <= fin_step;
    e2_fin_reads_reg    <= nx_job[`PLS_ROW_READS+:`PLS_READS_W];
    e2_fin_flips_reg    <= fin_flips;
    e2_mdone_status_reg <= end_status;
    e2_mdone_flips_reg  <= end_flips;
    e2_read_gen_reg     <= read_gen;
    e2_read_entry_reg   <= nx_job[`PLS_ROW_ENTRY+:`PLS_ENTRY_W];
    e2_read_class_reg   <= nx_job[`PLS_ROW_CLASS+:`PLS_CLASS_W];
    e2_dec_rclass_reg   <= rclass_reg[e1_tag*`PLS_CLASS_W+:`PLS_CLASS_W];
    e2_dec_weight_reg   <= e1_res_weight;  // 0 for a soft read, decided on sense 6
    e2_rbreq_mask_reg   <= cfg_stripe_mask;
  end

  wire [`PLS_SLOT_W-1:0] e2_slot = e2_job[`PLS_ROW_SLOT+:`PLS_SLOT_W];
  wire [ `PLS_DIE_W-1:0] e2_die = e2_job[`PLS_ROW_DIE+:`PLS_DIE_W];
  wire                   e2_soft = e2_job[`PLS_ROW_SOFT];
  wire                   e2_set = e2_job[`PLS_ROW_SET];
  wire                   e2_member = e2_job[`PLS_ROW_MEMBER];
  wire                   e2_fmt = e2_job[`PLS_ROW_FMT];

  assign sticky_wr_en     = rst_n && e2_sticky_reg;
  assign sticky_wr_die    = e2_die;
  assign sticky_wr_entry  = e2_job[`PLS_ROW_ENTRY+:`PLS_ENTRY_W];
  assign sticky_wr_mode   = e2_job[`PLS_ROW_MODE];
  assign err_no_read_id   = rst_n && e2_no_read_id_reg;
  assign hd_discard_valid = rst_n && e2_discard_reg;
  assign hd_discard_core  = e2_job[`PLS_ROW_CORE+:`PLS_CORE_W];
  assign hd_discard_half  = e2_job[`PLS_ROW_HALF];

  // READ REQUESTS
  wire                    rclass_valid;
  wire [  `PLS_TAG_W-1:0] rclass_tag;
  wire [`PLS_CLASS_W-1:0] rclass_value;

  pls_seq_read_out u_read_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_soft_delta    (cfg_soft_delta),
      .cfg_soft_delta_qlc(cfg_soft_delta_qlc),
      .s_valid           (e2_read_reg),
      .s_tag             (e2_tag),
      .s_gen             (e2_read_gen_reg),
      .s_entry           (e2_read_entry_reg),
      .s_class           (e2_read_class_reg),
      .s_soft            (e2_soft),
      .s_member          (e2_member),
      .s_die             (e2_die),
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
      .rclass_valid      (rclass_valid),
      .rclass_tag        (rclass_tag),
      .rclass_value      (rclass_value),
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
      .start_gen         (start_gen)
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
  wire                       byp_s_ready;  // one request per slot at most
  wire [SLOT_QUEUE_ADDR_W:0] dec_level;  // watched by the bound checker
  wire [SLOT_QUEUE_ADDR_W:0] rel_level;  // watched by the bound checker
  wire [SLOT_QUEUE_ADDR_W:0] byp_level;  // watched by the bound checker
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
      .s_data({e2_tag, e2_fin_status_reg, e2_fin_step_reg, e2_fin_reads_reg, e2_fin_flips_reg}),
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
      .s_data ({e2_tag, e2_mdone_status_reg, e2_mdone_flips_reg}),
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
      .s_data ({e2_tag, e2_die, e2_rbreq_mask_reg, e2_fmt}),
      .m_valid(m_rbreq_valid),
      .m_ready(m_rbreq_ready),
      .m_data ({m_rbreq_tag, m_rbreq_die, m_rbreq_mask, m_rbreq_fmt}),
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
        e2_tag, e2_slot, e2_soft, e2_set, e2_dec_rclass_reg, e2_member, e2_dec_weight_reg, e2_fmt
      }),
      .m_valid(m_dec_valid),
      .m_ready(m_dec_ready),
      .m_data({
        m_dec_tag,
        m_dec_slot,
        m_dec_soft,
        m_dec_set,
        m_dec_rclass,
        m_dec_member,
        m_dec_weight,
        m_dec_fmt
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
      .s_data({e2_tag, e2_slot, hd_discard_core, hd_discard_half, e2_member, e2_fmt}),
      .m_valid(m_rel_valid),
      .m_ready(m_rel_ready),
      .m_data({m_rel_tag, m_rel_slot, m_rel_core, m_rel_half, m_rel_member, m_rel_fmt}),
      .level(rel_level)
  );

  // Releases as read have their own queue, so that none waits behind a decoded release that
  // the release unit holds for its check engine.
  pls_seq_fifo #(
      .WIDTH (BYP_W),
      .DEPTH (SLOT_QUEUE_DEPTH),
      .ADDR_W(SLOT_QUEUE_ADDR_W)
  ) u_byp_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(e2_byp_reg),
      .s_ready(byp_s_ready),
      .s_data ({e2_tag, e2_slot, e2_member, e2_fmt}),
      .m_valid(m_byp_valid),
      .m_ready(m_byp_ready),
      .m_data ({m_byp_tag, m_byp_slot, m_byp_member, m_byp_fmt}),
      .level  (byp_level)
  );

endmodule
