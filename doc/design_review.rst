Design review
=============

The plan was reviewed before design work by reviewers who worked concrete cases through it:
ordinary operation, limits, errors and mode changes, and the budgets. A later review of the
plan looked at rebuild, reset, read IDs and the output stream (rows R2). The Murphi models of
the ladder and of the sequencer pipeline added rows M1 to M5, and row KI1 comes from a
top-level test that fails and stands in the known-issues list. Every accepted finding has a fix
in the interface or architecture notes. The last column names the tests of ``make test`` and
the runs of ``make model`` that cover it. Where the part that carries the fix is not built yet,
the row says so and no simulation test covers it.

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
     - top_late_wrap, top_timeout, seq_timeout_late_packet, make model. A timeout while a
       packet is mid-stream cannot be reached with hard reads, because the timer stops at the
       read's first beat. It becomes reachable with soft reads, which are not built yet.
   * - DR4
     - A job finishes its walk while both soft-plane sets are held. No later event names it,
       so it never completes. Freed slots go to waiting hard packets first.
     - critical
     - FIFO wait queues per resource with a grant event for the head, members first, and
       grants served before first-beat slot allocation.
     - make model. The soft step, its wait queues and rebuild are not built yet.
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
     - model_test checks the start codeword. Rebuild is not built yet.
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
     - none yet. Statistics and rebuild are not built.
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
   * - R2-1
     - A job whose die is outside STRIPE_MASK, or a mask with no other die, is rebuilt from
       nothing and all-zero data is released as OK.
     - critical
     - Rebuild is entered only if the sampled mask holds the job's die and at least one other
       die. Otherwise the job ends UNCORRECTABLE.
     - none yet. This is a rule of the specification, and rebuild is not built.
   * - R2-2
     - Reset in mid-write leaves the encoder misaligned, and a shifted codeword gets a valid
       CRC.
     - critical
     - The buffer manager is reset with the block, and the encoder sets WRITE_FRAMING when an
       input TLAST is not on beat 129.
     - none yet. This is a rule of the specification, and the encoder is not built.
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
     - release_fairness, top_output_packets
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
     - make model, top_slots_contend. Soft reads are not built yet.
   * - KI1
     - A sense packet of a read that completed normally is repeated. The copy arrives after the
       tag's 2-bit generation has wrapped, is taken for a later read with the same read ID,
       and another page's data is released as OK.
     - critical
     - None in the block, which cannot tell the copy from a packet of the new read. The
       specification forbids the channel sequencer to repeat packets.
     - top_duplicate_wrap, which fails and stands in the known-issues list
