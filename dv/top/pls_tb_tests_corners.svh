// OUTPUT ORDER MONITOR
bit     order_watch;
int     order_tags[$];  // tag of every data beat taken, in order
bit     order_lasts[$];

always @(posedge clk) begin
  if (order_watch && rst_n && data_tvalid && data_tready) begin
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
  if (rst_n && member_watch_tag >= 0 && rd_valid && rd_ready &&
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

  // first cycle after reset: a register read and a stray packet
  stray_queue.push_back({3'd0, 2'd1, 6'(stripe_tag)});
  stray_length.push_back(`PLS_COLS);
  @(posedge clk);
  axil_arvalid <= 1'b1;
  axil_araddr <= `PLS_REG_STRIPE_MASK;
  axil_rready <= 1'b1;
  @(negedge clk);
  if (!(rst_n && axil_arvalid)) error("register read not presented in the first cycle after reset");
  begin
    bit done;
    done = 0;
    for (int count = 0; count < 200 && !done; count++) begin
      bit address_now;
      bit data_now;
      if (count > 0) @(negedge clk);
      address_now = axil_arvalid && axil_arready;
      data_now = axil_rvalid && axil_rready;
      value = axil_rdata;
      @(posedge clk);
      if (address_now) axil_arvalid <= 1'b0;
      if (data_now) begin
        done = 1;
        axil_rready <= 1'b0;
      end
    end
    if (!done) error("register read in the first cycle after reset lost");
    else if (value != 32'hFFFF_FFFF)
      error($sformatf("STRIPE_MASK read in the first cycle after reset gave 0x%08h", value));
  end
  wait_cycles(400);
  if (data_tvalid || cpl_valid) error("output after reset with no job");
  check_stray_count(1, "packet in the first cycle after reset");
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
