// Handshakes, queue bound and core selection rules of dispatch.

`include "pls_defs.vh"

module pls_dispatch_checker #(
    parameter integer NUM_CORES = 4
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        s_dec_valid,
    input wire                        s_dec_ready,
    input wire [       NUM_CORES-1:0] m_creq_valid,
    input wire [       NUM_CORES-1:0] m_creq_ready,
    input wire [      `PLS_TAG_W-1:0] m_creq_tag,
    input wire [     `PLS_SLOT_W-1:0] m_creq_slot,
    input wire [`PLS_LLR_TABLE_W-1:0] m_creq_llr,
    input wire [       NUM_CORES-1:0] s_cdone_valid,
    input wire [       NUM_CORES-1:0] s_cdone_ready,
    input wire                        m_dd_valid,
    input wire                        m_dd_ready,
    input wire [      `PLS_TAG_W-1:0] m_dd_tag,
    input wire [     `PLS_CORE_W-1:0] m_dd_core,
    input wire [                 3:0] count
);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 4'd8);

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && count == 4'd8 |-> !s_dec_ready);

  a_creq_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_creq_valid));

  a_creq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && |(m_creq_valid & ~m_creq_ready) |=>
      m_creq_valid == $past(
      m_creq_valid
  ) && $stable(
      {m_creq_tag, m_creq_slot, m_creq_llr}
  ));

  a_cdone_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s_cdone_ready));

  a_dd_from_waiting_core :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_dd_valid |-> m_dd_core < NUM_CORES);

  genvar core;
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core
      a_cdone_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
      rst_n &&     s_cdone_valid[core] && !s_cdone_ready[core] |=> s_cdone_valid[core]);
    end
  endgenerate

  a_dd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_dd_valid && !m_dd_ready |=> m_dd_valid && $stable(
      {m_dd_tag, m_dd_core}
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_dec_ready && m_creq_valid == '0 && s_cdone_ready == '0 && !m_dd_valid);

endmodule

bind pls_dispatch pls_dispatch_checker #(
    .NUM_CORES(NUM_CORES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_dec_valid(s_dec_valid),
    .s_dec_ready(s_dec_ready),
    .m_creq_valid(m_creq_valid),
    .m_creq_ready(m_creq_ready),
    .m_creq_tag(m_creq_tag),
    .m_creq_slot(m_creq_slot),
    .m_creq_llr(m_creq_llr),
    .s_cdone_valid(s_cdone_valid),
    .s_cdone_ready(s_cdone_ready),
    .m_dd_valid(m_dd_valid),
    .m_dd_ready(m_dd_ready),
    .m_dd_tag(m_dd_tag),
    .m_dd_core(m_dd_core),
    .count(count_reg)
);
