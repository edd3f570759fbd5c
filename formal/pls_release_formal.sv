// Gating, data, member, fairness and check order proof of the release checker at short packets.

`include "pls_defs.vh"

// Packets of INFO_COLS beats (members COLS) in place of 130 and 146 keep every counter small,
// and 2 KiB packets are one beat shorter. The task sets the size, and the rules do not depend
// on it.
`undef PLS_TAG_W
`define PLS_TAG_W 2
`undef PLS_TAGS
`define PLS_TAGS 4
`undef PLS_INFO_COLS
`define PLS_INFO_COLS `PLS_FORMAL_INFO_COLS
`undef PLS_COLS
`define PLS_COLS (`PLS_FORMAL_INFO_COLS + 2)
`undef PLS_INFO_COLS_2K
`define PLS_INFO_COLS_2K (`PLS_FORMAL_INFO_COLS - 1)
`undef PLS_COLS_2K
`define PLS_COLS_2K (`PLS_FORMAL_INFO_COLS + 1)
`undef PLS_COL_W
`define PLS_COL_W 4

module pls_release_formal #(
    parameter integer Z = 1,
    parameter integer NUM_CORES = 1,
    parameter integer BF_ENGINES = 1
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_rel_valid,
    input wire [ `PLS_TAG_W-1:0] s_rel_tag,
    input wire [`PLS_SLOT_W-1:0] s_rel_slot,
    input wire [`PLS_CORE_W-1:0] s_rel_core,
    input wire                   s_rel_half,
    input wire                   s_rel_member,
    input wire                   s_rel_fmt,
    input wire                   s_byp_valid,
    input wire [ `PLS_TAG_W-1:0] s_byp_tag,
    input wire [`PLS_SLOT_W-1:0] s_byp_slot,
    input wire                   s_byp_member,
    input wire                   s_byp_fmt,
    input wire                        s_brel_valid,
    input wire [      `PLS_TAG_W-1:0] s_brel_tag,
    input wire [     `PLS_SLOT_W-1:0] s_brel_slot,
    input wire [`PLS_BF_ENGINE_W-1:0] s_brel_engine,
    input wire [   `PLS_BF_BUF_W-1:0] s_brel_buffer,
    input wire                        s_brel_fmt,
    input wire [    Z*BF_ENGINES-1:0] chk_bf_rd_data,
    input wire                   s_frel_valid,
    input wire [ `PLS_TAG_W-1:0] s_frel_tag,
    input wire                   s_frel_fmt,
    input wire                   m_fdone_ready,
    input wire                   m_rdone_ready,
    input wire [          Z-1:0] chk_raw_rd_data,
    input wire [          Z-1:0] out_raw_rd_data,
    input wire [Z*NUM_CORES-1:0] chk_hd_rd_data,
    input wire [          Z-1:0] acc_rd_data,
    input wire                   m_data_tready
);

  // Cycles from the fairness rule to the decoded packet's TLAST, counting only cycles in which
  // data out and both done ports are ready. The slack covers the beats, reads and TLAST waits
  // ahead of a decoded packet that has not started.
  localparam integer FAIR_SLACK = 16;
  localparam integer FAIR_BOUND = 4 * (`PLS_FORMAL_INFO_COLS + `PLS_COLS) + FAIR_SLACK;

  wire                    s_rel_ready;
  wire                    s_byp_ready;
  wire                        s_brel_ready;
  wire                        m_bver_valid;
  wire [      `PLS_TAG_W-1:0] m_bver_tag;
  wire                        m_bver_pass;
  wire                        bf_free_valid;
  wire [`PLS_BF_ENGINE_W-1:0] bf_free_engine;
  wire [   `PLS_BF_BUF_W-1:0] bf_free_buffer;
  wire [      BF_ENGINES-1:0] chk_bf_rd_en;
  wire [   `PLS_BF_BUF_W-1:0] chk_bf_rd_buffer;
  wire [      `PLS_COL_W-1:0] chk_bf_rd_col;
  wire [      BF_ENGINES-1:0] out_bf_rd_en;
  wire [   `PLS_BF_BUF_W-1:0] out_bf_rd_buffer;
  wire [      `PLS_COL_W-1:0] out_bf_rd_col;
  wire [    Z*BF_ENGINES-1:0] out_bf_rd_data;
  wire                    s_frel_ready;
  wire                    m_fdone_valid;
  wire                    m_fdone_pass;
  wire                    m_rdone_valid;
  wire [  `PLS_TAG_W-1:0] m_rdone_tag;
  wire                    m_rdone_pass;
  wire [`PLS_FLIPS_W-1:0] m_rdone_flips;
  wire                    m_rdone_fmt;
  wire                    hd_free_valid;
  wire [ `PLS_CORE_W-1:0] hd_free_core;
  wire                    hd_free_half;
  wire                    chk_raw_rd_en;
  wire [ `PLS_SLOT_W-1:0] chk_raw_rd_slot;
  wire [  `PLS_COL_W-1:0] chk_raw_rd_col;
  wire                    out_raw_rd_en;
  wire [ `PLS_SLOT_W-1:0] out_raw_rd_slot;
  wire [  `PLS_COL_W-1:0] out_raw_rd_col;
  wire [   NUM_CORES-1:0] chk_hd_rd_en;
  wire                    chk_hd_rd_half;
  wire [  `PLS_COL_W-1:0] chk_hd_rd_col;
  wire [   NUM_CORES-1:0] out_hd_rd_en;
  wire                    out_hd_rd_half;
  wire [  `PLS_COL_W-1:0] out_hd_rd_col;
  wire                    acc_rd_en;
  wire [  `PLS_COL_W-1:0] acc_rd_col;
  wire                    acc_xor_en;
  wire [  `PLS_COL_W-1:0] acc_xor_col;
  wire [           Z-1:0] acc_xor_data;
  wire [ Z*NUM_CORES-1:0] out_hd_rd_data;
  wire                    m_data_tvalid;
  wire [           Z-1:0] m_data_tdata;
  wire                    m_data_tlast;
  wire [  `PLS_TAG_W-1:0] m_data_tid;
  wire [  `PLS_TAG_W-1:0] m_data_tuser;

  pls_release #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_rel_valid(s_rel_valid),
      .s_rel_ready(s_rel_ready),
      .s_rel_tag(s_rel_tag),
      .s_rel_slot(s_rel_slot),
      .s_rel_core(s_rel_core),
      .s_rel_half(s_rel_half),
      .s_rel_member(s_rel_member),
      .s_rel_fmt(s_rel_fmt),
      .s_byp_valid(s_byp_valid),
      .s_byp_ready(s_byp_ready),
      .s_byp_tag(s_byp_tag),
      .s_byp_slot(s_byp_slot),
      .s_byp_member(s_byp_member),
      .s_byp_fmt(s_byp_fmt),
      .s_brel_valid(s_brel_valid),
      .s_brel_ready(s_brel_ready),
      .s_brel_tag(s_brel_tag),
      .s_brel_slot(s_brel_slot),
      .s_brel_engine(s_brel_engine),
      .s_brel_buffer(s_brel_buffer),
      .s_brel_fmt(s_brel_fmt),
      .m_bver_valid(m_bver_valid),
      .m_bver_tag(m_bver_tag),
      .m_bver_pass(m_bver_pass),
      .s_frel_valid(s_frel_valid),
      .s_frel_ready(s_frel_ready),
      .s_frel_tag(s_frel_tag),
      .s_frel_fmt(s_frel_fmt),
      .m_fdone_valid(m_fdone_valid),
      .m_fdone_ready(m_fdone_ready),
      .m_fdone_pass(m_fdone_pass),
      .m_rdone_valid(m_rdone_valid),
      .m_rdone_ready(m_rdone_ready),
      .m_rdone_tag(m_rdone_tag),
      .m_rdone_pass(m_rdone_pass),
      .m_rdone_flips(m_rdone_flips),
      .m_rdone_fmt(m_rdone_fmt),
      .hd_free_valid(hd_free_valid),
      .hd_free_core(hd_free_core),
      .hd_free_half(hd_free_half),
      .bf_free_valid(bf_free_valid),
      .bf_free_engine(bf_free_engine),
      .bf_free_buffer(bf_free_buffer),
      .chk_raw_rd_en(chk_raw_rd_en),
      .chk_raw_rd_slot(chk_raw_rd_slot),
      .chk_raw_rd_col(chk_raw_rd_col),
      .chk_raw_rd_data(chk_raw_rd_data),
      .out_raw_rd_en(out_raw_rd_en),
      .out_raw_rd_slot(out_raw_rd_slot),
      .out_raw_rd_col(out_raw_rd_col),
      .out_raw_rd_data(out_raw_rd_data),
      .chk_hd_rd_en(chk_hd_rd_en),
      .chk_hd_rd_half(chk_hd_rd_half),
      .chk_hd_rd_col(chk_hd_rd_col),
      .chk_hd_rd_data(chk_hd_rd_data),
      .out_hd_rd_en(out_hd_rd_en),
      .out_hd_rd_half(out_hd_rd_half),
      .out_hd_rd_col(out_hd_rd_col),
      .out_hd_rd_data(out_hd_rd_data),
      .chk_bf_rd_en(chk_bf_rd_en),
      .chk_bf_rd_buffer(chk_bf_rd_buffer),
      .chk_bf_rd_col(chk_bf_rd_col),
      .chk_bf_rd_data(chk_bf_rd_data),
      .out_bf_rd_en(out_bf_rd_en),
      .out_bf_rd_buffer(out_bf_rd_buffer),
      .out_bf_rd_col(out_bf_rd_col),
      .out_bf_rd_data(out_bf_rd_data),
      .acc_rd_en(acc_rd_en),
      .acc_rd_col(acc_rd_col),
      .acc_rd_data(acc_rd_data),
      .acc_xor_en(acc_xor_en),
      .acc_xor_col(acc_xor_col),
      .acc_xor_data(acc_xor_data),
      .m_data_tvalid(m_data_tvalid),
      .m_data_tready(m_data_tready),
      .m_data_tdata(m_data_tdata),
      .m_data_tlast(m_data_tlast),
      .m_data_tid(m_data_tid),
      .m_data_tuser(m_data_tuser)
  );

  // RESET AT START
  reg started_reg = 1'b0;
  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @* begin
    if (!started_reg) assume (!rst_n);
  end

  // SHADOW RELEASES
  wire                  rel_take = s_rel_valid && s_rel_ready;
  wire                  byp_take = s_byp_valid && s_byp_ready;
  wire                  brel_take = s_brel_valid && s_brel_ready;
  wire                  bver_fail = m_bver_valid && !m_bver_pass;
  wire                  frel_take = s_frel_valid && s_frel_ready;
  wire                  rdone_take = m_rdone_valid && m_rdone_ready;
  wire                  fdone_take = m_fdone_valid && m_fdone_ready;
  wire                  data_beat = m_data_tvalid && m_data_tready;
  wire                  pass_take = dut.verdict_valid && dut.verdict_ready && dut.verdict_pass;

  reg  [ `PLS_TAGS-1:0] busy_reg;  // request taken, its report not yet taken
  reg  [ `PLS_TAGS-1:0] released_reg;  // bypass taken or check passed, report not yet taken
  reg  [ `PLS_TAGS-1:0] member_reg;
  reg  [ `PLS_TAGS-1:0] beat_sent_reg;  // a beat of the release was sent
  reg  [ `PLS_TAGS-1:0] last_sent_reg;
  reg                   final_open_reg;
  reg  [`PLS_TAG_W-1:0] final_tag_reg;
  reg  [ `PLS_TAGS-1:0] bf_reg;  // the release is a BF result
  reg  [ `PLS_TAGS-1:0] failed_reg;  // BF check failed, no new request for the tag yet
  reg  [ `PLS_TAGS-1:0] fmt_reg;  // format of the tag's release

  always @(posedge clk) begin
    if (rel_take) fmt_reg[s_rel_tag] <= s_rel_fmt;
    if (byp_take) fmt_reg[s_byp_tag] <= s_byp_fmt;
    if (brel_take) fmt_reg[s_brel_tag] <= s_brel_fmt;
    if (frel_take) fmt_reg[s_frel_tag] <= s_frel_fmt;
  end

  function automatic [`PLS_COL_W-1:0] info_cols_of(input fmt);
    info_cols_of = fmt ? `PLS_INFO_COLS_2K : `PLS_INFO_COLS;
  endfunction

  function automatic [`PLS_COL_W-1:0] end_col_of(input member, input fmt);
    if (member) end_col_of = fmt ? `PLS_COLS_2K - 1 : `PLS_COLS - 1;
    else end_col_of = fmt ? `PLS_INFO_COLS_2K - 1 : `PLS_INFO_COLS - 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {`PLS_TAGS{1'b0}};
      released_reg <= {`PLS_TAGS{1'b0}};
      member_reg <= {`PLS_TAGS{1'b0}};
      beat_sent_reg <= {`PLS_TAGS{1'b0}};
      last_sent_reg <= {`PLS_TAGS{1'b0}};
      final_open_reg <= 1'b0;
      bf_reg <= {`PLS_TAGS{1'b0}};
      failed_reg <= {`PLS_TAGS{1'b0}};
    end else begin
      if (bver_fail) begin
        busy_reg[m_bver_tag] <= 1'b0;
        bf_reg[m_bver_tag] <= 1'b0;
        failed_reg[m_bver_tag] <= 1'b1;
      end
      if (rdone_take) begin
        bf_reg[m_rdone_tag] <= 1'b0;
        busy_reg[m_rdone_tag] <= 1'b0;
        released_reg[m_rdone_tag] <= 1'b0;
        member_reg[m_rdone_tag] <= 1'b0;
        beat_sent_reg[m_rdone_tag] <= 1'b0;
        last_sent_reg[m_rdone_tag] <= 1'b0;
      end
      if (fdone_take) begin
        busy_reg[final_tag_reg] <= 1'b0;
        released_reg[final_tag_reg] <= 1'b0;
        beat_sent_reg[final_tag_reg] <= 1'b0;
        last_sent_reg[final_tag_reg] <= 1'b0;
        final_open_reg <= 1'b0;
      end
      if (data_beat) begin
        beat_sent_reg[m_data_tid] <= 1'b1;
        if (m_data_tlast) last_sent_reg[m_data_tid] <= 1'b1;
      end
      if (pass_take && !dut.verdict_member) released_reg[dut.verdict_tag] <= 1'b1;
      if (rel_take) begin
        busy_reg[s_rel_tag]   <= 1'b1;
        member_reg[s_rel_tag] <= s_rel_member;
        failed_reg[s_rel_tag] <= 1'b0;
      end
      if (byp_take) begin
        busy_reg[s_byp_tag]   <= 1'b1;
        member_reg[s_byp_tag] <= s_byp_member;
        failed_reg[s_byp_tag] <= 1'b0;
        if (!s_byp_member) released_reg[s_byp_tag] <= 1'b1;
      end
      if (brel_take) begin
        busy_reg[s_brel_tag] <= 1'b1;
        bf_reg[s_brel_tag] <= 1'b1;
        failed_reg[s_brel_tag] <= 1'b0;
      end
      if (frel_take) begin
        failed_reg[s_frel_tag] <= 1'b0;
        busy_reg[s_frel_tag] <= 1'b1;
        final_open_reg <= 1'b1;
        final_tag_reg <= s_frel_tag;
      end
    end
  end

  // SEQUENCER AND REBUILD RULES
  // One release per tag at a time, members one at a time, one final release at a time, and
  // decodes only on built cores.
  always @* begin
    if (rst_n && s_rel_valid) begin
      assume (!busy_reg[s_rel_tag] && s_rel_core < NUM_CORES);
      assume (!s_rel_member || member_reg == {`PLS_TAGS{1'b0}});
    end
    if (rst_n && s_byp_valid) begin
      assume (!busy_reg[s_byp_tag]);
      assume (!s_byp_member || member_reg == {`PLS_TAGS{1'b0}});
      assume (!(s_rel_valid && (s_rel_tag == s_byp_tag || (s_rel_member && s_byp_member))));
      assume (!(s_frel_valid && s_frel_tag == s_byp_tag));
      assume (!(s_brel_valid && s_brel_tag == s_byp_tag));
    end
    if (rst_n && s_frel_valid) assume (!busy_reg[s_frel_tag] && !final_open_reg);
    if (rst_n && s_rel_valid && s_frel_valid) assume (s_rel_tag != s_frel_tag);
    if (rst_n && s_brel_valid) begin
      assume (!busy_reg[s_brel_tag] && s_brel_engine < BF_ENGINES
              && s_brel_buffer < `PLS_BF_BUFFERS);
      assume (!(s_rel_valid && s_rel_tag == s_brel_tag));
      assume (!(s_frel_valid && s_frel_tag == s_brel_tag));
    end
  end

  // FAIRNESS
  // The rule applies at a bypass TLAST with another bypass packet waiting, after back-pressure
  // held a bypass packet or where that packet is 4 KiB and has not started, and a decoded
  // packet open or queued to start.
  wire fair_start = dut.u_out.bypass_end && dut.u_out.decoded_waiting && dut.u_out.another_bypass
      && (dut.u_out.held_reg || dut.u_out.waiting_4k_fresh) && !dut.u_out.decoded_head_member;
  wire all_ready = m_data_tready && m_rdone_ready && m_fdone_ready;
  reg fair_reg;
  reg [`PLS_TAG_W-1:0] fair_tag_reg;
  reg [7:0] fair_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fair_reg <= 1'b0;
    end else if (fair_start && !fair_reg) begin
      fair_reg <= 1'b1;
      fair_tag_reg <= dut.u_out.decoded_head_tag;
      fair_wait_reg <= 8'd0;
    end else if (fair_reg) begin
      if (data_beat && m_data_tlast && m_data_tid == fair_tag_reg) begin
        fair_reg <= 1'b0;
      end else if (all_ready && fair_wait_reg != 8'hFF) begin
        fair_wait_reg <= fair_wait_reg + 1'b1;
      end
    end
  end

  // CHECK QUEUE ORDER
  // Requests of one class taken while a request of the other class waits at its port
  wire       decoded_waits = s_rel_valid && !s_rel_ready;
  wire       decoded_take = rel_take;
  wire       bf_waits = s_brel_valid && !s_brel_ready;
  reg  [1:0] decoded_bf_ahead_reg;
  reg  [1:0] bf_decoded_ahead_reg;

  always @(posedge clk) begin
    if (!rst_n || !decoded_waits) begin
      decoded_bf_ahead_reg <= 2'd0;
    end else if (brel_take && decoded_bf_ahead_reg != 2'd3) begin
      decoded_bf_ahead_reg <= decoded_bf_ahead_reg + 1'b1;
    end
    if (!rst_n || !bf_waits) begin
      bf_decoded_ahead_reg <= 2'd0;
    end else if (decoded_take && bf_decoded_ahead_reg != 2'd3) begin
      bf_decoded_ahead_reg <= bf_decoded_ahead_reg + 1'b1;
    end
  end

  // PROPERTIES
  // A final release goes first, and a waiting BF or decoded release sees at most one request of
  // the other class taken ahead of it.
  a_final_first :
  assert property (@(posedge clk) !(rst_n && s_frel_valid) || !(brel_take || decoded_take));

  // A release as read is taken whenever the output engine has room, whatever the check queue
  // does, and never without room.
  a_byp_taken_on_room :
  assert property (@(posedge clk)
      !(rst_n && s_byp_valid && dut.u_out.bypass_can_take) || s_byp_ready);

  a_byp_ready_on_room :
  assert property (@(posedge clk) !s_byp_ready || dut.u_out.bypass_can_take);

  a_decoded_waits_one_bf :
  assert property (@(posedge clk) !rst_n || decoded_bf_ahead_reg <= 2'd1);

  a_bf_waits_one_decoded :
  assert property (@(posedge clk) !rst_n || bf_decoded_ahead_reg <= 2'd1);

  // A beat leaves only for a bypass release or a passed check, never for a stripe member.
  a_beat_released :
  assert property (@(posedge clk) !(rst_n && data_beat) || released_reg[m_data_tid]);

  a_beat_not_after_last :
  assert property (@(posedge clk) !(rst_n && data_beat) || !last_sent_reg[m_data_tid]);

  a_beat_not_member :
  assert property (@(posedge clk) !(rst_n && data_beat) || !member_reg[m_data_tid]);

  // A failed check reports with no beat sent, and a pass is reported after the TLAST.
  a_fail_silent :
  assert property (@(posedge clk)
      !(rst_n && m_rdone_valid && !m_rdone_pass) || !beat_sent_reg[m_rdone_tag]);

  a_pass_after_last :
  assert property (@(posedge clk)
      !(rst_n && m_rdone_valid && m_rdone_pass && !member_reg[m_rdone_tag])
      || last_sent_reg[m_rdone_tag]);

  a_member_no_beat :
  assert property (@(posedge clk)
      !(rst_n && m_rdone_valid && member_reg[m_rdone_tag]) || !beat_sent_reg[m_rdone_tag]);

  a_final_fail_silent :
  assert property (@(posedge clk)
      !(rst_n && m_fdone_valid && !m_fdone_pass) || !beat_sent_reg[final_tag_reg]);

  a_final_pass_after_last :
  assert property (@(posedge clk)
      !(rst_n && m_fdone_valid && m_fdone_pass) || last_sent_reg[final_tag_reg]);

  // A BF result leaves only after a passing check. A failed one sends nothing and gives no
  // release done, also after its verdict, until the tag is requested again.
  a_bf_verdict_open :
  assert property (@(posedge clk) !(rst_n && m_bver_valid) || (busy_reg[m_bver_tag]
      && bf_reg[m_bver_tag] && !released_reg[m_bver_tag] == !m_bver_pass));

  a_bf_fail_silent :
  assert property (@(posedge clk) !(rst_n && bver_fail) || !beat_sent_reg[m_bver_tag]);

  a_bf_fail_no_rdone :
  assert property (@(posedge clk) !(rst_n && m_rdone_valid) || (!failed_reg[m_rdone_tag]
      && !(bf_reg[m_rdone_tag] && !m_rdone_pass)));

  a_bf_fail_no_beat :
  assert property (@(posedge clk) !(rst_n && data_beat) || !failed_reg[m_data_tid]);

  // The decoded packet ends within the bound once the fairness rule applies.
  a_fair_bound :
  assert property (@(posedge clk) !(rst_n && fair_reg) || fair_wait_reg <= FAIR_BOUND);

  // A release report carries the format of its release.
  a_rdone_fmt :
  assert property (@(posedge clk) !(rst_n && m_rdone_valid) || m_rdone_fmt == fmt_reg[m_rdone_tag]);

  // The newest open packet is issued first: a started newer bypass packet ahead of the older
  // one and of the decoded packet, and a started bypass packet ahead of the decoded packet.
  a_newest_first :
  assert property (@(posedge clk) !(rst_n && dut.u_out.bypass_count_reg == 2'd2
      && dut.u_out.new_started) || (dut.u_out.bypass_pick_new && !dut.u_out.issue_decoded));

  a_open_bypass_before_decoded :
  assert property (@(posedge clk) !(rst_n && dut.u_out.bypass_count_reg != 2'd0
      && dut.u_out.old_started) || !dut.u_out.issue_decoded);

  // Without back-pressure a newer 2 KiB bypass packet goes ahead of the older one.
  a_newest_bypass_first :
  assert property (@(posedge clk) !(rst_n && dut.u_out.bypass_count_reg == 2'd2
      && dut.u_out.bypass_new[0] && !dut.u_out.held_reg
      && !dut.u_out.hold_for_decoded) || dut.u_out.bypass_pick_new);

  // Only a 2 KiB packet takes the port from another bypass packet, so 4 KiB packets alone keep
  // at most one bypass packet and one decoded packet open.
  a_bypass_over_bypass_2k :
  assert property (@(posedge clk) !(rst_n && dut.u_out.bypass_count_reg == 2'd2
      && dut.u_out.new_started) || dut.u_out.bypass_new[0]);

  // Otherwise bypass packets that have not started go in arrival order.
  a_arrival_order :
  assert property (@(posedge clk) !(rst_n && dut.u_out.bypass_count_reg == 2'd2
      && (dut.u_out.held_reg || !dut.u_out.bypass_new[0]) && !dut.u_out.new_started)
      || !dut.u_out.bypass_pick_new);


  // STRENGTHENING INVARIANTS
  // Every request, verdict, queue entry, read in flight and beat in the FIFO belongs to a busy
  // tag and agrees with the shadow. A tag has one holder outside the open packet's beats.
  // Fields as the design packs them. The decoder is {bf, core or engine, half or buffer}.
  localparam integer STORE_W = `PLS_BF_BUF_W;
  localparam integer DECODER_W = 1 + `PLS_CORE_W + STORE_W;
  localparam integer CHECK_W = 1 + `PLS_TAG_W + DECODER_W + 2;  // format, tag, decoder, member, final
  localparam integer CHECK_TAG_LSB = DECODER_W + 2;
  localparam integer BYPASS_W = `PLS_TAG_W + `PLS_SLOT_W + 2;  // tag, slot, member, format
  localparam integer FMT_BIT = `PLS_FLIPS_W;
  localparam integer FINAL_BIT = `PLS_FLIPS_W + 1;
  localparam integer MEMBER_BIT = `PLS_FLIPS_W + 2;
  localparam integer DECODER_LSB = `PLS_FLIPS_W + 3;
  localparam integer DECODED_TAG_LSB = DECODER_LSB + DECODER_W;
  localparam integer DECODED_W = DECODED_TAG_LSB + `PLS_TAG_W;
  localparam integer CTX_BYPASS_BIT = DECODER_LSB + DECODER_W;
  localparam integer CTX_TAG_LSB = CTX_BYPASS_BIT + 1;
  localparam integer CTX_W = CTX_TAG_LSB + `PLS_TAG_W;
  localparam integer BEAT_DECODER_LSB = `PLS_FLIPS_W + 2;
  localparam integer BEAT_BYPASS_BIT = BEAT_DECODER_LSB + DECODER_W;
  localparam integer BEAT_TAG_LSB = BEAT_BYPASS_BIT + 1;
  localparam integer BEAT_CTX_W = CTX_W - 1;
  localparam integer BEAT_W = Z + 1 + BEAT_CTX_W;
  // check queue 2, verdict, bypass 2, decoded 2, reports 2, failed BF verdict
  localparam integer HOLDERS = 10;

  reg                      holder_live   [HOLDERS];
  reg     [`PLS_TAG_W-1:0] holder_tag    [HOLDERS];
  reg                      read_live     [      2];
  reg     [`PLS_TAG_W-1:0] read_tag      [      2];
  reg                      read_member   [      2];
  reg                      read_final    [      2];
  reg                      read_last     [      2];
  reg                      beat_live     [      4];
  reg     [`PLS_TAG_W-1:0] beat_tag      [      4];
  reg                      beat_final    [      4];
  reg                      beat_last     [      4];
  reg     [    BEAT_W-1:0] beat_entry;
  reg     [   CHECK_W-1:0] check_entry;
  reg     [  BYPASS_W-1:0] bypass_entry;
  reg     [ DECODED_W-1:0] decoded_entry;
  reg     [     CTX_W-1:0] read_ctx;
  reg                      release_ok;
  reg                      ok_check;
  reg                      ok_bypass;
  reg                      ok_decoded;
  reg                      ok_reports;
  reg                      ok_holders;
  reg                      ok_reads;
  reg                      ok_beats;
  reg                      ok_flight;
  reg                      ok_fair;

  integer                  item;
  integer                  other;
  reg                      continued;

  function automatic final_of(input [`PLS_TAG_W-1:0] value);
    final_of = final_open_reg && final_tag_reg == value;
  endfunction

  // A decoder that is built: a core, or an engine and one of its result buffers
  function automatic decoder_ok(input [DECODER_W-1:0] decoder, input final_entry);
    if (final_entry) decoder_ok = 1'b1;
    else if (decoder[DECODER_W-1])
      decoder_ok = decoder[STORE_W+:`PLS_CORE_W] < BF_ENGINES && decoder[0+:STORE_W] < `PLS_BF_BUFFERS;
    else decoder_ok = decoder[STORE_W+:`PLS_CORE_W] < NUM_CORES;
  endfunction

  always @* begin
    ok_check = 1'b1;
    ok_bypass = 1'b1;
    ok_decoded = 1'b1;
    ok_reports = 1'b1;
    ok_holders = 1'b1;
    ok_reads = 1'b1;
    ok_beats = 1'b1;
    ok_flight = 1'b1;
    release_ok = dut.u_check.count_reg <= 2'd2 && dut.u_out.bypass_count_reg <= 2'd2
        && dut.u_out.decoded_count_reg <= 2'd2 && dut.u_out.fifo_count_reg <= 3'd4
        && dut.u_out.fifo_tail_reg == dut.u_out.fifo_head_reg + dut.u_out.fifo_count_reg[1:0]
        && dut.u_out.fifo_count_reg + (read_live[0] && !read_member[0]) + (read_live[1] && !read_member[1]) <= 4;

    // shadow
    if (((released_reg | member_reg | beat_sent_reg | last_sent_reg) & ~busy_reg) != 0
        || (last_sent_reg & ~beat_sent_reg) != 0 || (member_reg & released_reg) != 0
        || (beat_sent_reg & ~released_reg) != 0
        || (member_reg & (member_reg - 1'b1)) != 0
        || (final_open_reg && (!busy_reg[final_tag_reg] || member_reg[final_tag_reg]))
        || (bf_reg & ~busy_reg) != 0 || (bf_reg & member_reg) != 0 || (failed_reg & busy_reg) != 0
        || (final_open_reg && bf_reg[final_tag_reg])) begin
      release_ok = 1'b0;
    end

    // check queue and verdict
    for (item = 0; item < 3; item = item + 1) begin
      check_entry = item == 2 ? dut.u_check.held_ctx_reg : dut.u_check.queue_reg[item*CHECK_W+:CHECK_W];
      holder_live[item] = item == 2 ? dut.u_check.held_reg : item < dut.u_check.count_reg;
      holder_tag[item] = check_entry[CHECK_TAG_LSB+:`PLS_TAG_W];
      if (holder_live[item]) begin
        if (!busy_reg[holder_tag[item]] || released_reg[holder_tag[item]]
            || beat_sent_reg[holder_tag[item]] || member_reg[holder_tag[item]] != check_entry[1]
            || check_entry[0] != final_of(
                holder_tag[item]
            ) || check_entry[2+DECODER_W-1] != bf_reg[holder_tag[item]]
            || !decoder_ok(check_entry[2+:DECODER_W], check_entry[0])
            || check_entry[CHECK_W-1] != fmt_reg[holder_tag[item]]) begin
          ok_check = 1'b0;
        end
      end
    end

    // bypass queue
    for (item = 0; item < 2; item = item + 1) begin
      bypass_entry = dut.u_out.bypass_queue_reg[item*BYPASS_W+:BYPASS_W];
      holder_live[3+item] = item < dut.u_out.bypass_count_reg;
      holder_tag[3+item] = bypass_entry[`PLS_SLOT_W+2+:`PLS_TAG_W];
      if (holder_live[3+item]) begin
        if (!busy_reg[holder_tag[3+item]] || member_reg[holder_tag[3+item]] != bypass_entry[1]
            || (!bypass_entry[1] && !released_reg[holder_tag[3+item]])
            || last_sent_reg[holder_tag[3+item]] || final_of(
                holder_tag[3+item]
            ) || bypass_entry[0] != fmt_reg[holder_tag[3+item]]) begin
          ok_bypass = 1'b0;
        end
      end
      // Each entry's column is zero while it is empty and stops at its packet's last column.
      if (dut.u_out.bypass_col_reg[item*`PLS_COL_W+:`PLS_COL_W] != 0 && !holder_live[3+item]) begin
        ok_bypass = 1'b0;
      end
      if (dut.u_out.bypass_col_reg[item*`PLS_COL_W+:`PLS_COL_W] > end_col_of(
              bypass_entry[1], bypass_entry[0]
          )) begin
        ok_bypass = 1'b0;
      end
    end
    if (dut.u_out.held_reg && dut.u_out.bypass_count_reg == 2'd0) ok_bypass = 1'b0;

    // decoded queue
    for (item = 0; item < 2; item = item + 1) begin
      decoded_entry = dut.u_out.decoded_queue_reg[item*DECODED_W+:DECODED_W];
      holder_live[5+item] = item < dut.u_out.decoded_count_reg;
      holder_tag[5+item] = decoded_entry[DECODED_TAG_LSB+:`PLS_TAG_W];
      if (holder_live[5+item]) begin
        if (!busy_reg[holder_tag[5+item]]
            || member_reg[holder_tag[5+item]] != decoded_entry[MEMBER_BIT]
            || (!decoded_entry[MEMBER_BIT] && !released_reg[holder_tag[5+item]])
            || last_sent_reg[holder_tag[5+item]]
            || decoded_entry[FINAL_BIT] != final_of(
                holder_tag[5+item]
            ) || (item == 1 && beat_sent_reg[holder_tag[5+item]])
            || decoded_entry[DECODER_LSB+DECODER_W-1] != bf_reg[holder_tag[5+item]]
            || !decoder_ok(decoded_entry[DECODER_LSB+:DECODER_W], decoded_entry[FINAL_BIT])
            || decoded_entry[FMT_BIT] != fmt_reg[holder_tag[5+item]]) begin
          ok_decoded = 1'b0;
        end
      end
    end
    if (dut.u_out.decoded_col_reg != 0 && dut.u_out.decoded_count_reg == 2'd0) ok_decoded = 1'b0;
    if (dut.u_out.decoded_col_reg > end_col_of(
            dut.u_out.decoded_head_member, dut.u_out.decoded_head_fmt
        )) begin
      ok_decoded = 1'b0;
    end

    // reports
    holder_live[7] = dut.u_out.member_done_valid_reg;
    holder_tag[7]  = dut.u_out.member_done_tag_reg;
    if (holder_live[7] && (!busy_reg[holder_tag[7]] || !member_reg[holder_tag[7]]
        || beat_sent_reg[holder_tag[7]]
        || dut.u_out.member_done_fmt_reg != fmt_reg[holder_tag[7]])) begin
      ok_reports = 1'b0;
    end
    holder_live[8] = dut.rdone_valid_reg;
    holder_tag[8]  = dut.rdone_tag_reg;
    if (holder_live[8]) begin
      if (!busy_reg[holder_tag[8]] || final_of(holder_tag[8])) ok_reports = 1'b0;
      if (dut.rdone_fmt_reg != fmt_reg[holder_tag[8]]) ok_reports = 1'b0;
      if (member_reg[holder_tag[8]] && beat_sent_reg[holder_tag[8]]) begin
        ok_reports = 1'b0;
      end
      if (!member_reg[holder_tag[8]] && dut.rdone_pass_reg && !last_sent_reg[holder_tag[8]]) begin
        ok_reports = 1'b0;
      end
      if (!dut.rdone_pass_reg && beat_sent_reg[holder_tag[8]]) ok_reports = 1'b0;
      if (!dut.rdone_pass_reg && bf_reg[holder_tag[8]]) ok_reports = 1'b0;
    end
    if (dut.fdone_valid_reg) begin
      if (!final_open_reg || !busy_reg[final_tag_reg]) ok_reports = 1'b0;
      if (dut.fdone_pass_reg && !last_sent_reg[final_tag_reg]) ok_reports = 1'b0;
      if (!dut.fdone_pass_reg && beat_sent_reg[final_tag_reg]) ok_reports = 1'b0;
    end
    // A failed BF verdict holds its tag until the pulse, a passed one rides beside its packet.
    holder_live[9] = dut.bver_valid_reg && !dut.bver_pass_reg;
    holder_tag[9]  = dut.bver_tag_reg;
    if (dut.bver_valid_reg && (!busy_reg[dut.bver_tag_reg] || !bf_reg[dut.bver_tag_reg]
        || released_reg[dut.bver_tag_reg] != dut.bver_pass_reg
        || (!dut.bver_pass_reg && beat_sent_reg[dut.bver_tag_reg]))) begin
      ok_reports = 1'b0;
    end

    // one holder per tag
    for (item = 0; item < HOLDERS; item = item + 1) begin
      for (other = item + 1; other < HOLDERS; other = other + 1) begin
        if (holder_live[item] && holder_live[other] && holder_tag[item] == holder_tag[other]) begin
          ok_holders = 1'b0;
        end
      end
      if (holder_live[item] && dut.fdone_valid_reg && holder_tag[item] == final_tag_reg) begin
        ok_holders = 1'b0;
      end
    end

    // reads in flight, older first
    for (item = 0; item < 2; item = item + 1) begin
      read_ctx = dut.u_out.read_ctx_reg[(1-item)*CTX_W+:CTX_W];
      read_live[item] = dut.u_out.read_valid_reg[1-item];
      read_tag[item] = read_ctx[CTX_TAG_LSB+:`PLS_TAG_W];
      read_member[item] = read_ctx[MEMBER_BIT];
      read_final[item] = read_ctx[FINAL_BIT];
      read_last[item] = dut.u_out.read_last_reg[1-item];
      if (read_live[item]) begin
        if (!busy_reg[read_tag[item]] || member_reg[read_tag[item]] != read_member[item]
            || read_ctx[FMT_BIT] != fmt_reg[read_tag[item]]
            || (!read_member[item] && !released_reg[read_tag[item]])
            || last_sent_reg[read_tag[item]] || read_final[item] != final_of(
                read_tag[item]
            )) begin
          ok_reads = 1'b0;
        end
      end
    end

    // beats in the FIFO, oldest first
    for (item = 0; item < 4; item = item + 1) begin
      beat_entry = dut.u_out.fifo_reg[((dut.u_out.fifo_head_reg+item)%4)*BEAT_W+:BEAT_W];
      beat_live[item] = item < dut.u_out.fifo_count_reg;
      beat_tag[item] = beat_entry[BEAT_TAG_LSB+:`PLS_TAG_W];
      beat_final[item] = beat_entry[FINAL_BIT];
      beat_last[item] = beat_entry[BEAT_CTX_W];
      if (beat_live[item]) begin
        if (!busy_reg[beat_tag[item]] || !released_reg[beat_tag[item]]
            || beat_entry[FMT_BIT] != fmt_reg[beat_tag[item]]
            || member_reg[beat_tag[item]] || last_sent_reg[beat_tag[item]]
            || beat_final[item] != final_of(
                beat_tag[item]
            )) begin
          ok_beats = 1'b0;
        end
      end
    end

    // Beats of a tag in the FIFO and in flight belong to the open packet at the queue head,
    // and none follows a last beat.
    for (item = 0; item < 6; item = item + 1) begin
      if (item < 4 ? beat_live[item] : read_live[item-4]) begin
        for (other = 0; other < HOLDERS; other = other + 1) begin
          if (holder_live[other] && holder_tag[other] == (item < 4 ? beat_tag[item] : read_tag[item-4])
              && !(other == 3 && dut.u_out.bypass_col_reg[0+:`PLS_COL_W] != 0)
              && !(other == 4 && dut.u_out.bypass_col_reg[`PLS_COL_W+:`PLS_COL_W] != 0)
              && !(other == 5 && dut.u_out.decoded_col_reg != 0)) begin
            ok_flight = 1'b0;
          end
        end
        if (dut.fdone_valid_reg && final_tag_reg == (item < 4 ? beat_tag[item] : read_tag[item-4])) begin
          ok_flight = 1'b0;
        end
        if (item < 4 ? beat_last[item] : read_last[item-4]) begin
          for (other = item + 1; other < 6; other = other + 1) begin
            if ((other < 4 ? beat_live[other] && beat_tag[other] == beat_tag[item]
                : read_live[other-4] && read_tag[other-4] == (item < 4 ? beat_tag[item] : read_tag[item-4]))) begin
              ok_flight = 1'b0;
            end
          end
          for (other = 0; other < HOLDERS; other = other + 1) begin
            if (holder_live[other] && holder_tag[other] == (item < 4 ? beat_tag[item] : read_tag[item-4])) begin
              ok_flight = 1'b0;
            end
          end
        end else begin
          // A packet's newest beat in flight is its last, or its entry is open and issuing.
          continued = 1'b0;
          for (other = item + 1; other < 6; other = other + 1) begin
            if ((other < 4 ? beat_live[other] && beat_tag[other] == beat_tag[item]
                : read_live[other-4] && read_tag[other-4] == (item < 4 ? beat_tag[item] : read_tag[item-4]))) begin
              continued = 1'b1;
            end
          end
          for (other = 3; other < 6; other = other + 1) begin
            if (holder_live[other] && holder_tag[other] == (item < 4 ? beat_tag[item] : read_tag[item-4])
                && (other == 5 ? dut.u_out.decoded_col_reg != 0
                : dut.u_out.bypass_col_reg[(other-3)*`PLS_COL_W+:`PLS_COL_W] != 0)) begin
              continued = 1'b1;
            end
          end
          if (!continued) ok_flight = 1'b0;
        end
      end
    end
    // A packet open on data out still issues from its entry, or its remaining beats, TLAST
    // included, are in flight.
    for (other = 0; other < `PLS_TAGS; other = other + 1) begin
      if (beat_sent_reg[other] && !last_sent_reg[other] && !final_of(other)) begin
        continued = 1'b0;
        for (item = 3; item < 6; item = item + 1) begin
          if (holder_live[item] && holder_tag[item] == other && (item == 5
              ? dut.u_out.decoded_col_reg != 0
              : dut.u_out.bypass_col_reg[(item-3)*`PLS_COL_W+:`PLS_COL_W] != 0)) begin
            continued = 1'b1;
          end
        end
        for (item = 0; item < 6; item = item + 1) begin
          if ((item < 4 ? beat_live[item] && beat_tag[item] == other
              : read_live[item-4] && read_tag[item-4] == other)) begin
            continued = 1'b1;
          end
        end
        if (!continued) ok_flight = 1'b0;
      end
    end
  end



  // HARD DECISIONS
  // The core's two halves and the engines' result buffers hold constant hard decisions, read
  // with the cores' latency of two cycles. A decoded beat must carry the bit of its column from
  // the half or buffer of its verdict.
  localparam integer BUFFER_SLOTS = 1 << STORE_W;  // buffers per engine, as the index can name

  reg [2*`PLS_COLS-1:0] hd_mem_reg;
  reg [BF_ENGINES*BUFFER_SLOTS*`PLS_COLS-1:0] bf_mem_reg;
  reg                   hd_half_1_reg;
  reg                   hd_half_2_reg;
  reg [ `PLS_COL_W-1:0] hd_col_1_reg;
  reg [ `PLS_COL_W-1:0] hd_col_2_reg;
  reg [    STORE_W-1:0] bf_buffer_1_reg;
  reg [    STORE_W-1:0] bf_buffer_2_reg;
  reg [ `PLS_COL_W-1:0] bf_col_1_reg;
  reg [ `PLS_COL_W-1:0] bf_col_2_reg;

  always @(posedge clk) begin
    hd_mem_reg    <= hd_mem_reg;
    bf_mem_reg    <= bf_mem_reg;
    hd_half_1_reg <= out_hd_rd_half;
    hd_col_1_reg  <= out_hd_rd_col;
    hd_half_2_reg <= hd_half_1_reg;
    hd_col_2_reg  <= hd_col_1_reg;
    bf_buffer_1_reg <= out_bf_rd_buffer;
    bf_col_1_reg  <= out_bf_rd_col;
    bf_buffer_2_reg <= bf_buffer_1_reg;
    bf_col_2_reg  <= bf_col_1_reg;
  end

  assign out_hd_rd_data = hd_mem_reg[hd_half_2_reg*`PLS_COLS+hd_col_2_reg];

  genvar engine;
  generate
    for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin : g_engine
      assign out_bf_rd_data[engine] =
          bf_mem_reg[(engine*BUFFER_SLOTS+bf_buffer_2_reg)*`PLS_COLS+bf_col_2_reg];
    end
  endgenerate

  function automatic expected_bit(input [DECODER_W-1:0] decoder, input [`PLS_COL_W-1:0] col);
    if (decoder[DECODER_W-1]) begin
      expected_bit = bf_mem_reg[(decoder[STORE_W+:`PLS_CORE_W]*BUFFER_SLOTS+decoder[0+:STORE_W])
          *`PLS_COLS+col];
    end else begin
      expected_bit = hd_mem_reg[decoder[0]*`PLS_COLS+col];
    end
  endfunction

  reg [`PLS_TAGS-1:0]                 bypass_tag_reg;
  reg [`PLS_TAGS-1:0][DECODER_W-1:0]  decoder_tag_reg;
  reg [`PLS_TAGS-1:0][`PLS_COL_W-1:0] beat_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_tag_reg <= {`PLS_TAGS{1'b0}};
      beat_count_reg <= {(`PLS_TAGS * `PLS_COL_W) {1'b0}};
    end else begin
      if (rdone_take) bypass_tag_reg[m_rdone_tag] <= 1'b0;
      if (fdone_take) bypass_tag_reg[final_tag_reg] <= 1'b0;
      if (data_beat) begin
        beat_count_reg[m_data_tid] <= m_data_tlast ? {`PLS_COL_W{1'b0}}
            : beat_count_reg[m_data_tid] + 1'b1;
      end
      if (byp_take) bypass_tag_reg[s_byp_tag] <= 1'b1;
    end
    if (pass_take) decoder_tag_reg[dut.verdict_tag] <= dut.verdict_decoder;
  end

  wire decoded_beat = data_beat && !bypass_tag_reg[m_data_tid] && !final_of(m_data_tid);

  a_beat_data :
  assert property (@(posedge clk)
      !(rst_n && decoded_beat)
      || m_data_tdata == expected_bit(decoder_tag_reg[m_data_tid], beat_count_reg[m_data_tid]));

  // Each decoded beat in the FIFO or in flight, and the open packet's next column, sit at the
  // column that follows the beats of their tag already sent or ahead of them.
  reg                  ok_data;
  reg                  ok_fifo_data;
  reg                  ok_read_data;
  reg                  ok_queue_data;
  reg [`PLS_COL_W-1:0] column;
  reg [    BEAT_W-1:0] data_entry;
  reg [     CTX_W-1:0] data_ctx;
  reg [ DECODED_W-1:0] head_entry;

  always @* begin
    ok_data = 1'b1;
    ok_fifo_data = 1'b1;
    ok_read_data = 1'b1;
    ok_queue_data = 1'b1;
    for (item = 0; item < 4; item = item + 1) begin
      data_entry = dut.u_out.fifo_reg[((dut.u_out.fifo_head_reg+item)%4)*BEAT_W+:BEAT_W];
      if (beat_live[item] && !bypass_tag_reg[beat_tag[item]] && !beat_final[item]) begin
        column = beat_count_reg[beat_tag[item]];
        for (other = 0; other < item; other = other + 1) begin
          if (beat_live[other] && beat_tag[other] == beat_tag[item]) column = column + 1'b1;
        end
        if (data_entry[BEAT_DECODER_LSB+:DECODER_W] != decoder_tag_reg[beat_tag[item]]
            || beat_last[item] != (column == info_cols_of(fmt_reg[beat_tag[item]]) - 1)
            || data_entry[BEAT_CTX_W+1+:Z] != expected_bit(decoder_tag_reg[beat_tag[item]], column)) begin
          ok_fifo_data = 1'b0;
        end
      end
    end
    for (item = 0; item < 2; item = item + 1) begin
      data_ctx = dut.u_out.read_ctx_reg[(1-item)*CTX_W+:CTX_W];
      if (read_live[item] && !bypass_tag_reg[read_tag[item]] && !read_member[item]
          && !read_final[item]) begin
        column = beat_count_reg[read_tag[item]];
        for (other = 0; other < 4; other = other + 1) begin
          if (beat_live[other] && beat_tag[other] == read_tag[item]) column = column + 1'b1;
        end
        if (item == 1 && read_live[0] && read_tag[0] == read_tag[item]) column = column + 1'b1;
        if (data_ctx[DECODER_LSB+:DECODER_W] != decoder_tag_reg[read_tag[item]]
            || read_last[item] != (column == info_cols_of(fmt_reg[read_tag[item]]) - 1)
            || dut.u_out.read_col_reg[(1-item)*`PLS_COL_W+:`PLS_COL_W] != column
            || (data_ctx[DECODER_LSB+DECODER_W-1]
            ? (item == 0 ? bf_buffer_2_reg != data_ctx[DECODER_LSB+:STORE_W] || bf_col_2_reg != column
            : bf_buffer_1_reg != data_ctx[DECODER_LSB+:STORE_W] || bf_col_1_reg != column)
            : (item == 0 ? hd_half_2_reg != data_ctx[DECODER_LSB] || hd_col_2_reg != column
            : hd_half_1_reg != data_ctx[DECODER_LSB] || hd_col_1_reg != column))) begin
          ok_read_data = 1'b0;
        end
      end
    end
    for (item = 0; item < 2; item = item + 1) begin
      head_entry = dut.u_out.decoded_queue_reg[item*DECODED_W+:DECODED_W];
      if (holder_live[5+item] && !head_entry[MEMBER_BIT] && !head_entry[FINAL_BIT]) begin
        column = beat_count_reg[holder_tag[5+item]];
        for (other = 0; other < 4; other = other + 1) begin
          if (beat_live[other] && beat_tag[other] == holder_tag[5+item]) column = column + 1'b1;
        end
        for (other = 0; other < 2; other = other + 1) begin
          if (read_live[other] && read_tag[other] == holder_tag[5+item]) column = column + 1'b1;
        end
        if (head_entry[DECODER_LSB+:DECODER_W] != decoder_tag_reg[holder_tag[5+item]]
            || bypass_tag_reg[holder_tag[5+item]]
            || (item == 0 ? dut.u_out.decoded_col_reg : {`PLS_COL_W{1'b0}}) != column) begin
          ok_queue_data = 1'b0;
        end
      end
    end
    // bypass flags and beat counts
    if ((bypass_tag_reg & ~busy_reg) != 0 || (final_open_reg && bypass_tag_reg[final_tag_reg])) begin
      ok_data = 1'b0;
    end
    for (item = 0; item < `PLS_TAGS; item = item + 1) begin
      if ((beat_count_reg[item] >= info_cols_of(fmt_reg[item]) && !bypass_tag_reg[item] && !final_of(
              item
          )) || (beat_count_reg[item] != 0 && (!beat_sent_reg[item] || last_sent_reg[item]))) begin
        ok_data = 1'b0;
      end
    end
    for (item = 0; item < 7; item = item + 1) begin
      if (holder_live[item] && bypass_tag_reg[holder_tag[item]] != (item == 3 || item == 4)) begin
        ok_data = 1'b0;
      end
    end
    for (item = 0; item < 4; item = item + 1) begin
      data_entry = dut.u_out.fifo_reg[((dut.u_out.fifo_head_reg+item)%4)*BEAT_W+:BEAT_W];
      if (beat_live[item] && data_entry[BEAT_BYPASS_BIT] != bypass_tag_reg[beat_tag[item]]) begin
        ok_data = 1'b0;
      end
    end
    for (item = 0; item < 2; item = item + 1) begin
      data_ctx = dut.u_out.read_ctx_reg[(1-item)*CTX_W+:CTX_W];
      if (read_live[item] && data_ctx[CTX_BYPASS_BIT] != bypass_tag_reg[read_tag[item]]) begin
        ok_data = 1'b0;
      end
    end
    // built decoders only
    for (item = 0; item < 4; item = item + 1) begin
      data_entry = dut.u_out.fifo_reg[((dut.u_out.fifo_head_reg+item)%4)*BEAT_W+:BEAT_W];
      if (beat_live[item] && !data_entry[BEAT_BYPASS_BIT]
          && !decoder_ok(data_entry[BEAT_DECODER_LSB+:DECODER_W], beat_final[item])) begin
        ok_data = 1'b0;
      end
      if (beat_live[item] && !data_entry[BEAT_BYPASS_BIT] && !beat_final[item]
          && data_entry[BEAT_DECODER_LSB+DECODER_W-1] != bf_reg[beat_tag[item]]) begin
        ok_data = 1'b0;
      end
      if (beat_live[item] && data_entry[BEAT_BYPASS_BIT]
          && data_entry[BEAT_DECODER_LSB+:DECODER_W] != {DECODER_W{1'b0}}) begin
        ok_data = 1'b0;
      end
    end
    for (item = 0; item < 2; item = item + 1) begin
      data_ctx = dut.u_out.read_ctx_reg[(1-item)*CTX_W+:CTX_W];
      if (read_live[item] && !data_ctx[CTX_BYPASS_BIT]
          && !decoder_ok(data_ctx[DECODER_LSB+:DECODER_W], read_final[item])) begin
        ok_data = 1'b0;
      end
      if (read_live[item] && !data_ctx[CTX_BYPASS_BIT] && !read_final[item]
          && data_ctx[DECODER_LSB+DECODER_W-1] != bf_reg[read_tag[item]]) begin
        ok_data = 1'b0;
      end
      if (read_live[item] && data_ctx[CTX_BYPASS_BIT]
          && data_ctx[DECODER_LSB+:DECODER_W] != {DECODER_W{1'b0}}) begin
        ok_data = 1'b0;
      end
    end
    if (dut.u_check.held_reg && !bypass_tag_reg[holder_tag[2]]
        && beat_count_reg[holder_tag[2]] != 0) begin
      ok_data = 1'b0;
    end
  end

  a_data_state :
  assert property (@(posedge clk) !rst_n || (ok_data && ok_fifo_data && ok_read_data && ok_queue_data));

  // FAIRNESS INVARIANT
  // Work left before the decoded packet's TLAST leaves: four per column still to issue,
  // three and two for reads in flight, one per beat in the FIFO up to that TLAST, and one per
  // TLAST that may wait a cycle for its done register. Every counted cycle takes one off.
  reg       fair_issuing;
  reg       fair_found;
  reg [9:0] fair_work;
  reg       fair_ok;
  reg       head_blocked;

  always @* begin
    fair_issuing = dut.u_out.decoded_count_reg != 2'd0 && dut.u_out.decoded_head_tag == fair_tag_reg
        && !dut.u_out.decoded_head_member;
    ok_fair = 1'b1;
    fair_found = 1'b0;
    fair_work = 10'd0;
    fair_ok = 1'b1;
    head_blocked = beat_live[0] && beat_last[0]
        && (beat_final[0] ? dut.fdone_valid_reg : dut.rdone_valid_reg);
    if (fair_issuing) begin
      fair_work = 10'd4 * (info_cols_of(dut.u_out.decoded_head_fmt) - dut.u_out.decoded_col_reg)
          + 10'd1;
      if (!dut.u_out.finish_decoded_reg) fair_ok = 1'b0;
      // The older bypass packet, if started, goes first. A newer one cannot start.
      if (dut.u_out.bypass_count_reg != 2'd0 && dut.u_out.old_started) begin
        fair_work = fair_work + 10'd4 * (end_col_of(
            dut.u_out.bypass_queue_reg[1], dut.u_out.bypass_queue_reg[0]
        ) + 1'b1 - dut.u_out.bypass_col_reg[0+:`PLS_COL_W]);
      end
      if (dut.u_out.bypass_count_reg == 2'd2 && dut.u_out.new_started) fair_ok = 1'b0;
    end
    for (item = 0; item < 6; item = item + 1) begin
      if (!fair_found && (item < 4 ? beat_live[item] : read_live[item-4])) begin
        fair_work = fair_work + (item < 4 ? 10'd1 : item == 4 ? 10'd2 : 10'd3);
        if (item < 4 ? beat_last[item] : read_last[item-4]) begin
          if (item != 0 || head_blocked) fair_work = fair_work + 10'd1;
        end
        if ((item < 4 ? beat_last[item] && beat_tag[item] == fair_tag_reg
            : read_last[item-4] && read_tag[item-4] == fair_tag_reg && !read_member[item-4])) begin
          fair_found = 1'b1;
        end
      end
    end
    if (fair_issuing == fair_found) fair_ok = 1'b0;
    if (fair_reg && (!fair_ok || fair_wait_reg + fair_work > FAIR_BOUND)) ok_fair = 1'b0;
  end

  a_release_state :
  assert property (@(posedge clk) !rst_n || (release_ok && ok_check && ok_bypass && ok_decoded
      && ok_reports && ok_holders && ok_reads && ok_beats && ok_flight));

  // The turn has passed to the waiting class once a request of the other one was taken.
  a_turn_state :
  assert property (@(posedge clk) !rst_n || ((decoded_bf_ahead_reg == 2'd0 || !dut.bf_turn_reg)
      && (bf_decoded_ahead_reg == 2'd0 || dut.bf_turn_reg)));

  // BF RESULT BUFFERS
  // A BF release holds its engine buffer until the buffer free, which comes only for a held
  // buffer, after the last beat of a passed result or with the verdict of a failed one.
  localparam integer BUFFER_INDEX_W = `PLS_BF_ENGINE_W + STORE_W;
  localparam integer BUFFER_INDICES = 1 << BUFFER_INDEX_W;

  wire [BUFFER_INDEX_W-1:0] brel_index = {s_brel_engine, s_brel_buffer};
  wire [BUFFER_INDEX_W-1:0] free_index = {bf_free_engine, bf_free_buffer};
  reg  [BUFFER_INDICES-1:0] held_reg;
  reg  [BUFFER_INDICES-1:0][`PLS_TAG_W-1:0] held_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {BUFFER_INDICES{1'b0}};
    end else begin
      if (bf_free_valid) held_reg[free_index] <= 1'b0;
      if (brel_take) begin
        held_reg[brel_index] <= 1'b1;
        held_tag_reg[brel_index] <= s_brel_tag;
      end
    end
  end

  always @* begin
    if (rst_n && s_brel_valid) assume (!held_reg[brel_index]);
  end

  a_bf_free_held :
  assert property (@(posedge clk) !(rst_n && bf_free_valid) || (held_reg[free_index]
      && busy_reg[held_tag_reg[free_index]] && bf_reg[held_tag_reg[free_index]]
      && (last_sent_reg[held_tag_reg[free_index]]
      || (bver_fail && m_bver_tag == held_tag_reg[free_index]))));

  // Every BF decoder in the queues, the reads and the FIFO names the buffer its tag holds, and a
  // tag holds one buffer.
  reg ok_buffers;
  reg [BUFFER_INDEX_W-1:0] free_reg_index;

  function automatic names_held(input [DECODER_W-1:0] decoder, input [`PLS_TAG_W-1:0] tag);
    names_held = !decoder[DECODER_W-1]
        || (held_reg[{decoder[STORE_W+:`PLS_BF_ENGINE_W], decoder[0+:STORE_W]}]
        && held_tag_reg[{decoder[STORE_W+:`PLS_BF_ENGINE_W], decoder[0+:STORE_W]}] == tag);
  endfunction

  always @* begin
    ok_buffers = (bf_reg & bypass_tag_reg) == 0;
    for (item = 0; item < BUFFER_INDICES; item = item + 1) begin
      if (held_reg[item] && (!busy_reg[held_tag_reg[item]] || !bf_reg[held_tag_reg[item]])) begin
        ok_buffers = 1'b0;
      end
      if (held_reg[item] && item[STORE_W+:`PLS_BF_ENGINE_W] >= BF_ENGINES) ok_buffers = 1'b0;
      for (other = item + 1; other < BUFFER_INDICES; other = other + 1) begin
        if (held_reg[item] && held_reg[other] && held_tag_reg[item] == held_tag_reg[other]) begin
          ok_buffers = 1'b0;
        end
      end
    end
    for (item = 0; item < 3; item = item + 1) begin
      check_entry = item == 2 ? dut.u_check.held_ctx_reg : dut.u_check.queue_reg[item*CHECK_W+:CHECK_W];
      if (holder_live[item] && !check_entry[0]
          && !names_held(check_entry[2+:DECODER_W], holder_tag[item])) begin
        ok_buffers = 1'b0;
      end
    end
    for (item = 0; item < 2; item = item + 1) begin
      decoded_entry = dut.u_out.decoded_queue_reg[item*DECODED_W+:DECODED_W];
      if (holder_live[5+item] && !decoded_entry[FINAL_BIT]
          && !names_held(decoded_entry[DECODER_LSB+:DECODER_W], holder_tag[5+item])) begin
        ok_buffers = 1'b0;
      end
      read_ctx = dut.u_out.read_ctx_reg[(1-item)*CTX_W+:CTX_W];
      if (read_live[item] && !read_ctx[CTX_BYPASS_BIT] && !read_final[item]
          && !names_held(read_ctx[DECODER_LSB+:DECODER_W], read_tag[item])) begin
        ok_buffers = 1'b0;
      end
    end
    for (item = 0; item < 4; item = item + 1) begin
      beat_entry = dut.u_out.fifo_reg[((dut.u_out.fifo_head_reg+item)%4)*BEAT_W+:BEAT_W];
      if (beat_live[item] && !beat_entry[BEAT_BYPASS_BIT] && !beat_final[item]
          && !names_held(beat_entry[BEAT_DECODER_LSB+:DECODER_W], beat_tag[item])) begin
        ok_buffers = 1'b0;
      end
    end
    // A free in flight belongs to a failed verdict in flight or to a packet already sent, and a
    // sent packet's buffer is held only until its free.
    free_reg_index = {dut.bf_free_engine_reg, dut.bf_free_buffer_reg};
    if (dut.bver_valid_reg && !dut.bver_pass_reg && !(dut.bf_free_valid_reg
        && held_reg[free_reg_index] && held_tag_reg[free_reg_index] == dut.bver_tag_reg)) begin
      ok_buffers = 1'b0;
    end
    if (dut.bf_free_valid_reg && !(dut.bver_valid_reg && !dut.bver_pass_reg)
        && !last_sent_reg[held_tag_reg[free_reg_index]]) begin
      ok_buffers = 1'b0;
    end
    for (item = 0; item < BUFFER_INDICES; item = item + 1) begin
      if (held_reg[item] && last_sent_reg[held_tag_reg[item]]
          && !(dut.bf_free_valid_reg && free_reg_index == item)) begin
        ok_buffers = 1'b0;
      end
    end
  end

  a_buffer_state :
  assert property (@(posedge clk) !rst_n || ok_buffers);

  a_fair_state :
  assert property (@(posedge clk) !rst_n || ok_fair);

endmodule
