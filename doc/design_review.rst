Design review
=============

The plan was reviewed before design work by reviewers who worked concrete cases through it:
ordinary operation, limits, errors and mode changes, and the budgets. A later review of the plan
looked at rebuild, reset, read IDs and the output stream (rows R2). The Murphi models of the
ladder and of the sequencer pipeline added rows M1 to M6, and row KI1 comes from a top-level
test that fails and stands in the known-issues list. The unit plan for the soft path, rebuild,
statistics and the encoder got the same review before its RTL was written (rows R3), and two
rows come from its top-level tests. Row F1 was found later by reasoning about the release proof,
row F2 by reasoning about the BF throughput, rows F3 to F5 when every fixed-priority choice was
given a bound, row F6 by reasoning about the soft wait queues' bound, row F7 when the output
engine's bound got its checker, row F8 by a run of the error-free latency behind a burst of
timeouts, rows T6 and T7 by runs of a reset of one cycle, rows T4 and T5 by the settings tests, row T1 by a random write-path test in the
coverage run, row T2 by a sequencer unit test written to reach a cover point, and rows T3 and L1
when the reset input was registered and the layout's equivalence check was run without
don't-care values. The plan of the bit-flipping tier got the same review before its RTL was
written (rows DR13 to DR16), and so did the plan of QLC pages
(rows DR17 to DR21) and the plan of 2 KiB codewords (rows DR22 to DR24). Rows D1 and D2 were
found while the 2 KiB code was designed, D1 by the model's decoding figures and D2 by the
core's cycle budget.
Every accepted finding has a fix in the interface or architecture notes. The last column names
the tests of ``make test``, the runs of ``make model`` and the proofs of ``make formal`` that
cover it.

