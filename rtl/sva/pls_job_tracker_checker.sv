// Handshakes, queue bounds and the one-completion-per-job rule of the job tracker.

`include "pls_defs.vh"

module pls_job_tracker_checker #(
    parameter integer DESC_W = `PLS_DIE_W + `PLS_BLOCK_W + `PLS_PAGE_W + `PLS_CW_W + `PLS_CLASS_W
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       cfg_enable,
    input wire [   `PLS_CLASSES-1:0] cfg_class_mode,
    input wire [   `PLS_CLASS_W-1:0] s_job_class,
    input wire [`PLS_NAMESPACES-1:0] cfg_ns_format,
    input wire [      `PLS_NS_W-1:0] s_job_ns,
    input wire                       s_job_valid,
    input wire                       s_job_ready,
    input wire [     `PLS_TAG_W-1:0] s_job_tag,
    input wire [         DESC_W-1:0] s_job_desc,
    input wire [     `PLS_TAG_W-1:0] lookup_tag,
    input wire [         DESC_W-1:0] lookup_desc,
    input wire                       m_cpl_valid,
    input wire                       m_cpl_ready,
    input wire [     `PLS_TAG_W-1:0] m_cpl_tag,
    input wire [  `PLS_STATUS_W-1:0] m_cpl_status,
    input wire [    `PLS_STEP_W-1:0] m_cpl_step,
    input wire [   `PLS_READS_W-1:0] m_cpl_reads,
    input wire [   `PLS_FLIPS_W-1:0] m_cpl_flips,
    input wire                       m_new_valid,
    input wire                       m_new_ready,
    input wire [     `PLS_TAG_W-1:0] m_new_tag,
    input wire                       m_new_mode,
    input wire                       m_new_fmt,
    input wire                       lookup_mode,
    input wire                       lookup_fmt,
    input wire [   `PLS_CLASSES-1:0] class_active,
    input wire [      `PLS_TAGS-1:0] mode_flags,
    input wire [      `PLS_TAGS-1:0] fmt_flags,
    input wire                       s_fin_valid,
    input wire                       s_fin_ready,
    input wire [     `PLS_TAG_W-1:0] s_fin_tag,
    input wire                       err_dup_tag,
    input wire [     `PLS_TAG_W-1:0] err_dup_tag_value,
    input wire [       `PLS_TAG_W:0] active_jobs,
    input wire [      `PLS_TAGS-1:0] active_flags,
    input wire [                2:0] new_queue_level,
    input wire [       `PLS_TAG_W:0] cpl_queue_level
);

  // RESET HISTORY
  // The edge that ends a reset cycle is disabled by the reset sampled before it, because
  // the simulator reads the disable condition after the edge.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  localparam [1:0] TAG_IDLE = 2'd0;
  localparam [1:0] TAG_ACTIVE = 2'd1;  // accepted, not finished
  localparam [1:0] TAG_FINISHED = 2'd2;  // finished, completion queued

  wire job_take = s_job_valid && s_job_ready;
  wire fin_take = s_fin_valid && s_fin_ready;
  wire cpl_take = m_cpl_valid && m_cpl_ready;

  // TAG STATE
  reg [1:0] tag_state[0:`PLS_TAGS-1];
  reg [`PLS_TAG_W:0] busy_count;
  integer tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
        tag_state[tag] <= TAG_IDLE;
      end
      busy_count <= '0;
    end else begin
      if (job_take && tag_state[s_job_tag] == TAG_IDLE) begin
        tag_state[s_job_tag] <= TAG_ACTIVE;
      end
      if (fin_take) begin
        tag_state[s_fin_tag] <= TAG_FINISHED;
      end
      if (cpl_take) begin
        tag_state[m_cpl_tag] <= TAG_IDLE;
      end
      busy_count <= busy_count + (job_take && tag_state[s_job_tag] == TAG_IDLE) - cpl_take;
    end
  end

  // NEW-JOB EVENTS, PROGRESS AND DESCRIPTORS
  wire new_take = m_new_valid && m_new_ready;
  wire job_new = job_take && tag_state[s_job_tag] == TAG_IDLE;
  reg [`PLS_TAGS-1:0] new_due_reg;  // new-job event not yet taken
  bit [31:0] cycle_reg;
  reg [31:0] new_cycle_reg[0:`PLS_TAGS-1];
  reg [31:0] finished_cycle_reg[0:`PLS_TAGS-1];
  reg [DESC_W-1:0] desc_reg[0:`PLS_TAGS-1];
  reg [`PLS_TAGS-1:0] mode_model_reg;  // CLASS_MODE bit of the class at acceptance
  reg [`PLS_TAGS-1:0] fmt_model_reg;  // NS_FORMAT bit of the namespace at acceptance
  reg [`PLS_CLASS_W-1:0] class_model_reg[0:`PLS_TAGS-1];
  reg lookup_due_reg;
  reg [`PLS_TAG_W-1:0] lookup_tag_reg;
  reg new_waits;
  reg finished_waits;

  always @(posedge clk) begin
    lookup_due_reg <= rst_n
        && (tag_state[lookup_tag] != TAG_IDLE || (job_new && s_job_tag == lookup_tag));
    lookup_tag_reg <= lookup_tag;
    if (!rst_n) begin
      new_due_reg <= {`PLS_TAGS{1'b0}};
      cycle_reg   <= 32'd0;
    end else begin
      cycle_reg <= cycle_reg + 32'd1;
      if (job_new) begin
        new_due_reg[s_job_tag]     <= 1'b1;
        new_cycle_reg[s_job_tag]   <= cycle_reg;
        desc_reg[s_job_tag]        <= s_job_desc;
        mode_model_reg[s_job_tag]  <= cfg_class_mode[s_job_class];
        fmt_model_reg[s_job_tag]   <= cfg_ns_format[s_job_ns];
        class_model_reg[s_job_tag] <= s_job_class;
      end
      if (new_take) begin
        new_due_reg[m_new_tag] <= 1'b0;
      end
      if (fin_take) begin
        finished_cycle_reg[s_fin_tag] <= cycle_reg;
      end
    end
  end

  always @* begin
    new_waits      = 1'b0;
    finished_waits = 1'b0;
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      if (new_due_reg[tag] && cycle_reg - new_cycle_reg[tag] >= 32'd2) new_waits = 1'b1;
      if (tag_state[tag] == TAG_FINISHED && cycle_reg - finished_cycle_reg[tag] >= 32'd2) begin
        finished_waits = 1'b1;
      end
    end
  end

  a_new_once :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && new_take |-> new_due_reg[m_new_tag]);

  a_new_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && new_waits |-> m_new_valid);

  a_cpl_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && finished_waits |-> m_cpl_valid);

  a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && lookup_due_reg |-> lookup_desc == desc_reg[lookup_tag_reg]);

  // CELL MODE AND ACTIVE CLASSES
  // The mode is the class's CLASS_MODE bit in the cycle of the accepting handshake, and it stays
  // with the tag until the completion handshake, whatever CLASS_MODE does meanwhile.
  reg [`PLS_CLASSES-1:0] class_busy;
  reg                    mode_held;
  reg                    mode_changed;
  reg                    qlc_busy;

  always @* begin
    class_busy   = '0;
    mode_held    = 1'b1;
    mode_changed = 1'b0;
    qlc_busy     = 1'b0;
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      if (tag_state[tag] != TAG_IDLE) begin
        class_busy[class_model_reg[tag]] = 1'b1;
        if (mode_flags[tag] != mode_model_reg[tag]) mode_held = 1'b0;
        if (cfg_class_mode[class_model_reg[tag]] != mode_model_reg[tag]) mode_changed = 1'b1;
        if (mode_model_reg[tag]) qlc_busy = 1'b1;
      end
    end
  end

  a_new_mode :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && new_take |-> m_new_mode == mode_model_reg[m_new_tag]);

  a_lookup_mode :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && lookup_due_reg |-> lookup_mode == mode_model_reg[lookup_tag_reg]);

  a_mode_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) mode_held);

  // The mode flags are control state, so a reset cycle clears every one of them.
  a_mode_reset :
  assert property (@(posedge clk) disable iff (!started) !rst_n |=> mode_flags == {`PLS_TAGS{1'b0}});

  a_class_active :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) class_active == class_busy);

  c_qlc_job :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) qlc_busy);

  c_mixed_modes :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) qlc_busy && (|(class_busy & ~cfg_class_mode)));

  // CLASS_MODE of a class written while a job of the class is active
  c_mode_changed_while_active :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) mode_changed);

  // CODEWORD FORMAT
  // The format is the namespace's NS_FORMAT bit in the cycle of the accepting handshake, and it
  // stays with the tag until the completion handshake, whatever NS_FORMAT does meanwhile.
  reg fmt_held;
  reg fmt_2k_busy;
  reg fmt_4k_busy;

  always @* begin
    fmt_held    = 1'b1;
    fmt_2k_busy = 1'b0;
    fmt_4k_busy = 1'b0;
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      if (tag_state[tag] != TAG_IDLE) begin
        if (fmt_flags[tag] != fmt_model_reg[tag]) fmt_held = 1'b0;
        if (fmt_model_reg[tag] == `PLS_FMT_2K) fmt_2k_busy = 1'b1;
        else fmt_4k_busy = 1'b1;
      end
    end
  end

  a_new_fmt :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && new_take |-> m_new_fmt == fmt_model_reg[m_new_tag]);

  a_lookup_fmt :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && lookup_due_reg |-> lookup_fmt == fmt_model_reg[lookup_tag_reg]);

  a_fmt_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) fmt_held);

  a_fmt_reset :
  assert property (@(posedge clk) disable iff (!started) !rst_n |=> fmt_flags == {`PLS_TAGS{1'b0}});

  c_mixed_formats :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) fmt_2k_busy && fmt_4k_busy);

  // A descriptor taken in the cycle in which its namespace's bit changes
  reg [`PLS_NAMESPACES-1:0] ns_format_last;

  always @(posedge clk) ns_format_last <= cfg_ns_format;

  c_format_write_at_handshake :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      job_new && cfg_ns_format[s_job_ns] != ns_format_last[s_job_ns]);

  c_all_classes_active :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) &class_active);

  // ONE COMPLETION PER ACCEPTED JOB
  a_fin_for_active :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && fin_take |-> tag_state[s_fin_tag] == TAG_ACTIVE);

  a_cpl_for_finished :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && cpl_take |-> tag_state[m_cpl_tag] == TAG_FINISHED);

  a_dup_flagged :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && job_take && tag_state[s_job_tag] != TAG_IDLE |=>
      err_dup_tag && err_dup_tag_value == $past(
      s_job_tag
  ));

  a_no_false_dup :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && !(job_take && tag_state[s_job_tag] != TAG_IDLE) |=> !err_dup_tag);

  a_active_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) active_jobs == busy_count);

  // QUEUES
  // The completion queue holds one entry per active tag at most, so it never refuses a finish.
  a_fin_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_fin_valid |-> s_fin_ready);

  a_job_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_job_ready |-> cfg_enable);

  // QUEUE LEVELS
  // The formal proof needs these to close its induction. Each queue holds one entry per tag of
  // its kind, so neither can overflow.
  reg [`PLS_TAGS-1:0] busy_flags;
  reg [ `PLS_TAG_W:0] finished_count;
  reg [ `PLS_TAG_W:0] new_count;

  always @* begin
    busy_flags = '0;
    finished_count = '0;
    new_count = '0;
    for (tag = 0; tag < `PLS_TAGS; tag = tag + 1) begin
      busy_flags[tag] = tag_state[tag] != TAG_IDLE;
      finished_count = finished_count + (tag_state[tag] == TAG_FINISHED);
      new_count = new_count + new_due_reg[tag];
    end
  end

  a_active_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) active_flags == busy_flags);

  a_new_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) new_queue_level == new_count);

  a_cpl_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) cpl_queue_level == finished_count);

  // HANDSHAKES
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_job_ready && !m_cpl_valid && !m_new_valid && !s_fin_ready);

  a_idle_classes :
  assert property (@(posedge clk) disable iff (!started) !rst_n |=> class_active == '0);

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_cpl_valid && !m_cpl_ready |=> m_cpl_valid && $stable(
      {m_cpl_tag, m_cpl_status, m_cpl_step, m_cpl_reads, m_cpl_flips}
  ));

  a_new_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rst_n && m_new_valid && !m_new_ready |=> m_new_valid && $stable(
      {m_new_tag, m_new_mode, m_new_fmt}
  ));

endmodule

bind pls_job_tracker pls_job_tracker_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_enable(cfg_enable),
    .cfg_class_mode(cfg_class_mode),
    .s_job_class(s_job_class),
    .cfg_ns_format(cfg_ns_format),
    .s_job_ns(s_job_ns),
    .s_job_valid(s_job_valid),
    .s_job_ready(s_job_ready),
    .s_job_tag(s_job_tag),
    .s_job_desc({s_job_die, s_job_block, s_job_page, s_job_cw, s_job_class}),
    .lookup_tag(lookup_tag),
    .lookup_desc({lookup_die, lookup_block, lookup_page, lookup_cw, lookup_class}),
    .m_cpl_valid(m_cpl_valid),
    .m_cpl_ready(m_cpl_ready),
    .m_cpl_tag(m_cpl_tag),
    .m_cpl_status(m_cpl_status),
    .m_cpl_step(m_cpl_step),
    .m_cpl_reads(m_cpl_reads),
    .m_cpl_flips(m_cpl_flips),
    .m_new_valid(m_new_valid),
    .m_new_ready(m_new_ready),
    .m_new_tag(m_new_tag),
    .m_new_mode(m_new_mode),
    .m_new_fmt(m_new_fmt),
    .lookup_mode(lookup_mode),
    .lookup_fmt(lookup_fmt),
    .class_active(class_active),
    .mode_flags(mode_reg),
    .fmt_flags(fmt_reg),
    .s_fin_valid(s_fin_valid),
    .s_fin_ready(s_fin_ready),
    .s_fin_tag(s_fin_tag),
    .err_dup_tag(err_dup_tag),
    .err_dup_tag_value(err_dup_tag_value),
    .active_jobs(active_jobs),
    .active_flags(active_reg),
    .new_queue_level(u_new_fifo.count_reg),
    .cpl_queue_level(u_cpl_fifo.count_reg)
);
