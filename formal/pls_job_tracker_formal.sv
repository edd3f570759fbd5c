// Tag lifetime, completion, descriptor, cell mode, codeword format and active-class proof of
// the job tracker at four tags.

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
    input wire [ `PLS_CLASSES-1:0] cfg_class_mode,
    input wire [`PLS_NAMESPACES-1:0] cfg_ns_format,
    input wire                     s_job_valid,
    input wire [   `PLS_TAG_W-1:0] s_job_tag,
    input wire [   `PLS_DIE_W-1:0] s_job_die,
    input wire [ `PLS_BLOCK_W-1:0] s_job_block,
    input wire [  `PLS_PAGE_W-1:0] s_job_page,
    input wire [    `PLS_CW_W-1:0] s_job_cw,
    input wire [ `PLS_CLASS_W-1:0] s_job_class,
    input wire [    `PLS_NS_W-1:0] s_job_ns,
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
  wire                     m_new_mode;
  wire                     m_new_fmt;
  wire [   `PLS_DIE_W-1:0] lookup_die;
  wire [ `PLS_BLOCK_W-1:0] lookup_block;
  wire [  `PLS_PAGE_W-1:0] lookup_page;
  wire [    `PLS_CW_W-1:0] lookup_cw;
  wire [ `PLS_CLASS_W-1:0] lookup_class;
  wire                     lookup_mode;
  wire                     lookup_fmt;
  wire                     s_fin_ready;
  wire                     err_dup_tag;
  wire [   `PLS_TAG_W-1:0] err_dup_tag_value;
  wire [     `PLS_TAG_W:0] active_jobs;
  wire [ `PLS_CLASSES-1:0] class_active;

  pls_job_tracker dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_class_mode   (cfg_class_mode),
      .cfg_ns_format    (cfg_ns_format),
      .s_job_valid      (s_job_valid),
      .s_job_ready      (s_job_ready),
      .s_job_tag        (s_job_tag),
      .s_job_die        (s_job_die),
      .s_job_block      (s_job_block),
      .s_job_page       (s_job_page),
      .s_job_cw         (s_job_cw),
      .s_job_class      (s_job_class),
      .s_job_ns         (s_job_ns),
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
      .m_new_mode       (m_new_mode),
      .m_new_fmt        (m_new_fmt),
      .lookup_tag       (lookup_tag),
      .lookup_die       (lookup_die),
      .lookup_block     (lookup_block),
      .lookup_page      (lookup_page),
      .lookup_cw        (lookup_cw),
      .lookup_class     (lookup_class),
      .lookup_mode      (lookup_mode),
      .lookup_fmt       (lookup_fmt),
      .s_fin_valid      (s_fin_valid),
      .s_fin_ready      (s_fin_ready),
      .s_fin_tag        (s_fin_tag),
      .s_fin_status     (s_fin_status),
      .s_fin_step       (s_fin_step),
      .s_fin_reads      (s_fin_reads),
      .s_fin_flips      (s_fin_flips),
      .err_dup_tag      (err_dup_tag),
      .err_dup_tag_value(err_dup_tag_value),
      .active_jobs      (active_jobs),
      .class_active     (class_active)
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
  localparam integer DESC_W = `PLS_DIE_W + `PLS_BLOCK_W + `PLS_PAGE_W + `PLS_CW_W + `PLS_CLASS_W;

  wire job_take = s_job_valid && s_job_ready;
  wire fin_take = s_fin_valid && s_fin_ready;
  wire cpl_take = m_cpl_valid && m_cpl_ready;
  wire new_take = m_new_valid && m_new_ready;
  wire [DESC_W-1:0] job_desc = {s_job_die, s_job_block, s_job_page, s_job_cw, s_job_class};
  wire [DESC_W-1:0] lookup_desc = {lookup_die, lookup_block, lookup_page, lookup_cw, lookup_class};
  reg [`PLS_TAGS-1:0][1:0] state_reg;
  reg [`PLS_TAGS-1:0][1:0] age_reg;  // cycles in the state, saturating
  reg [`PLS_TAGS-1:0] new_due_reg;  // new-job event not yet taken
  reg [`PLS_TAGS-1:0][DESC_W-1:0] desc_reg;
  reg [`PLS_TAGS-1:0] mode_reg;  // CLASS_MODE bit of the class at the accepting handshake
  reg [`PLS_TAGS-1:0] fmt_reg;  // NS_FORMAT bit of the namespace at the accepting handshake
  reg dup_due_reg;
  reg [`PLS_TAG_W-1:0] dup_tag_reg;
  reg lookup_due_reg;
  reg [`PLS_TAG_W-1:0] lookup_tag_reg;
  wire job_new = job_take && state_reg[s_job_tag] == TAG_IDLE;
  integer tag;

  always @(posedge clk) begin
    dup_due_reg <= rst_n && job_take && state_reg[s_job_tag] != TAG_IDLE;
    dup_tag_reg <= s_job_tag;
    lookup_due_reg <= rst_n
        && (state_reg[lookup_tag] != TAG_IDLE || (job_new && s_job_tag == lookup_tag));
    lookup_tag_reg <= lookup_tag;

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
        desc_reg[s_job_tag]    <= job_desc;
        mode_reg[s_job_tag]    <= cfg_class_mode[s_job_class];
        fmt_reg[s_job_tag]     <= cfg_ns_format[s_job_ns];
      end
      if (new_take) new_due_reg[m_new_tag] <= 1'b0;
      if (fin_take) begin
        state_reg[s_fin_tag] <= TAG_FINISHED;
        age_reg[s_fin_tag]   <= 2'd1;
      end
      if (cpl_take) state_reg[m_cpl_tag] <= TAG_IDLE;
    end
  end

  integer                    busy_tags;
  integer                    finished_tags;
  integer                    new_tags;
  reg                        finished_waits;
  reg                        new_waits;
  reg                        finished_young;  // every finished tag entered its state one cycle ago
  reg                        new_young;  // the same for every pending new-job event
  reg                        flags_match;
  reg     [`PLS_CLASSES-1:0] busy_classes;

  always @* begin
    busy_tags      = 0;
    finished_tags  = 0;
    new_tags       = 0;
    finished_waits = 1'b0;
    new_waits      = 1'b0;
    finished_young = 1'b1;
    new_young      = 1'b1;
    flags_match    = 1'b1;
    busy_classes   = {`PLS_CLASSES{1'b0}};
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      if (state_reg[tag] != TAG_IDLE) busy_tags = busy_tags + 1;
      if (state_reg[tag] != TAG_IDLE) busy_classes[desc_reg[tag][`PLS_CLASS_W-1:0]] = 1'b1;
      if (state_reg[tag] == TAG_FINISHED) finished_tags = finished_tags + 1;
      if (new_due_reg[tag]) new_tags = new_tags + 1;
      if (state_reg[tag] == TAG_FINISHED && age_reg[tag] >= 2'd2) finished_waits = 1'b1;
      if (new_due_reg[tag] && age_reg[tag] >= 2'd2) new_waits = 1'b1;
      if (state_reg[tag] == TAG_FINISHED && age_reg[tag] != 2'd1) finished_young = 1'b0;
      if (new_due_reg[tag] && age_reg[tag] != 2'd1) new_young = 1'b0;
      if (dut.active_reg[tag] != (state_reg[tag] != TAG_IDLE)) flags_match = 1'b0;
      if (new_due_reg[tag] && state_reg[tag] != TAG_ACTIVE) flags_match = 1'b0;
    end
  end

  // SEQUENCER RULES
  // The sequencer finishes a job once, and only after it took the job's new-job event.
  always @* begin
    if (rst_n && s_fin_valid) begin
      assume (state_reg[s_fin_tag] == TAG_ACTIVE && !new_due_reg[s_fin_tag]);
    end
  end

  // QUEUE CONTENTS
  // Both queues hold exactly the tags of their shadow set, each once. These invariants make the
  // properties inductive.
  localparam integer DEPTH = `PLS_TAGS;  // both queues at four tags
  localparam integer NEW_TAG_LSB = `PLS_DIE_W + `PLS_CLASS_W + 2;
  localparam integer NEW_MODE_LSB = 1;
  localparam integer NEW_FMT_LSB = 0;
  localparam integer CPL_TAG_LSB = `PLS_STATUS_W + `PLS_STEP_W + `PLS_READS_W + `PLS_FLIPS_W;

  reg [`PLS_TAG_W-1:0] new_entry[DEPTH+1];  // entry 0 is the output stage
  reg new_entry_mode[DEPTH+1];
  reg new_entry_fmt[DEPTH+1];
  reg [`PLS_TAG_W-1:0] cpl_entry[DEPTH+1];
  reg new_queue_ok;
  reg cpl_queue_ok;
  integer entry;
  integer other;

  always @* begin
    new_entry[0] = dut.u_new_fifo.fetched_reg ? dut.u_new_fifo.u_ram.g_flops.g_group[0].rd_data_reg[NEW_TAG_LSB+:`PLS_TAG_W]
        : dut.u_new_fifo.hold_data_reg[NEW_TAG_LSB+:`PLS_TAG_W];
    new_entry_mode[0] = dut.u_new_fifo.fetched_reg ? dut.u_new_fifo.u_ram.g_flops.g_group[0].rd_data_reg[NEW_MODE_LSB]
        : dut.u_new_fifo.hold_data_reg[NEW_MODE_LSB];
    new_entry_fmt[0] = dut.u_new_fifo.fetched_reg ? dut.u_new_fifo.u_ram.g_flops.g_group[0].rd_data_reg[NEW_FMT_LSB]
        : dut.u_new_fifo.hold_data_reg[NEW_FMT_LSB];
    cpl_entry[0] = dut.u_cpl_fifo.fetched_reg ? dut.u_cpl_fifo.u_ram.g_flops.g_group[0].rd_data_reg[CPL_TAG_LSB+:`PLS_TAG_W]
        : dut.u_cpl_fifo.hold_data_reg[CPL_TAG_LSB+:`PLS_TAG_W];
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      new_entry[entry+1] = dut.u_new_fifo.u_ram.g_flops.g_group[0].mem[
          (dut.u_new_fifo.rd_ptr_reg + entry) % DEPTH][NEW_TAG_LSB+:`PLS_TAG_W];
      new_entry_mode[entry+1] = dut.u_new_fifo.u_ram.g_flops.g_group[0].mem[
          (dut.u_new_fifo.rd_ptr_reg + entry) % DEPTH][NEW_MODE_LSB];
      new_entry_fmt[entry+1] = dut.u_new_fifo.u_ram.g_flops.g_group[0].mem[
          (dut.u_new_fifo.rd_ptr_reg + entry) % DEPTH][NEW_FMT_LSB];
      cpl_entry[entry+1] = dut.u_cpl_fifo.u_ram.g_flops.g_group[0].mem[
          (dut.u_cpl_fifo.rd_ptr_reg + entry) % DEPTH][CPL_TAG_LSB+:`PLS_TAG_W];
    end

    new_queue_ok = dut.u_new_fifo.count_reg == dut.u_new_fifo.ram_count_reg
        + dut.u_new_fifo.out_valid_reg
        && dut.u_new_fifo.wr_ptr_reg == (dut.u_new_fifo.rd_ptr_reg + dut.u_new_fifo.ram_count_reg) % DEPTH
        && dut.u_new_fifo.count_reg == new_tags
        && (!dut.u_new_fifo.fetched_reg || dut.u_new_fifo.out_valid_reg)
        && (dut.u_new_fifo.out_valid_reg || new_young);
    cpl_queue_ok = dut.u_cpl_fifo.count_reg == dut.u_cpl_fifo.ram_count_reg
        + dut.u_cpl_fifo.out_valid_reg
        && dut.u_cpl_fifo.wr_ptr_reg == (dut.u_cpl_fifo.rd_ptr_reg + dut.u_cpl_fifo.ram_count_reg) % DEPTH
        && dut.u_cpl_fifo.count_reg == finished_tags
        && (!dut.u_cpl_fifo.fetched_reg || dut.u_cpl_fifo.out_valid_reg)
        && (dut.u_cpl_fifo.out_valid_reg || finished_young);

    // entry e of the output stage and the RAM is live if it is held
    for (entry = 0; entry <= DEPTH; entry = entry + 1) begin
      if (entry == 0 ? dut.u_new_fifo.out_valid_reg : entry <= dut.u_new_fifo.ram_count_reg) begin
        if (!new_due_reg[new_entry[entry]]) new_queue_ok = 1'b0;
        if (new_entry_mode[entry] != mode_reg[new_entry[entry]]) new_queue_ok = 1'b0;
        if (new_entry_fmt[entry] != fmt_reg[new_entry[entry]]) new_queue_ok = 1'b0;
        for (other = entry + 1; other <= DEPTH; other = other + 1) begin
          if (other <= dut.u_new_fifo.ram_count_reg && new_entry[other] == new_entry[entry]) begin
            new_queue_ok = 1'b0;
          end
        end
      end
      if (entry == 0 ? dut.u_cpl_fifo.out_valid_reg : entry <= dut.u_cpl_fifo.ram_count_reg) begin
        if (state_reg[cpl_entry[entry]] != TAG_FINISHED) cpl_queue_ok = 1'b0;
        for (other = entry + 1; other <= DEPTH; other = other + 1) begin
          if (other <= dut.u_cpl_fifo.ram_count_reg && cpl_entry[other] == cpl_entry[entry]) begin
            cpl_queue_ok = 1'b0;
          end
        end
      end
    end
  end

  // DESCRIPTOR STORE CONTENTS
  reg store_ok;

  always @* begin
    store_ok = !dut.bypass_reg || dut.bypass_data_reg == desc_reg[lookup_tag_reg];
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      if (state_reg[tag] != TAG_IDLE && dut.u_store.g_flops.g_group[0].mem[tag] != desc_reg[tag]) begin
        store_ok = 1'b0;
      end
      if (state_reg[tag] != TAG_IDLE && dut.class_reg[tag*`PLS_CLASS_W+:`PLS_CLASS_W]
          != desc_reg[tag][`PLS_CLASS_W-1:0]) begin
        store_ok = 1'b0;
      end
    end
    if (lookup_due_reg && !dut.bypass_reg
        && dut.u_store.g_flops.g_group[0].rd_data_reg != desc_reg[lookup_tag_reg]) begin
      store_ok = 1'b0;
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

  a_lookup :
  assert property (@(posedge clk)
      !(rst_n && lookup_due_reg) || lookup_desc == desc_reg[lookup_tag_reg]);

  a_new_mode :
  assert property (@(posedge clk) !(rst_n && new_take) || m_new_mode == mode_reg[m_new_tag]);

  a_lookup_mode :
  assert property (@(posedge clk) !(rst_n && lookup_due_reg) || lookup_mode == mode_reg[lookup_tag_reg]);

  // The mode of a tag holds from its accepting handshake to its completion handshake.
  a_mode_held :
  assert property (@(posedge clk)
      !rst_n || (dut.mode_reg & dut.active_reg) == (mode_reg & dut.active_reg));

  a_new_fmt :
  assert property (@(posedge clk) !(rst_n && new_take) || m_new_fmt == fmt_reg[m_new_tag]);

  a_lookup_fmt :
  assert property (@(posedge clk) !(rst_n && lookup_due_reg) || lookup_fmt == fmt_reg[lookup_tag_reg]);

  // The format of a tag holds from its accepting handshake to its completion handshake.
  a_fmt_held :
  assert property (@(posedge clk)
      !rst_n || (dut.fmt_reg & dut.active_reg) == (fmt_reg & dut.active_reg));

  a_class_active :
  assert property (@(posedge clk) !rst_n || class_active == busy_classes);

  // STRENGTHENING INVARIANTS
  a_flags_match :
  assert property (@(posedge clk) !rst_n || flags_match);

  a_new_queue :
  assert property (@(posedge clk) !rst_n || new_queue_ok);

  a_cpl_queue :
  assert property (@(posedge clk) !rst_n || cpl_queue_ok);

  a_store :
  assert property (@(posedge clk) !rst_n || store_ok);

endmodule