Severity is critical for a hang or wrong data released as good, major for a wrong status, a
missed target or a lost bound, and minor for a wrong report.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - DR1
     - Eight channels interleave hard packets beat by beat. Seven first beats take slots 0 to
       6, the eighth finds none and holds TREADY low, so no packet can finish.
     - critical
     - Sense packets arrive whole, and only the order between reads is free. One set of
       ingest accumulators serves, and a packet that holds a slot always finishes.
     - top_slots_contend, make model
   * - DR2
     - Phase 2 writes two hard decisions per cycle into a one-write array, so an iteration
       takes about 553 cycles and 6 GB/s is missed by half.
     - critical
     - Each hard-decision half is banked A and B like APP.
     - core_budget_z256, top_throughput
   * - DR3
     - A read times out mid-packet, its slot goes to another job and the old packet's tail
       overwrites it. A late packet of a timed-out read matches a later read once the
       generation wraps, and the wrong page is released as OK.
     - critical
     - A slot stays with its packet until TLAST. Generations are kept across jobs, and an
       abandoned read ID waits until its packets still due have arrived.
     - top_late_wrap, top_timeout, seq_timeout_late_packet, seq_soft_stream_timeout,
       top_soft_faults (timeout while sense 3 stalls halfway), make model
   * - DR4
     - A job finishes its walk while both soft-plane sets are held. No later event names it,
       so it never completes. Freed slots go to waiting hard packets first.
     - critical
     - FIFO wait queues per resource with a grant event for the head, members first, and
       grants served before first-beat slot allocation.
     - top_soft_sets_busy (64 jobs, soft reads start in arrival order, at most two at once),
       top_soft_member_first, seq_soft_queue, seq_soft_full_table, make model, make formal
       (pls_seq_wait: oldest first, members first unless the job head was passed, a grant
       whenever the head's resources are free)
   * - DR5
     - Data-out is held not ready, slots stay full, the ingest holds TREADY low, and queued
       reads time out with their data ready.
     - major
     - The read timer counts only cycles in which the sense port is ready or idle.
     - top_timeout_backpressure, seq_count_enable
   * - DR6
     - READ_TIMEOUT = 0 turns the timeout off, and two lost soft packets stop every soft read.
     - major
     - The timeout cannot be turned off. 0 means 2^32 - 1.
     - top_timeout_zero checks only that a lost read with READ_TIMEOUT = 0 does not time out
       within 60,000 cycles. seq_timeout_zero reaches the bound by moving the timer's count
       forward in the design and its reference. Completion after 2^32 - 1 simulated cycles is
       not checked.
   * - DR7
     - With an even member count the XOR of valid codewords carries a CRC field off by K, so
       every rebuild on that stripe fails.
     - major
     - The accumulator starts from the codeword carrying K in the CRC field when the member
       count is even.
     - model_test, rebuild_directed, top_rebuild_masks (one, two and three members),
       top_rebuild_corner (four members)
   * - DR8
     - The first iteration subtracts check state left by the previous codeword, so results
       depend on history.
     - major
     - Every edge of the first iteration uses an old check message of zero.
     - core_hard_z256, core_hard_z64, model_test
   * - DR9
     - A clean codeword waits about 130 cycles behind a decoded packet that has just started,
       and misses its 24 cycles.
     - major
     - A bypass packet preempts a decoded packet between beats, and at most two packets are
       open.
     - top_bypass_latency, release_latency
   * - DR10
     - A rebuilt codeword is compared with an unrelated slot and reports about 18,700
       corrected bits, which skews the histogram and the BER estimate.
     - minor
     - It reports the sum of its members' counts, flagged, and is left out of the histogram
       and the BER sum.
     - top_stats_mixed (rebuilt jobs left out of every snapshot), top_rebuild_corner (flips are
       the sum of the members'), release_rebuild
   * - DR11
     - The large 1R1W arrays were taken to have only one-port macros.
     - not accepted
     - The PDK has 1R1W register-file macros, which are tiled in width and depth.
     - none, not accepted
   * - DR12
     - The reduced layout build was taken to be too large for the flow at about 80,000 cells.
     - not accepted
     - The requirements set the reduced size. If it is too large, it is laid out unit by unit
       from one configuration.
     - none, not accepted
   * - DR13
     - The plan put both decision halves of a BF engine behind the same four 1R1W column banks.
       Engine 0 converges X, loads Y and iterates on it, reading one column of every bank each
       cycle, so the check and output engines find no read port for X. Either X waits about
       160 cycles or the engine yields and misses its budget.
     - major
     - Every result buffer has four banks of its own. The engine reads and writes only the
       buffer it decodes into, and the release checker reads only buffers that hold a result.
     - bf_release_reads_z256 and bf_release_reads_z64 (both release ports read held buffers in
       every cycle of a decode, result and occupancy unchanged), top_bf_throughput, the
       engine's bound checker (a release read never names the decoding buffer)
   * - DR14
     - A decision half is held from its load until its last beat is sent. With two halves and
       decode times of 434 and 234 cycles in turn, the engine idles 42 cycles per pair, and two
       engines give 177.5 cycles per codeword, 10.4 GB/s against 11.
     - major
     - Three result buffers per engine, and thresholds chosen for a mean engine time of at most
       300 cycles at raw BER 1e-3.
     - top_bf_throughput (counts the cycles in which an engine has no free buffer while a
       request waits), top_bf_buffers_full (every buffer held while data out is slowed),
       bf_full_z256, bf_full_z64
   * - DR15
     - BF converges on a wrong codeword at sticky entry S and the CRC fails. The ladder reads
       at S + 1 and may move STICKY[die], where min-sum on the same slot would often have
       decoded.
     - minor
     - A failed check of a BF result sends the request to a core like a BF decode that did not
       converge. Nothing has been released and the slot is still held.
     - top_bf_check_fail (a page near a codeword with a wrong CRC, a core decode with no read
       in between and STICKY unchanged), release_bf, dispatch_fallback, the release and
       dispatch proofs
   * - DR16
     - Configuration was sampled when a step starts and decode settings at core assignment. A
       MAX_ITER write between the start of a hard step and a BF fallback gives two answers,
       and RTL and model can differ.
     - minor
     - Every decode setting is sampled in the cycle in which the dispatcher takes the request
       and travels with it through a fallback. The sweep test then found that the register
       file showed a write to the dispatcher one cycle after it took effect, so the register
       file now passes on the value being written.
     - top_bf_settings_edge (fails on the earlier register file), top_bf_settings_race,
       dispatch_settings, dispatch_settings_3_cores, the dispatch proofs
   * - DR17
     - The cell mode was sampled at each read. A TLC job fails its sticky read, firmware then
       sets its class to QLC for new blocks, and the job's retry reads, soft read and rebuild
       members sense a TLC wordline at QLC levels, so it ends UNCORRECTABLE, and the model
       cannot tell which reads took the new mode.
     - major
     - The job tracker samples the class's mode at the descriptor handshake and keeps it per
       tag for every read of the job. STATUS shows the active classes, and the specification
       asks for a class to be idle while it is converted and says what a job does if it is not.
     - top_qlc_mode_switch, job tracker unit tests and proof
   * - DR18
     - One sticky index per die served TLC and QLC blocks. A fresh TLC block on die 6 wants
       entry 0 and an aged QLC block entry 12, so alternating jobs walk 13 and 21 reads where
       two would do, and with RETRY_LIMIT 8 the QLC job never reaches entry 12 and goes to
       rebuild.
     - major
     - One sticky index per die and mode. STICKY[d] keeps its address for TLC, and STICKY_QLC
       is a second table for QLC with the same write rule.
     - top_qlc_alternate_modes, top_qlc_walk_sticky
   * - DR19
     - The mixed bit-exact comparison took the start entry of a job from the sticky table, which
       another job on the same die and mode may update a few cycles before or after, so the
       compared read count depended on timing.
     - minor
     - The specification states that this order is free and gives the window. The tests accept
       each allowed outcome or run such jobs one after another.
     - top_qlc_sticky_sweep, top_qlc_mixed, top_sticky_two_completions,
       top_sticky_firmware_sweep, top_sticky_member_window
   * - DR20
     - A RAM macro keeps old offsets through reset, so a job in the first cycle after reset
       would read them.
     - critical
     - Already met: the per-entry written flags that reset clears are kept for the grown entry,
       so an unwritten entry reads zero in both windows from any start state.
     - top_qlc_reset_random, regs_written, regs_written_random_init, regs_reset_port
   * - DR21
     - A four-word entry moved every entry of the 1.0 window, so firmware of release 1.0
       scrambled the table without an error, and firmware writing two words never committed.
     - major
     - The 1.0 window stays. Levels 8 to 15 go in two extension words per entry, which are
       staged and stored by the word-1 write, and that write then clears the extension
       staging.
     - top_qlc_ext_window, regs_qlc_entries, regs_table_read_rule, regs_table_read_corners
   * - DR22
     - A clean 4 KiB codeword's bypass packet is on the port from 15 to 144 cycles after its
       last input beat, and a clean 2 KiB codeword behind it has its last beat about 80 cycles
       after that one. A bypass packet could not take the output from another one, so the
       2 KiB packet waited about 66 cycles, and up to 130 more while a decoded packet ran to its
       TLAST, far past the 24-cycle budget.
     - major
     - A 2 KiB bypass packet taken while another bypass packet is open goes first and takes the
       port from it, with at most two bypass packets and one decoded packet open, and a waiting
       2 KiB packet does not start the finish rule. After data-out back-pressure, and for
       4 KiB packets throughout, the order of release 1.1 holds.
     - top_fmt_latency (a clean 2 KiB codeword right behind a clean 4 KiB one with a decoded
       packet open), top_bypass_between_beats (the order of release 1.1 after back-pressure),
       release_latency_2k, release_held_order, release_fairness_2k, release_fairness_start_2k,
       release_mixed_2k, the release checker's a_two_bypass_open_at_most,
       a_one_decoded_open_at_most and a_arrival_order, make formal (pls_release,
       a_bypass_over_bypass_2k)
   * - DR23
     - A 4 KiB write with an early TLAST on beat 72 gives a 73-beat output packet, the length of
       a whole 2 KiB codeword, and the buffer manager discarded write-path packets by length. The
       cut codeword would be programmed without parity and read back UNCORRECTABLE.
     - major
     - The output TUSER carries the sampled format on every beat and a framing flag on the
       TLAST beat, and the integration rule has the buffer manager discard a packet on the flag,
       never by its length.
     - top_fmt_write_framing, top_fmt_write_edge (early and missing TLAST in both formats, with
       NS_FORMAT written between codewords), encoder_framing_2k, encoder_framing_mixed,
       encoder_framing_mixed_z64, the encoder checker's a_beat_format and a_framing_flag
   * - DR24
     - A budget correction. The ingest takes a packet's first beat about 7 cycles after the
       previous TLAST, so with BF on a 2 KiB packet costs about 80 of the 84 cycles per codeword
       that 11 GB/s allows, and the sense port is about 95% busy rather than 87%.
     - minor
     - None needed, because the target is still within reach. The architecture notes name the
       gap between packets as the first figure to shorten if it is missed.
     - top_fmt_throughput_bf and top_fmt_throughput_cores, which report the sense port's busy
       share and the gap between packets
   * - R2-1
     - A job whose die is outside STRIPE_MASK, or a mask with no other die, is rebuilt from
       nothing and all-zero data is released as OK.
     - critical
     - Rebuild is entered only if the sampled mask holds the job's die and at least one other
       die. Otherwise the job ends UNCORRECTABLE.
     - top_rebuild_masks (mask without the job's die, mask with only the job's die, empty
       mask), rebuild_directed, seq_rebuild_events
   * - R2-2
     - Reset in mid-write leaves the encoder misaligned, and a shifted codeword gets a valid
       CRC.
     - critical
     - The buffer manager is reset with the block, and the encoder sets WRITE_FRAMING when an
       input TLAST is not on beat 129.
     - top_write_reset, top_write_framing, encoder_framing, encoder_reset
   * - R2-3
     - Lost packets hold their read IDs for good, so one dead die uses up every generation of
       every tag that reads it.
     - major
     - Firmware frees a tag's abandoned IDs through ID_RETIRE once the channel sequencer
       confirms no packet of them remains.
     - top_id_exhaustion, top_id_retire_presented, make model
   * - R2-4
     - Back-to-back bypass packets under output back-pressure keep preempting a decoded
       packet, which never finishes.
     - major
     - At a bypass TLAST with another bypass waiting, the open decoded packet is finished
       first.
     - release_fairness, top_output_packets, make formal (pls_release, the fairness bound)
   * - R2-5
     - Interleaved output packets carry the tag only in TUSER, which breaks AXI4-Stream packet
       framing.
     - major
     - TID carries the tag on every beat, equal to TUSER.
     - top_output_packets, and the scoreboard's TID check on every data-out beat of every
       top-level test
   * - M1
     - Firmware writes ID_RETIRE while a late packet's first beat waits at the ingest with
       TREADY low. A new read takes the freed generation and the waiting packet is accepted
       for it.
     - critical
     - The channel sequencer confirms only packets that completed their TLAST handshake, and
       the interface states it.
     - top_id_retire_presented, make model
   * - M2
     - A packet is duplicated. The copy left over after the original was accepted arrives once
       the generation came round and is taken for the new read. A copy of an abandoned read's
       packet counts the ID down while the original is still due.
     - critical
     - None in the block, which cannot tell the copy from a packet of the new read. The
       channel sequencer must not duplicate packets, and the interface states it.
     - top_malformed (copies before the generation comes round), make model. The copy after
       the wrap is row KI1.
   * - M3
     - A packet with the wrong sense index fails its read and is counted as one of the
       senses still due, so the generation is freed while the real packet is in flight.
     - major
     - The failing packet is not counted, so the count can only hold a generation too long.
     - top_sense_index_fail, seq_malformed, make model
   * - M4
     - The state table returns the old row when read in its write cycle. An event whose row is
       read in the cycle that another event of the same tag writes it decides on the row from
       before that event, and a second read is issued for one job.
     - critical
     - E1 also forwards the row written in the previous cycle.
     - make model, top_same_tag_events, seq_back_to_back
   * - M5
     - With as many soft-plane sets as job slots, soft reads hold every job slot while a hard
       packet blocks the ingest in front of their senses. No read can time out, because the
       timer does not count while TREADY is low.
     - critical
     - Two soft-plane sets against seven job slots, so a hard packet at the ingest waits only
       for decodes and releases. The model runs with fewer sets than slots and fails with as
       many.
     - make model, top_slots_contend, top_soft_sets_busy
   * - M6
     - A soft read ends while the result of its last accepted packet still waits at the ingest.
       The tag's other generations are blocked, so the next read reuses the generation, and the
       old result is decided as the new read's result. The old slot is released as the new
       job's data.
     - critical
     - Each tag counts the results owed to its current read and to earlier reads. A result
       owed to an earlier read is stale and only gives back its slot and set.
     - seq_stale_result, make model (seq_pipe checks that no stale result is decided), make
       formal (pls_seq_rid: a result is stale exactly when an earlier read is owed one)
   * - KI1
     - A sense packet of a read that completed normally is repeated. The copy arrives after the
       tag's 2-bit generation has wrapped, is taken for a later read with the same read ID,
       and another page's data is released as OK.
     - critical
     - None in the block, which cannot tell the copy from a packet of the new read. The
       specification forbids the channel sequencer to repeat packets.
     - top_duplicate_wrap, which fails and stands in the known-issues list
   * - R3-1
     - A soft read ends between a packet's TLAST and that packet's result. The job's end frees
       the slot and the set, a clean hard packet takes the slot, and the late result frees it
       again while the bypass packet is read out of it, so another packet overwrites released
       data.
     - critical
     - Each slot counts its accepted packets whose result is not yet taken. A release frees a
       slot and its set only when the count is zero, and the result of the last one frees them
       if the job has ended.
     - seq_soft_stream_timeout, seq_soft_faults, top_soft_faults, the slot checker's no-free
       while a packet is unresolved, make formal (pls_seq_slots: a free slot has no packet in
       flight)
   * - R3-2
     - A grant is taken after decode-done events, so a job whose decode fails finds the freed
       set first and passes the job at the head of the wait queue, without bound.
     - major
     - Every soft read goes through the wait queue, also when a set and a slot are free, and a
       freed set is reserved for the queue head by its grant.
     - seq_soft_queue, top_soft_sets_busy, the wait-queue checker's FIFO order, make formal
       (pls_seq_wait)
   * - R3-3
     - Two soft reads decided in consecutive cycles both take the last free set, because the
       shared pools are not forwarded like a job row.
     - major
     - Sets and slots are reserved together in the slot unit by the one grant in flight, not in
       the E1 decision.
     - seq_soft_claim, seq_soft_full_table, the slot checker's single owner, make formal
       (pls_seq_wait: one grant in flight with a free slot and set, pls_seq_slots: held sets on
       different slots, pls_seq_owner: a slot is taken only while no job holds it)
   * - R3-4
     - A full rebuild request queue stalls the sequencer, so the active rebuild's member
       events are never taken and nothing drains.
     - critical
     - The request queue holds 64 tags and is always ready outside reset, and refusals and
       finished rebuilds share a done queue that never blocks a member report.
     - rebuild_random, top_rebuild_table_full, the rebuild checker
   * - R3-5
     - A soft read's sense 3 is taken within the timeout window, and the job still ends
       READ_ERROR, against the rule that a taken packet ends the read as if the timer had not
       expired.
     - minor
     - Only the last expected packet stops the timer, and the interface says so.
     - top_soft_faults, seq_soft_stream_timeout
   * - R3-6
     - Reset or an emptied interval leaves the running minimum at 0, so STATS_MIN reads 0 for a
       run of weight-3 codewords.
     - minor
     - An empty interval has a minimum of 0xFFFF and a maximum of 0, and the interface says
       so.
     - stats_intervals, stats_reset, top_stats_mixed
   * - R3-7
     - The statistics and WRITE_FRAMING rules were stated on internal events that a testbench
       cannot see.
     - minor
     - Both are now given at the ports: a snapshot is readable from its job's completion, and
       WRITE_FRAMING two cycles after the offending beat.
     - top_stats_races, top_write_framing
   * - R3-8
     - A stripe with a stale parity page rebuilds to wrong data that is a valid codeword with a
       valid CRC, so the final release check passes and wrong data is released OK.
     - critical
     - None in the block: the XOR of valid codewords is always valid, and the block has no
       stripe identity to compare. The interface states the limit, and firmware must check
       the rebuilt codeword's metadata.
     - top_rebuild_member_fail (a parity page from another stripe is released OK, as the
       model says)
   * - R3-9
     - A soft packet is short, and the next sense of the same read is looked up before the
       failure takes effect. It is accepted and discarded, and STRAY_COUNT counts one packet
       fewer than the rule for late packets gives.
     - minor
     - The interface states that either outcome may happen for that one packet.
     - top_soft_faults_no_rebuild, top_soft_faults
   * - F1
     - Data out is held back, and clean codewords arrive as fast as bypass packets leave, so a
       bypass release is always waiting at each bypass TLAST. A decoded packet that has not
       started is never finished by the rule of R2-4, which protects only an open one, and it
       and its job's completion wait until the clean traffic ends.
     - major
     - At a bypass TLAST with another bypass waiting, the decoded packet at the head of the
       output engine's queue, open or ready to start, is sent to its TLAST before the next
       bypass packet starts.
     - release_fairness_start (fails on the earlier rule), release_fairness, make formal
       (pls_release, the fairness bound from a decoded packet that is open or ready to start)
   * - F2
     - BF-eligible hard pages arrive in an unbroken run at the full sense rate with data out
       ready, and one page of the run is decoded by a core. The check queue took every BF
       release ahead of a decoded one, and at the BF throughput a BF release waits at almost
       every free entry, so the core's release and its job waited for as long as the run lasted.
     - critical
     - A turn bit alternates the check queue between BF and decoded releases when both wait. A
       final release still goes first, and rebuild allows at most one during a wait, so each
       waits at most three check-engine passes.
     - release_bf_stream (fails on the earlier order), release_bf_stream_small, the checker's
       wait bounds in every release test, make formal (pls_release, one request of the other
       kind ahead), top_release_wait (at the top level a sense packet takes about 152 cycles
       against a pass of 147, so the queue did not fill on BF pages alone and the longest wait
       under the earlier order was 286 cycles)
   * - F3
     - Jobs whose rebuild requests are refused arrive while a rebuild ends, and the done queue
       is full. A refusal took the queue's write port ahead of the finished report in every
       cycle with room, so the finished rebuild's completion waited as long as refusals came.
       After a first fix a refusal taken in the cycle of the final done still went ahead.
     - major
     - The request port is not ready from the cycle in which the final done or a failing
       member's done ends a rebuild until the report is queued, so the report leaves behind at
       most the four reports queued before it.
     - rebuild_done_bound, top_rebuild_report_wait (both fail on the earlier rule), the rebuild
       checker's report bound
   * - F4
     - One core. A job's core request waits while rebuild members decode on the reserved core,
       and the reserved core frees while the next member waits. Each member went ahead of the
       job, so the job was passed once per member of every later rebuild.
     - major
     - A job request that a member has passed is served before the next member, so a core
       request is passed at most once and at most 8 decodes go to cores ahead of it.
     - dispatch_passes, dispatch_passes_3_cores, dispatch_passes_1_core, the dispatch checker's
       bounds, make formal (pls_dispatch order)
   * - F5
     - 64 reads start while the sense port stalls, or READ_TIMEOUT is lowered between reads, so
       many timers reach the limit in one cycle. The interface said a timed-out job ends within
       16 cycles, but the sequencer takes one event per cycle.
     - minor
     - The interface bounds it as 18 cycles plus 2 for each other READ_ERROR ending in the
       meantime, at most 144 cycles with the completion port ready. The 18 cycles leave room for
       an ingest result taken meanwhile, which since row F8 goes ahead of timer events and costs
       one cycle, or two when a packet of its tag is looked up in the next cycle.
     - seq_timeout_together (85 cycles measured), the sequencer checker's timer bounds
   * - F6
     - A job waits at the head of the soft wait queue. A member's decode result is taken ahead
       of the head's grant event in the cycle in which a set and a job slot free for the head,
       so the member joins its queue while the grant waits and goes first. The stripe's next
       member can do the same, so the head is passed twice while it has room, and the bound
       held only while no member joined during the head's grant event.
     - major
     - A member grant made while the job head has a set and a job slot passes the head, which
       then has the next grant, so the head is passed at most once without a condition.
     - seq_passed_head (fails on the earlier rule), the wait checker's a_job_head_passed_once
       and a_passed_head_next, make formal (pls_seq_wait)
   * - F7
     - A decoded packet is open with data out ready, and bypass releases reach the release unit
       136 cycles apart, so each bypass packet lets only 6 decoded beats go and 21 bypass packets
       come inside the decoded packet. The interface bounded this wait by 19 with data out ready
       alone. The ingest delivers a released codeword at most once per 146 sense beats, but the
       sequencer's release queue can hold releases as read behind a decoded release that waits
       at its port and bring two releases closer.
     - minor
     - The interface states the bound for bypass releases taken at least 137 cycles apart, and
       the release checker asserts 19 in every run with data out ready.
     - release_open_wait (19 reached), a copy of it with releases 136 cycles apart (20 and 21,
       run once), the release checker's a_open_decoded_bypass_bound
   * - F8
     - A clean codeword's read waits for its packet while forty other reads reach READ_TIMEOUT
       in one cycle, and the packet's TLAST comes in that cycle. The sequencer took timer
       events first and ingest results last but one, so the result waited for the forty timer
       events and their second events, and the first data-out beat came 81 to 83 cycles after
       TLAST. Bursts of release, decode and rebuild events held it the same way.
     - major
     - The sequencer takes ingest results ahead of every other event, and its completion queue
       has eight entries, so that it never stops E0 while the completion port is ready. A
       result waits at most one cycle, for a lookup of the tag of the event ahead. A timer event
       also waits for the ingest results taken meanwhile, and the READ_ERROR bound of row F5
       stays as it was.
     - seq_clean_result_wait (fails on the earlier order, and with four completion entries),
       top_event_burst_timeout at both sizes and formats (81 to 83 cycles on the earlier
       order), top_event_burst_decode, the sequencer checker's a_result_first and
       a_result_wait_bound
   * - F9
     - Four core decodes end within a few cycles of each other, followed by error-free codewords
       back to back with data out ready. The check engine takes one decoded release and its
       queue two, and the fourth waits at the release port for up to three passes. The
       sequencer kept decoded releases and releases as read in one queue, so a release as read
       behind that decoded release waited with it: the first beat came 47 to 94 cycles after the
       last sense beat, and the finish rule then held the 4 KiB codewords behind it up to 526
       cycles.
     - major
     - Releases as read have a queue in the sequencer and a port at the release checker of
       their own, ready on room in the output engine alone, so they never wait for a check-engine
       pass nor behind a decoded release.
     - top_release_hol, top_release_hol_2k and top_release_hol_vary_1 to _3 (all fail on the
       shared queue), seq_byp_not_behind_decoded (fails on a copy with the shared queue),
       release_byp_check_queue_full and its ``_4k`` and ``_bf`` forms, the sequencer checker's
       a_byp_not_held, the release checker's a_byp_taken_on_room, mutant rows M99 to M102
   * - T4
     - A CONTROL write clears or sets ENABLE while a descriptor is presented in the cycle in which
       the write takes effect. The register file passed ENABLE, SYN_CEILING, ERASED_THRESHOLD,
       RETRY_LIMIT, STRIPE_MASK and firmware's sticky writes to their units one cycle after the
       write took effect, so a sample in that cycle saw the old value.
     - minor
     - Every setting that a unit samples in the cycle of its event is passed on as written in
       the cycle in which the write takes effect, and the interface gives every setting's
       sampling point in one table.
     - regs_settings_cycle, top_settings_edge_enable (both fail on the earlier register file),
       top_settings_edge_result, top_settings_edge_request, top_settings_edge_ladder,
       top_settings_edge_llr
   * - T5
     - A write-path codeword ends with an early TLAST in cycle X while IRQ_ENABLE.WRITE_FRAMING is
       set, and firmware reads ERROR or clears the bit in X+1. The interface gives the bit as
       reading 1 from X+2, but the encoder's framing pulse set it one cycle earlier, so the read
       returned it, the clear cleared it and ``irq`` rose in X+2.
     - minor
     - The encoder passes the framing error through one more register, so the bit reads as 1 from
       X+2 and ``irq`` rises in X+3.
     - top_settings_edge_error_clear, top_settings_edge_irq_enable (both fail on the earlier
       encoder), the encoder checker's a_framing_pulse
   * - T1
     - A CONTROL write that changes CRC_INSERT is handshaken in the cycle before the first beat
       of a codeword. The value must come from the state after that write, but the encoder
       read the CONTROL register, which is written one cycle after the handshake. The codeword
       took the old value, so its column 129 carried the CRC where the data belonged, or the
       other way round.
     - major
     - The encoder takes CRC_INSERT in the cycle after column 0 is issued, the first cycle in
       which a write handshaken before column 0 shows in the register.
     - top_write_crc_phase (fails on the earlier encoder), encoder_random
   * - T2
     - The sense port counts in the cycle before a read request's handshake. The read's
       deadline was stamped from a register computed a cycle earlier, so it missed that count
       and the read timed out after READ_TIMEOUT - 1 counted cycles instead of READ_TIMEOUT.
     - major
     - The stamp adds the count's move at the handshake's edge to the registered deadline, so
       the timer starts at the handshake as the interface note states.
     - seq_count_enable (fails on the earlier timer on every seed)
   * - T3
     - A reset starts while an error bit and its enable are set. The interface said irq is low
       while rst_n is low, but irq came from the error and enable registers alone and stayed
       high in the first cycle of reset. The port checker had checked the outputs only from
       the second cycle of reset and never checked irq.
     - minor
     - irq is gated by the block's reset like the readies, and the interface now states the
       registered reset's timing for every valid, ready and irq output.
     - top_reset, top_first_cycle_after_reset, top_reset_pulse (the port checker checks irq in
       every cycle in reset)
   * - T6
     - The block powers up with its state at random and ``rst_n`` is low for one cycle. Phase 2
       of a core loaded its schedule look-ahead in reset from the format register, which still
       held its power-up value in that cycle, so on about half of the start states a core left
       reset with the 2 KiB entries while its format read 4 KiB, and its control checker
       failed until the next decode. The same happened after a reset of one cycle during a
       2 KiB decode.
     - minor
     - In reset phase 2 loads the 4 KiB entries, the reset format. No other register of the RTL
       takes a reset value from a register or an input.
     - core_one_cycle_reset_* (7 of 8 seeds fail on the earlier core), core_reset_pulse_2k_z64,
       top_short_reset_power_up_* at both tops
   * - T7
     - A 2 KiB job's sense packet has its first beat taken and ``rst_n`` is low for one cycle.
       The ingest checker compared the format register at the first normal edge with its value
       at the reset edge, because its history functions were disabled only at edges in reset,
       and it failed on legal input. The BF engine, dispatch, rebuild and encoder checkers had
       properties that failed the same way.
     - minor
     - Every checker property that reads earlier edges names the reset of each edge it reads in
       its antecedent, and the checkers that were still enabled at the reset edge are disabled
       there.
     - ingest_reset_pulse, bf_2k_reset_pulse_*, rebuild_reset_xor, encoder_reset_at_framing,
       dispatch_reset_pulse (each fails on the earlier checkers), top_short_reset_2k_* at both
       tops
   * - L1
     - In the one-core build the release checker selected a core's hard decisions by indexing
       the bus with a 2-bit core number, which gives X past the bus in the RTL. The value was
       never used, but the layout's equivalence check had to treat X in the RTL as don't care.
     - minor
     - The select is an AND-OR over the cores that exist.
     - make pnr (equivalence with X in the RTL not treated as don't care), release unit tests
   * - D1
     - The plan put every 2 KiB information column in the four even or the four odd rows. On
       the model that code failed 639 of 2,000 hard codewords at raw BER 4e-3, against at most
       20 for the 99% target, with one half of the code stuck on about 40 wrong bits, and
       floating point failed about as often.
     - major
     - Two information columns per pair of consecutive rows, 16 in all, so consecutive layers
       share two information columns and one parity column. The model then decodes all 2,000
       at 4e-3, and the schedule still has no hazard stall.
     - ``make fer`` (2 KiB figures), model_code_test (the placement and the issue timing of the
       schedule)
   * - D2
     - On the fixed bank map columns 0 to 72 fall 32 in bank A and 41 in bank B, so a 2 KiB
       iteration takes at least 159 pairs, not the 140 of the plan, and a decode has 30 cycles
       of start and drain instead of 20. The 614-cycle core budget then allows a mean of 3.67
       iterations at raw BER 1e-3 instead of 4.2.
     - minor
     - None needed. The fixed bank map is kept, and the model's mean of 2.53 iterations at
       1e-3 leaves room.
     - core_budget_2k_z256 (430.9 cycles per codeword, no hazard stall), model_code_test (no
       stall for write-back latencies of 1 to 16 cycles)
