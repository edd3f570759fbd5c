// Tag lifetime and completion proof of the job tracker at four tags.

`include "pls_defs.vh"

// Four tags keep the completion queue at four entries and still let every tag be reused.
`undef PLS_TAG_W
`define PLS_TAG_W 2
`undef PLS_TAGS
`define PLS_TAGS 4

module pls_job_tracker_formal (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     cfg_enable,
    input wire                     s_job_valid,
    input wire [   `PLS_TAG_W-1:0] s_job_tag,
    input wire [   `PLS_DIE_W-1:0] s_job_die,
    input wire [ `PLS_BLOCK_W-1:0] s_job_block,
    input wire [  `PLS_PAGE_W-1:0] s_job_page,
    input wire [    `PLS_CW_W-1:0] s_job_cw,
    input wire [ `PLS_CLASS_W-1:0] s_job_class,
    input wire                     m_cpl_ready,
    input wire                     m_new_ready,
    input wire [   `PLS_TAG_W-1:0] lookup_tag,
    input wire                     s_fin_valid,
    input wire [   `PLS_TAG_W-1:0] s_fin_tag,
    input wire [`PLS_STATUS_W-1:0] s_fin_status,
    input wire [  `PLS_STEP_W-1:0] s_fin_step,
    input wire [ `PLS_READS_W-1:0] s_fin_reads,
    input wire [ `PLS_FLIPS_W-1:0] s_fin_flips
);

  localparam [1:0] TAG_IDLE = 2'd0;
  localparam [1:0] TAG_ACTIVE = 2'd1;  // accepted, not finished
  localparam [1:0] TAG_FINISHED = 2'd2;  // finished, completion queued

  wire                     s_job_ready;
  wire                     m_cpl_valid;
  wire [   `PLS_TAG_W-1:0] m_cpl_tag;
  wire [`PLS_STATUS_W-1:0] m_cpl_status;
  wire [  `PLS_STEP_W-1:0] m_cpl_step;
  wire [ `PLS_READS_W-1:0] m_cpl_reads;
  wire [ `PLS_FLIPS_W-1:0] m_cpl_flips;
  wire                     m_new_valid;
  wire [   `PLS_TAG_W-1:0] m_new_tag;
  wire [   `PLS_DIE_W-1:0] m_new_die;
  wire [ `PLS_CLASS_W-1:0] m_new_class;
  wire [   `PLS_DIE_W-1:0] lookup_die;
  wire [ `PLS_BLOCK_W-1:0] lookup_block;
  wire [  `PLS_PAGE_W-1:0] lookup_page;
  wire [    `PLS_CW_W-1:0] lookup_cw;
  wire [ `PLS_CLASS_W-1:0] lookup_class;
  wire                     s_fin_ready;
  wire                     err_dup_tag;
  wire [   `PLS_TAG_W-1:0] err_dup_tag_value;
  wire [     `PLS_TAG_W:0] active_jobs;

  pls_job_tracker dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .s_job_valid      (s_job_valid),
      .s_job_ready      (s_job_ready),
      .s_job_tag        (s_job_tag),
      .s_job_die        (s_job_die),
      .s_job_block      (s_job_block),
      .s_job_page       (s_job_page),
      .s_job_cw         (s_job_cw),
      .s_job_class      (s_job_class),
      .m_cpl_valid      (m_cpl_valid),
      .m_cpl_ready      (m_cpl_ready),
      .m_cpl_tag        (m_cpl_tag),
      .m_cpl_status     (m_cpl_status),
      .m_cpl_step       (m_cpl_step),
      .m_cpl_reads      (m_cpl_reads),
      .m_cpl_flips      (m_cpl_flips),
      .m_new_valid      (m_new_valid),
      .m_new_ready      (m_new_ready),
      .m_new_tag        (m_new_tag),
      .m_new_die        (m_new_die),
      .m_new_class      (m_new_class),
      .lookup_tag       (lookup_tag),
      .lookup_die       (lookup_die),
      .lookup_block     (lookup_block),
      .lookup_page      (lookup_page),
      .lookup_cw        (lookup_cw),
      .lookup_class     (lookup_class),
      .s_fin_valid      (s_fin_valid),
      .s_fin_ready      (s_fin_ready),
      .s_fin_tag        (s_fin_tag),
      .s_fin_status     (s_fin_status),
      .s_fin_step       (s_fin_step),
      .s_fin_reads      (s_fin_reads),
      .s_fin_flips      (s_fin_flips),
      .err_dup_tag      (err_dup_tag),
      .err_dup_tag_value(err_dup_tag_value),
      .active_jobs      (active_jobs)
  );

  // RESET AT START
  reg started_reg = 1'b0;
  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @* begin
    if (!started_reg) assume (!rst_n);
  end

  // SHADOW TAG STATES
  wire                          job_take = s_job_valid && s_job_ready;
  wire                          fin_take = s_fin_valid && s_fin_ready;
  wire                          cpl_take = m_cpl_valid && m_cpl_ready;
  wire                          new_take = m_new_valid && m_new_ready;
  reg     [ `PLS_TAGS-1:0][1:0] state_reg;
  reg     [ `PLS_TAGS-1:0][1:0] age_reg;  // cycles in the state, saturating
  reg     [ `PLS_TAGS-1:0]      new_due_reg;  // new-job event not yet taken
  reg                           dup_due_reg;
  reg     [`PLS_TAG_W-1:0]      dup_tag_reg;
  wire                          job_new = job_take && state_reg[s_job_tag] == TAG_IDLE;
  integer                       tag;

  always @(posedge clk) begin
    dup_due_reg <= rst_n && job_take && state_reg[s_job_tag] != TAG_IDLE;
    dup_tag_reg <= s_job_tag;

    if (!rst_n) begin
      state_reg   <= {`PLS_TAGS{TAG_IDLE}};
      new_due_reg <= {`PLS_TAGS{1'b0}};
    end else begin
      for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
        if (age_reg[tag] != 2'd3) age_reg[tag] <= age_reg[tag] + 1'b1;
      end
      if (job_new) begin
        state_reg[s_job_tag]   <= TAG_ACTIVE;
        new_due_reg[s_job_tag] <= 1'b1;
        age_reg[s_job_tag]     <= 2'd1;
      end
      if (new_take) new_due_reg[m_new_tag] <= 1'b0;
      if (fin_take) begin
        state_reg[s_fin_tag] <= TAG_FINISHED;
        age_reg[s_fin_tag]   <= 2'd1;
      end
      if (cpl_take) state_reg[m_cpl_tag] <= TAG_IDLE;
    end
  end

  integer busy_tags;
  reg     finished_waits;
  reg     new_waits;

  always @* begin
    busy_tags      = 0;
    finished_waits = 1'b0;
    new_waits      = 1'b0;
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      if (state_reg[tag] != TAG_IDLE) busy_tags = busy_tags + 1;
      if (state_reg[tag] == TAG_FINISHED && age_reg[tag] >= 2'd2) finished_waits = 1'b1;
      if (new_due_reg[tag] && age_reg[tag] >= 2'd2) new_waits = 1'b1;
    end
  end

  // SEQUENCER RULES
  // The sequencer finishes a job once, and only after it took the job's new-job event.
  always @* begin
    if (rst_n && s_fin_valid) begin
      assume (state_reg[s_fin_tag] == TAG_ACTIVE && !new_due_reg[s_fin_tag]);
    end
  end

  // PROPERTIES
  a_fin_never_refused :
  assert property (@(posedge clk) !(rst_n && s_fin_valid) || s_fin_ready);

  a_cpl_once :
  assert property (@(posedge clk) !(rst_n && cpl_take) || state_reg[m_cpl_tag] == TAG_FINISHED);

  a_cpl_progress :
  assert property (@(posedge clk) !(rst_n && finished_waits) || m_cpl_valid);

  a_new_once :
  assert property (@(posedge clk) !(rst_n && new_take) || new_due_reg[m_new_tag]);

  a_new_progress :
  assert property (@(posedge clk) !(rst_n && new_waits) || m_new_valid);

  a_dup_flag :
  assert property (@(posedge clk)
      !rst_n || (err_dup_tag == dup_due_reg && (!dup_due_reg || err_dup_tag_value == dup_tag_reg)));

  a_active_count :
  assert property (@(posedge clk) !rst_n || active_jobs == busy_tags);

endmodule
