Verification plan
=================

We verify Pulsatilla-LDPC against the interface and architecture notes of this folder, never
against the RTL. Every expected value comes from the C reference model or from a rule of the
interface note that the scoreboard implements on its own. Where the RTL and the model
disagree, the specification decides which one is fixed.

Reference model
---------------

The model (``dv/model``) is one C library, called from the testbenches over DPI-C and built on
its own for the model tests. It contains:

* the code: the base matrix and its checks (weights, row spacing, girth), the encoder, the
  syndrome, the zero count, CRC-32C and the rebuild start codeword,
* the layered decoder, bit-exact with the decoder arithmetic of the architecture note, and a
  floating-point min-sum decoder with the same schedule for the fixed-point comparison,
* a TLC threshold-voltage channel with retention shift that answers a read at any offset set,
  for every sense of a soft read,
* the escalation policy, which walks the ladder for one job and lists every read it issues
  (die, entry, kind, syndrome weight, outcome) with the final status, step, reads and flips,
* a mirror of the configuration and tables, kept in step with every register write.

The testbench reads expected values from these functions. The channel sequencer model answers
each read request from the TLC channel, so the policy and the block see the same data. Cases
that depend on timing (timeouts, dropped or malformed packets, back-pressure, reset) are
predicted by the scoreboard from the rules of the interface note.

Testbenches
-----------

============ =====================================================================================
Testbench    Scope
============ =====================================================================================
top          ``pls_ldpc_top`` with behavioural models of the channel sequencer (tR scaled down,
             random back-pressure, loss, delay, malformed packets on request), the buffer
             manager (random TREADY on data out) and firmware (register access, descriptors,
             completions, ID_RETIRE)
core         one ``pls_core`` with a behavioural codeword buffer, checked bit for bit against the
             model's decoder, with cycle counts of every layer
model        the C model alone: code properties, CRC values, decoder against the floating-point
             decoder, the policy on fixed cases
Murphi       the ladder message model and the sequencer pipeline model, run by ``make model``
============ =====================================================================================

Only the core has a testbench of its own. Every other unit is verified at the top level. The
testbenches run in the simulator and in Verilator, which gives line and branch coverage.
Tests run on fixed seeds, directed and random, with assertions on, and each test runs from a
random initial state of every register that reset does not set.

Scoreboard checks
~~~~~~~~~~~~~~~~~

* Every read request against the policy's list: die, block, page, codeword index, kind, offsets
  of the expected entry, SOFT_DELTA, and a read ID whose tag is the job's and whose generation
  follows the interface rule.
* Every completion: exactly one per accepted descriptor, with the status, step, reads and flips
  of the policy, and after the last data beat of its job.
* Every data-out packet: 130 beats, TLAST on beat 129, TID equal to TUSER equal to the tag,
  data equal to the model's released codeword, never data of a job that does not complete OK,
  at most two packets open, and the fairness rule.
* Registers: reset values, access types and the outcomes of the interface note's table of
  requests that meet.
* Protocol assertions on every valid/ready port, and no valid or ready output high in reset.

Tests
-----

The top-level tests are listed in ``dv/top/tests.list`` and the core tests in
``dv/core/tests.list``. Tests marked planned are not in the lists yet. A test whose feature is
not built yet is listed with its name and stays in the known-issues list until the feature
lands.

Jobs and the ladder
~~~~~~~~~~~~~~~~~~~

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_decode_ber1e3           raw BER 1e-3, clean codewords released as read and decoded ones
top_decode_ber4e3           raw BER 4e-3, flips equal to the model
top_nand_ladder             reads answered by the TLC channel with retention shift, the retry walk,
                            STICKY updates, soft reads at the lowest-weight entry
top_parity_errors           every error confined to parity columns (130 to 145)
top_ceiling                 weight exactly SYN_CEILING is decoded, SYN_CEILING + 1 goes to the next
                            entry without decode
top_crc_fail                zero syndrome with a failing CRC
top_erased                  erased page, zero count at and one above ERASED_THRESHOLD
top_duplicate_tag           duplicate descriptor, DUP_TAG register, no second completion
top_job_table_full          all 64 tags active, descriptor port and completions
top_mixed_4core             mixed traffic on four cores
top_random_init             mixed traffic from a random initial state
top_retry_limit             RETRY_LIMIT 0, 1 and 31, read count of each ladder (planned)
top_ladder_exhausted        end of the retry table, soft failure, then rebuild, UNCORRECTABLE until
                            rebuild is built (planned)
