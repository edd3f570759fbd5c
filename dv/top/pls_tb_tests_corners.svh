// OUTPUT ORDER MONITOR
bit     order_watch;
int     order_tags[$];  // tag of every data beat taken, in order
bit     order_lasts[$];

always @(posedge clk) begin
  if (order_watch && !block_reset && data_tvalid && data_tready) begin
    order_tags.push_back(int'(data_tid));
    order_lasts.push_back(data_tlast);
  end
end

function automatic int order_find(input int tag, input int from, input bit last_only);
  for (int index = from; index < order_tags.size(); index++)
    if (order_tags[index] == tag && (!last_only || order_lasts[index])) return index;
  return -1;
endfunction

// BYPASS BETWEEN BEATS
// A decoded packet D is stopped after a random number of beats by holding data out not ready,
// while two error-free codewords B1 and B2 arrive. When the port is ready again both
// bypass packets are waiting, so by the interface note B1 goes first, between two beats of
// D, D resumes after the TLAST of B1, and B2, waiting at that TLAST, follows only after D.
task automatic test_bypass_between_beats();
  int rounds_done;
  int decoded_after_most;
  for (int round = 0; round < 8; round++) begin
    int decoded_tag;
    int first_tag;
    int second_tag;
    int stop_after;
    int released;
    int first_start;
    int first_end;
    int decoded_end;
    int second_start;
    int decoded_before;
    int decoded_after;
    longint waited;
    bit idle;
    data_hold = 0;
    data_ready_pct = 100;
    gap_max = 0;
    order_tags.delete();
    order_lasts.delete();
    order_watch = 1;

    submit_new(PAGE_FLIPS, 0.0, 10 + $urandom_range(30, 0), 0, `PLS_COLS - 1, FAULT_NONE,
               decoded_tag);
    last_in_cycle.delete(decoded_tag);
    if (expected_of_queued(decoded_tag) != 1) begin
      wait_idle(50000, idle);
      continue;
    end
    stop_after = (round == 0) ? 1 : $urandom_range(110, 1);
    waited = 0;
    while (order_find(decoded_tag, 0, 0) < 0 && waited < 50000) begin
      @(posedge clk);
      waited++;
    end
    // hold the port after `stop_after` beats of D, counted at the falling edge
    while (order_tags.size() < stop_after) @(negedge clk);
    data_hold = 1;
    wait_cycles(2);

    submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, first_tag);
    last_in_cycle.delete(first_tag);
    while (!last_in_cycle.exists(first_tag) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    submit_new(PAGE_CLEAN, 0.0, 0, 0, 0, FAULT_NONE, second_tag);
    last_in_cycle.delete(second_tag);
    while (!last_in_cycle.exists(second_tag) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    // both are decided long before the port is ready again
    wait_cycles(100);
    released = order_tags.size();
    data_ready_pct = (round % 2 == 0) ? 100 : 60;
    data_hold = 0;
    wait_idle(100000, idle);
    order_watch = 0;
    $display("INFO round %0d: port held after beat %0d, ready again after beat %0d, beats %s", round,
             stop_after, released, order_runs());

    first_start = order_find(first_tag, 0, 0);
    first_end = order_find(first_tag, 0, 1);
    decoded_end = order_find(decoded_tag, 0, 1);
    second_start = order_find(second_tag, 0, 0);
    decoded_before = 0;
    for (int index = 0; index < first_start; index++)
      decoded_before += (order_tags[index] == decoded_tag);
    if (first_start < 0 || first_end < 0 || decoded_end < 0 || second_start < 0) begin
      error($sformatf("round %0d: a packet of D %0d, B1 %0d or B2 %0d is missing", round,
                      decoded_tag, first_tag, second_tag));
      continue;
    end
    if (decoded_before == 0 || decoded_end < first_start)
      error($sformatf("round %0d: B1 (tag %0d) did not start between two beats of D (tag %0d): %0d beats of D before it",
                      round, first_tag, decoded_tag, decoded_before));
    // The interface note gives no bound on the beats of D that may still precede B1 once the
    // port is ready, only that B1 goes first, so the count is reported and B1 must start
    // before the TLAST of D.
    decoded_after = 0;
    for (int index = released; index < first_start; index++)
      decoded_after += (order_tags[index] == decoded_tag);
    for (int index = first_start; index <= first_end; index++)
      if (order_tags[index] != first_tag) begin
        error($sformatf("round %0d: beat %0d of tag %0d inside the bypass packet of tag %0d",
                        round, index, order_tags[index], first_tag));
        break;
      end
    if (second_start < decoded_end)
      error($sformatf("round %0d: B2 (tag %0d), waiting at the TLAST of B1, started before D (tag %0d) finished",
                      round, second_tag, decoded_tag));
    else if (first_end + 1 < order_tags.size() && order_tags[first_end + 1] != decoded_tag)
      error($sformatf("round %0d: after the TLAST of B1 the next beat was tag %0d, not D (tag %0d)",
                      round, order_tags[first_end + 1], decoded_tag));
    $display("INFO round %0d: B1 tag %0d after %0d beats of D tag %0d (%0d once the port was ready again), then D, then B2 tag %0d",
             round, first_tag, decoded_before, decoded_tag, decoded_after, second_tag);
    if (decoded_after > decoded_after_most) decoded_after_most = decoded_after;
    rounds_done++;
  end
  data_hold = 0;
  $display("INFO at most %0d beats of D went out between the port being ready again and B1",
           decoded_after_most);
  if (rounds_done < 6) error($sformatf("only %0d of 8 rounds ran", rounds_done));
endtask

// The beat order as runs of one tag, "tag x beats".
function automatic string order_runs();
  string text;
  int run;
  text = "";
  run = 0;
  foreach (order_tags[index]) begin
    run++;
    if (index == order_tags.size() - 1 || order_tags[index + 1] != order_tags[index]) begin
      text = {text, $sformatf(" %0dx%0d%s", order_tags[index], run, order_lasts[index] ? "|" : "")};
      run = 0;
    end
  end
  return text;
endfunction

// 1 when the job just queued for `tag` is decoded and released, else 0.
function automatic int expected_of_queued(input int tag);
  foreach (job_queue[index])
    if (int'(job_queue[index].tag) == tag)
      return (job_queue[index].expected.status == PLS_STATUS_OK &&
              !job_queue[index].expected.bypass) ? 1 : 0;
  if (expected.exists(tag))
    return (expected[tag].status == PLS_STATUS_OK && !expected[tag].bypass) ? 1 : 0;
  return 0;
endfunction

// RESET WITH FOUR CORES AND MEMBER READS
// Long decodes: MAX_ITER 63 and the stall rule off on pages that never converge, at dies
// outside the stripe mask, so each ends UNCORRECTABLE after one full-length decode.
localparam int LONG_NOISE = 400;
localparam int LONG_STRIPE_MASK = 32'h0000_003F;

int     member_watch_tag;
int     member_watch_die;
int     member_requests;
longint member_request_cycle;

always @(posedge clk) begin
  if (!block_reset && member_watch_tag >= 0 && rd_valid && rd_ready &&
      int'(rd_id[`PLS_TAG_W-1:0]) == member_watch_tag && int'(rd_die) != member_watch_die) begin
    member_requests++;
    member_request_cycle = cycle;
  end
