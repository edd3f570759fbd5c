// Synthesized netlist behind the ports of the RTL top, with output checks from reset on.

`include "pls_defs.vh"

module pls_ldpc_top #(
    parameter integer Z = 64,
    parameter integer NUM_CORES = 1,
    parameter integer BF_ENGINES = 1
) (
    input wire clk,
    input wire rst_n,

    // REGISTER PORT
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`PLS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`PLS_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        irq,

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

    // SENSE DATA IN
    input  wire                         s_sense_tvalid,
    output wire                         s_sense_tready,
    input  wire [                Z-1:0] s_sense_tdata,
    input  wire                         s_sense_tlast,
    input  wire [`PLS_SENSE_USER_W-1:0] s_sense_tuser,

    // DECODED DATA OUT
    output wire                  m_data_tvalid,
    input  wire                  m_data_tready,
    output wire [         Z-1:0] m_data_tdata,
    output wire                  m_data_tlast,
    output wire [`PLS_TAG_W-1:0] m_data_tid,
    output wire [`PLS_TAG_W-1:0] m_data_tuser,

    // WRITE PATH
    input  wire         s_wr_tvalid,
    output wire         s_wr_tready,
    input  wire [Z-1:0] s_wr_tdata,
    input  wire                      s_wr_tlast,
    input  wire [     `PLS_NS_W-1:0] s_wr_tuser,
    output wire                      m_wr_tvalid,
    input  wire                      m_wr_tready,
    output wire [             Z-1:0] m_wr_tdata,
    output wire                      m_wr_tlast,
    output wire [`PLS_WR_USER_W-1:0] m_wr_tuser
);

  localparam integer NETLIST_Z = 64;
  localparam integer NETLIST_CORES = 1;
  localparam integer NETLIST_BF_ENGINES = 1;

  // The netlist is built at one size only, so any other size is refused.
  initial begin
    if (Z != NETLIST_Z || NUM_CORES != NETLIST_CORES || BF_ENGINES != NETLIST_BF_ENGINES) begin
      $fatal(1, "netlist is built for Z = %0d, %0d core and %0d BF engine, not %0d, %0d and %0d",
             NETLIST_Z, NETLIST_CORES, NETLIST_BF_ENGINES, Z, NUM_CORES, BF_ENGINES);
    end
  end

  pls_ldpc_top_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .s_job_valid(s_job_valid),
      .s_job_ready(s_job_ready),
      .s_job_tag(s_job_tag),
      .s_job_die(s_job_die),
      .s_job_block(s_job_block),
      .s_job_page(s_job_page),
      .s_job_cw(s_job_cw),
      .s_job_class(s_job_class),
      .s_job_ns(s_job_ns),
      .m_cpl_valid(m_cpl_valid),
      .m_cpl_ready(m_cpl_ready),
      .m_cpl_tag(m_cpl_tag),
      .m_cpl_status(m_cpl_status),
      .m_cpl_step(m_cpl_step),
      .m_cpl_reads(m_cpl_reads),
      .m_cpl_flips(m_cpl_flips),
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
      .s_sense_tvalid(s_sense_tvalid),
      .s_sense_tready(s_sense_tready),
      .s_sense_tdata(s_sense_tdata),
      .s_sense_tlast(s_sense_tlast),
      .s_sense_tuser(s_sense_tuser),
      .m_data_tvalid(m_data_tvalid),
      .m_data_tready(m_data_tready),
      .m_data_tdata(m_data_tdata),
      .m_data_tlast(m_data_tlast),
      .m_data_tid(m_data_tid),
      .m_data_tuser(m_data_tuser),
      .s_wr_tvalid(s_wr_tvalid),
      .s_wr_tready(s_wr_tready),
      .s_wr_tdata(s_wr_tdata),
      .s_wr_tlast(s_wr_tlast),
      .s_wr_tuser(s_wr_tuser),
      .m_wr_tvalid(m_wr_tvalid),
      .m_wr_tready(m_wr_tready),
      .m_wr_tdata(m_wr_tdata),
      .m_wr_tlast(m_wr_tlast),
      .m_wr_tuser(m_wr_tuser)
  );

  // CONTROL OUTPUTS FROM RESET ON
  wire [12:0] handshakes = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq,
    s_job_ready,
    m_cpl_valid,
    m_rd_valid,
    s_sense_tready,
    m_data_tvalid,
    s_wr_tready,
    m_wr_tvalid
  };

  int unsigned cycles_checked = 0;
  int unsigned unknown_cycles = 0;
  int unsigned unknown_in_reset = 0;  // shows that the netlist started from x

  // Sampled at the clock edge, so the first check sees the outputs that reset left behind.
  always @(posedge clk) begin
    if (rst_n !== 1'b1 && $isunknown(handshakes)) begin
      unknown_in_reset++;
    end
    if (rst_n === 1'b1) begin
      cycles_checked++;
      if ($isunknown(
              handshakes
          ) || (s_axil_bvalid && $isunknown(
              s_axil_bresp
          )) || (s_axil_rvalid && $isunknown(
              s_axil_rresp
          )) || (m_cpl_valid && $isunknown(
              {m_cpl_tag, m_cpl_status, m_cpl_step, m_cpl_reads}
          )) || (m_rd_valid && $isunknown(
              {m_rd_id, m_rd_die, m_rd_soft, m_rd_mode}
          )) || (m_data_tvalid && $isunknown(
              {m_data_tlast, m_data_tid, m_data_tuser}
          )) || (m_wr_tvalid && $isunknown(
              m_wr_tlast
          ))) begin
        unknown_cycles++;
        if (unknown_cycles <= 10) begin
          $error("unknown control output after reset: valid and ready %b", handshakes);
        end
      end
    end
  end

  final begin
    $display("GATE control outputs unknown in %0d cycles of reset", unknown_in_reset);
    $display("GATE control outputs checked in %0d cycles after reset, %0d with an unknown value",
             cycles_checked, unknown_cycles);
  end

endmodule
