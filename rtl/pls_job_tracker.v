// Job slots by tag, duplicate-tag filter and the completion queue.

`include "pls_defs.vh"

module pls_job_tracker (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       cfg_enable,
    input wire [   `PLS_CLASSES-1:0] cfg_class_mode,
    input wire [`PLS_NAMESPACES-1:0] cfg_ns_format,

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

    // NEW-JOB EVENTS
    output wire                    m_new_valid,
    input  wire                    m_new_ready,
    output wire [  `PLS_TAG_W-1:0] m_new_tag,
    output wire [  `PLS_DIE_W-1:0] m_new_die,
    output wire [`PLS_CLASS_W-1:0] m_new_class,
    output wire                    m_new_mode,
    output wire                    m_new_fmt,

    // DESCRIPTOR LOOKUP
    input  wire [  `PLS_TAG_W-1:0] lookup_tag,
    output wire [  `PLS_DIE_W-1:0] lookup_die,
    output wire [`PLS_BLOCK_W-1:0] lookup_block,
    output wire [ `PLS_PAGE_W-1:0] lookup_page,
    output wire [   `PLS_CW_W-1:0] lookup_cw,
    output wire [`PLS_CLASS_W-1:0] lookup_class,
    output reg                     lookup_mode,
    output reg                     lookup_fmt,

    // FINISHED JOBS
    input  wire                     s_fin_valid,
    output wire                     s_fin_ready,
    input  wire [   `PLS_TAG_W-1:0] s_fin_tag,
    input  wire [`PLS_STATUS_W-1:0] s_fin_status,
    input  wire [  `PLS_STEP_W-1:0] s_fin_step,
    input  wire [ `PLS_READS_W-1:0] s_fin_reads,
    input  wire [ `PLS_FLIPS_W-1:0] s_fin_flips,

    // ERRORS AND STATUS
    output reg                     err_dup_tag,
    output reg  [  `PLS_TAG_W-1:0] err_dup_tag_value,
    output reg  [    `PLS_TAG_W:0] active_jobs,
    output wire [`PLS_CLASSES-1:0] class_active
);

  localparam integer DESC_W = `PLS_DIE_W + `PLS_BLOCK_W + `PLS_PAGE_W + `PLS_CW_W + `PLS_CLASS_W;
  localparam integer MODE_W = 1;  // cell mode of a job
  localparam integer FMT_W = 1;  // codeword format of a job
  localparam integer NEW_W = `PLS_TAG_W + `PLS_DIE_W + `PLS_CLASS_W + MODE_W + FMT_W;
  localparam integer CPL_W = `PLS_TAG_W + `PLS_STATUS_W + `PLS_STEP_W + `PLS_READS_W + `PLS_FLIPS_W;
  localparam integer NEW_DEPTH = 4;
  localparam integer NEW_ADDR_W = 2;

  // ACCEPTANCE
  reg  [`PLS_TAGS-1:0] active_reg;
  wire                 new_fifo_ready;
  wire                 job_take;
  wire                 job_dup;
  wire                 job_new;
  wire                 cpl_take;
  wire [    CPL_W-1:0] cpl_data;
  wire                 job_mode;
  wire                 job_fmt;

  assign s_job_ready = rst_n && cfg_enable && new_fifo_ready;
  assign job_take = s_job_valid && s_job_ready;
  assign job_dup = active_reg[s_job_tag];
  assign job_new = job_take && !job_dup;
  assign job_mode = cfg_class_mode[s_job_class];
  assign job_fmt = cfg_ns_format[s_job_ns];
  assign cpl_take = m_cpl_valid && m_cpl_ready;

  // A descriptor that meets the completion handshake of its own tag still sees the tag active
  // and is taken as a duplicate, because the tag is free only from the next cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= {`PLS_TAGS{1'b0}};
      active_jobs <= {(`PLS_TAG_W + 1) {1'b0}};
      err_dup_tag <= 1'b0;
      err_dup_tag_value <= {`PLS_TAG_W{1'b0}};
    end else begin
      if (job_take) begin
        active_reg[s_job_tag] <= 1'b1;
      end
      if (cpl_take) begin
        active_reg[m_cpl_tag] <= 1'b0;
      end
      active_jobs <= active_jobs + {{`PLS_TAG_W{1'b0}}, job_new} - {{`PLS_TAG_W{1'b0}}, cpl_take};
      err_dup_tag <= job_take && job_dup;
      if (job_take && job_dup) begin
        err_dup_tag_value <= s_job_tag;
      end
    end
  end

  // NEW-JOB EVENTS
  pls_fifo #(
      .WIDTH (NEW_W),
      .DEPTH (NEW_DEPTH),
      .ADDR_W(NEW_ADDR_W)
  ) u_new_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(job_new),
      .s_ready(new_fifo_ready),
      .s_data({s_job_tag, s_job_die, s_job_class, job_mode, job_fmt}),
      .m_valid(m_new_valid),
      .m_ready(m_new_ready),
      .m_data({m_new_tag, m_new_die, m_new_class, m_new_mode, m_new_fmt})
  );

  // MODE, FORMAT AND CLASS PER TAG
  // The class is copied into flops because the active-class bits read every tag at once. The
  // mode and the format are kept in flops rather than in the descriptor RAM because they are
  // control state that reset must clear, which the RAM is not.
  reg [`PLS_TAGS-1:0] mode_reg;
  reg [`PLS_TAGS-1:0] fmt_reg;
  reg [`PLS_TAGS*`PLS_CLASS_W-1:0] class_reg;
  reg [`PLS_TAGS-1:0] class_match[0:`PLS_CLASSES-1];
  integer tag;
  integer class_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg  <= {`PLS_TAGS{1'b0}};
      fmt_reg   <= {`PLS_TAGS{`PLS_FMT_4K}};
      class_reg <= {(`PLS_TAGS * `PLS_CLASS_W) {1'b0}};
    end else if (job_new) begin
      mode_reg[s_job_tag] <= job_mode;
      fmt_reg[s_job_tag] <= job_fmt;
      class_reg[s_job_tag*`PLS_CLASS_W+:`PLS_CLASS_W] <= s_job_class;
    end
  end

  always @* begin
    for (class_index = 0; class_index < `PLS_CLASSES; class_index = class_index + 1) begin
      for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
        class_match[class_index][tag] =
            class_reg[tag*`PLS_CLASS_W+:`PLS_CLASS_W] == class_index[`PLS_CLASS_W-1:0];
      end
    end
  end

  genvar class_bit;
  generate
    for (class_bit = 0; class_bit < `PLS_CLASSES; class_bit = class_bit + 1) begin : g_class_active
      assign class_active[class_bit] = |(active_reg & class_match[class_bit]);
    end
  endgenerate

  // DESCRIPTOR STORE
  // A lookup of the tag being written skips the RAM read, which gives no data then, and takes a
  // bypass register. It tests the flag at the lookup tag, keeping the port's tag off the enable.
  wire              store_collide;
  wire [DESC_W-1:0] store_wr_data;
  wire [DESC_W-1:0] store_rd_data;
  reg               bypass_reg;
  reg  [DESC_W-1:0] bypass_data_reg;

  assign store_wr_data = {s_job_die, s_job_block, s_job_page, s_job_cw, s_job_class};
  assign store_collide = job_take && !active_reg[lookup_tag] && (s_job_tag == lookup_tag);

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_reg <= 1'b0;
    end else begin
      bypass_reg <= store_collide;
    end
  end

  always @(posedge clk) begin
    if (store_collide) begin
      bypass_data_reg <= store_wr_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_mode <= `PLS_MODE_TLC;
      lookup_fmt  <= `PLS_FMT_4K;
    end else begin
      lookup_mode <= store_collide ? job_mode : mode_reg[lookup_tag];
      lookup_fmt  <= store_collide ? job_fmt : fmt_reg[lookup_tag];
    end
  end

  pls_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (`PLS_TAGS),
      .ADDR_W(`PLS_TAG_W)
  ) u_store (
      .clk(clk),
      .wr_en(job_new),
      .wr_addr(s_job_tag),
      .wr_data(store_wr_data),
      .rd_en(!store_collide),
      .rd_addr(lookup_tag),
      .rd_data(store_rd_data)
  );

  assign {lookup_die, lookup_block, lookup_page, lookup_cw, lookup_class} =
      bypass_reg ? bypass_data_reg : store_rd_data;

  // COMPLETION QUEUE
  // The queue holds at most one entry per active tag and cannot fill while the sequencer sends
  // one finish per job.
  pls_fifo #(
      .WIDTH (CPL_W),
      .DEPTH (`PLS_TAGS),
      .ADDR_W(`PLS_TAG_W)
  ) u_cpl_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_fin_valid),
      .s_ready(s_fin_ready),
      .s_data({s_fin_tag, s_fin_status, s_fin_step, s_fin_reads, s_fin_flips}),
      .m_valid(m_cpl_valid),
      .m_ready(m_cpl_ready),
      .m_data(cpl_data)
  );

  assign {m_cpl_tag, m_cpl_status, m_cpl_step, m_cpl_reads, m_cpl_flips} = cpl_data;

endmodule
