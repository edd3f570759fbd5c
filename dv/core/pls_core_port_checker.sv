`include "pls_defs.vh"

module pls_core_port_checker (
    input logic clk,
    input logic rst_n,

    input logic                         s_req_valid,
    input logic                         s_req_ready,
    input logic [       `PLS_TAG_W-1:0] s_req_tag,
    input logic [      `PLS_SLOT_W-1:0] s_req_slot,
    input logic                         s_req_soft,
    input logic                         s_req_set,
    input logic [ `PLS_LLR_TABLE_W-1:0] s_req_llr,
    input logic [      `PLS_ITER_W-1:0] s_req_max_iter,
    input logic [     `PLS_STALL_W-1:0] s_req_stall_iters,
    input logic [`PLS_DEC_OFFSET_W-1:0] s_req_offset,
    input logic                         s_req_fmt,

    input logic                         m_done_valid,
    input logic                         m_done_ready,
    input logic [       `PLS_TAG_W-1:0] m_done_tag,
    input logic                         m_done_half,
    input logic [    `PLS_REASON_W-1:0] m_done_reason,
    input logic [`PLS_LAYERS_RUN_W-1:0] m_done_layers,

    input logic                   ch_rd_en,
    input logic [`PLS_SLOT_W-1:0] ch_rd_slot,
    input logic                   ch_rd_soft,
    input logic                   ch_rd_set,

    input logic       chk_rd_en,
    input logic       chk_rd_half,
    input logic       out_rd_en,
    input logic       out_rd_half,
    input logic [1:0] hd_free,
    input logic       hazard_stall
);

  import pls_core_tb_pkg::report_error;

  // PORT STATE
  logic                   busy_reg;  // request accepted, done not yet taken
  logic [            1:0] held_reg;  // halves reported done and not yet freed
  logic [`PLS_SLOT_W-1:0] active_slot_reg;
  logic                   active_soft_reg;
  logic                   active_set_reg;
  logic [ `PLS_TAG_W-1:0] active_tag_reg;

  wire                    req_fire = s_req_valid && s_req_ready;
  wire                    done_fire = m_done_valid && m_done_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      held_reg <= 2'b00;
    end else begin
      if (req_fire) begin
        busy_reg <= 1'b1;
        active_slot_reg <= s_req_slot;
        active_soft_reg <= s_req_soft;
        active_set_reg <= s_req_set;
        active_tag_reg <= s_req_tag;
      end else if (done_fire) begin
        busy_reg <= 1'b0;
      end
      held_reg <= (held_reg & ~hd_free) | (done_fire ? (2'b01 << m_done_half) : 2'b00);
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_req_ready && !m_done_valid)
  else report_error($sformatf("time %0t: core ready or done valid while in reset", $time));

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_req_ready, m_done_valid, ch_rd_en, hazard_stall}
  ))
  else report_error($sformatf("time %0t: core control output unknown", $time));

  a_known_done :
  assert property (@(posedge clk) disable iff (!rst_n) m_done_valid |-> !$isunknown(
      {m_done_tag, m_done_half, m_done_reason, m_done_layers}
  ))
  else report_error($sformatf("time %0t: core done payload unknown", $time));

  a_known_read :
  assert property (@(posedge clk) disable iff (!rst_n) ch_rd_en |-> !$isunknown(
      {ch_rd_slot, ch_rd_soft, ch_rd_set}
  ))
  else report_error($sformatf("time %0t: core channel read address unknown", $time));

  // REQUEST HANDSHAKE
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_valid && !s_req_ready |=>
                   s_req_valid && $stable(
      {s_req_tag, s_req_slot, s_req_soft, s_req_set, s_req_llr,
                                           s_req_max_iter, s_req_stall_iters, s_req_offset, s_req_fmt}
  ))
  else report_error($sformatf("time %0t: request dropped or changed before ready", $time));

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) busy_reg && !done_fire |-> !s_req_ready)
  else report_error($sformatf("time %0t: core ready while a decode is running", $time));

  a_ready_half_free :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg == 2'b11 |-> !s_req_ready)
  else report_error($sformatf("time %0t: core ready with both hard-decision halves held", $time));

  // DONE HANDSHAKE
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_done_valid && !m_done_ready |=>
                   m_done_valid && $stable(
      {m_done_tag, m_done_half, m_done_reason, m_done_layers}
  ))
  else report_error($sformatf("time %0t: done dropped or changed before ready", $time));

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_done_valid |-> busy_reg)
  else report_error($sformatf("time %0t: done without an accepted request", $time));

  a_done_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_done_valid |-> m_done_tag == active_tag_reg)
  else report_error($sformatf("time %0t: done tag differs from the request tag", $time));

  a_done_free_half :
  assert property (@(posedge clk) disable iff (!rst_n) m_done_valid |-> !held_reg[m_done_half])
  else report_error($sformatf("time %0t: decode reported into a half that is still held", $time));

  a_done_reason :
  assert property (@(posedge clk) disable iff (!rst_n) m_done_valid |-> m_done_reason <= `PLS_STOP_STALL)
  else report_error($sformatf("time %0t: undefined stop reason", $time));

  // CHANNEL READS
  a_read_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ch_rd_en |-> busy_reg)
  else report_error($sformatf("time %0t: channel read outside a decode", $time));

  a_read_source :
  assert property (@(posedge clk) disable iff (!rst_n) ch_rd_en && busy_reg |->
                   ch_rd_slot == active_slot_reg && ch_rd_soft == active_soft_reg &&
                   (!active_soft_reg || ch_rd_set == active_set_reg))
  else report_error($sformatf("time %0t: channel read of another slot or soft set", $time));

  a_stall_busy :
  assert property (@(posedge clk) disable iff (!rst_n) hazard_stall |-> busy_reg)
  else report_error($sformatf("time %0t: hazard stall outside a decode", $time));

  // HARD-DECISION READS
  a_read_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n) chk_rd_en && out_rd_en |-> chk_rd_half != out_rd_half)
  else report_error($sformatf("time %0t: both hard-decision ports on one half", $time));

  a_check_held :
  assert property (@(posedge clk) disable iff (!rst_n) chk_rd_en |-> held_reg[chk_rd_half])
  else report_error($sformatf("time %0t: check read of a half that holds no result", $time));

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_rd_en |-> held_reg[out_rd_half])
  else report_error($sformatf("time %0t: output read of a half that holds no result", $time));

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) (hd_free & ~held_reg) == 2'b00)
  else report_error($sformatf("time %0t: free of a half that holds no result", $time));

endmodule