top_miscorrection           a decode converging to a wrong codeword fails the release check
                            (planned)
top_soft_disabled           SOFT_EN 0 and the hard-only build skip the soft step (planned)
top_enable                  ENABLE 0 holds the descriptor port, jobs in flight complete (planned)
top_config_sampling         configuration and table writes while reads are in flight take effect
                            at the sampling points of the interface note (planned)
top_sticky_collision        firmware and hardware write one sticky entry in one cycle (planned)
=========================== ========================================================================

Sense stream and read IDs
~~~~~~~~~~~~~~~~~~~~~~~~~

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_slots_contend           channels contending with every slot taken, packets reordered between
                            reads
top_malformed               short and long packets, READ_ERROR
top_timeout                 lost packets, READ_ERROR, the slot freed
top_late_wrap               a late packet of an abandoned read after the tag's generations wrapped,
                            dropped and counted as stray
top_timeout_backpressure    data out held not ready longer than READ_TIMEOUT, true statuses
top_timeout_zero            READ_TIMEOUT 0 with a lost packet ends READ_ERROR
top_id_exhaustion           four abandoned reads on one tag, NO_READ_ID, ID_RETIRE frees them
top_backpressure            random back-pressure on every stream
top_soft_sets_contended     more soft reads than soft-plane sets with the buffer full (planned)
top_stray_packet            STRAY_COUNT saturation and clearing (planned)
top_sense_index_fail        wrong sense index, READ_ERROR, generation held until the due packets
                            arrive (planned)
top_timeout_mid_packet      timeout raised while a packet of the read is mid-stream (planned)
top_id_retire_presented     ID_RETIRE only after the late packet's TLAST handshake (planned)
top_duplicate_packet        a duplicate before its generation comes round is dropped, and fails a
                            soft read still waiting for a later sense (planned)
top_same_tag_events         events of one tag one, two, three and four cycles apart (planned)
=========================== ========================================================================

Output, latency and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_bypass_latency          first beat within 24 cycles of the last input beat, with decoded
                            packets streaming out
top_output_packets          bypass packets preempt decoded ones under back-pressure, decoded packets
                            finish within a bound, packets rebuilt by TID, TID equal to TUSER
top_throughput              256 codewords at raw BER 1e-3, data out ready, at least 6 GB/s at
                            450 MHz
=========================== ========================================================================

Registers and reset
~~~~~~~~~~~~~~~~~~~

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_reset                   reset while four cores decode, every port quiet in reset, then an access
                            on every port in the first cycle after it
top_regs_reset              reset value of every register, ID and CAPABILITY of each build (planned)
top_regs_access             access types, unmapped SLVERR, statistics space, LLR -16 stored as
                            -15, retry entry staging, W1C and counter races (planned)
top_reset_idle              reset alone with no traffic (planned)
=========================== ========================================================================

Features not built yet
~~~~~~~~~~~~~~~~~~~~~~

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_soft_decode             soft bins from seven senses, decoded with the retry class's table
top_rebuild_even_odd        rebuild with odd and even member counts
top_rebuild_stripe_mask     job die outside STRIPE_MASK, mask without another die
top_rebuild_queue           two jobs reach rebuild together, members take the reserved core
top_rebuild_member_fail     a member ends ERASED, UNCORRECTABLE or READ_ERROR
top_reset_rebuild           reset while rebuild reads are in flight
top_stats_rebuild           statistics after a rebuild, snapshot at the interval end
top_encoder                 write path round trip, CRC_INSERT
top_reset_write_framing     reset in mid-write, WRITE_FRAMING
=========================== ========================================================================

Core and model
~~~~~~~~~~~~~~

================================== ==============================================================
Test                               Case
================================== ==============================================================
core_hard_z256, core_hard_z64      hard decodes bit-exact with the model (HD, layers run, stop
                                   reason, flips), codewords back to back on one core
core_soft_z256, core_soft_z64      soft bins through the LLR table
core_stop_z256, core_stop_z64      converged, MAX_ITER (0 acts as 1), stall with STALL_ITERS 0
                                   and 1
core_corner_z256, core_corner_z64  LLR +-15 inputs, APP and q clamp at +-63 and never wrap
core_budget_z256                   an iteration without stalls takes exactly 280 cycles, cycles
                                   per codeword within the budget
