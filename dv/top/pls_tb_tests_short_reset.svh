// ONE-CYCLE RESETS
// Cycles of rst_n low before it first rose, counted at the edges that sample it
int power_up_low;
bit power_up_over;

always @(posedge clk) begin
  if (!power_up_over) begin
    if (!rst_n) power_up_low++;
    else power_up_over = 1;
  end
end

// POWER-UP RESET OF A GIVEN LENGTH
// rst_n starts low, so the first edge samples it low whatever reset_request holds, and a reset
// of one cycle asks for no request at all. The neighbours are held quiet up to the first normal
// cycle because their registers hold no value before the first edge.
localparam int POWER_UP_IDLE = 2000;

task automatic short_power_up(input int cycles);
  neighbors_wait = 1;
  reset_request = cycles > 1;
  repeat (cycles - 1) @(negedge clk);
  reset_request = 0;
  @(negedge clk);
  check_release_cycle("power-up reset");
  neighbors_wait = 0;
  $display("INFO power-up reset of %0d cycles of rst_n low, then %0d idle cycles", cycles,
           POWER_UP_IDLE);
  wait_cycles(POWER_UP_IDLE);
endtask

// Power-up from the start state of the seed with rst_n low in cycle 0 alone, idle cycles with
// the checkers on, then hard reads of both formats checked bit for bit against the model.
task automatic test_short_reset_power_up();
  int tag;
  bit idle;
  int completed_before;
  if (power_up_low != 1 || release_checks != 1 || u_port_checker.reset_pulses != 1)
    error($sformatf({"power-up reset: %0d cycles of rst_n low, %0d release cycles checked, ",
                     "%0d one-cycle pulses (run with +power_up_reset=1)"}, power_up_low,
                    release_checks, u_port_checker.reset_pulses));
  fmt_split_namespaces();
  rd_ready_pct = 100;
  completed_before = jobs_completed;
  for (int index = 0; index < 4; index++) begin
    submit_new_fmt(0, PAGE_BER, 1.0e-3, 0, 0, 0, FAULT_NONE, 0, tag);
    submit_new_fmt(1, PAGE_BER, 1.0e-3, 0, 0, 0, FAULT_NONE, 0, tag);
  end
  wait_idle(200000, idle);
  fmt_report();
  if (jobs_completed != completed_before + 8)
    error($sformatf("power-up reset: %0d of 8 jobs completed", jobs_completed - completed_before));
endtask

// RESET INSIDE A SENSE PACKET
// One job in a namespace of the format of +packet_fmt (2k by default), and rst_n low for one
// cycle (or +reset_cycles) right after beat +reset_beat of its packet is taken. The channel
// sequencer and buffer manager go quiet with the block, so nothing is offered while it is low.
// After some hundred idle cycles a stray packet with the cut read's ID is dropped and counted,
// and two jobs of each format then decode bit for bit against the model.
localparam int SHORT_RESET_IDLE = 300;

task automatic test_short_reset_packet();
  string setting;
  int fmt;
  int reset_beat;
  int reset_cycles;
  int beats;
  int tag;
  int taken;
  int waited;
  bit idle;
  bit [`PLS_RID_W-1:0] rid;
  bit [31:0] value;
  int active;
  int pulses_before;
  int completed_before;
  int reads_before;
  int packets_before;
  int sent_before;
  string what;
  if (!$value$plusargs("packet_fmt=%s", setting)) setting = "2k";
  fmt = (setting == "4k") ? 0 : 1;
  beats = fmt_cols(fmt);
  if (!$value$plusargs("reset_beat=%d", reset_beat)) reset_beat = 0;
  if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
  if (reset_beat < 0 || reset_beat >= beats)
    error($sformatf("reset beat %0d outside a packet of %0d beats", reset_beat, beats));
  what = $sformatf("reset of %0d cycles after beat %0d of a %s packet", reset_cycles, reset_beat,
                   fmt_name(fmt));
  fmt_split_namespaces();
  tr_min = 10;
  tr_max = 40;
  gap_max = 0;
  rd_ready_pct = 100;
  submit_new_fmt(fmt, PAGE_BER, 1.0e-3, 0, 0, 0, FAULT_NONE, 0, tag);

  // the handshake of the chosen beat comes at the edge where rst_n falls
  taken = 0;
  waited = 0;
  forever begin
    @(negedge clk);
    if (sense_tvalid && sense_tready && int'(sense_tuser[`PLS_TAG_W-1:0]) == tag) begin
      rid = sense_tuser[`PLS_RID_W-1:0];
      if (taken == reset_beat) break;
      taken++;
    end
    if (++waited > 20000) begin
      error($sformatf("%s: beat %0d of tag %0d never taken", what, taken, tag));
      return;
    end
  end
  if (sense_tlast != (reset_beat == beats - 1))
    error($sformatf("%s: TLAST %0b on the beat", what, sense_tlast));
  $display("INFO %s: rst_n low in cycle %0d, tag %0d read ID %0d", what, cycle + 1, tag, rid);
  pulses_before = u_port_checker.reset_pulses;
  hold_reset_now(reset_cycles);
  if (sense_tvalid) error($sformatf("%s: sense beat offered while rst_n is low", what));
  enter_first_normal_cycle(what);

  // nothing comes out of the block while nothing goes in
  completed_before = jobs_completed;
  reads_before = reads_issued;
  packets_before = packets_out;
  wait_cycles(SHORT_RESET_IDLE);
  if (u_port_checker.reset_pulses != pulses_before + (reset_cycles == 1))
    error($sformatf("%s: the port checker counted %0d resets of one cycle", what,
                    u_port_checker.reset_pulses - pulses_before));
  if (jobs_completed != completed_before || reads_issued != reads_before ||
      packets_out != packets_before)
    error($sformatf("%s: %0d completions, %0d reads and %0d data packets after it", what,
                    jobs_completed - completed_before, reads_issued - reads_before,
                    packets_out - packets_before));
  read_active_jobs(active);
  if (active != 0) error($sformatf("%s: STATUS shows %0d active jobs", what, active));
  axil_read(`PLS_REG_NS_FORMAT, value);
  if (value != 0) error($sformatf("%s: NS_FORMAT reads 0x%08h", what, value));

  // a packet of the cut read is stray once reset has ended that read
  sent_before = packets_sent;
  stray_queue.push_back({3'd0, rid});
  stray_length.push_back(beats);
  waited = 0;
  while (packets_sent == sent_before && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(40);
  check_stray_count(1, what);
  check_error_bits(32'd1 << `PLS_ERR_STRAY, what);

  configure();
  completed_before = jobs_completed;
  for (int index = 0; index < 2; index++) begin
    submit_new_fmt(1, PAGE_BER, 1.0e-3, 0, 0, 0, FAULT_NONE, 0, tag);
    submit_new_fmt(0, PAGE_BER, 1.0e-3, 0, 0, 0, FAULT_NONE, 0, tag);
  end
  wait_idle(200000, idle);
  fmt_report();
  if (jobs_completed != completed_before + 4)
    error($sformatf("%s: %0d of 4 jobs completed", what, jobs_completed - completed_before));
endtask
