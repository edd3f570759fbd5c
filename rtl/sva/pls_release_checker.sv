// Data-out packet rules and handshakes of the release checker.

`include "pls_defs.vh"

module pls_release_checker #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4,
    parameter integer BF_ENGINES = 2
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        s_rel_valid,
    input wire                        s_rel_ready,
    input wire [      `PLS_TAG_W-1:0] s_rel_tag,
    input wire [     `PLS_SLOT_W-1:0] s_rel_slot,
    input wire [     `PLS_CORE_W-1:0] s_rel_core,
    input wire                        s_rel_half,
    input wire                        s_rel_member,
    input wire                        s_byp_valid,
    input wire                        s_byp_ready,
    input wire [      `PLS_TAG_W-1:0] s_byp_tag,
    input wire [     `PLS_SLOT_W-1:0] s_byp_slot,
    input wire                        s_byp_member,
    input wire                        s_byp_fmt,
    input wire                        out_bypass_can_take,
    input wire                        s_brel_valid,
    input wire                        s_brel_ready,
    input wire [      `PLS_TAG_W-1:0] s_brel_tag,
    input wire [     `PLS_SLOT_W-1:0] s_brel_slot,
    input wire [`PLS_BF_ENGINE_W-1:0] s_brel_engine,
    input wire [   `PLS_BF_BUF_W-1:0] s_brel_buffer,
    input wire                        m_bver_valid,
    input wire [      `PLS_TAG_W-1:0] m_bver_tag,
    input wire                        m_bver_pass,
    input wire                        bf_free_valid,
    input wire [`PLS_BF_ENGINE_W-1:0] bf_free_engine,
    input wire [   `PLS_BF_BUF_W-1:0] bf_free_buffer,
    input wire [      BF_ENGINES-1:0] chk_bf_rd_en,
    input wire [   `PLS_BF_BUF_W-1:0] chk_bf_rd_buffer,
    input wire [      BF_ENGINES-1:0] out_bf_rd_en,
    input wire [   `PLS_BF_BUF_W-1:0] out_bf_rd_buffer,
    input wire                        s_frel_valid,
    input wire                        s_frel_ready,
    input wire [      `PLS_TAG_W-1:0] s_frel_tag,
    input wire                        m_fdone_valid,
    input wire                        m_fdone_ready,
    input wire                        m_fdone_pass,
    input wire                        acc_rd_en,
    input wire                        acc_xor_en,
    input wire                        m_rdone_valid,
    input wire                        m_rdone_ready,
    input wire [      `PLS_TAG_W-1:0] m_rdone_tag,
    input wire                        m_rdone_pass,
    input wire [    `PLS_FLIPS_W-1:0] m_rdone_flips,
    input wire                        hd_free_valid,
    input wire [       NUM_CORES-1:0] chk_hd_rd_en,
    input wire                        chk_hd_rd_half,
    input wire [       NUM_CORES-1:0] out_hd_rd_en,
    input wire                        out_hd_rd_half,
    input wire                        m_data_tvalid,
    input wire                        m_data_tready,
    input wire [               Z-1:0] m_data_tdata,
    input wire                        m_data_tlast,
    input wire [      `PLS_TAG_W-1:0] m_data_tid,
    input wire [      `PLS_TAG_W-1:0] m_data_tuser,
    input wire                        pass_take,
    input wire [      `PLS_TAG_W-1:0] verdict_tag,
    input wire                        verdict_member,
    input wire                        out_bypass_end,
    input wire                        out_held,
    input wire                        out_another_bypass,
    input wire                        out_decoded_waiting,
    input wire                        out_decoded_head_member,
    input wire [      `PLS_TAG_W-1:0] out_decoded_head_tag,
    input wire                        check_held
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

  localparam integer MAX_OPEN = 3;  // two bypass packets and one decoded
  localparam integer BEAT_W = 8;

  default clocking cb @(posedge clk);
  endclocking

  // PACKET TRACKING
  logic [BEAT_W-1:0] beat_count[`PLS_TAGS];  // beats sent of the tag's open packet
  logic [`PLS_TAGS-1:0] sent;  // last beat sent, release done not yet reported
  logic [`PLS_TAGS-1:0] member_open;  // member release accepted, done not yet reported
  logic final_open;
  logic [`PLS_TAG_W-1:0] final_tag;
  logic [`PLS_TAGS-1:0] packet_2k;  // format of the tag's release
  int open_count;

  wire rel_take = s_rel_valid && s_rel_ready;
  wire byp_take = s_byp_valid && s_byp_ready;
  wire frel_take = s_frel_valid && s_frel_ready;
  wire rdone_take = m_rdone_valid && m_rdone_ready;
  wire fdone_take = m_fdone_valid && m_fdone_ready;

  wire data_beat = m_data_tvalid && m_data_tready;
  wire [BEAT_W-1:0] tag_beats = beat_count[m_data_tid];
  wire opening = data_beat && tag_beats == 0 && !m_data_tlast;
  wire closing = data_beat && m_data_tlast && tag_beats != 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tag = 0; tag < `PLS_TAGS; tag++) begin
        beat_count[tag] <= '0;
      end
      sent <= '0;
      member_open <= '0;
      final_open <= 1'b0;
      open_count <= 0;
    end else begin
      if (rel_take && s_rel_member) begin
        member_open[s_rel_tag] <= 1'b1;
      end
      if (byp_take && s_byp_member) begin
        member_open[s_byp_tag] <= 1'b1;
      end
      if (rdone_take && member_open[m_rdone_tag]) begin
        member_open[m_rdone_tag] <= 1'b0;
      end
      if (frel_take) begin
        final_open <= 1'b1;
        final_tag  <= s_frel_tag;
      end else if (fdone_take) begin
        final_open <= 1'b0;
      end
      if (data_beat) begin
        beat_count[m_data_tid] <= m_data_tlast ? '0 : tag_beats + 1'b1;
      end
      open_count <= open_count + (opening ? 1 : 0) - (closing ? 1 : 0);
      if (data_beat && m_data_tlast) begin
        sent[m_data_tid] <= 1'b1;
      end
      if (rdone_take && m_rdone_pass) begin
        sent[m_rdone_tag] <= 1'b0;
      end
      if (fdone_take && m_fdone_pass) begin
        sent[final_tag] <= 1'b0;
      end
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (!rst_n |-> !s_rel_ready && !s_byp_ready && !m_rdone_valid && !hd_free_valid && !m_data_tvalid
                   && !s_frel_ready && !m_fdone_valid && !acc_rd_en && !acc_xor_en
                   && !s_brel_ready && !m_bver_valid && !bf_free_valid);

  // DATA OUT
  a_data_valid_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_data_tvalid && !m_data_tready |=> m_data_tvalid);

  a_data_payload_stable :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_data_tvalid && !m_data_tready |=> $stable(
      m_data_tdata
  ) && $stable(
      m_data_tlast
  ) && $stable(
      m_data_tid
  ) && $stable(
      m_data_tuser
  ));

  a_id_is_user :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) m_data_tvalid |-> m_data_tid == m_data_tuser);

  // TLAST on beat 129, or on beat 64 of a 2 KiB codeword
  a_last_on_last_info_beat :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) data_beat |-> m_data_tlast == (tag_beats
      == (packet_2k[m_data_tid] ? `PLS_INFO_COLS_2K - 1 : `PLS_INFO_COLS - 1)));

  a_three_open_at_most :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) open_count <= MAX_OPEN);

  // RELEASE REQUESTS AND REPORTS
  a_rel_valid_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_rel_valid && !s_rel_ready |=> s_rel_valid);

  a_rel_payload_stable :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_rel_valid && !s_rel_ready |=> $stable(
      s_rel_tag
  ) && $stable(
      s_rel_slot
  ) && $stable(
      s_rel_core
  ) && $stable(
      s_rel_half
  ));

  a_byp_valid_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_byp_valid && !s_byp_ready |=> s_byp_valid);

  a_byp_payload_stable :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_byp_valid && !s_byp_ready |=> $stable(
      s_byp_tag
  ) && $stable(
      s_byp_slot
  ) && $stable(
      s_byp_member
  ) && $stable(
      s_byp_fmt
  ));

  // A release as read is taken whenever the output engine has room for it, whatever the
  // check queue, the turn or a final release does.
  a_byp_taken_on_room :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) s_byp_valid && out_bypass_can_take |-> s_byp_ready);

  a_byp_ready_is_room :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) s_byp_ready == out_bypass_can_take);

  c_byp_past_waiting_decoded :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      byp_take && s_rel_valid && !s_rel_ready);

  c_byp_and_decoded_taken :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) byp_take && rel_take);

  a_rdone_valid_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_rdone_valid && !m_rdone_ready |=> m_rdone_valid);

  a_rdone_payload_stable :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_rdone_valid && !m_rdone_ready |=> $stable(
      m_rdone_tag
  ) && $stable(
      m_rdone_pass
  ) && $stable(
      m_rdone_flips
  ));

  // CORE HALVES
  a_engines_on_different_halves :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   (chk_hd_rd_en & out_hd_rd_en) != '0 |-> chk_hd_rd_half != out_hd_rd_half);

  a_pass_after_last_beat :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   m_rdone_valid && m_rdone_pass && !member_open[m_rdone_tag] |-> sent[m_rdone_tag]);

  // XOR REBUILD
  a_no_member_data :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) data_beat |-> !member_open[m_data_tid]);

  // The member report register holds one report, so members must come one at a time.
  a_one_member_at_a_time :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   (rel_take && s_rel_member) || (byp_take && s_byp_member) |-> member_open == '0);

  a_one_member_port :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   !(s_rel_valid && s_rel_member && s_byp_valid && s_byp_member));

  a_member_done_without_data :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   m_rdone_valid && member_open[m_rdone_tag] |-> !sent[m_rdone_tag]);

  a_one_final_at_a_time :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) frel_take |-> !final_open);

  a_final_done_when_open :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) m_fdone_valid |-> final_open);

  a_final_pass_after_last_beat :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) m_fdone_valid && m_fdone_pass |-> sent[final_tag]);

  a_final_never_reports_to_sequencer :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) m_rdone_valid && final_open |-> m_rdone_tag != final_tag);

  a_accumulator_one_user :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) !(acc_rd_en && acc_xor_en));

  // RELEASE GATING
  // A beat leaves only for a bypass release or a passed check whose report is not yet taken,
  // never after its TLAST, and a failed check reports with no beat sent.
  logic [`PLS_TAGS-1:0] released;
  logic [`PLS_TAGS-1:0] beat_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released  <= '0;
      beat_seen <= '0;
    end else begin
      if (rdone_take) begin
        released[m_rdone_tag]  <= 1'b0;
        beat_seen[m_rdone_tag] <= 1'b0;
      end
      if (fdone_take) begin
        released[final_tag]  <= 1'b0;
        beat_seen[final_tag] <= 1'b0;
      end
      if (data_beat) begin
        beat_seen[m_data_tid] <= 1'b1;
      end
      if (pass_take && !verdict_member) begin
        released[verdict_tag] <= 1'b1;
      end
      if (byp_take && !s_byp_member) begin
        released[s_byp_tag] <= 1'b1;
      end
    end
  end

  a_beat_released :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) data_beat |-> released[m_data_tid]);

  a_beat_not_after_last :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) data_beat |-> !sent[m_data_tid]);

  a_fail_silent :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) m_rdone_valid && !m_rdone_pass |-> !beat_seen[m_rdone_tag]);

  a_final_fail_silent :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) m_fdone_valid && !m_fdone_pass |-> !beat_seen[final_tag]);

  // BF RESULTS
  // A BF result leaves only after a passing check. A failed one gives a verdict and a buffer
  // free, and neither data nor a release done, so the request can go on to a core.
  localparam integer BF_BUFFERS = `PLS_MAX_BF_ENGINES * (1 << `PLS_BF_BUF_W);

  wire brel_take = s_brel_valid && s_brel_ready;
  wire [`PLS_BF_ENGINE_W+`PLS_BF_BUF_W-1:0] brel_index = {s_brel_engine, s_brel_buffer};
  wire [`PLS_BF_ENGINE_W+`PLS_BF_BUF_W-1:0] free_index = {bf_free_engine, bf_free_buffer};
  logic [`PLS_TAGS-1:0] bf_open;  // BF release taken, no verdict yet or passed and not done
  logic [`PLS_TAGS-1:0] bf_passed;
  logic [`PLS_TAGS-1:0] bf_failed;  // failed, no new request for the tag yet
  logic [BF_BUFFERS-1:0] buffer_held;
  logic [`PLS_TAG_W-1:0] buffer_tag[BF_BUFFERS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bf_open <= '0;
      bf_passed <= '0;
      bf_failed <= '0;
      buffer_held <= '0;
    end else begin
      if (rdone_take && m_rdone_pass) begin
        bf_open[m_rdone_tag]   <= 1'b0;
        bf_passed[m_rdone_tag] <= 1'b0;
      end
      if (m_bver_valid) begin
        if (m_bver_pass) begin
          bf_passed[m_bver_tag] <= 1'b1;
        end else begin
          bf_open[m_bver_tag]   <= 1'b0;
          bf_failed[m_bver_tag] <= 1'b1;
        end
      end
      if (bf_free_valid) begin
        buffer_held[free_index] <= 1'b0;
      end
      if (rel_take) begin
        bf_failed[s_rel_tag] <= 1'b0;
      end
      if (byp_take) begin
        bf_failed[s_byp_tag] <= 1'b0;
      end
      if (brel_take) begin
        bf_open[s_brel_tag] <= 1'b1;
        bf_failed[s_brel_tag] <= 1'b0;
        buffer_held[brel_index] <= 1'b1;
        buffer_tag[brel_index] <= s_brel_tag;
      end
    end
  end

  a_brel_valid_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_brel_valid && !s_brel_ready |=> s_brel_valid
                   && $stable(
      s_brel_tag
  ) && $stable(
      s_brel_slot
  ) && $stable(
      s_brel_engine
  ) && $stable(
      s_brel_buffer
  ));

  a_brel_engine_built :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) s_brel_valid |-> s_brel_engine < BF_ENGINES);

  a_brel_buffer_free :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) brel_take |-> !buffer_held[brel_index]);

  a_bver_for_open :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   m_bver_valid |-> bf_open[m_bver_tag] && !bf_passed[m_bver_tag]);

  a_bf_fail_silent :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   m_bver_valid && !m_bver_pass |-> !beat_seen[m_bver_tag]);

  a_bf_fail_no_rdone :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) m_rdone_valid |-> !bf_failed[m_rdone_tag]);

  a_bf_pass_done_after_verdict :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   m_rdone_valid && bf_open[m_rdone_tag] |-> m_rdone_pass && bf_passed[m_rdone_tag]);

  a_bf_free_held :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) bf_free_valid |-> buffer_held[free_index]);

  // A passed result's buffer is freed only after its last beat has left.
  a_bf_free_after_last_beat :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   bf_free_valid && bf_passed[buffer_tag[free_index]]
                   |-> sent[buffer_tag[free_index]]);

  a_bf_engines_on_different_buffers :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   (chk_bf_rd_en & out_bf_rd_en) != '0 |-> chk_bf_rd_buffer != out_bf_rd_buffer);

  // CHECK QUEUE ORDER
  // A final release goes first. Between a BF result and the sequencer's decoded codeword the
  // class not taken last goes first, which the counts below bound at the ports.
  localparam integer PASS = `PLS_COLS + 1;  // check-engine cycles per codeword
  localparam integer BF_PASSES = 3;
  localparam integer DECODED_PASSES = 3;
  localparam integer FINAL_PASSES = 1;

  wire decoded_waits = s_rel_valid && !s_rel_ready;
  wire decoded_take = rel_take;
  wire bf_waits = s_brel_valid && !s_brel_ready;
  wire final_waits = s_frel_valid && !s_frel_ready;
  wire check_moves = !check_held;
  int  decoded_bf_ahead;  // BF requests taken while the decoded request waits
  int  decoded_final_ahead;
  int  decoded_wait;  // waiting cycles in which the check engine moves
  int  bf_decoded_ahead;
  int  bf_final_ahead;
  int  bf_wait;
  int  final_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !decoded_waits) begin
      decoded_bf_ahead <= 0;
      decoded_final_ahead <= 0;
      decoded_wait <= 0;
    end else begin
      decoded_bf_ahead <= decoded_bf_ahead + (brel_take ? 1 : 0);
      decoded_final_ahead <= decoded_final_ahead + (frel_take ? 1 : 0);
      decoded_wait <= decoded_wait + (check_moves ? 1 : 0);
    end
    if (!rst_n || !bf_waits) begin
      bf_decoded_ahead <= 0;
      bf_final_ahead <= 0;
      bf_wait <= 0;
    end else begin
      bf_decoded_ahead <= bf_decoded_ahead + (decoded_take ? 1 : 0);
      bf_final_ahead <= bf_final_ahead + (frel_take ? 1 : 0);
      bf_wait <= bf_wait + (check_moves ? 1 : 0);
    end
    if (!rst_n || !final_waits) begin
      final_wait <= 0;
    end else begin
      final_wait <= final_wait + (check_moves ? 1 : 0);
    end
  end

  a_final_before_bf :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) s_frel_valid |-> !s_brel_ready);

  a_final_before_decoded :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) s_frel_valid |-> !s_rel_ready);

  a_bf_and_decoded_one_taken :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) !(brel_take && decoded_take));

  a_decoded_waits_one_bf :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) decoded_bf_ahead <= 1);

  a_bf_waits_one_decoded :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) bf_decoded_ahead <= 1);

  // One rebuild runs at a time, and its next final release comes only after members of the
  // next stripe have been released, so a waiting request sees at most one final release.
  a_decoded_waits_one_final :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) decoded_final_ahead <= 1);

  a_bf_waits_one_final :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) bf_final_ahead <= 1);

  a_decoded_wait_bound :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) decoded_wait < DECODED_PASSES * PASS);

  a_bf_wait_bound :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) bf_wait < BF_PASSES * PASS);

  a_final_wait_bound :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) final_wait < FINAL_PASSES * PASS);

  c_bf_pass_done :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      rdone_take && bf_open[m_rdone_tag]);

  c_bf_fail :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) m_bver_valid && !m_bver_pass);

  c_bf_fail_waits_for_bf_last_beat :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_release.verdict_valid && pls_release.verdict_bf && !pls_release.verdict_pass
      && !pls_release.bf_fail_take);

  c_decoded_waits_for_bf :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      s_rel_valid && s_brel_valid && !s_frel_valid && s_brel_ready);

  c_bf_waits_for_final :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      s_brel_valid && s_frel_valid && s_frel_ready);

  c_bf_waits_for_decoded :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      s_brel_valid && !s_frel_valid && decoded_take);

  c_bf_and_decoded_wait_for_final :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      s_brel_valid && s_rel_valid && frel_take);

  // FAIRNESS
  // From a bypass TLAST with another bypass packet waiting, after back-pressure held a bypass
  // packet or where that packet is 4 KiB and has not started, and with a decoded packet open or
  // queued to start, the decoded TLAST leaves within
  // FAIR_BOUND cycles in which data out and both done ports are ready, the other open bypass
  // packet going first. The formal proof
  // gives the bound as four cycles per column of the two packets plus FAIR_SLACK.
  localparam integer FAIR_SLACK = 16;
  localparam integer FAIR_BOUND = 4 * (`PLS_INFO_COLS + `PLS_COLS) + FAIR_SLACK;

  wire fair_start = out_bypass_end && out_decoded_waiting && out_another_bypass
      && (out_held || pls_release.u_out.waiting_4k_fresh) && !out_decoded_head_member;
  wire all_ready = m_data_tready && m_rdone_ready && m_fdone_ready;
  logic fair;
  logic [`PLS_TAG_W-1:0] fair_tag;
  int fair_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fair <= 1'b0;
      fair_wait <= 0;
    end else if (fair_start && !fair) begin
      fair <= 1'b1;
      fair_tag <= out_decoded_head_tag;
      fair_wait <= 0;
    end else if (fair) begin
      if (data_beat && m_data_tlast && m_data_tid == fair_tag) begin
        fair <= 1'b0;
      end else if (all_ready) begin
        fair_wait <= fair_wait + 1;
      end
    end
  end

  a_fair_bound :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) fair |-> fair_wait <= FAIR_BOUND);

  // BYPASS PACKETS INSIDE AN OPEN DECODED PACKET
  // Counted at the data-out port, so member reads, which never leave it, are not counted. The
  // bound holds only for a wait with data out ready in every cycle, so a cycle without ready
  // drops the check of the open packet until its TLAST, and the next one is checked afresh.
  // Packets of one size give the bound of release 1.1, and a 2 KiB packet among them the
  // mixed-size bound of the interface note.
  localparam integer OPEN_BYPASS_BOUND = 19;
  localparam integer OPEN_BYPASS_BOUND_MIXED = 28;

  logic [`PLS_TAGS-1:0] bypass_packet;  // the tag's packet is released as read
  logic open_decoded;
  logic [`PLS_TAG_W-1:0] open_decoded_tag;
  logic open_decoded_ready;  // data out ready in every cycle since its first beat
  logic open_decoded_mixed;  // a 2 KiB packet came into the count
  int open_decoded_bypasses;

  wire packet_start = data_beat && tag_beats == 0;
  wire bypass_start = packet_start && bypass_packet[m_data_tid];
  wire decoded_start = packet_start && !bypass_packet[m_data_tid];
  wire open_checked = open_decoded && open_decoded_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_packet <= '0;
      open_decoded <= 1'b0;
      open_decoded_ready <= 1'b0;
      open_decoded_bypasses <= 0;
    end else begin
      if (rel_take) begin
        bypass_packet[s_rel_tag] <= 1'b0;
        packet_2k[s_rel_tag] <= pls_release.s_rel_fmt;
      end
      if (byp_take) begin
        bypass_packet[s_byp_tag] <= 1'b1;
        packet_2k[s_byp_tag] <= s_byp_fmt;
      end
      if (pls_release.s_brel_valid && pls_release.s_brel_ready) begin
        packet_2k[pls_release.s_brel_tag] <= pls_release.s_brel_fmt;
      end
      if (frel_take) begin
        packet_2k[s_frel_tag] <= pls_release.s_frel_fmt;
      end
      if (pass_take) begin
        bypass_packet[verdict_tag] <= 1'b0;
      end
      if (decoded_start) begin
        open_decoded <= 1'b1;
        open_decoded_tag <= m_data_tid;
        open_decoded_ready <= 1'b1;
        open_decoded_mixed <= packet_2k[m_data_tid];
        open_decoded_bypasses <= 0;
      end else if (open_decoded) begin
        if (data_beat && m_data_tlast && m_data_tid == open_decoded_tag) begin
          open_decoded <= 1'b0;
        end
        if (!m_data_tready) begin
          open_decoded_ready <= 1'b0;
        end
        if (bypass_start) begin
          open_decoded_bypasses <= open_decoded_bypasses + 1;
          if (packet_2k[m_data_tid]) open_decoded_mixed <= 1'b1;
        end
      end
    end
  end

  // At most two bypass packets and one decoded packet are open on data out.
  int open_bypass_count;
  int open_decoded_count;

  always_comb begin
    open_bypass_count  = 0;
    open_decoded_count = 0;
    for (int tag = 0; tag < `PLS_TAGS; tag++) begin
      if (beat_count[tag] != 0) begin
        if (bypass_packet[tag]) open_bypass_count++;
        else open_decoded_count++;
      end
    end
  end

  a_two_bypass_open_at_most :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) open_bypass_count <= 2);

  a_one_decoded_open_at_most :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) open_decoded_count <= 1);

  c_two_bypass_and_decoded_open :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      open_bypass_count == 2 && open_decoded_count == 1);

  // Bypass packets that have not started go in arrival order, except that without
  // back-pressure a newer 2 KiB packet goes first.
  a_arrival_order :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   (pls_release.u_out.held_reg || !pls_release.u_out.bypass_new[0])
      && pls_release.u_out.bypass_count_reg == 2'd2 && !pls_release.u_out.new_started
      |-> !pls_release.u_out.bypass_pick_new);

  a_bypass_over_bypass_2k :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   pls_release.u_out.bypass_count_reg == 2'd2 && pls_release.u_out.new_started
      |-> pls_release.u_out.bypass_new[0]);

  a_newest_2k_first :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   !pls_release.u_out.held_reg && pls_release.u_out.bypass_new[0]
      && pls_release.u_out.bypass_count_reg == 2'd2 && !pls_release.u_out.hold_for_decoded
      |-> pls_release.u_out.bypass_pick_new);

  c_held_older_bypass_first :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_release.u_out.held_reg && pls_release.u_out.bypass_count_reg == 2'd2
      && pls_release.u_out.issue_bypass && !pls_release.u_out.bypass_pick_new);

  c_bypass_2k_preempts_bypass :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_release.u_out.issue_bypass && pls_release.u_out.bypass_pick_new
      && pls_release.u_out.bypass_head_fmt
      && pls_release.u_out.bypass_col_reg[`PLS_COL_W-1:0] != {`PLS_COL_W{1'b0}});

  a_open_decoded_bypass_bound :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started)
                   bypass_start && open_checked |-> open_decoded_bypasses < (
      (open_decoded_mixed || packet_2k[m_data_tid]) ? OPEN_BYPASS_BOUND_MIXED : OPEN_BYPASS_BOUND));

  a_fdone_valid_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && m_fdone_valid && !m_fdone_ready |=> m_fdone_valid
                   && $stable(
      m_fdone_pass
  ));

  a_frel_valid_hold :
  assert property (disable iff (!rst_n || !rst_n_past[0] || !started) rst_n && s_frel_valid && !s_frel_ready |=> s_frel_valid && $stable(
      s_frel_tag
  ));

  // COVER POINTS
  // A bypass packet starts while a decoded packet is open.
  c_bypass_between_decoded_beats :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_release.u_out.issue_bypass && pls_release.u_out.bypass_head_col == {`PLS_COL_W{1'b0}}
      && pls_release.u_out.decoded_col_reg != {`PLS_COL_W{1'b0}}
      && !pls_release.u_out.bypass_head_member);

  // The fairness rule holds a waiting bypass packet back while the decoded packet runs on, and
  // in the second point the decoded packet starts under it.
  c_fairness_holds_bypass :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_release.u_out.finish_decoded_reg && pls_release.u_out.bypass_waiting
      && pls_release.u_out.issue_decoded);

  c_fairness_starts_decoded :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_release.u_out.finish_decoded_reg && pls_release.u_out.bypass_waiting
      && pls_release.u_out.issue_decoded
      && pls_release.u_out.decoded_col_reg == {`PLS_COL_W{1'b0}});

  c_fairness_open_bypass_first :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_release.u_out.hold_for_decoded && pls_release.u_out.issue_bypass);

  // A bypass and a decoded packet are both open on data out.
  c_two_packets_open :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) open_count == MAX_OPEN);

  // The last bypass packet that the bound allows starts inside a decoded packet.
  c_open_decoded_bypass_bound :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      bypass_start && open_checked && open_decoded_bypasses == OPEN_BYPASS_BOUND - 1);

  // Flipped bits of the information columns, counted beside the check engine's own sum
  reg [`PLS_COL_W-1:0] cover_col_reg;
  reg [15:0] cover_info_flips_reg;
  reg cover_parity_only_reg;
  wire cover_first = pls_release.u_check.diff_first_reg[1];
  wire [`PLS_COL_W-1:0] cover_col = cover_first ? {`PLS_COL_W{1'b0}} : cover_col_reg + 1'b1;
  wire [          15:0] cover_info_flips = (cover_first ? 16'd0 : cover_info_flips_reg)
      + ((cover_col < `PLS_INFO_COLS) ? 16'(pls_release.u_check.col_flips) : 16'd0);

  always @(posedge clk) begin
    if (pls_release.u_check.diff_valid_reg[1]) begin
      cover_col_reg <= cover_col;
      cover_info_flips_reg <= cover_info_flips;
      if (pls_release.u_check.diff_last_reg[1]) begin
        cover_parity_only_reg <= cover_info_flips == 16'd0
            && pls_release.u_check.flips_sum_next != {`PLS_FLIPS_W{1'b0}};
      end
    end
  end

  // Every corrected bit of a codeword that passes lies in a parity column.
  c_parity_only_decode :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      pls_release.u_check.synd_valid && pls_release.u_check.synd_weight == {`PLS_WEIGHT_W{1'b0}}
      && pls_release.u_check.crc_ok_reg && cover_parity_only_reg
      && !pls_release.u_check.held_ctx_reg[1]);

endmodule

bind pls_release pls_release_checker #(
    .Z(Z),
    .NUM_CORES(NUM_CORES),
    .BF_ENGINES(BF_ENGINES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_rel_valid(s_rel_valid),
    .s_rel_ready(s_rel_ready),
    .s_rel_tag(s_rel_tag),
    .s_rel_slot(s_rel_slot),
    .s_rel_core(s_rel_core),
    .s_rel_half(s_rel_half),
    .s_rel_member(s_rel_member),
    .s_byp_valid(s_byp_valid),
    .s_byp_ready(s_byp_ready),
    .s_byp_tag(s_byp_tag),
    .s_byp_slot(s_byp_slot),
    .s_byp_member(s_byp_member),
    .s_byp_fmt(s_byp_fmt),
    .out_bypass_can_take(u_out.bypass_can_take),
    .s_brel_valid(s_brel_valid),
    .s_brel_ready(s_brel_ready),
    .s_brel_tag(s_brel_tag),
    .s_brel_slot(s_brel_slot),
    .s_brel_engine(s_brel_engine),
    .s_brel_buffer(s_brel_buffer),
    .m_bver_valid(m_bver_valid),
    .m_bver_tag(m_bver_tag),
    .m_bver_pass(m_bver_pass),
    .bf_free_valid(bf_free_valid),
    .bf_free_engine(bf_free_engine),
    .bf_free_buffer(bf_free_buffer),
    .chk_bf_rd_en(chk_bf_rd_en),
    .chk_bf_rd_buffer(chk_bf_rd_buffer),
    .out_bf_rd_en(out_bf_rd_en),
    .out_bf_rd_buffer(out_bf_rd_buffer),
    .s_frel_valid(s_frel_valid),
    .s_frel_ready(s_frel_ready),
    .s_frel_tag(s_frel_tag),
    .m_fdone_valid(m_fdone_valid),
    .m_fdone_ready(m_fdone_ready),
    .m_fdone_pass(m_fdone_pass),
    .acc_rd_en(acc_rd_en),
    .acc_xor_en(acc_xor_en),
    .m_rdone_valid(m_rdone_valid),
    .m_rdone_ready(m_rdone_ready),
    .m_rdone_tag(m_rdone_tag),
    .m_rdone_pass(m_rdone_pass),
    .m_rdone_flips(m_rdone_flips),
    .hd_free_valid(hd_free_valid),
    .chk_hd_rd_en(chk_hd_rd_en),
    .chk_hd_rd_half(chk_hd_rd_half),
    .out_hd_rd_en(out_hd_rd_en),
    .out_hd_rd_half(out_hd_rd_half),
    .m_data_tvalid(m_data_tvalid),
    .m_data_tready(m_data_tready),
    .m_data_tdata(m_data_tdata),
    .m_data_tlast(m_data_tlast),
    .m_data_tid(m_data_tid),
    .m_data_tuser(m_data_tuser),
    .pass_take(pass_take),
    .verdict_tag(verdict_tag),
    .verdict_member(verdict_member),
    .out_bypass_end(u_out.bypass_end),
    .out_held(u_out.held_reg),
    .out_another_bypass(u_out.another_bypass),
    .out_decoded_waiting(u_out.decoded_waiting),
    .out_decoded_head_member(u_out.decoded_head_member),
    .out_decoded_head_tag(u_out.decoded_head_tag),
    .check_held(u_check.active_reg && !u_check.issue)
);
