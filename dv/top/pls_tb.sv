// Top-level testbench of the read-recovery block with its three neighbors.

`include "pls_defs.vh"

module pls_tb #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 1,
    parameter integer BF_ENGINES = 2
);

  import pls_tb_pkg::*;

  // CLOCK AND RESET
  reg clk;
  reg rst_n;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
  end
  always #1 clk = ~clk;

  always @(posedge clk) rst_n <= !reset_request;

  // The block samples rst_n, so it is in reset in each cycle after a cycle with rst_n low.
  bit block_reset = 1'b1;
  always @(posedge clk) block_reset <= !rst_n;

  // The block's reset register holds no value before the first clock edge, so the ports are
  // checked from the second edge on.
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // The neighbors go quiet with rst_n. With neighbors_wait set they stay quiet through the first
  // cycle with rst_n high and start in the first normal cycle.
  bit  neighbors_wait = 1'b0;
  wire neighbors_quiet = reset_request || (neighbors_wait && !rst_n);

  // Counted at the falling edge so that every process at the rising edge reads one value.
  always @(negedge clk) cycle++;

  // REGISTER PORT
  reg                         axil_awvalid;
  wire                        axil_awready;
  reg  [`PLS_AXIL_ADDR_W-1:0] axil_awaddr;
  reg                         axil_wvalid;
  wire                        axil_wready;
  reg  [                31:0] axil_wdata;
  reg  [                 3:0] axil_wstrb;
  wire                        axil_bvalid;
  reg                         axil_bready;
  wire [                 1:0] axil_bresp;
  reg                         axil_arvalid;
  wire                        axil_arready;
  reg  [`PLS_AXIL_ADDR_W-1:0] axil_araddr;
  wire                        axil_rvalid;
  reg                         axil_rready;
  wire [                31:0] axil_rdata;
  wire [                 1:0] axil_rresp;
  wire                        irq;

  // JOB DESCRIPTORS
  reg                     job_valid;
  wire                    job_ready;
  reg  [  `PLS_TAG_W-1:0] job_tag;
  reg  [  `PLS_DIE_W-1:0] job_die;
  reg  [`PLS_BLOCK_W-1:0] job_block;
  reg  [ `PLS_PAGE_W-1:0] job_page;
  reg  [   `PLS_CW_W-1:0] job_cw;
  reg  [`PLS_CLASS_W-1:0] job_class;
  reg  [   `PLS_NS_W-1:0] job_ns;

  // COMPLETIONS
  wire                     cpl_valid;
  wire                     cpl_ready;
  wire [   `PLS_TAG_W-1:0] cpl_tag;
  wire [`PLS_STATUS_W-1:0] cpl_status;
  wire [  `PLS_STEP_W-1:0] cpl_step;
  wire [ `PLS_READS_W-1:0] cpl_reads;
  wire [ `PLS_FLIPS_W-1:0] cpl_flips;

  // READ REQUESTS
  wire                      rd_valid;
  wire                      rd_ready;
  wire [   `PLS_RID_W-1:0]  rd_id;
  wire [   `PLS_DIE_W-1:0]  rd_die;
  wire [ `PLS_BLOCK_W-1:0]  rd_block;
  wire [  `PLS_PAGE_W-1:0]  rd_page;
  wire [    `PLS_CW_W-1:0]  rd_cw;
  wire                      rd_soft;
  wire [`PLS_OFFSET_W-1:0]  rd_soft_delta;
  wire [`PLS_OFFSETS_W-1:0] rd_offsets;
  wire                      rd_mode;
  wire                      rd_fmt;

  // SENSE DATA
  wire                         sense_tvalid;
  wire                         sense_tready;
  wire [                Z-1:0] sense_tdata;
  wire                         sense_tlast;
  wire [`PLS_SENSE_USER_W-1:0] sense_tuser;

  // DECODED DATA
  wire                  data_tvalid;
  wire                  data_tready;
  wire [         Z-1:0] data_tdata;
  wire                  data_tlast;
  wire [`PLS_TAG_W-1:0] data_tid;
  wire [`PLS_TAG_W-1:0] data_tuser;

  // WRITE PATH
  reg          wr_in_tvalid;
  wire         wr_in_tready;
  reg  [Z-1:0] wr_in_tdata;
  reg          wr_in_tlast;
  reg  [`PLS_NS_W-1:0] wr_in_tuser;
  wire         wr_out_tvalid;
  reg          wr_out_tready;
  wire [Z-1:0] wr_out_tdata;
  wire         wr_out_tlast;
  wire [`PLS_WR_USER_W-1:0] wr_out_tuser;

  // DESIGN UNDER TEST
  pls_ldpc_top #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_awaddr(axil_awaddr),
      .s_axil_wvalid(axil_wvalid),
      .s_axil_wready(axil_wready),
      .s_axil_wdata(axil_wdata),
      .s_axil_wstrb(axil_wstrb),
      .s_axil_bvalid(axil_bvalid),
      .s_axil_bready(axil_bready),
      .s_axil_bresp(axil_bresp),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_araddr(axil_araddr),
      .s_axil_rvalid(axil_rvalid),
      .s_axil_rready(axil_rready),
      .s_axil_rdata(axil_rdata),
      .s_axil_rresp(axil_rresp),
      .irq(irq),
      .s_job_valid(job_valid),
      .s_job_ready(job_ready),
      .s_job_tag(job_tag),
      .s_job_die(job_die),
      .s_job_block(job_block),
      .s_job_page(job_page),
      .s_job_cw(job_cw),
      .s_job_class(job_class),
      .s_job_ns(job_ns),
      .m_cpl_valid(cpl_valid),
      .m_cpl_ready(cpl_ready),
      .m_cpl_tag(cpl_tag),
      .m_cpl_status(cpl_status),
      .m_cpl_step(cpl_step),
      .m_cpl_reads(cpl_reads),
      .m_cpl_flips(cpl_flips),
      .m_rd_valid(rd_valid),
      .m_rd_ready(rd_ready),
      .m_rd_id(rd_id),
      .m_rd_die(rd_die),
      .m_rd_block(rd_block),
      .m_rd_page(rd_page),
      .m_rd_cw(rd_cw),
      .m_rd_soft(rd_soft),
      .m_rd_soft_delta(rd_soft_delta),
      .m_rd_offsets(rd_offsets),
      .m_rd_mode(rd_mode),
      .m_rd_fmt(rd_fmt),
      .s_sense_tvalid(sense_tvalid),
      .s_sense_tready(sense_tready),
      .s_sense_tdata(sense_tdata),
      .s_sense_tlast(sense_tlast),
      .s_sense_tuser(sense_tuser),
      .m_data_tvalid(data_tvalid),
      .m_data_tready(data_tready),
      .m_data_tdata(data_tdata),
      .m_data_tlast(data_tlast),
      .m_data_tid(data_tid),
      .m_data_tuser(data_tuser),
      .s_wr_tvalid(wr_in_tvalid),
      .s_wr_tready(wr_in_tready),
      .s_wr_tdata(wr_in_tdata),
      .s_wr_tlast(wr_in_tlast),
      .s_wr_tuser(wr_in_tuser),
      .m_wr_tvalid(wr_out_tvalid),
      .m_wr_tready(wr_out_tready),
      .m_wr_tdata(wr_out_tdata),
      .m_wr_tlast(wr_out_tlast),
      .m_wr_tuser(wr_out_tuser)
  );

  // NEIGHBORS
  pls_tb_channel #(
      .Z(Z)
  ) u_channel (
      .clk(clk),
      .quiet(neighbors_quiet),
      .s_rd_valid(rd_valid),
      .s_rd_ready(rd_ready),
      .s_rd_id(rd_id),
      .s_rd_die(rd_die),
      .s_rd_block(rd_block),
      .s_rd_page(rd_page),
      .s_rd_cw(rd_cw),
      .s_rd_soft(rd_soft),
      .s_rd_soft_delta(rd_soft_delta),
      .s_rd_offsets(rd_offsets),
      .s_rd_mode(rd_mode),
      .s_rd_fmt(rd_fmt),
      .m_sense_tvalid(sense_tvalid),
      .m_sense_tready(sense_tready),
      .m_sense_tdata(sense_tdata),
      .m_sense_tlast(sense_tlast),
      .m_sense_tuser(sense_tuser)
  );

  pls_tb_bufmgr u_bufmgr (
      .clk(clk),
      .quiet(neighbors_quiet),
      .s_data_tvalid(data_tvalid),
      .s_data_tready(data_tready),
      .s_cpl_valid(cpl_valid),
      .s_cpl_ready(cpl_ready)
  );

  pls_tb_scoreboard #(
      .Z(Z)
  ) u_scoreboard (
      .clk(clk),
      .block_reset(block_reset),
      .data_tvalid(data_tvalid),
      .data_tready(data_tready),
      .data_tdata(data_tdata),
      .data_tlast(data_tlast),
      .data_tid(data_tid),
      .data_tuser(data_tuser),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_tag(cpl_tag),
      .cpl_status(cpl_status),
      .cpl_step(cpl_step),
      .cpl_reads(cpl_reads),
      .cpl_flips(cpl_flips)
  );

  pls_tb_port_checker #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) u_port_checker (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_awaddr(axil_awaddr),
      .s_axil_wvalid(axil_wvalid),
      .s_axil_wready(axil_wready),
      .s_axil_wdata(axil_wdata),
      .s_axil_wstrb(axil_wstrb),
      .s_axil_bvalid(axil_bvalid),
      .s_axil_bready(axil_bready),
      .s_axil_bresp(axil_bresp),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_araddr(axil_araddr),
      .s_axil_rvalid(axil_rvalid),
      .s_axil_rready(axil_rready),
      .s_axil_rdata(axil_rdata),
      .s_axil_rresp(axil_rresp),
      .irq(irq),
      .s_job_valid(job_valid),
      .s_job_ready(job_ready),
      .s_job_tag(job_tag),
      .s_job_ns(job_ns),
      .m_cpl_valid(cpl_valid),
      .m_cpl_ready(cpl_ready),
      .m_cpl_tag(cpl_tag),
      .m_cpl_status(cpl_status),
      .m_cpl_step(cpl_step),
      .m_cpl_reads(cpl_reads),
      .m_cpl_flips(cpl_flips),
      .m_rd_valid(rd_valid),
      .m_rd_ready(rd_ready),
      .m_rd_id(rd_id),
      .m_rd_die(rd_die),
      .m_rd_block(rd_block),
      .m_rd_page(rd_page),
      .m_rd_cw(rd_cw),
      .m_rd_soft(rd_soft),
      .m_rd_soft_delta(rd_soft_delta),
      .m_rd_offsets(rd_offsets),
      .m_rd_mode(rd_mode),
      .m_rd_fmt(rd_fmt),
      .s_sense_tvalid(sense_tvalid),
      .s_sense_tready(sense_tready),
      .s_sense_tlast(sense_tlast),
      .s_sense_tuser(sense_tuser),
      .m_data_tvalid(data_tvalid),
      .m_data_tready(data_tready),
      .m_data_tdata(data_tdata),
      .m_data_tlast(data_tlast),
      .m_data_tid(data_tid),
      .m_data_tuser(data_tuser),
      .s_wr_tvalid(wr_in_tvalid),
      .s_wr_tready(wr_in_tready),
      .s_wr_tdata(wr_in_tdata),
      .s_wr_tlast(wr_in_tlast),
      .s_wr_tuser(wr_in_tuser),
      .m_wr_tvalid(wr_out_tvalid),
      .m_wr_tready(wr_out_tready),
      .m_wr_tdata(wr_out_tdata),
      .m_wr_tlast(wr_out_tlast),
      .m_wr_tuser(wr_out_tuser)
  );

  // JOB DRIVER
  job_t job_current;
  int   job_valid_pct;

  always @(posedge clk) begin
    if (neighbors_quiet) begin
      job_valid <= 1'b0;
    end else begin
      bit free;
      free = !job_valid;
      if (job_valid && job_ready) begin
        if (job_current.duplicate) begin
          duplicates_sent++;
        end else begin
          if (expected.exists(int'(job_current.tag)))
            error($sformatf("testbench sent tag %0d while it was active", job_current.tag));
          expected[int'(job_current.tag)] = job_current.expected;
          reads_by_tag[int'(job_current.tag)] = 0;
          job_mode[int'(job_current.tag)] = class_mode_at(int'(job_current.block_class), cycle);
          job_fmt[int'(job_current.tag)] = ns_format_at(int'(job_current.ns), cycle);
          jobs_by_fmt[job_fmt[int'(job_current.tag)]]++;
          if (job_current.expected.fmt >= 0 &&
              job_fmt[int'(job_current.tag)] != job_current.expected.fmt)
            error($sformatf("tag %0d of namespace %0d accepted in format %s, its expectation is for %s",
                            job_current.tag, job_current.ns,
                            fmt_name(job_fmt[int'(job_current.tag)]),
                            fmt_name(job_current.expected.fmt)));
          if (job_current.expected.mode >= 0 &&
              job_mode[int'(job_current.tag)] != job_current.expected.mode)
            error($sformatf("tag %0d of class %0d accepted in mode %0d, its expectation is for mode %0d",
                            job_current.tag, job_current.block_class,
                            job_mode[int'(job_current.tag)], job_current.expected.mode));
          bf_trail_seen.delete(int'(job_current.tag));
        end
        jobs_accepted++;
        free = 1;
      end
      if (free && job_queue.size() > 0 && $urandom_range(99, 0) < job_valid_pct) begin
        job_current = job_queue.pop_front();
        job_valid <= 1'b1;
        job_tag <= job_current.tag;
        job_die <= job_current.die;
        job_block <= job_current.block;
        job_page <= job_current.page;
        job_cw <= job_current.cw;
        job_class <= job_current.block_class;
        job_ns <= job_current.ns;
      end else if (free) begin
        job_valid <= 1'b0;
      end
    end
  end

  // BIT-FLIPPING ENGINES
  // Engine states and results are read inside the block, to count the cases the tests aim at
  // and to compare each decode's engine, iterations and fallback with the model. A synthesized
  // netlist has no such names, so the gate-level build leaves them out.
  wire [BF_ENGINES-1:0] bf_busy;
  wire [BF_ENGINES-1:0] bf_no_buffer;
  wire [ NUM_CORES-1:0] core_busy;
  wire                  bf_waiting;
  wire                  dec_taken;
  wire [`PLS_TAG_W-1:0] dec_tag;
  wire                  verdict_valid;
  wire [`PLS_TAG_W-1:0] verdict_tag;
  wire                  verdict_pass;
  longint               fallback_cores_busy;  // fallbacks while every core decodes

`ifndef PLS_GATE_LEVEL
  initial bf_observed = 1;

  assign bf_waiting = u_dut.u_dispatch.bf_waiting;
  assign dec_taken = u_dut.u_dispatch.s_dec_valid && u_dut.u_dispatch.s_dec_ready;
  assign dec_tag = u_dut.u_dispatch.s_dec_tag;
  assign verdict_valid = u_dut.u_dispatch.s_bver_valid;
  assign verdict_tag = u_dut.u_dispatch.s_bver_tag;
  assign verdict_pass = u_dut.u_dispatch.s_bver_pass;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_watch
    assign core_busy[core] = u_dut.g_core[core].u_core.u_request.state_reg == 2'd1;
  end

  for (genvar engine = 0; engine < BF_ENGINES; engine++) begin : g_bf_watch
    wire                  request = u_dut.g_bf[engine].u_bf.s_req_valid
        && u_dut.g_bf[engine].u_bf.s_req_ready;
    wire                  result = u_dut.g_bf[engine].u_bf.m_res_valid;
    wire [`PLS_TAG_W-1:0] result_tag = u_dut.g_bf[engine].u_bf.m_res_tag;
    wire                  converged = u_dut.g_bf[engine].u_bf.m_res_converged;
    wire [`PLS_BF_ITER_W-1:0] iterations = u_dut.g_bf[engine].u_bf.m_res_iterations;
    longint               started[$];

    assign bf_busy[engine] = u_dut.g_bf[engine].u_bf.busy;
    assign bf_no_buffer[engine] = u_dut.g_bf[engine].u_bf.idle_no_buffer;

    always @(posedge clk) begin
      if (block_reset) begin
        started.delete();
      end else begin
        if (request) begin
          bf_requests_seen++;
          bf_request_cycles.push_back(cycle);
          started.push_back(cycle);
        end
        if (bf_busy[engine]) bf_busy_cycles++;
        if (result) begin
          int tag;
          tag = int'(result_tag);
          bf_results_seen++;
          if (!bf_trail_seen.exists(tag)) bf_trail_seen[tag] = "";
          if (converged) begin
            bf_converged_seen++;
            bf_trail_seen[tag] = {bf_trail_seen[tag], $sformatf("c%0d", iterations)};
          end else begin
            bf_fallbacks_seen++;
            bf_fallback_cycles.push_back(cycle);
            if (&core_busy) fallback_cores_busy++;
            bf_trail_seen[tag] = {bf_trail_seen[tag], $sformatf("n%0d ", iterations)};
          end
          if (trace)
            $display("TRACE %0d engine %0d result tag %0d converged %0b iterations %0d", cycle,
                     engine, tag, converged, iterations);
          if (started.size() == 0) begin
            error($sformatf("engine %0d gave a result for tag %0d without a request", engine, tag));
          end else begin
            longint took;
            took = cycle - started.pop_front();
            bf_request_to_result += took;
            // the model counts the engine's cycles, and the block may add a fixed latency
            if (expected.exists(tag) && expected[tag].bf_cycles > 0 && expected[tag].check_bf) begin
              int offset;
              offset = int'(took) - expected[tag].bf_cycles;
              if (bf_offset_count == 0 || offset < bf_offset_least) bf_offset_least = offset;
              if (bf_offset_count == 0 || offset > bf_offset_most) bf_offset_most = offset;
              bf_offset_count++;
            end
          end
        end
      end
    end
  end

  // The registers count the dispatcher's increments, which may lag the engine results.
  wire                  decode_counted = u_dut.u_dispatch.bf_decode_inc;
  wire [           1:0] fallbacks_counted = u_dut.u_dispatch.bf_fallback_inc;

  always @(posedge clk) begin
    if (!block_reset) begin
      if (decode_counted) bf_decode_counted.push_back(cycle);
      for (int index = 0; index < int'(fallbacks_counted); index++) bf_fallback_counted.push_back(cycle);
      if (&bf_busy) bf_all_busy_cycles++;
      if (bf_waiting) bf_waiting_cycles++;
      if (bf_waiting && |bf_no_buffer) bf_no_buffer_waiting_cycles++;
      if (bf_waiting && &bf_no_buffer) bf_all_full_waiting_cycles++;
      if (verdict_valid) begin
        int tag;
        tag = int'(verdict_tag);
        if (!bf_trail_seen.exists(tag)) bf_trail_seen[tag] = "";
        bf_trail_seen[tag] = {bf_trail_seen[tag], verdict_pass ? "p " : "f "};
        if (!verdict_pass) begin
          bf_fallbacks_seen++;
          bf_fallback_cycles.push_back(cycle);
          bf_check_fails_seen++;
          if (&core_busy) fallback_cores_busy++;
        end
        if (trace) $display("TRACE %0d verdict tag %0d pass %0b", cycle, tag, verdict_pass);
      end
    end
  end

`endif

  // REGISTER WRITES AND DECODE REQUESTS INTO THE MODEL
  // A request is sampled before a write that takes effect in its cycle, so one process
  // handles both, in that order.
  bit                        port_address_done;
  bit [`PLS_AXIL_ADDR_W-1:0] port_address;
  bit                        port_data_done;
  bit [                31:0] port_data;
  bit [                 3:0] port_strobe;
  bit [`PLS_AXIL_ADDR_W-1:0] port_word;

  always @(posedge clk) begin
    if (block_reset) begin
      port_address_done = 0;
      port_data_done = 0;
      bf_request_cycles.delete();
      bf_fallback_cycles.delete();
      bf_decode_counted.delete();
      bf_fallback_counted.delete();
      bf_decodes_cleared_at = 0;
      bf_fallbacks_cleared_at = 0;
      mirror_block_reset();
      soft_step_reset();
      if (mirror_at_port) pls_cfg_reset();
    end else begin
`ifndef PLS_GATE_LEVEL
      if (dec_taken) dispatch_cycle[int'(dec_tag)] = cycle;
      if (dec_taken && sample_at_dispatch && expected.exists(int'(dec_tag)) &&
          expected[int'(dec_tag)].raw_handle >= 0) begin
        expect_t want;
        want = expected[int'(dec_tag)];
        expect_decode(want.raw_handle, want.weight, want);
        expected[int'(dec_tag)] = want;
        bf_dispatch_samples++;
        if (want.bf_trail == "") bf_sampled[2]++;
        else if (want.bf_trail[want.bf_trail.len()-2] == "p") bf_sampled[0]++;
        else bf_sampled[1]++;
        if (trace)
          $display("TRACE %0d dispatch tag %0d: model %s, BF %s", cycle, dec_tag,
                   status_name(want.status), want.bf_trail);
      end
`endif
      if (axil_awvalid && axil_awready) begin
        port_address_done = 1;
        port_address = axil_awaddr;
      end
      if (axil_wvalid && axil_wready) begin
        port_data_done = 1;
        port_data = axil_wdata;
        port_strobe = axil_wstrb;
      end
      if (port_address_done && port_data_done) begin
        // a descriptor in this cycle takes the mode before the write
        port_word = port_address & ~`PLS_AXIL_ADDR_W'(3);
        if (port_word == `PLS_REG_CLASS_MODE && port_strobe[0])
          class_mode_port_write(port_data, cycle);
        if (port_word == `PLS_REG_NS_FORMAT)
          ns_format_port_write(strobe_merge(cfg_ns_format, port_data, port_strobe), cycle);
        soft_step_port_write(port_word, port_data, port_strobe, cycle);
        // a partial strobe changes neither a retry entry nor a staging register
        if (mirror_at_port && (port_strobe == 4'hF ||
                               !(port_word >= `PLS_REG_RETRY_BASE && port_word < `PLS_REG_STATS_BASE ||
                                 port_word >= `PLS_REG_RETRY_EXT_BASE)))
          mirror_register_write(port_address, port_data);
        if (trace) $display("TRACE %0d register write 0x%04h = 0x%08h", cycle, port_address, port_data);
        // the write takes effect in the next cycle
        write_effect_cycle = cycle + 1;
        if (port_address == `PLS_REG_BF_DECODES) bf_decodes_cleared_at = cycle + 1;
        if (port_address == `PLS_REG_BF_FALLBACKS) bf_fallbacks_cleared_at = cycle + 1;
        port_address_done = 0;
        port_data_done = 0;
      end
    end
  end

  // FIRMWARE
  `include "pls_tb_firmware.svh"

  // TESTS
  `include "pls_tb_tests.svh"
  `include "pls_tb_tests_write.svh"
  `include "pls_tb_tests_stats.svh"
  `include "pls_tb_tests_soft.svh"
  `include "pls_tb_tests_rebuild.svh"
  `include "pls_tb_tests_corners.svh"
  `include "pls_tb_tests_short_reset.svh"
  `include "pls_tb_tests_bf.svh"
  `include "pls_tb_tests_bounds.svh"
  `include "pls_tb_tests_settings.svh"
  `include "pls_tb_tests_settings_decode.svh"
  `include "pls_tb_tests_settings_io.svh"
  `include "pls_tb_tests_qlc.svh"
  `include "pls_tb_tests_qlc_review.svh"
  `include "pls_tb_tests_qlc_soft.svh"
  `include "pls_tb_tests_sticky.svh"
  `include "pls_tb_tests_fmt2k.svh"
  `include "pls_tb_tests_event_burst.svh"
  `include "pls_tb_tests_release_hol.svh"
  `include "pls_tb_tests_release_hol_bf.svh"

endmodule
