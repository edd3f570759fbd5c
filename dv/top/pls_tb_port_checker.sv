// Handshake and reset assertions on every port of the block.

`include "pls_defs.vh"
`include "pls_seq_row.vh"

module pls_tb_port_checker #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 1,
    parameter integer BF_ENGINES = 1
) (
    input wire clk,
    input wire rst_n,

    // REGISTER PORT
    input wire                        s_axil_awvalid,
    input wire                        s_axil_awready,
    input wire [`PLS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire                        s_axil_wvalid,
    input wire                        s_axil_wready,
    input wire [                31:0] s_axil_wdata,
    input wire [                 3:0] s_axil_wstrb,
    input wire                        s_axil_bvalid,
    input wire                        s_axil_bready,
    input wire [                 1:0] s_axil_bresp,
    input wire                        s_axil_arvalid,
    input wire                        s_axil_arready,
    input wire [`PLS_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire                        s_axil_rvalid,
    input wire                        s_axil_rready,
    input wire [                31:0] s_axil_rdata,
    input wire [                 1:0] s_axil_rresp,
    input wire                        irq,

    // JOB DESCRIPTORS
    input wire                  s_job_valid,
    input wire                  s_job_ready,
    input wire [`PLS_TAG_W-1:0] s_job_tag,
    input wire [ `PLS_NS_W-1:0] s_job_ns,

    // COMPLETIONS
    input wire                     m_cpl_valid,
    input wire                     m_cpl_ready,
    input wire [   `PLS_TAG_W-1:0] m_cpl_tag,
    input wire [`PLS_STATUS_W-1:0] m_cpl_status,
    input wire [  `PLS_STEP_W-1:0] m_cpl_step,
    input wire [ `PLS_READS_W-1:0] m_cpl_reads,
    input wire [ `PLS_FLIPS_W-1:0] m_cpl_flips,

    // READ REQUESTS
    input wire                      m_rd_valid,
    input wire                      m_rd_ready,
    input wire [   `PLS_RID_W-1:0]  m_rd_id,
    input wire [   `PLS_DIE_W-1:0]  m_rd_die,
    input wire [ `PLS_BLOCK_W-1:0]  m_rd_block,
    input wire [  `PLS_PAGE_W-1:0]  m_rd_page,
    input wire [    `PLS_CW_W-1:0]  m_rd_cw,
    input wire                      m_rd_soft,
    input wire [ `PLS_OFFSET_W-1:0] m_rd_soft_delta,
    input wire [`PLS_OFFSETS_W-1:0] m_rd_offsets,
    input wire                      m_rd_mode,
    input wire                      m_rd_fmt,

    // SENSE DATA IN
    input wire                         s_sense_tvalid,
    input wire                         s_sense_tready,
    input wire                         s_sense_tlast,
    input wire [`PLS_SENSE_USER_W-1:0] s_sense_tuser,

    // DECODED DATA OUT
    input wire                  m_data_tvalid,
    input wire                  m_data_tready,
    input wire [         Z-1:0] m_data_tdata,
    input wire                  m_data_tlast,
    input wire [`PLS_TAG_W-1:0] m_data_tid,
    input wire [`PLS_TAG_W-1:0] m_data_tuser,

    // WRITE PATH
    input wire         s_wr_tvalid,
    input wire         s_wr_tready,
    input wire [Z-1:0] s_wr_tdata,
    input wire         s_wr_tlast,
    input wire [`PLS_NS_W-1:0] s_wr_tuser,
    input wire         m_wr_tvalid,
    input wire         m_wr_tready,
    input wire [Z-1:0] m_wr_tdata,
    input wire         m_wr_tlast,
    input wire [`PLS_WR_USER_W-1:0] m_wr_tuser
);

  // BLOCK RESET
  // The block registers rst_n, so it is in reset in every cycle that follows a cycle with rst_n
  // low. That runs from the second cycle of rst_n low to the first cycle with rst_n high, and a
  // single cycle of rst_n low gives one cycle of reset. No check looks at the cycle before the
  // first clock edge.
  bit started_reg = 1'b0;
  bit in_reset_reg = 1'b1;

  always @(posedge clk) begin
    started_reg  <= 1'b1;
    in_reset_reg <= !rst_n;
  end

  // OUTPUTS IN RESET
  a_reset_s_axil_awready :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !s_axil_awready)
  else begin
    $error("s_axil_awready high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_s_axil_wready :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !s_axil_wready)
  else begin
    $error("s_axil_wready high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_s_axil_bvalid :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !s_axil_bvalid)
  else begin
    $error("s_axil_bvalid high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_s_axil_arready :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !s_axil_arready)
  else begin
    $error("s_axil_arready high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_s_axil_rvalid :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !s_axil_rvalid)
  else begin
    $error("s_axil_rvalid high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_s_job_ready :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !s_job_ready)
  else begin
    $error("s_job_ready high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_m_cpl_valid :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !m_cpl_valid)
  else begin
    $error("m_cpl_valid high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_m_rd_valid :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !m_rd_valid)
  else begin
    $error("m_rd_valid high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_s_sense_tready :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !s_sense_tready)
  else begin
    $error("s_sense_tready high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_m_data_tvalid :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !m_data_tvalid)
  else begin
    $error("m_data_tvalid high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_s_wr_tready :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !s_wr_tready)
  else begin
    $error("s_wr_tready high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_m_wr_tvalid :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !m_wr_tvalid)
  else begin
    $error("m_wr_tvalid high in reset");
    pls_tb_pkg::errors++;
  end

  a_reset_irq :
  assert property (@(posedge clk) started_reg && in_reset_reg |-> !irq)
  else begin
    $error("irq high in reset");
    pls_tb_pkg::errors++;
  end

  // KNOWN CONTROL OUTPUTS
  a_known_s_axil_awready :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(s_axil_awready))
  else begin
    $error("s_axil_awready unknown");
    pls_tb_pkg::errors++;
  end

  a_known_s_axil_wready :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(s_axil_wready))
  else begin
    $error("s_axil_wready unknown");
    pls_tb_pkg::errors++;
  end

  a_known_s_axil_bvalid :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(s_axil_bvalid))
  else begin
    $error("s_axil_bvalid unknown");
    pls_tb_pkg::errors++;
  end

  a_known_s_axil_arready :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(s_axil_arready))
  else begin
    $error("s_axil_arready unknown");
    pls_tb_pkg::errors++;
  end

  a_known_s_axil_rvalid :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(s_axil_rvalid))
  else begin
    $error("s_axil_rvalid unknown");
    pls_tb_pkg::errors++;
  end

  a_known_s_job_ready :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(s_job_ready))
  else begin
    $error("s_job_ready unknown");
    pls_tb_pkg::errors++;
  end

  a_known_m_cpl_valid :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(m_cpl_valid))
  else begin
    $error("m_cpl_valid unknown");
    pls_tb_pkg::errors++;
  end

  a_known_m_rd_valid :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(m_rd_valid))
  else begin
    $error("m_rd_valid unknown");
    pls_tb_pkg::errors++;
  end

  a_known_s_sense_tready :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(s_sense_tready))
  else begin
    $error("s_sense_tready unknown");
    pls_tb_pkg::errors++;
  end

  a_known_m_data_tvalid :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(m_data_tvalid))
  else begin
    $error("m_data_tvalid unknown");
    pls_tb_pkg::errors++;
  end

  a_known_s_wr_tready :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(s_wr_tready))
  else begin
    $error("s_wr_tready unknown");
    pls_tb_pkg::errors++;
  end

  a_known_m_wr_tvalid :
  assert property (@(posedge clk) started_reg && !in_reset_reg |-> !$isunknown(m_wr_tvalid))
  else begin
    $error("m_wr_tvalid unknown");
    pls_tb_pkg::errors++;
  end

  // HELD UNTIL ACCEPTED, BLOCK OUTPUTS
  // An offer may be withdrawn only as the block enters reset, in the cycle after rst_n is low.
  a_cpl_hold :
  assert property (@(posedge clk)
      rst_n && m_cpl_valid && !m_cpl_ready |=> m_cpl_valid &&
      $stable({m_cpl_tag, m_cpl_status, m_cpl_step, m_cpl_reads, m_cpl_flips}))
  else begin
    $error("completion dropped or changed before it was accepted");
    pls_tb_pkg::errors++;
  end

  a_rd_hold :
  assert property (@(posedge clk)
      rst_n && m_rd_valid && !m_rd_ready |=> m_rd_valid &&
      $stable({m_rd_id, m_rd_die, m_rd_block, m_rd_page, m_rd_cw, m_rd_soft, m_rd_soft_delta,
               m_rd_offsets, m_rd_mode, m_rd_fmt}))
  else begin
    $error("read request dropped or changed before it was accepted");
    pls_tb_pkg::errors++;
  end

  a_rd_fmt_known :
  assert property (@(posedge clk) started_reg && !in_reset_reg && m_rd_valid |-> !$isunknown(m_rd_fmt))
  else begin
    $error("m_rd_fmt unknown while m_rd_valid is high");
    pls_tb_pkg::errors++;
  end

  a_rd_mode_known :
  assert property (@(posedge clk) started_reg && !in_reset_reg && m_rd_valid |-> !$isunknown(m_rd_mode))
  else begin
    $error("m_rd_mode unknown while m_rd_valid is high");
    pls_tb_pkg::errors++;
  end

  // A TLC request sends zero for levels 8 to 15, whatever the entry holds
  a_rd_tlc_levels :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && m_rd_valid && !m_rd_mode |->
      m_rd_offsets[`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W] == '0)
  else begin
    $error("TLC read request with nonzero offsets at levels 8 to 15");
    pls_tb_pkg::errors++;
  end

  a_data_hold :
  assert property (@(posedge clk)
      rst_n && m_data_tvalid && !m_data_tready |=> m_data_tvalid &&
      $stable({m_data_tdata, m_data_tlast, m_data_tid, m_data_tuser}))
  else begin
    $error("data-out beat dropped or changed before it was accepted");
    pls_tb_pkg::errors++;
  end

  a_b_hold :
  assert property (@(posedge clk)
      rst_n && s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else begin
    $error("write response dropped before it was accepted");
    pls_tb_pkg::errors++;
  end

  a_r_hold :
  assert property (@(posedge clk)
      rst_n && s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}))
  else begin
    $error("read data dropped or changed before it was accepted");
    pls_tb_pkg::errors++;
  end

  a_tag_on_every_beat :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && m_data_tvalid |-> m_data_tid == m_data_tuser)
  else begin
    $error("TID and TUSER differ");
    pls_tb_pkg::errors++;
  end

  a_wr_out_hold :
  assert property (@(posedge clk)
      rst_n && m_wr_tvalid && !m_wr_tready |=> m_wr_tvalid &&
      $stable({m_wr_tdata, m_wr_tlast, m_wr_tuser}))
  else begin
    $error("write-path output beat dropped or changed before it was accepted");
    pls_tb_pkg::errors++;
  end

  a_known_m_wr_tlast :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && m_wr_tvalid |-> !$isunknown(m_wr_tlast))
  else begin
    $error("m_wr_tlast unknown while m_wr_tvalid is high");
    pls_tb_pkg::errors++;
  end

  a_known_m_wr_tuser :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && m_wr_tvalid |-> !$isunknown(m_wr_tuser))
  else begin
    $error("m_wr_tuser unknown while m_wr_tvalid is high");
    pls_tb_pkg::errors++;
  end

  // WRITE-PATH OUTPUT TUSER
  // The sampled format on every beat of a packet, the framing flag on its TLAST beat only. A
  // packet without the flag has the length of its format.
  reg                         wr_out_open_reg;
  reg                         wr_out_fmt_reg;
  reg [`PLS_COL_W:0]      wr_out_beats_reg;

  always @(posedge clk) begin
    if (in_reset_reg) begin
      wr_out_open_reg <= 1'b0;
      wr_out_beats_reg <= '0;
    end else if (m_wr_tvalid && m_wr_tready) begin
      wr_out_open_reg <= !m_wr_tlast;
      wr_out_fmt_reg <= m_wr_tuser[`PLS_WR_USER_FMT];
      wr_out_beats_reg <= m_wr_tlast ? '0 : wr_out_beats_reg + 1'b1;
    end
  end

  a_wr_framing_on_tlast :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && m_wr_tvalid && !m_wr_tlast |-> !m_wr_tuser[`PLS_WR_USER_FRAMING])
  else begin
    $error("write-path framing flag on a beat without TLAST");
    pls_tb_pkg::errors++;
  end

  a_wr_fmt_steady :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && m_wr_tvalid && wr_out_open_reg |->
      m_wr_tuser[`PLS_WR_USER_FMT] == wr_out_fmt_reg)
  else begin
    $error("write-path output format changed within a packet");
    pls_tb_pkg::errors++;
  end

  a_wr_framed_length :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && m_wr_tvalid && m_wr_tlast && !m_wr_tuser[`PLS_WR_USER_FRAMING] |->
      wr_out_beats_reg + 1'b1 == (m_wr_tuser[`PLS_WR_USER_FMT] ? `PLS_COLS_2K : `PLS_COLS))
  else begin
    $error("write-path packet without the framing flag has the wrong length for its format");
    pls_tb_pkg::errors++;
  end

  // HELD UNTIL ACCEPTED, TESTBENCH OUTPUTS
  // The neighbors are reset with the block and drop their offers while rst_n is low. Their
  // registers hold no value before the first edge, so an offer there is not checked.
  a_wr_in_hold :
  assert property (@(posedge clk)
      started_reg && s_wr_tvalid && !s_wr_tready |=> !rst_n || s_wr_tvalid &&
      $stable({s_wr_tdata, s_wr_tlast, s_wr_tuser}))
  else begin
    $error("testbench dropped a write-path input beat");
    pls_tb_pkg::errors++;
  end

  a_job_hold :
  assert property (@(posedge clk)
      started_reg && s_job_valid && !s_job_ready |=> !rst_n ||
      s_job_valid && $stable({s_job_tag, s_job_ns}))
  else begin
    $error("testbench dropped a job descriptor");
    pls_tb_pkg::errors++;
  end

  a_sense_hold :
  assert property (@(posedge clk)
      started_reg && s_sense_tvalid && !s_sense_tready |=> !rst_n || s_sense_tvalid &&
      $stable({s_sense_tlast, s_sense_tuser}))
  else begin
    $error("testbench dropped a sense beat");
    pls_tb_pkg::errors++;
  end

  a_aw_hold :
  assert property (@(posedge clk)
      started_reg && s_axil_awvalid && !s_axil_awready |=> !rst_n ||
      s_axil_awvalid && $stable(s_axil_awaddr))
  else begin
    $error("testbench dropped a write address");
    pls_tb_pkg::errors++;
  end

  a_w_hold :
  assert property (@(posedge clk)
      started_reg && s_axil_wvalid && !s_axil_wready |=> !rst_n ||
      s_axil_wvalid && $stable(s_axil_wdata))
  else begin
    $error("testbench dropped write data");
    pls_tb_pkg::errors++;
  end

  a_ar_hold :
  assert property (@(posedge clk)
      started_reg && s_axil_arvalid && !s_axil_arready |=> !rst_n ||
      s_axil_arvalid && $stable(s_axil_araddr))
  else begin
    $error("testbench dropped a read address");
    pls_tb_pkg::errors++;
  end

  // REGISTER PORT TIMING
  // One write and one read at a time. A write's response rises two cycles after the later of its
  // AW and W handshakes, and read data two cycles after the AR handshake. A retry-table read
  // takes three cycles, or longer while the sequencer reads the table, so only its least latency
  // is fixed. A new request may be taken in the cycle of the previous response's handshake.
  wire aw_handshake = s_axil_awvalid && s_axil_awready;
  wire w_handshake = s_axil_wvalid && s_axil_wready;
  wire b_handshake = s_axil_bvalid && s_axil_bready;
  wire ar_handshake = s_axil_arvalid && s_axil_arready;
  wire r_handshake = s_axil_rvalid && s_axil_rready;
  wire [`PLS_AXIL_ADDR_W-1:0] aw_word = s_axil_awaddr & ~`PLS_AXIL_ADDR_W'(3);
  wire [`PLS_AXIL_ADDR_W-1:0] ar_word = s_axil_araddr & ~`PLS_AXIL_ADDR_W'(3);

  function automatic bit outside_map(input bit [`PLS_AXIL_ADDR_W-1:0] address);
    return (address >= 13'h0060 && address <= 13'h00FC) || (address >= 13'h0280 && address <= 13'h03FC) ||
        (address >= 13'h1400 && address <= 13'h1FFC);
  endfunction

  // Both windows of the retry table, RETRY_ENTRY and RETRY_EXT
  function automatic bit retry_table(input bit [`PLS_AXIL_ADDR_W-1:0] address);
    return (address >= `PLS_REG_RETRY_BASE && address < `PLS_REG_STATS_BASE) ||
        (address >= `PLS_REG_RETRY_EXT_BASE && address < 13'h1400);
  endfunction

  reg                         aw_taken_reg;  // AW handshake seen, W not yet
  reg                         w_taken_reg;  // W handshake seen, AW not yet
  reg [`PLS_AXIL_ADDR_W-1:0]  write_address_reg;
  reg [                  3:0] write_strobe_reg;
  reg                         write_open_reg;  // both handshakes done, response not yet taken
  reg [                  1:0] write_age_reg;  // cycles after the later handshake, up to 2
  reg [                  1:0] write_response_reg;
  reg                         read_open_reg;  // AR taken, read data not yet taken
  reg [                  1:0] read_age_reg;  // cycles after the AR handshake, up to 3
  reg                         read_retry_reg;
  reg [                  1:0] read_response_reg;

  wire aw_now = aw_handshake || aw_taken_reg;
  wire w_now = w_handshake || w_taken_reg;
  wire write_complete = aw_now && w_now && (aw_handshake || w_handshake);
  wire [`PLS_AXIL_ADDR_W-1:0] write_address = aw_handshake ? aw_word : write_address_reg;
  wire [3:0] write_strobe = w_handshake ? s_axil_wstrb : write_strobe_reg;
  wire [1:0] write_response = outside_map(write_address) ||
      (retry_table(write_address) && write_strobe != 4'hF) ? 2'b10 : 2'b00;
  wire [1:0] read_least = read_retry_reg ? 2'd3 : 2'd2;

  always @(posedge clk) begin
    if (in_reset_reg) begin
      aw_taken_reg <= 1'b0;
      w_taken_reg <= 1'b0;
      write_open_reg <= 1'b0;
      write_age_reg <= 2'd0;
      read_open_reg <= 1'b0;
      read_age_reg <= 2'd0;
    end else begin
      // write channels
      if (write_complete) begin
        aw_taken_reg <= 1'b0;
        w_taken_reg <= 1'b0;
        write_open_reg <= 1'b1;
        write_age_reg <= 2'd1;
        write_response_reg <= write_response;
      end else begin
        if (aw_handshake) begin
          aw_taken_reg <= 1'b1;
          write_address_reg <= aw_word;
        end
        if (w_handshake) begin
          w_taken_reg <= 1'b1;
          write_strobe_reg <= s_axil_wstrb;
        end
        if (b_handshake) write_open_reg <= 1'b0;
        if (write_open_reg && write_age_reg != 2'd2) write_age_reg <= write_age_reg + 2'd1;
      end

      // read channels
      if (ar_handshake) begin
        read_open_reg <= 1'b1;
        read_age_reg <= 2'd1;
        read_retry_reg <= retry_table(ar_word);
        read_response_reg <= outside_map(ar_word) ? 2'b10 : 2'b00;
      end else begin
        if (r_handshake) read_open_reg <= 1'b0;
        if (read_open_reg && read_age_reg != 2'd3) read_age_reg <= read_age_reg + 2'd1;
      end
    end
  end

  a_axil_one_write :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && (aw_handshake || w_handshake) |->
      !(aw_handshake && aw_taken_reg) && !(w_handshake && w_taken_reg) &&
      !(write_open_reg && !b_handshake))
  else begin
    $error("register write taken while another write is open");
    pls_tb_pkg::errors++;
  end

  a_axil_bvalid_early :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && s_axil_bvalid |-> write_open_reg && write_age_reg == 2'd2)
  else begin
    $error("BVALID without a write, or earlier than two cycles after its later handshake");
    pls_tb_pkg::errors++;
  end

  a_axil_bvalid_late :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && write_open_reg && write_age_reg == 2'd1 |=>
      in_reset_reg || s_axil_bvalid)
  else begin
    $error("BVALID not two cycles after the later of the AW and W handshakes");
    pls_tb_pkg::errors++;
  end

  a_axil_bresp :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && s_axil_bvalid |-> s_axil_bresp == write_response_reg)
  else begin
    $error("write response other than SLVERR outside the map or for a partial retry-table write, OKAY elsewhere");
    pls_tb_pkg::errors++;
  end

  a_axil_one_read :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && ar_handshake |-> !(read_open_reg && !r_handshake))
  else begin
    $error("register read taken while another read is open");
    pls_tb_pkg::errors++;
  end

  a_axil_rvalid_early :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && s_axil_rvalid |-> read_open_reg && read_age_reg >= read_least)
  else begin
    $error("RVALID without a read, or earlier than two cycles after AR (three for the retry table)");
    pls_tb_pkg::errors++;
  end

  a_axil_rvalid_late :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && read_open_reg && !read_retry_reg && read_age_reg == 2'd1 |=>
      in_reset_reg || s_axil_rvalid)
  else begin
    $error("RVALID not two cycles after the AR handshake");
    pls_tb_pkg::errors++;
  end

  a_axil_rresp :
  assert property (@(posedge clk)
      started_reg && !in_reset_reg && s_axil_rvalid |-> s_axil_rresp == read_response_reg)
  else begin
    $error("read response other than SLVERR outside the map, OKAY inside it");
    pls_tb_pkg::errors++;
  end

  // COVERAGE
  c_sense_stalled :
  cover property (@(posedge clk) !in_reset_reg && s_sense_tvalid && !s_sense_tready);
  c_data_stalled :
  cover property (@(posedge clk) !in_reset_reg && m_data_tvalid && !m_data_tready);
  c_cpl_stalled :
  cover property (@(posedge clk) !in_reset_reg && m_cpl_valid && !m_cpl_ready);
  c_wr_in_stalled :
  cover property (@(posedge clk) !in_reset_reg && s_wr_tvalid && !s_wr_tready);
  c_wr_out_stalled :
  cover property (@(posedge clk) !in_reset_reg && m_wr_tvalid && !m_wr_tready);
  c_axil_read_stalled :
  cover property (@(posedge clk) !in_reset_reg && s_axil_rvalid && !s_axil_rready);

  wire offer_in = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid || s_job_valid
      || s_sense_tvalid || s_wr_tvalid;

  c_offer_at_reset_release :
  cover property (@(posedge clk) started_reg && rst_n && in_reset_reg && offer_in);
  c_reset_one_cycle :
  cover property (@(posedge clk) rst_n ##1 !rst_n ##1 rst_n);

  // CODEWORD FORMATS
  // The format of each tag's last read request, and the beats of the sense and data-out packets
  // in flight, the data-out ones per tag because packets interleave.
  reg                    fmt_read_reg[`PLS_TAGS];
  reg [`PLS_COL_W:0]     sense_beats_reg;
  reg [`PLS_COL_W:0]     data_beats_reg[`PLS_TAGS];
  wire [`PLS_TAG_W-1:0]  sense_packet_tag = s_sense_tuser[`PLS_TAG_W-1:0];

  always @(posedge clk) begin
    if (in_reset_reg) begin
      sense_beats_reg <= '0;
      for (int tag = 0; tag < `PLS_TAGS; tag++) data_beats_reg[tag] <= '0;
    end else begin
      if (m_rd_valid && m_rd_ready) fmt_read_reg[m_rd_id[`PLS_TAG_W-1:0]] <= m_rd_fmt;
      if (s_sense_tvalid && s_sense_tready)
        sense_beats_reg <= s_sense_tlast ? '0 : sense_beats_reg + 1'b1;
      if (m_data_tvalid && m_data_tready)
        data_beats_reg[m_data_tid] <= m_data_tlast ? '0 : data_beats_reg[m_data_tid] + 1'b1;
    end
  end

  wire sense_end = !in_reset_reg && s_sense_tvalid && s_sense_tready && s_sense_tlast;
  wire data_end = !in_reset_reg && m_data_tvalid && m_data_tready && m_data_tlast;
  wire wr_end = !in_reset_reg && m_wr_tvalid && m_wr_tready && m_wr_tlast;

  c_fmt2k_read :
  cover property (@(posedge clk) !in_reset_reg && m_rd_valid && m_rd_ready && m_rd_fmt);
  c_fmt2k_soft_read :
  cover property (@(posedge clk) !in_reset_reg && m_rd_valid && m_rd_ready && m_rd_fmt && m_rd_soft);
  c_fmt2k_read_cw7 :
  cover property (@(posedge clk)
      !in_reset_reg && m_rd_valid && m_rd_ready && m_rd_fmt && m_rd_cw == `PLS_CW_W'(7));
  c_fmt2k_sense_73 :
  cover property (@(posedge clk)
      sense_end && fmt_read_reg[sense_packet_tag] && sense_beats_reg == `PLS_COLS_2K - 1);
  c_fmt2k_sense_146 :
  cover property (@(posedge clk)
      sense_end && fmt_read_reg[sense_packet_tag] && sense_beats_reg == `PLS_COLS - 1);
  c_fmt4k_sense_73 :
  cover property (@(posedge clk)
      sense_end && !fmt_read_reg[sense_packet_tag] && sense_beats_reg == `PLS_COLS_2K - 1);
  c_fmt2k_data_65 :
  cover property (@(posedge clk) data_end && data_beats_reg[m_data_tid] == `PLS_INFO_COLS_2K - 1);
  c_fmt2k_write :
  cover property (@(posedge clk)
      wr_end && m_wr_tuser[`PLS_WR_USER_FMT] && !m_wr_tuser[`PLS_WR_USER_FRAMING]);
  c_fmt2k_write_framing :
  cover property (@(posedge clk)
      wr_end && m_wr_tuser[`PLS_WR_USER_FMT] && m_wr_tuser[`PLS_WR_USER_FRAMING]);
  c_fmt4k_write_framing_73 :
  cover property (@(posedge clk)
      wr_end && !m_wr_tuser[`PLS_WR_USER_FMT] && m_wr_tuser[`PLS_WR_USER_FRAMING] &&
      wr_out_beats_reg == `PLS_COLS_2K - 1);
  c_fmt2k_write_ns :
  cover property (@(posedge clk) !in_reset_reg && s_wr_tvalid && s_wr_tready && s_wr_tuser != '0);
  c_fmt_job_ns :
  cover property (@(posedge clk) !in_reset_reg && s_job_valid && s_job_ready && s_job_ns != '0);

  // Cases that only the testbench's records show, each counted in the package
  int fmt_cases_seen[pls_tb_pkg::FMT_CASES];
  bit [pls_tb_pkg::FMT_CASES-1:0] fmt_case_hit;

  always @(posedge clk) begin
    for (int index = 0; index < pls_tb_pkg::FMT_CASES; index++) begin
      fmt_case_hit[index] <= pls_tb_pkg::fmt_cases[index] != fmt_cases_seen[index];
      fmt_cases_seen[index] <= pls_tb_pkg::fmt_cases[index];
    end
  end

  c_fmt2k_member_read :
  cover property (@(posedge clk) fmt_case_hit[pls_tb_pkg::FMT_CASE_MEMBER_READ]);
  c_fmt2k_ladder_soft :
  cover property (@(posedge clk) fmt_case_hit[pls_tb_pkg::FMT_CASE_SOFT_READ]);
  c_fmt_ns_write_active :
  cover property (@(posedge clk) fmt_case_hit[pls_tb_pkg::FMT_CASE_NS_WRITE_ACTIVE]);
  c_fmt_ns_write_write_path :
  cover property (@(posedge clk) fmt_case_hit[pls_tb_pkg::FMT_CASE_NS_WRITE_WRITE_PATH]);
  c_fmt_mixed_interval :
  cover property (@(posedge clk) fmt_case_hit[pls_tb_pkg::FMT_CASE_MIXED_INTERVAL]);
  c_fmt_reset_mixed :
  cover property (@(posedge clk) fmt_case_hit[pls_tb_pkg::FMT_CASE_RESET_MIXED]);

  // CASE COUNTS
  // A test that aims at a cover point reads these counts of the same expressions and fails
  // when its case was not reached, because the testbench cannot read a cover count.
  int sense_stalls;
  int data_stalls;
  int cpl_stalls;
  int wr_in_stalls;
  int wr_out_stalls;
  int axil_read_stalls;  // RVALID held against RREADY low
  int axil_write_stalls;  // BVALID held against BREADY low
  int timeout_mid_hard_hits;
  int timeout_mid_soft_hits;
  int reset_cores_members_hits;
  int release_cycles;  // first cycles with rst_n high, still in reset
  int release_offers;  // of them, with an input offered
  int reset_pulses;  // resets of one cycle of rst_n low
  int low_run;

  initial begin
    sense_stalls = 0;
    data_stalls = 0;
    cpl_stalls = 0;
    wr_in_stalls = 0;
    wr_out_stalls = 0;
    axil_read_stalls = 0;
    axil_write_stalls = 0;
    timeout_mid_hard_hits = 0;
    timeout_mid_soft_hits = 0;
    reset_cores_members_hits = 0;
    release_cycles = 0;
    release_offers = 0;
    reset_pulses = 0;
    low_run = 0;
  end

  always @(posedge clk) begin
    if (!in_reset_reg) begin
      if (s_sense_tvalid && !s_sense_tready) sense_stalls++;
      if (m_data_tvalid && !m_data_tready) data_stalls++;
      if (m_cpl_valid && !m_cpl_ready) cpl_stalls++;
      if (s_wr_tvalid && !s_wr_tready) wr_in_stalls++;
      if (m_wr_tvalid && !m_wr_tready) wr_out_stalls++;
      if (s_axil_rvalid && !s_axil_rready) axil_read_stalls++;
      if (s_axil_bvalid && !s_axil_bready) axil_write_stalls++;
    end
    if (started_reg && rst_n && in_reset_reg) begin
      release_cycles++;
      if (offer_in) release_offers++;
    end
    if (!rst_n) begin
      low_run++;
    end else begin
      if (low_run == 1) reset_pulses++;
      low_run = 0;
    end
  end

  // COVER POINTS OF THE WHOLE BLOCK
  // These read the sequencer, the cores and the rebuild unit through the hierarchy, because no
  // single unit sees them together.
  reg [`PLS_TAGS-1:0] packet_open_reg;
  reg [`PLS_TAGS-1:0] soft_read_reg;
  wire [`PLS_TAG_W-1:0] sense_tag = s_sense_tuser[`PLS_TAG_W-1:0];
  wire [`PLS_TAG_W-1:0] request_tag = m_rd_id[`PLS_TAG_W-1:0];

  always @(posedge clk) begin
    if (in_reset_reg) begin
      packet_open_reg <= '0;
      soft_read_reg   <= '0;
    end else begin
      if (s_sense_tvalid && s_sense_tready) begin
        packet_open_reg[sense_tag] <= !s_sense_tlast;
      end
      if (m_rd_valid && m_rd_ready) begin
        soft_read_reg[request_tag] <= m_rd_soft;
      end
    end
  end

  // The timer and reset cover points look inside the block, which a synthesized netlist does
  // not have, so the gate-level build leaves them out.
`ifndef PLS_GATE_LEVEL
  wire [`PLS_TAG_W-1:0] timer_tag = pls_tb.u_dut.u_seq.e1_tag;
  wire timer_event = pls_tb.u_dut.u_seq.e1_active
      && pls_tb.u_dut.u_seq.u_front.e1_kind_reg == `PLS_EV_TIMER;
  wire timer_abandon = timer_event
      && pls_tb.u_dut.u_seq.u_front.u_decide.rid_cmd_valid
      && pls_tb.u_dut.u_seq.u_front.u_decide.rid_cmd_op == `PLS_CMD_ABANDON;

  // A hard read's timer stops at its packet's lookup, so its expiry meets an open packet only
  // inside the window in which the read may still end normally.
  c_timeout_mid_hard_packet :
  cover property (@(posedge clk)
      !in_reset_reg && timer_event && packet_open_reg[timer_tag] && !soft_read_reg[timer_tag]);
  c_timeout_mid_soft_packet :
  cover property (@(posedge clk)
      !in_reset_reg && timer_abandon && packet_open_reg[timer_tag] && soft_read_reg[timer_tag]);

  always @(posedge clk) begin
    if (!in_reset_reg && timer_event && packet_open_reg[timer_tag]) begin
      if (soft_read_reg[timer_tag]) begin
        if (timer_abandon) timeout_mid_soft_hits++;
      end else begin
        timeout_mid_hard_hits++;
      end
    end
  end

  // Reset comes while every core decodes and a member ladder of a rebuild is running, seen in the
  // last cycle before the block enters reset.
`ifndef PLS_NO_REBUILD
  generate
    if (NUM_CORES == 4) begin : g_reset_cover
      wire cores_busy = pls_tb.u_dut.g_core[0].u_core.u_request.state_reg == 2'd1
          && pls_tb.u_dut.g_core[1].u_core.u_request.state_reg == 2'd1
          && pls_tb.u_dut.g_core[2].u_core.u_request.state_reg == 2'd1
          && pls_tb.u_dut.g_core[3].u_core.u_request.state_reg == 2'd1;
      wire member_running = pls_tb.u_dut.u_rebuild.state_reg == 3'd3;

      c_reset_cores_and_members :
      cover property (@(posedge clk)
          !in_reset_reg && cores_busy && member_running ##1 in_reset_reg);

      always @(posedge clk) begin
        if (!in_reset_reg && !rst_n && cores_busy && member_running) reset_cores_members_hits++;
      end
    end
  endgenerate
`endif

  // Bit-flipping engines: every engine holds all three result buffers while a request waits,
  // a BF result fails its release check, and a fallback meets every core decoding.
  wire [BF_ENGINES-1:0] bf_no_buffer;
  wire [ NUM_CORES-1:0] cores_decoding;
  wire bf_waiting = pls_tb.u_dut.u_dispatch.bf_waiting;
  wire bf_check_fail = pls_tb.u_dut.u_dispatch.s_bver_valid && !pls_tb.u_dut.u_dispatch.s_bver_pass;

  for (genvar engine = 0; engine < BF_ENGINES; engine++) begin : g_bf_state
    assign bf_no_buffer[engine] = pls_tb.u_dut.g_bf[engine].u_bf.idle_no_buffer;
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_state
    assign cores_decoding[core] = pls_tb.u_dut.g_core[core].u_core.u_request.state_reg == 2'd1;
  end

  c_bf_buffers_full_waiting :
  cover property (@(posedge clk) !in_reset_reg && bf_waiting && &bf_no_buffer);
  c_bf_check_fail :
  cover property (@(posedge clk) !in_reset_reg && bf_check_fail);
  c_bf_check_fail_cores_busy :
  cover property (@(posedge clk) !in_reset_reg && bf_check_fail && &cores_decoding);
`endif

endmodule