end

task automatic set_long_decodes();
  cfg_max_iter = 63;
  cfg_stall_iters = 0;
  axil_write(`PLS_REG_DECODE, (cfg_max_iter << PLS_DECODE_MAX_ITER_SHIFT) |
                                  (cfg_stall_iters << PLS_DECODE_STALL_ITERS_SHIFT) |
                                  (cfg_offset << PLS_DECODE_OFFSET_SHIFT));
  mirror_config();
endtask

task automatic submit_long_decodes(input int count, output int tags[$]);
  tags.delete();
  for (int index = 0; index < count; index++) begin
    int tag;
    expect_t want;
    submit_noisy(8 + 4 * index + $urandom_range(3, 0), LONG_NOISE, -1, tag, want);
    if (want.status != PLS_STATUS_UNCORRECTABLE || want.step != PLS_STEP_STICKY)
      error($sformatf("long decode tag %0d: the model gives %s at step %0d, the case needs UNCORRECTABLE at the sticky step",
                      tag, status_name(want.status), want.step));
    tags.push_back(tag);
  end
endtask

// Four long decodes submitted together, first without reset to show that they run at once
// (each completes one decode time after its packet, not after another's decode), then again
// with a rebuild whose member read is on its way when reset comes.
task automatic test_reset_cores_members();
  int tags[$];
  int stripe_tag;
  int stripe_die;
  longint decode_least;
  longint decode_most;
  longint waited;
  bit idle;
  bit [31:0] value;
  expect_t want;
  use_nand = 1;
  job_valid_pct = 100;
  rd_ready_pct = 100;
  tr_min = 10;
  tr_max = 30;
  gap_max = 0;
  member_watch_tag = -1;
  enable_ladder(1'b0, 1'b1, LONG_STRIPE_MASK);
  set_retry_limit(0);
  set_long_decodes();

  // four decodes side by side
  submit_long_decodes(NUM_CORES, tags);
  wait_idle(400000, idle);
  decode_least = -1;
  decode_most = 0;
  foreach (tags[index]) begin
    longint took;
    took = last_cpl_cycle[tags[index]] - last_in_cycle[tags[index]];
    if (decode_least < 0 || took < decode_least) decode_least = took;
    if (took > decode_most) decode_most = took;
  end
  $display("INFO %0d long decodes: %0d to %0d cycles from the last input beat to the completion",
           NUM_CORES, decode_least, decode_most);
  if (decode_least < 2000) error("the long decodes are too short to tell cores apart");
  if (decode_most > decode_least + decode_least / 2)
    error("the long decodes did not run at once on four cores");

  // the same four, then a rebuild whose own read fails without a decode
  submit_long_decodes(NUM_CORES, tags);
  waited = 0;
  while (waited < 100000) begin
    bit all_in;
    all_in = 1;
    foreach (tags[index]) all_in &= last_in_cycle.exists(tags[index]);
    if (all_in) break;
    @(posedge clk);
    waited++;
  end
  stripe_die = $urandom_range(5, 0);
  member_requests = 0;
  submit_stripe(stripe_die, LONG_STRIPE_MASK, OWN_BAD_CRC, MEMBER_CLEAN, -1, stripe_tag, want);
  need_model(want, PLS_STATUS_OK, PLS_STEP_REBUILD, "rebuild beside four long decodes");
  member_watch_die = stripe_die;
  member_watch_tag = stripe_tag;
  while (member_requests < 2 && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  // one cycle after a member read's request its packet cannot have arrived
  wait_cycles(1);
  begin
    int decoding;
    decoding = 0;
    foreach (tags[index])
      if (expected.exists(tags[index]) && last_in_cycle.exists(tags[index]) &&
          cycle - last_in_cycle[tags[index]] > 30 &&
          cycle - last_in_cycle[tags[index]] < decode_least - 100)
        decoding++;
    $display("INFO reset at cycle %0d: %0d long decodes running, %0d member reads requested, the last at cycle %0d",
             cycle, decoding, member_requests, member_request_cycle);
    if (decoding < NUM_CORES || member_requests < 2)
      error("four long decodes and a member read in flight were not reached together");
  end
  member_watch_tag = -1;
  hold_reset(6);
  // the cores' and the rebuild unit's own states, read where the ports cannot show them
  if (NUM_CORES == 4 && u_port_checker.reset_cores_members_hits == 0)
    error("reset did not meet four decoding cores and a running member ladder");

  // a stray packet offered from the reset release and a register read in the first normal cycle
  stray_queue.push_back({3'd0, 2'd1, 6'(stripe_tag)});
  stray_length.push_back(`PLS_COLS);
  read_after_reset("reset of four cores and a member read", `PLS_REG_STRIPE_MASK, value);
  if (value != 32'hFFFF_FFFF)
    error($sformatf("STRIPE_MASK read in the first normal cycle after reset gave 0x%08h", value));
  if (!first_normal_sense) error("stray packet not offered in the first normal cycle");
  wait_cycles(400);
  if (data_tvalid || cpl_valid) error("output after reset with no job");
  check_stray_count(1, "packet offered at the reset release");
  axil_read(`PLS_REG_STATUS, value);
  if ((value & PLS_STATUS_ACTIVE_JOBS_MASK) != 0)
    error($sformatf("STATUS reads %0d active jobs after reset", value & PLS_STATUS_ACTIVE_JOBS_MASK));

  // the same case runs to its end after reset
  for (int die = 0; die < `PLS_DIES; die++) cfg_sticky[die] = 0;
  configure();
  enable_ladder(1'b0, 1'b1, LONG_STRIPE_MASK);
  set_long_decodes();
  submit_long_decodes(NUM_CORES, tags);
  submit_stripe($urandom_range(5, 0), LONG_STRIPE_MASK, OWN_BAD_CRC, MEMBER_CLEAN, -1, stripe_tag,
                want);
  need_model(want, PLS_STATUS_OK, PLS_STEP_REBUILD, "rebuild after reset");
  wait_idle(400000, idle);
  use_nand = 0;
endtask

// FIRST CYCLES AFTER RESET
// Reset in mid-traffic with a sense packet and a data-out packet open, then an access on every
// input port. In the first round every access is offered already in the first cycle with rst_n
// high, where nothing may be taken, and waits into the first normal cycle. In the second round
// the neighbors stay quiet through that cycle, and every access starts in the first normal cycle.
task automatic first_cycle_round(input bit offer_early, input int job_tag, input int stray_tag,
                                 input bit [31:0] capability);
  bit idle;
  bit [31:0] value;
  int accepted_before;
  int offers_before;
  int checked_before;
  longint waited;
  string what;
  what = offer_early ? "offered at the reset release" : "offered in the first normal cycle";
  job_valid_pct = 100;
  tr_min = 10;
  tr_max = 40;
  gap_max = 0;
  data_ready_pct = 60;
  set_syn_ceiling(500);
  axil_write(`PLS_REG_IRQ_ENABLE, 32'hF);
  random_traffic(30, ber);

  // reset with a sense packet and a data-out packet both open
  waited = 0;
  while (!(jobs_completed >= 3 && sense_tvalid && data_tvalid) && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  $display("INFO %s: reset at cycle %0d with %0d jobs active, sense valid %0b, data valid %0b",
           what, cycle, expected.size(), sense_tvalid, data_tvalid);
  if (!(sense_tvalid && data_tvalid)) error("no open sense and data packets to reset");
  neighbors_wait = !offer_early;
  hold_reset(6);
  accepted_before = jobs_accepted;
  offers_before = release_offers;
  checked_before = write_packets_checked;
  config_defaults();
  mirror_config();
  void'(make_page(14, 1600 + job_tag, 0, 0, PAGE_CLEAN, 0.0, 0, 0, 0));
  tag_in_use[job_tag] = 1;
  submit_on(job_tag, 14, 1600 + job_tag, 0, 0, FAULT_NONE, 0, 0);
  wr_valid_pct = 100;
  data_ready_pct = 100;
  cpl_ready_pct = 100;
  if (offer_early) begin
    stray_queue.push_back({3'd0, 2'd2, 6'(stray_tag)});
    stray_length.push_back(`PLS_COLS);
    write_queue_codeword(WRITE_RANDOM);
  end

  // first cycle with rst_n high, still reset inside the block, then the first normal cycle
  @(posedge clk);
  if (offer_early) begin
    register_offer(`PLS_REG_SYN_CEILING, 1'b1, `PLS_REG_ERASED_THRESHOLD, 32'd77);
    register_finish(what, 1'b1, 1'b1, value);
    if (!(release_register && release_job && release_sense && release_write))
      error($sformatf("%s: first cycle with rst_n high has register %0b job %0b sense %0b write %0b",
                      what, release_register, release_job, release_sense, release_write));
    if (release_offers != offers_before + 1) error($sformatf("%s: offers not counted", what));
  end else begin
    @(negedge clk);
    check_release_cycle(what);
    if (job_valid || sense_tvalid || wr_in_tvalid)
      error($sformatf("%s: a neighbor offered in the first cycle with rst_n high", what));
    // the models dropped what they held while quiet, so these start in the next cycle
    stray_queue.push_back({3'd0, 2'd2, 6'(stray_tag)});
    stray_length.push_back(`PLS_COLS);
    write_queue_codeword(WRITE_RANDOM);
    @(posedge clk);
    neighbors_wait = 0;
    register_offer(`PLS_REG_SYN_CEILING, 1'b1, `PLS_REG_ERASED_THRESHOLD, 32'd77);
    register_finish(what, 1'b1, 1'b0, value);
  end
  if (!(first_normal_job && first_normal_sense && first_normal_write))
    error($sformatf("%s: first normal cycle has job %0b sense %0b write %0b", what,
                    first_normal_job, first_normal_sense, first_normal_write));
  if (value != PLS_SYN_CEILING_RESET)
    error($sformatf("%s: SYN_CEILING read in the first normal cycle gave 0x%0h", what, value));
  axil_read(`PLS_REG_ERASED_THRESHOLD, value);
  if (value != 32'd77)
    error($sformatf("%s: ERASED_THRESHOLD written in the first normal cycle reads %0d", what,
                    value));
  axil_read(`PLS_REG_IRQ_ENABLE, value);
  if (value != 0) error($sformatf("%s: IRQ_ENABLE reads 0x%0h after reset", what, value));
  axil_read(`PLS_REG_CONTROL, value);
  if (value != (PLS_CONTROL_CRC_INSERT_MASK | ((capability & PLS_CAPABILITY_SOFT_MASK) << 1) |
                ((capability & PLS_CAPABILITY_REBUILD_MASK) << 1)))
    error($sformatf("%s: CONTROL reads 0x%0h after reset", what, value));
  wait_cycles(400);
  if (data_tvalid) error($sformatf("%s: data out after reset with no job", what));
  if (irq) error($sformatf("%s: irq high with IRQ_ENABLE at its reset value", what));
  check_stray_count(1, what);
  check_error_bits(32'd1 << `PLS_ERR_STRAY, what);
  if (jobs_accepted != accepted_before)
    error($sformatf("%s: descriptor accepted before CONTROL.ENABLE", what));
  // the write monitor expects the codeword with CRC_INSERT at its reset value
  write_wait_done(5000, what);
  if (write_packets_checked != checked_before + 1)
    error($sformatf("%s: %0d codewords out of the write path, expected 1", what,
                    write_packets_checked - checked_before));

  configure();
  wait_idle(50000, idle);
  if (last_status[job_tag] != PLS_STATUS_OK)
    error($sformatf("%s: descriptor held over reset did not complete OK", what));
  random_traffic(30, ber);
  wait_idle(400000, idle);
endtask

task automatic test_first_cycle_after_reset();
  bit [31:0] capability;
  axil_read(`PLS_REG_CAPABILITY, capability);
  first_cycle_round(1'b1, 40, 37, capability);
  first_cycle_round(1'b0, 41, 38, capability);
  $display("INFO %0d first cycles with rst_n high checked, %0d with an offer; %0d register accesses in the first normal cycle; %0d handshakes in the first cycle of rst_n low",
           release_checks, release_offers, first_normal_accesses, reset_first_cycle_handshakes);
  if (release_checks != 2 || release_offers != 1 || first_normal_accesses != 2)
    error("the two reset releases were not both reached");
  if (u_port_checker.release_offers == 0)
    error("the port checker saw no offer in the first cycle with rst_n high");
endtask

// ONE-CYCLE RESET
// A single cycle of rst_n low in mid-traffic is a whole reset. Every job active at the pulse
// ends without a completion, the registers, the sticky table and the read generations start
// again, and the block then runs new traffic to its end.
task automatic test_reset_pulse();
  int tag;
  bit idle;
  bit [31:0] value;
  bit [31:0] capability;
  int active;
  int dropped;
  bit last_cycle_read;
  int pulses_before;
  int completed_before;
  int reads_before;
  int packets_before;
  int log_start;
  int tags_checked;
  bit first_read_seen[`PLS_TAGS];
  longint waited;
  axil_read(`PLS_REG_CAPABILITY, capability);
  job_valid_pct = 100;
  tr_min = 10;
  tr_max = 40;
  gap_max = 0;
  data_ready_pct = 60;
  axil_write(`PLS_REG_IRQ_ENABLE, 32'hF);
  set_syn_ceiling(600);
  set_sticky(3, 5);
  random_traffic(40, ber);

  // the pulse meets open sense and data-out packets and jobs at every stage
  waited = 0;
  while (!(jobs_completed >= 4 && expected.size() >= 8 && sense_tvalid && data_tvalid) &&
         waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  if (!(expected.size() >= 8 && sense_tvalid && data_tvalid))
    error("one-cycle reset: eight active jobs with open sense and data packets not reached");

  // Read data offered with RREADY low when rst_n falls must still be offered in the first cycle
  // of rst_n low, a normal cycle, where RREADY rises and the read completes.
  @(posedge clk);
  axil_arvalid <= 1'b1;
  axil_araddr <= `PLS_REG_SYN_CEILING;
  axil_rready <= 1'b0;
  waited = 0;
  forever begin
    bit address_taken;
    @(negedge clk);
    if (axil_rvalid || waited >= 100) break;
    address_taken = axil_arvalid && axil_arready;
    @(posedge clk);
    if (address_taken) axil_arvalid <= 1'b0;
    waited++;
  end
  active = expected.size();
  dropped = active;
  pulses_before = u_port_checker.reset_pulses;
  $display("INFO one-cycle reset at cycle %0d with %0d jobs active, sense valid %0b, data valid %0b",
           cycle, active, sense_tvalid, data_tvalid);
  if (active < 8) error("one-cycle reset: fewer than eight jobs active at the pulse");
  if (!axil_rvalid) error("one-cycle reset: no read data offered before the pulse");
  fork
    hold_reset_now(1);
    begin
      @(posedge clk);
      axil_rready <= 1'b1;
      @(negedge clk);
      last_cycle_read = axil_rvalid && axil_rready;
      value = axil_rdata;
    end
  join
  if (!last_cycle_read)
    error("one-cycle reset: register read data not taken in the first cycle of rst_n low");
  else if (value != 600)
    error($sformatf("one-cycle reset: SYN_CEILING read across the pulse gave %0d", value));
  completed_before = jobs_completed;
  reads_before = reads_issued;
  packets_before = packets_out;
  stray_queue.push_back({3'd0, 2'd1, 6'd21});
  stray_length.push_back(`PLS_COLS);
  read_after_reset("one-cycle reset", `PLS_REG_IRQ_ENABLE, value);
  if (value != 0) error($sformatf("one-cycle reset: IRQ_ENABLE reads 0x%0h", value));
  if (u_port_checker.reset_pulses != pulses_before + 1)
    error("one-cycle reset: the port checker saw no single cycle of rst_n low");

  // a whole reset: registers and tables at their reset values, no job left
  axil_read(`PLS_REG_SYN_CEILING, value);
  if (value != PLS_SYN_CEILING_RESET)
    error($sformatf("one-cycle reset: SYN_CEILING reads %0d", value));
  axil_read(`PLS_AXIL_ADDR_W'(`PLS_REG_STICKY_BASE + 4 * 3), value);
  if (value != 0) error($sformatf("one-cycle reset: STICKY[3] reads %0d", value));
  axil_read(`PLS_REG_CONTROL, value);
  if (value != (PLS_CONTROL_CRC_INSERT_MASK | ((capability & PLS_CAPABILITY_SOFT_MASK) << 1) |
                ((capability & PLS_CAPABILITY_REBUILD_MASK) << 1)))
    error($sformatf("one-cycle reset: CONTROL reads 0x%0h", value));
  read_active_jobs(active);
  if (active != 0) error($sformatf("one-cycle reset: STATUS shows %0d active jobs", active));
  wait_cycles(400);
  if (jobs_completed != completed_before || reads_issued != reads_before ||
      packets_out != packets_before)
    error($sformatf("one-cycle reset: %0d completions, %0d reads and %0d data packets after it",
                    jobs_completed - completed_before, reads_issued - reads_before,
                    packets_out - packets_before));
  if (data_tvalid || cpl_valid || rd_valid) error("one-cycle reset: output with no job");
  check_stray_count(1, "one-cycle reset");
  check_error_bits(32'd1 << `PLS_ERR_STRAY, "one-cycle reset");
  if (irq) error("one-cycle reset: irq high with IRQ_ENABLE at its reset value");

  // new traffic, whose first read of every tag uses generation 0
  config_defaults();
  configure();
  log_start = read_log.size();
  data_ready_pct = 100;
  random_traffic(40, ber);
  wait_idle(400000, idle);
  tags_checked = 0;
  for (int index = log_start; index < read_log.size(); index++) begin
    int read_tag;
    read_tag = int'(read_log[index].rid[`PLS_TAG_W-1:0]);
    if (!first_read_seen[read_tag]) begin
      first_read_seen[read_tag] = 1;
      tags_checked++;
      if (read_log[index].rid[`PLS_RID_W-1:`PLS_TAG_W] != 0)
        error($sformatf("one-cycle reset: first read of tag %0d uses generation %0d", read_tag,
                        read_log[index].rid[`PLS_RID_W-1:`PLS_TAG_W]));
    end
  end
  $display("INFO one-cycle reset: %0d jobs dropped, first read after it checked on %0d tags",
           dropped, tags_checked);
  if (tags_checked < 10) error("one-cycle reset: too few tags read after the reset");
endtask
