// Header answers and abandoned generations of the read-ID table.

`include "pls_defs.vh"

module pls_seq_rid_checker #(
    parameter integer COUNT_W = 3,
    parameter integer GENS = 4
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    hdr_resp_valid,
    input wire [             1:0] hdr_resp_action,
    input wire                    lookup_live,
    input wire [     COUNT_W-1:0] lookup_due,
    input wire                    lookup_hit_retire,
    input wire                    command_hit_retire,
    input wire                    lookup_meets_command,
    input wire                    retire_valid,
    input wire [GENS*COUNT_W-1:0] retire_abandoned,
    input wire                    lookup_copies_equal,
    input wire                    command_copies_equal,
    input wire                    command_selected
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

  // The lookup's write select is its tag, and the entry read ahead is the entry of that tag.
  a_lookup_copies :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) lookup_copies_equal);

  // The command's entry read ahead is the entry of its tag, whose write select is set.
  a_command_copies :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) command_copies_equal);
  a_command_selected :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) command_selected);

  // A packet of a generation that is not outstanding is never taken, and only its count of
  // packets due moves.
  a_dead_read_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      hdr_resp_valid && !lookup_live |-> hdr_resp_action == `PLS_HDR_DROP);

  // COVER POINTS
  wire late_lookup = hdr_resp_valid && !lookup_live && lookup_due != {COUNT_W{1'b0}};

  // every header answer
  c_header_accept :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      hdr_resp_valid && hdr_resp_action == `PLS_HDR_ACCEPT);
  c_header_drop :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      hdr_resp_valid && hdr_resp_action == `PLS_HDR_DROP);
  c_header_fail :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      hdr_resp_valid && hdr_resp_action == `PLS_HDR_FAIL);
  c_header_retry :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      hdr_resp_valid && hdr_resp_action == `PLS_HDR_RETRY);

  // packets of abandoned reads and ID_RETIRE
  c_late_packet_abandoned_read :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) late_lookup);
  c_packets_due_reach_zero :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      late_lookup && lookup_due == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  c_retire_abandoned_ids :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      retire_valid && retire_abandoned != {(GENS * COUNT_W) {1'b0}});
  c_retire_meets_lookup :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) retire_valid && lookup_hit_retire);
  c_retire_meets_command :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) retire_valid && command_hit_retire);

  // a first beat read ahead in the cycle of a command for its tag
  c_lookup_meets_command :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) lookup_meets_command);
  c_lookup_meets_command_retire :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      lookup_meets_command && retire_valid && command_hit_retire);

endmodule

bind pls_seq_rid pls_seq_rid_checker #(
    .COUNT_W(COUNT_W),
    .GENS   (GENS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .hdr_resp_valid(hdr_resp_valid),
    .hdr_resp_action(hdr_resp_action),
    .lookup_live(lk_live),
    .lookup_due(lk_due),
    .lookup_hit_retire(hdr_q_valid_reg && lk_tag == retire_tag),
    .command_hit_retire((cmd_valid || cmd_result) && cmd_tag == retire_tag),
    .lookup_meets_command(hdr_valid && ahead_command && !ahead_lookup),
    .retire_valid(retire_valid),
    .retire_abandoned(entry_now[retire_tag*ENTRY_W+F_ABANDONED+:ABANDONED_W]),
    .lookup_copies_equal(hdr_q_valid_reg ? hdr_q_hit_reg == {{(`PLS_TAGS - 1) {1'b0}}, 1'b1} << lk_tag
                         && lk_entry_reg == entry_now[lk_tag*ENTRY_W+:ENTRY_W]
                         : hdr_q_hit_reg == {`PLS_TAGS{1'b0}}),
    .command_copies_equal(cmd_entry_reg == entry_now[cmd_tag*ENTRY_W+:ENTRY_W]
                          && (cmd_hit_reg & ~({{(`PLS_TAGS - 1) {1'b0}}, 1'b1} << cmd_tag))
                          == {`PLS_TAGS{1'b0}}),
    .command_selected(!(cmd_valid || cmd_result) || cmd_hit_reg[cmd_tag])
);