core_reset_z256, core_reset_z64    reset in mid-decode
core_reset_random_z256             reset from a random initial state
core_hard_random_z64               hard decodes from a random initial state
model_test                         code properties, CRC check value 0xE3069283, K, encoder,
                                   rebuild start codeword, policy cases
model_fer                          2,000 codewords: 99% within 20 iterations at raw BER 4e-3 hard
                                   and 8e-3 soft, fixed-point failures at most 1.5 times floating
                                   point
================================== ==============================================================

Cover points
------------

Each cover point is a named SVA cover or a covergroup bin, read from the coverage data.

* Every completion status with every step, and reads counts of 1, 2, 33.
* Every decision row of the interface note, weight at and one above SYN_CEILING, zero count at
  and one above ERASED_THRESHOLD.
* Every header answer (ACCEPT, DROP, FAIL, RETRY), a late packet of an abandoned read, the count
  of packets due reaching zero, ID_RETIRE with abandoned IDs, NO_READ_ID.
* All eight slots busy, a hard packet waiting for a slot, a grant taking a freed slot ahead of a
  first beat, both soft-plane sets busy with a job waiting.
* A timeout while a packet of the read is mid-stream, a timeout while the sense port is back
  pressured.
* Bypass preempting a decoded packet, the fairness rule taking effect, two packets open.
* Events of one tag one to four cycles apart in the sequencer, each forwarding source used.
* Hazard stall in a core, each stop reason, MAX_ITER 0, each core busy at once.
* A register write and read in one cycle, a W1C race, a sticky collision.

Murphi models
-------------

``make model`` runs both models with rumur, compiles the verifiers with ``-O2 -mcx16`` and fails
on any error, deadlock, liveness violation or a run past five minutes. Fields that a state does
not use are undefined, so equal states are stored once.

The ladder model (``dv/murphi/ladder.m``) holds two tags, one of which runs two jobs, the
sequencer, the ingest with its header lookup, two job slots and the member slot, one soft-plane
set with its wait queue, the rebuild unit with its queue and one member, two cores of which the
last takes members first, and the release checker. The channel holds up to three packets and
loses, delays and reorders them between reads, and it duplicates one packet per run. Outcomes of
reads, decodes and checks are chosen freely. It checks that no job has two reads outstanding,
every job completes exactly once within the read bound, no decision or release uses data of
another read, no late packet is taken for a later read, members use the member slot, one rebuild
runs at a time, no state is stuck, and from every state every job can still complete. It leaves
out the retry walk (its transitions repeat the sticky read's), uses two generations instead of
four and two senses per soft read instead of seven, and does not model reset, timing, data or
the duplicate-descriptor path. Duplicates are delivered only while their read is outstanding,
and a duplicate still in flight when its ID is issued again is removed, because the interface
excludes both (row M2 of the design review).

The pipeline model (``dv/murphi/seq_pipe.m``) runs the sequencer's state table cycle by cycle
for two tags: read in R, decide in D, delay or retry-table read in T, write in W, with a RAM
that returns the old row in its write cycle. Events (read issue, timeout, header lookup,
ID_RETIRE) arrive in any cycle on either tag. It checks every answer and every row against the
same events applied one at a time in order. It covers the read-ID fields of the row (outstanding,
generation, packets looked up, packets due) and leaves out the ladder fields, which follow the
same forwarding paths.

Counterexamples and their tests:

========================================================= ===================================
Counterexample                                            Test
========================================================= ===================================
ID_RETIRE while a late packet waits at the ingest (M1)    top_id_retire_presented
a duplicate outlives its generation (M2)                  top_duplicate_packet
failing packet counted as a due sense (M3)                top_sense_index_fail
row read in the write cycle of the same tag (M4)          top_same_tag_events
soft reservations hold every job slot (M5)                top_soft_sets_contended
========================================================= ===================================

Known issues
------------

A test that fails stays in its list and is entered in the known-issues list, one line with the
test name and the reason. A listed failure is reported in every run but does not fail CI. A
test that passes while listed is reported, so the entry can be removed. A feature that is not
built yet and a missed target are entered the same way. A release has an empty list apart from
later work.

Not covered yet
---------------

* The soft-read assembler, rebuild, statistics and the encoder are not built. Their tests are
  listed above and are known issues.
* Formal proofs, the mutant table and coverage closure start once every unit runs at the top
  level.
* The Murphi models leave out what is listed above. Reset is covered only by simulation.
* The gate-level run from unknown values and the layout runs are outside this plan.
