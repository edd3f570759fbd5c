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
             random back-pressure, loss, delay, malformed and repeated packets on request), the
             buffer manager (random TREADY on data out) and firmware (register access,
             descriptors, completions, ID_RETIRE, the write stream and statistics reads), at
             Z = 64 and Z = 256 with one or four cores
core         one ``pls_core`` with a behavioural codeword buffer, checked bit for bit against the
             model's decoder, with the cycle count of every decode
unit         the register file, statistics unit, job tracker, sequencer, ingest with the soft
             planes, codeword buffer, dispatch, release checker, rebuild unit with its
             accumulator, write-path encoder, the core's phase-1 issue sequencer and the
             bit-flipping engine, each with behavioural neighbours and its own reference
model        the C model alone: code properties, CRC values, the policy on fixed cases, and the
             committed code tables against a fresh run of the generator
Murphi       the ladder message model and the sequencer pipeline model, run by ``make model``
============ =====================================================================================

The tests run in the simulator on fixed seeds, directed and random, with assertions on.

Scoreboard checks
~~~~~~~~~~~~~~~~~

* Every read request against the policy's list: die, block, page, codeword index, kind, offsets
  of the expected entry, SOFT_DELTA, cell mode, codeword format, and a read ID whose tag is the
  job's and whose generation follows the interface rule.
* Every completion: exactly one per accepted descriptor, with the status, step, reads and flips
  of the policy, and after the last data beat of its job.
* Every data-out packet: 130 beats with TLAST on beat 129 for a 4 KiB job and 65 beats with
  TLAST on beat 64 for a 2 KiB job, TID equal to TUSER equal to the tag, data equal to the
  model's released codeword, never data of a job that does not complete OK, at most two bypass
  packets and one decoded packet open (two packets in all while no 2 KiB job has run since
  reset), and no beat of an older packet while a newer one is
  open, except a decoded packet that runs to its TLAST after data out held a bypass packet
  back. The scoreboard does not check the fairness rule. The release
  unit tests release_fairness (an open decoded packet) and release_fairness_start (a decoded
  packet ready to start behind back-to-back bypass packets) and the top-level test
  top_bypass_between_beats check it.
* Registers, in the register unit tests: reset values of each build, access types, strobes,
  SLVERR cases and the outcomes of the interface note's table of requests that meet.
* Protocol assertions on every valid/ready port, and the reset rule of the port checker, given
  below.
* The register port's timing, in the port checker: BVALID rises exactly two cycles after the
  later of the AW and W handshakes, RVALID exactly two cycles after the AR handshake and no
  sooner than three for a retry-table address (the wait for the sequencer has no bound at the
  ports), neither comes without its request, both hold against BREADY and RREADY low, and no
  second write or read is taken before the response of the first is (a new one may be taken in
  the cycle of that handshake). BRESP and RRESP are SLVERR outside the map and for a retry-table
  write with a partial strobe, and OKAY elsewhere. The register tasks hold RREADY and BREADY low
  at random when a test sets ``axil_ready_pct``, which the top_settings_edge tests do.

Reset at the ports
~~~~~~~~~~~~~~~~~~

The block samples ``rst_n`` into one register, so it is in reset in each cycle that follows a
cycle with ``rst_n`` low. The port checker keeps its own copy of that register and checks:

* every valid and ready output and ``irq`` low in each cycle of reset, which runs from the
  second cycle of ``rst_n`` low up to and including the first cycle with ``rst_n`` high,
* every control output known in every other cycle, the first cycle of ``rst_n`` low included,
* an offer of the block held until it is taken, unless ``rst_n`` is low, so that the block is in
  reset in the next cycle,
* an offer of the testbench held likewise from the first edge on, unless ``rst_n`` is low in the
  next cycle, because the neighbour models are reset with the block and go quiet with ``rst_n``.

The scoreboard and the testbench monitors use the same register. A handshake in a cycle of reset
is an error, and one in the first cycle of ``rst_n`` low is a normal handshake. The neighbour
models go quiet in that cycle, so only top_reset_pulse makes a transfer there, a register read.
They start again in the first cycle with ``rst_n`` high, so a descriptor, a sense packet or a
write-path beat is already offered there. Every reset test checks that cycle from the test
program as well: no ready, valid or ``irq`` high, with the offers counted. The test's register
access then starts in the second cycle with ``rst_n`` high, the first normal cycle, and the test
fails unless the access is presented there.

Reset in the bound checkers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bound checker takes the ``rst_n`` of its unit, which the top drives from its reset
register, so one cycle of ``rst_n`` low at the port is one reset edge in every unit. A property
must not be checked at that edge, nor at a later edge at which it still reads a sample from
before it. The disable condition alone does not give this. It is not evaluated once reset has ended,
and the simulator of ``make test`` reads it after the edge, so where ``rst_n`` rises again at
the reset edge, as it does behind the reset register and in the testbenches that drive reset
from the clock edge, that edge is checked too. Verilator reads it before the edge.

We therefore name the reset in the property as a sampled value, which both simulators read
alike. Every checker that needs it keeps ``rst_n_past``, whose bit k is ``rst_n`` as sampled
k + 1 edges back, and

* a property that reads samples up to N edges before its first edge (``$past``, ``$changed``,
  ``$stable``, ``$rose`` or ``$fell`` there) has ``&rst_n_past[N-1:0]`` in its antecedent,
* a property that runs on over later edges (``|=>`` or ``##``) has ``rst_n`` at its first edge,
  and the history of the edges that a history function in it reads before that first edge,
* every property whose disable condition names ``rst_n`` also has ``rst_n_past[0]`` there, so
  the reset edge itself is never checked. Properties of one edge there would compare a
  register with an output that reset holds low, and after a reset of one cycle from power-up
  they would read the random start state. In Verilator this also disables the edge after it.

The checks of reset values (``!rst_n |=> ...``) read across the reset on purpose and keep their
disable condition as it was.

The tests below give one cycle of reset in mid-traffic with every checker on. Each case names
the assertions that it tripped on the checkers before this rule.

================================= ===========================================================
Test                              Case
================================= ===========================================================
ingest_reset_pulse, _z64          the first beat of a 2 KiB packet, then one cycle of reset
                                  with nothing presented, 200 idle cycles and a packet, then
                                  five rounds cut at a random beat of either format
                                  (a_fmt_only_between_packets)
bf_2k_reset_pulse_z256, _z64      bf_2k_reset_* with one cycle of reset (a_format_held,
                                  a_held_shadow)
rebuild_reset_xor                 reset in the cycle after a member's column was added, then
                                  every accumulator column read from the first cycle after
                                  reset, which must be zero (a_read_apart_from_write)
encoder_reset_at_framing, _mixed  reset right after an input beat with a framing error
                                  (a_framing_pulse)
dispatch_reset_pulse, _1_core     dispatch_reset with one cycle of reset (a_issue_progress,
                                  a_result_once, a_result_passed)
core_reset_pulse_z256             core_reset_z256 with one cycle of reset
core_reset_pulse_2k_z64           the same on 2 KiB codewords, a known issue
                                  (a_p2_entry_current, before and after the rule)
seq_reset_pulse,                  seq_reset and seq_reset_ladders_2k with one cycle of reset
seq_reset_ladders_pulse_2k
release_reset_pulse, _2k          release_reset and release_reset_2k with one cycle of reset
cw_buffer_reset_pulse             cw_buffer_reset with one cycle of reset
================================= ===========================================================

The other properties under the rule trip no test before it, so they are mended by reasoning
alone. Their antecedent is cleared by the reset (a write enable or a pipeline valid, for
example), or their unit testbench drives reset between clock edges, where the disable
condition already covers the reset edge.

In the other checkers a property of one edge is still checked at the reset edge where
``rst_n`` rises there. None of those is known to fail, and the top-level and unit tests with
one cycle of reset pass, but they have not been read one by one for a register compared with an
output that reset holds low.

Test lists
----------

``make test`` runs every ``tests.list`` under ``dv`` (``dv/top``, ``dv/core``, ``dv/model`` and
each unit under ``dv/unit``) and fails if any test fails that is not a known issue. A line gives
the test name, ``sim`` with the testbench top, its file list, the seed and the plusargs, or
``exec`` with a command. The runner keeps the first and the last 256 KiB of a longer output and
every PASS, FAIL, METRIC and error line between them, and notes in the log how much it cut, so
that a runaway test cannot fill the memory before its time-out. The time-out is an hour of wall
time for a test or a coverage build, far above the longest run on a loaded machine, because it
only guards against a hung process. On the eight-core machine heavily loaded
by other jobs a test took up to 920 s, and the earlier 900 s limit failed one such run.

Every simulation runs on one thread with a one-thread build. The tests already run side by side
on every core, and with the simulator's default threads a top-level test took up to half as much
CPU time again (110 against 74 CPU-s for top_throughput). ``make test`` takes its job count
from ``JOBS`` (``nproc`` by default), starts its longest tests first and prints each test's wall
and CPU time.

A ``sim`` line may also carry ``random=MODULE``. The test then starts every register and memory
of that module from random values, so it shows that reset sets every control flop and that
nothing relies on initial values. top_random_init, top_qlc_reset_random and the
top_short_reset_power_up rows (``pls_ldpc_top``), the core's ``*_random_*`` tests and
core_one_cycle_reset_* (``pls_core``) use it.

At power-up the testbench holds ``rst_n`` low for eleven cycles. With ``+power_up_reset=N`` it
holds it low in the first N cycles alone, and the neighbour models stay quiet up to the first
normal cycle because their registers hold no value before the first edge.

Jobs and the ladder
~~~~~~~~~~~~~~~~~~~

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_decode_ber1e3           raw BER 1e-3 at Z = 256, clean codewords released as read and decoded
                            ones, bit-exact with the model
top_decode_ber4e3           raw BER 4e-3 at Z = 256, flips equal to the model
top_nand_ladder             reads answered by the TLC channel with retention shift, the retry walk
                            and STICKY updates against the model's policy
top_retry_walk              RETRY_LIMIT 3 to 12, full retry tables per block class, one LLR table
                            per retry class, every read's offsets, every completion and STICKY
                            against the model, one core
top_retry_walk_4core        the same on four cores
top_retry_wrap              S = 30 with RETRY_LIMIT 4 reads entries 30, 31, 0, 1, 2
top_parity_errors           every error confined to parity columns (130 to 145), Z = 64
top_parity_only_z256        the same at Z = 256, bit-exact with the model
top_ceiling                 weight exactly SYN_CEILING is decoded, SYN_CEILING + 1 goes to the next
                            entry without decode, Z = 64
top_ceiling_exact_z256      the same at Z = 256 with RETRY_LIMIT 0
top_crc_fail                zero syndrome with a failing CRC
top_erased                  erased page, zero count at and one above ERASED_THRESHOLD
top_duplicate_tag           duplicate descriptor, DUP_TAG register, no second completion
top_job_table_full          all 64 tags active, descriptor port and completions
top_mixed_4core             mixed traffic on four cores
=========================== ========================================================================

Sense stream and read IDs
~~~~~~~~~~~~~~~~~~~~~~~~~

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_slots_contend           channels contending with every slot taken, packets reordered between
                            reads
top_malformed               stray, short, long, misnumbered and repeated packets, READ_ERROR,
                            STRAY_COUNT
top_timeout                 a lost packet, READ_ERROR, tag reuse and the late packet afterwards
top_late_wrap               a late packet of an abandoned read after the tag's generations wrapped,
                            dropped and counted as stray
top_duplicate_wrap          a repeated packet of a completed read after the generation wrapped
                            (known issue)
top_timeout_backpressure    data out held not ready longer than READ_TIMEOUT, no READ_ERROR
top_timeout_zero            READ_TIMEOUT 0, a lost read does not time out within 60,000 cycles,
                            then reset ends it, with STATUS read in the first normal cycle
top_id_exhaustion           four abandoned reads on one tag, NO_READ_ID, ID_RETIRE frees them
top_id_retire_presented     ID_RETIRE only after the late packet's TLAST handshake, and no later
                            read takes the late data
top_sense_index_fail        wrong sense index, READ_ERROR, generation held until the due packet
                            arrives or ID_RETIRE
top_same_tag_events         events of one tag close together: a lookup near the timeout, release
                            right after decode, the next job right after completion
top_backpressure            random back-pressure on data out and completions
=========================== ========================================================================

Output, latency and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_bypass_latency          first beat within 24 cycles of the last input beat, idle and with
                            decoded packets streaming out; the streaming mix runs up to four
                            times until a bypass packet starts inside a decoded one
top_output_packets          bypass packets preempt decoded ones under back-pressure, decoded packets
                            finish, TID equal to TUSER
top_throughput              256 codewords at raw BER 1e-3 on four cores, data out ready, at least
                            6 GB/s at 450 MHz
top_bypass_between_beats    a decoded packet stopped by data out held not ready after 1 to 110
                            beats while two error-free codewords arrive: the first bypass packet
                            starts before the decoded TLAST and is not interleaved, the decoded
                            packet resumes after its TLAST, and the second bypass packet, waiting
                            at that TLAST, starts only after the decoded packet ends (also on the
                            hard-only build); the interface note does not bound the decoded beats
                            taken after the port is ready again and before the first bypass beat,
                            so their number is logged, not checked
top_event_burst_timeout     an error-free codeword whose TLAST handshake comes in the cycle in
                            which 40 lost reads reach READ_TIMEOUT, each written before its
                            request so that every count reaches it in that cycle: first beat
                            within 24 cycles, every lost job READ_ERROR exactly once within 18
                            cycles plus 2 per other READ_ERROR ending before it, and the codeword
                            released bit-exact; at Z = 256 with four cores and Z = 64 with one
                            (``_z64``), 4 KiB and 2 KiB (``_2k``)
top_event_burst_decode      an error-free codeword right behind another, ending while four decodes
                            that run to MAX_ITER complete together and eight descriptors arrive,
                            at every offset from 28 cycles before the first completion to 4 after
                            it measured at the ports (a lone offset that the TLAST handshake
                            jumps over is logged): first beat within 24 cycles, at Z = 64 with
                            four cores, 4 KiB and 2 KiB (``_2k``)
top_release_hol             four hard decodes, one per core, whose page is drawn until the model
                            decodes it in the layer count that makes the four end within 32 cycles
                            (the cycles per layer, a decode's fixed part and the sense spacing
                            are measured first), then 16 error-free codewords back to back, one
                            of them with its last sense beat while the fourth decoded release
                            waits for the check engine: every clean first beat within 24 cycles,
                            and the run fails unless the decodes ended together and the third
                            decoded packet started more than a check pass after the last end; at
                            Z = 256 with four cores, 4 KiB and 2 KiB (``_2k``), and with the
                            clean codeword and its place in the wait drawn from the seed
                            (``_vary_1`` to ``_3``). On the shared release queue all five failed,
                            the first held codeword at 47 to 94 cycles and 4 KiB codewords after
                            it at up to 526; now the worst is 15
top_release_hol_bf          the same aim at Z = 64 with one core and one BF engine, BF on: BF pages
                            of the model's iteration counts and core pages above a lowered
                            BF_WEIGHT_LIMIT, then clean codewords whose sense packets are held and
                            sent at gaps swept over one packet; a round counts only when a decoded
                            release waits 10 cycles or more at the release checker with a clean
                            last sense beat inside the wait, 4 KiB and 2 KiB (``_2k``) (known
                            issue: no round reaches the case)
=========================== ========================================================================

Reset and random start
~~~~~~~~~~~~~~~~~~~~~~

=============================== ====================================================================
Test                            Case
=============================== ====================================================================
top_reset                       reset with cores busy, a stray packet and a descriptor offered
                                from the first cycle with ``rst_n`` high, a register read and write
                                in the first normal cycle, the descriptor held until ENABLE
top_first_cycle_after_reset     reset in mid-traffic with sense and data-out packets open, twice;
                                first every input port (registers, descriptor, sense, write path)
                                offered in the first cycle with ``rst_n`` high, where nothing may
                                be taken, and held into the first normal cycle, then with the
                                neighbours quiet through that cycle, every access starting in the
                                first normal cycle; reset values read, the write taken, the packet
                                stray, the codeword encoded with the reset CRC_INSERT
top_reset_4core_busy            reset while all four cores decode, STATUS read in the first normal
                                cycle
top_reset_cores_members         four decodes of 63 iterations with the stall rule off, first shown
                                to run at once (each completes one decode time after its packet),
                                then reset while they run and a rebuild's second member read is on
                                its way; a register read in the first normal cycle and a stray
                                packet offered from the release, then the same case to its end
                                (also without the soft path)
top_reset_pulse                 a reset of one cycle of ``rst_n`` low with at least eight jobs
                                active and sense and data-out packets open: read data offered
                                before it and taken in the cycle of ``rst_n`` low, no completion,
                                read or data packet after it, IRQ_ENABLE read in the first normal
                                cycle,
                                SYN_CEILING, STICKY, CONTROL and STATUS at reset values, a stray
                                packet counted, then new traffic whose first read of each tag uses
                                generation 0 (also at Z = 256 on four cores and on the hard-only
                                build)
top_short_reset_power_up        power-up from a random start state with ``rst_n`` low in cycle 0
                                alone: no output high in the reset cycle, 2,000 idle cycles with
                                the checkers on, the reset values read, then four hard reads of
                                each format at raw BER 1e-3 checked bit for bit (five seeds at
                                Z = 64 on one core, four at Z = 256 on four cores)
top_short_reset_2k, _4k         one job, and one cycle of ``rst_n`` low right after beat 0, 71 or
                                72 of its 2 KiB sense packet is taken (beat 0 or 145 of a 4 KiB
                                one), with nothing offered in that cycle: no output high in the
                                reset cycle, no completion, read or data packet in the next 300
                                cycles, STATUS and NS_FORMAT at reset values, a stray packet with
                                the cut read's ID counted, then two jobs of each format checked
                                bit for bit (2 KiB rows also at Z = 256 on four cores, from a
                                random start state and with two cycles of ``rst_n`` low)
top_random_init                 mixed traffic on four cores from a random initial state
=============================== ====================================================================

Write path and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench drives the write path as the buffer manager does. A source sends the beats that
a test queues and holds each beat until it is taken, and a sink drives ``m_wr_tready`` at random.
An input monitor applies the framing rules of the interface note to the beats taken and builds
each expected output packet. A framed codeword is encoded by the model (``pls_cw_encode``) with
the CRC_INSERT value in force at its beat 0, mirrored from the CONTROL writes seen at the
register port. A short or unended packet is expected as its input columns. Output packets are
compared at their TLAST, column by column, and a framed codeword is also checked for zero
syndrome and, with CRC_INSERT, for a passing CRC, which does not use the model's encoder.

The statistics reference (``dv/model/pls_stats.c``) is written from the interface note. The
testbench feeds it every codeword released as read or decoded at the handshake of its last data
beat, with the model's corrected-bit count as the weight, and every stripe member with the
policy's count for that member read. A rebuilt codeword is not fed. Jobs that rebuild run
alone, so that their members cannot be counted between other codewords. A poller reads
snapshots while traffic runs, with the sequence-number rule, and each snapshot it reads is
compared with the reference snapshot of the same number. At every quiet point every statistics
register and a few unlisted addresses of the space are compared with the reference.
The reference computes STATS_MEAN and STATS_RAW_BER from the snapshot's sum and count with
128-bit integers, for the build's Z. model_stats_test checks the reference itself on fixed,
hand-computed cases, among them a sum that saturates over an interval of 2^17 codewords of
weight 0xFFFF (and the figures derived from it, STATS_RAW_BER held at 0xFFFFFFFF at Z = 64),
the worked example of the interface note at both sizes, INTERVAL_SHIFT 0, 8 and 31, a raw BER
of one codeword with every bit or all but one bit corrected, and the hold of the mean, which
16-bit weights cannot reach and which is checked on the quotient alone.

================================== ====================================================================
Test                               Case
================================== ====================================================================
top_write_random                   random, all-zero and all-one payloads, random back-pressure on both
                                   streams, CRC_INSERT changed while codewords stream, Z = 64
top_write_random_z256              the same at Z = 256
top_write_crc_phase                CONTROL writes walked from three cycles before to three after the
                                   first beat of back-to-back codewords, each codeword checked for the
                                   CRC_INSERT value that the sampling rule gives
top_write_full_rate                12 codewords with the input always valid and the output always
                                   ready: no idle output cycle, 146 of 146 output beats, input ready in
                                   exactly 130 of every 146 cycles in steady state
top_write_round_trip               encoder output stored as pages, read at raw BER 1e-3 through jobs,
                                   released data equal to what was written where the model decodes OK
top_write_framing                  TLAST on beats 0, 64 and 128, no TLAST on beat 129 with six beats
                                   dropped after it, two short packets back to back, each followed by
                                   a framed codeword, ERROR.WRITE_FRAMING and ``irq`` set and cleared
top_write_reset                    reset with both streams in the middle of a codeword, then a
                                   codeword offered from the first cycle with ``rst_n`` high and a
                                   CONTROL read in the first normal cycle (the codeword runs with
                                   the reset value of CRC_INSERT), three times
top_stats_mixed                    six traffic phases (released as read, decoded, erased, CRC failing,
                                   uncorrectable, failing the release check) and three rebuild jobs of
                                   2, 3 and 4 members, INTERVAL_SHIFT 3 and then 2, every snapshot read
                                   and every register against the reference
top_stats_races                    register space (read-only and unlisted addresses, field widths),
                                   INTERVAL_SHIFT 0 with BIN_SHIFT 0 across every bin, BIN_SHIFT 15,
                                   reads swept across a snapshot update, a STATS_CONTROL write swept
                                   across a counted codeword, reset in a running interval with
                                   STATS_SEQUENCE read in the first normal cycle
top_stats_derived                  STATS_MEAN and STATS_RAW_BER of every snapshot against the
                                   reference, INTERVAL_SHIFT 3, 0 and 4, mixed traffic and a rebuild
                                   of two members; the codeword that closes each of eight intervals
                                   runs alone, and a snapshot register (STATS_MEAN, STATS_RAW_BER,
                                   STATS_SEQUENCE, STATS_SUM or STATS_COUNT) is read with its AR
                                   handshake in the first cycle that its completion is presented;
                                   ID against the register header
top_stats_derived_z256             the same at Z = 256
top_stats_control_close            a STATS_CONTROL write swept across the count of the codeword that
                                   closes an interval of two; that interval must not close when the
                                   write is as early as or earlier than any write after which it
                                   does, and both outcomes must be met
================================== ====================================================================

Both features also run on the other builds: top_write_random_no_soft, top_stats_mixed_no_soft
(rebuild members without the soft step) and top_stats_derived_no_soft on
``dv/top/tb_top_no_soft.f``, top_write_framing_no_rebuild,
top_stats_mixed_no_rebuild and top_stats_derived_no_rebuild on ``dv/top/tb_top_no_rebuild.f``,
and top_write_full_rate_hard_only, top_write_round_trip_hard_only, top_write_reset_hard_only,
top_stats_mixed_hard_only, top_stats_races_hard_only, top_stats_derived_hard_only and
top_stats_control_close_hard_only on the hard-only build.

The ports do not show the cycle in which a snapshot is taken or a codeword is counted, so two
rules of the interface note are checked through their outcomes:

* A read whose AR handshake meets a snapshot update. The test starts a read of STATS_SEQUENCE 0
  to 24 cycles after the last data beat of a codeword that closes an interval. Each read must
  return the old or the new number, the answer must change from old to new once, and the fields
  read under the sequence-number rule must equal the reference snapshot of the number read.
* A STATS_CONTROL write that meets a counted codeword B. The write is swept from about 6 cycles
  before to 18 cycles after B's last data beat. The snapshot closed four codewords later must
  equal the reference with B in the new interval or with B in the emptied one, and B must be in
  the new interval for every write earlier than any write that drops it. The write keeps the
  setting unchanged, because the interface note does not say whether a codeword counted in the
  cycle of a write that changes BIN_SHIFT uses the old or the new width.
  top_stats_control_close runs the same sweep with an interval of two, so that B is the
  codeword that closes it. B in the new interval then means that the interval of A and B never
  closes, and STATS_SEQUENCE, the snapshot and STATS_MEAN and STATS_RAW_BER must match that
  order.

The first cycle in which a closed snapshot can be read is that in which the closing job's
completion is first presented, and it is checked exactly. top_stats_derived runs that job
alone, raises ARVALID from ``m_cpl_valid`` and ``m_cpl_tag`` in that cycle, and fails if the
AR handshake comes later or the value is not the reference snapshot's.

What these tests do not reach:

* Saturation of STATS_SUM at 0xFFFFFFFF and the wrap of STATS_SEQUENCE. They need an interval
  of more than 2^16 codewords of the largest weight, or 2^32 snapshots, which no top-level run
  reaches. They are left to the unit testbench of the statistics. STATS_COUNT and the bins
  cannot saturate at all, because an interval holds at most 2^31 codewords.
* STATS_MEAN and STATS_RAW_BER of a saturated sum, and STATS_RAW_BER held at 0xFFFFFFFF. A sum
  past 2^32 - 1 needs over 459,000 codewords at Z = 64 even with every bit corrected, and far
  more at the weights a decode corrects, and the raw BER holds only when every bit of a
  codeword is corrected. Both are checked in model_stats_test only.
* The top 32 bits of column 129 of an unended codeword with CRC_INSERT set. The interface note
  does not say whether they carry the CRC, so they are not compared.
* The order in which codewords are counted is taken to be the order of their last data beats.
  The interface note does not state it.

Bit-flipping tier
~~~~~~~~~~~~~~~~~

BF_ENABLE resets to 1, so every top-level test runs with the tier on, except the rows of
``dv/top/tests.list`` marked ``+bf_off``. Those measure or need the min-sum cores alone:
top_decode_ber1e3 and top_decode_ber4e3 (bit-exact min-sum), top_throughput (the four-core
figure), top_parity_only_z256, the retry walks (one LLR table per retry class), the reset
tests that need every core decoding, top_output_packets, top_qlc_throughput_cores (the QLC
figure on the cores alone) and top_qlc_mode_switch. With the tier on, the traffic of
that test almost never puts a bypass packet inside a decoded one (none in four rounds of 80 jobs
on two seeds). Data out is half ready and backed up with bypass packets, so a decoded packet
mostly starts at a bypass TLAST with another bypass waiting and, by the fairness rule, runs
whole. top_bypass_latency reaches that case with BF results instead. top_output_packets runs
its mix up to four times until the case is reached, because even on the cores a single round
reached it once only on some seeds.

The testbench reads a few names inside the block to count the cases these tests aim at and to
compare each decode with the model: each engine's request handshake, ``busy``,
``idle_no_buffer`` and result (tag, converged, iterations), and the dispatcher's decode request
handshake, ``bf_waiting``, check verdicts and count outputs. For every job, the scoreboard compares the
sequence of engine results and verdicts with the model's decode requests (engine,
iterations, and a fallback after a decode that did not converge or a failed check), along
with the data, status and flips. For a job of one read, the expected result is taken from the
model's decode request (``pls_request_decode``). For a ladder, it comes from the model's policy.
The dispatcher's counts must equal the engine request handshakes and fallbacks that the
testbench sees, and BF_DECODES and BF_FALLBACKS must equal the counts from the cycle in which
the last clearing write took effect. A decode must be counted exactly one cycle after its
engine handshake. A fallback may be counted a cycle or two after the engine result that causes
it, so the cycle of a fallback count is taken from the dispatcher.

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_bf_decode_ber1e3        64 hard codewords at raw BER 1e-3, Z = 256: data, flips, every engine
                            result's iterations and every fallback against the model. The engine
                            time from request to result must be the model's cycles plus one
                            fixed figure
top_bf_decode_ber3e3        the same at 3e-3, which must reach at least one fallback
top_bf_throughput           256 codewords at raw BER 1e-3 on four cores and two engines, data out
                            always ready: at least 11 GB/s, measured as in top_throughput, and a
                            mean engine time of at most 300 cycles, both as busy cycles per
                            result and from request to result. The cycles in which a request
                            waits while an engine has no free result buffer are reported
top_bf_throughput_4e3       256 codewords at raw BER 4e-3, first with BF_ENABLE 0 and then, on
                            the same codewords, with it set. The second must reach 95% of the
                            first
top_bf_buffers_full         data out held not ready while decodable pages arrive, until every
                            engine holds its three result buffers while a request waits, with
                            every engine seen busy at once. The hold is then released and every
                            job completes as the model says
top_bf_check_fail           a stored codeword with a wrong CRC read with 2 to 12 bit errors, so
                            that BF converges on it and the release check fails. The job must
                            show one converged result and one failed verdict per read, a core
                            starting after the verdict and before the next read or the
                            completion, no data, the model's status and read count, and STICKY
                            at the value written before. It runs on one read three times and on
                            a retry walk of three reads twice
top_bf_settings_race        MAX_ITER, BF_ENABLE, BF_WEIGHT_LIMIT and BF_MAX_ITER written at
                            random times in traffic at raw BER 4e-3 and 1.3e-3, Z = 64, and also
                            STALL_ITERS, OFFSET, the threshold rows and the hard bins of LLR
                            table 0. The model
                            mirror follows the writes in the cycle they take effect, and each
                            request's expected result is sampled in the cycle the dispatcher
                            takes it. At least five writes must meet an engine decoding and five
                            a fallback in flight, and requests must reach BF, fallback and the
                            cores alone
top_bf_settings_edge        one job at a time, a write swept from three cycles before to three
                            after the cycle in which the dispatcher takes the request: BF_ENABLE
                            cleared, MAX_ITER from 20 to 1 with the tier off, and hard bin 0 of
                            LLR table 0 set to +1. The request must see a write that takes effect
                            in its cycle and not one a cycle later, and both cases must be
                            reached for each write
top_bf_reset                reset, twice, while an engine decodes, a converged result waits for
                            its release (data out 40% ready) and a fallback is pending (seen in
                            the engine results without a completion), with BF_MAX_ITER 2, then
                            BF_CONFIG read in the first normal cycle,
                            both counters read as zero and new traffic (also on the hard-only
                            build)
top_bf_weight_limit         pages one syndrome weight apart with BF_WEIGHT_LIMIT at the lower
                            one: that page goes to an engine and the other to a core alone
top_bf_max_iter             pages that the engine decodes in exactly 2, 3, 4, 7 and 8 iterations
                            converge with BF_MAX_ITER at that count and fall back one below it,
                            and BF_MAX_ITER 0 acts as 1. At least four of the five counts must
                            be found
top_bf_counters             BF_DECODES and BF_FALLBACKS after three phases of traffic with
                            BF_MAX_ITER 2, one engine, each cleared by a write of a random value
                            and read back as zero. A clearing write is then swept from four
                            cycles before to four after an engine request, and likewise a
                            fallback, one job at a time. It must take effect in the event's cycle
                            (the event counts) and in the cycle after (it does not) at least once
                            each, and every count must equal the events from the write's cycle on
top_bf_fallback_busy        BF decodes limited to one iteration fall back while every core runs a
                            63-iteration decode and a rebuild's member reads wait for the
                            reserved core, on the model's ladder. At least one fallback must
                            meet every core decoding, and one must be counted while also a member
                            ladder runs (the rebuild unit's state, read as in the reset tests).
                            Whether the member's decode is then waiting for the reserved core
                            is not seen
top_bf_parity_only_z256     top_parity_only_z256 with the tier on
=========================== ========================================================================

What these tests do not reach:

* The saturation of BF_DECODES and BF_FALLBACKS at 2^32 - 1.
* Three fallbacks in one cycle. The counts are compared, but no test aims at that cycle.
* Whether an engine ever waits for a read port of its result buffers. The ports do not show
  it, and the throughput figure stands for it.

Cell modes
~~~~~~~~~~

The model's channel senses QLC blocks with sixteen states and a 4-4-4-3 Gray code (see
``dv/model/README.rst``), and its policy runs a job in the mode that the job was accepted with.
The testbench adds the mode to every read record and keeps the register mirror of CLASS_MODE,
STICKY_QLC, the retry table's fifteen levels and both staging rules, written into the model as
the port takes each write. A partial-strobe write to either retry window leaves the mirror alone.
Each tag's mode is taken from the mirror at its descriptor handshake, a write handshaken in the
same cycle not seen, and every read of the tag must carry that mode. A QLC read is sensed
through the model's QLC channel with all fifteen offsets. The port checker holds ``m_rd_mode``
with the payload and requires zero levels 8 to 15 on every TLC request. Where a test compares
read requests with the model, each read's die, kind, offsets and mode must match the read that
the model's ladder made in the job's mode.

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_qlc_mixed               64 jobs at Z = 256, two TLC classes and two QLC classes, QLC pages
                            with a retention shift: every read request (all fifteen offsets and
                            the mode), status, step, read count and released data against the
                            model, and both sticky tables read back. Jobs on one die and mode
                            run one after another, so the start entry is exact
top_qlc_walk_sticky         a QLC walk at the end-of-life shift that finds its entry, then a
                            second job on that die and mode that reads once at it. STICKY_QLC
                            must hold the entry and STICKY of that die its earlier value
top_qlc_soft_rebuild        a QLC job that passes at its soft read, and a QLC job that rebuilds,
                            every member read in QLC mode at the entries of the member die's
                            STICKY_QLC walk
top_qlc_throughput_cores    top_throughput with every job on a QLC class, BF off: at least
                            6 GB/s
top_qlc_throughput_bf       the same with the tier on: at least 11 GB/s
top_qlc_mode_switch         CLASS_MODE swapped for two classes while earlier jobs of both walk,
                            read soft and rebuild. Every read of each job, members included,
                            must carry the mode it was accepted with and match the model in that
                            mode, and the test fails unless walk, soft and member reads of
                            earlier jobs of both modes follow the write. Later jobs take the new
                            modes, and CLASS_ACTIVE is polled against the active jobs. The
                            member dies' STICKY and STICKY_QLC entries differ and point at
                            entries whose levels 1 to 7 differ, so every member's first read
                            shows which table it started from
top_qlc_alternate_modes     RETRY_LIMIT 8, eight jobs alternating TLC and QLC on one die, each
                            page chosen through the model to pass at its own mode's entry and
                            fail at the other's. After the first QLC walk every job must read
                            once, and STICKY and STICKY_QLC are read back
top_qlc_sticky_sweep        job A walks two entries past the sticky entry, and job B's
                            descriptor on the same die and mode is placed from 4 cycles before
                            to 4 after the first cycle of A's completion (2 for TLC). From that
                            cycle on B must start at the new entry, and before it B may start
                            at either, with its reads checked against the model for the outcome
                            it shows. Every placement must be reached
top_qlc_reset_random        from a random start of the whole top, all 512 table words read zero.
                            Then three rounds of programmed entries in both windows and both
                            modes, reset under QLC walks, and a descriptor and a table read in
                            the first normal cycle. The table, CLASS_MODE, STATUS and both
                            sticky tables must be at their reset values, and the job's read
                            has mode 0 and zero offsets. A fourth round reads both words of
                            both windows in the first normal cycle. Before each reset word 0
                            and both extension words are staged, and a lone word-1 write after
                            it must store zero levels. A class set to QLC before ENABLE, whose
                            entry 0 held QLC levels before the reset, reads once in mode 1
                            with all fifteen levels zero
top_qlc_ext_window          entries written the release 1.0 way after a QLC entry read back zero
                            levels 8 to 15, extension words or a word 0 without a word 1 change
                            no entry, the next word-1 write of any entry takes the pending
                            extension words and clears them, partial strobes on either word of
                            either window answer SLVERR and change nothing, and a TLC entry
                            with nonzero levels 8 to 15 sends zeros while a QLC job of another
                            class on the same entry number sends them. A QLC walk over all 32
                            entries meets a store of each entry timed 0 to 5 cycles before its
                            request, which must carry the whole new entry exactly when the
                            store's handshake came before R-2, else the whole old one
=========================== ========================================================================

The unit tests check the same rules closer to the logic. regs_class_mode, regs_qlc_entries,
regs_written and regs_written_random_init cover CLASS_MODE, STATUS, both windows, the staging
rules and the written flags from a random start, and regs_races has the same-cycle sticky
writes in both tables. job_tracker_modes writes CLASS_MODE from two cycles before to one after
a descriptor handshake and checks the mode on the new-job event and the lookup, and
class_active in every cycle. seq_modes and seq_modes_no_soft check the start entry and the
sticky write of each mode, the zeroed levels of TLC requests and the parent's mode on members.

What these tests do not reach:

* The throughput tests use stored codewords, as top_throughput does, so a QLC job there
  changes only the offsets and the mode, and the QLC channel is not in that loop.
* top_qlc_soft_rebuild finds its soft case with SYN_CEILING 1 on noisy fresh pages. The QLC
  soft tests below read pages of the model's channel at its QLC step.
* top_qlc_mode_switch writes CLASS_MODE at one point per run. The write against the
  descriptor handshake cycle by cycle is checked in job_tracker_modes and by the testbench's
  per-job mode on every test.

QLC soft reads
~~~~~~~~~~~~~~

A soft read of a QLC job carries SOFT_DELTA_QLC and that of a TLC job SOFT_DELTA. The
testbench keeps both steps as the port takes each write, byte by byte, and in every test each
soft request must carry its mode's step as held in cycle R-2, where R is the cycle in which
``m_rd_valid`` rose with it. Where a test compares reads with the model, the step of every
soft read must also be the one that the model's ladder sent. QLC entries of these tests use
retry class 3, whose LLR table is loaded with the model's QLC table.

=================================== ================================================================
Test                                Case
=================================== ================================================================
top_qlc_soft_decode                 64 QLC jobs at Z = 256 on pages of the model's channel whose
                                    centre sense reads at raw BER about 8e-3, half of them at the
                                    end-of-life shift. Each hard read fails at SYN_CEILING 1 and
                                    the job reads soft. Every released bit, status, step, read
                                    count and corrected-bit count is compared with the model, and
                                    both sticky tables are read back
top_qlc_soft_after_walk             RETRY_LIMIT 3 on shifted noisy pages of eight dies, so the
                                    walk fails and the soft read at its entry of least weight
                                    decodes. Every request (offsets, mode and step) is compared
                                    with the model (also on the build without rebuild)
top_qlc_soft_rebuild_fail           a failed QLC soft read goes on to rebuild with three QLC
                                    members (one clean, one found by its walk, one that needs its
                                    own soft read). The first stripe rebuilds, and in a second one
                                    that member's soft read fails and the job ends UNCORRECTABLE
top_soft_modes_interleaved          60 jobs on four cores alternating TLC and QLC, all reaching
                                    the soft step, in three phases with different pairs of steps,
                                    the last swapping the reset values (also on the build without
                                    rebuild)
top_soft_qlc_sweep                  SOFT_QLC written from three cycles before to three after the
                                    sampling cycle of a QLC soft request, with traffic beside it.
                                    A write handshaken in R-3 is seen and one in R-2 is not, and
                                    every placement must be reached
top_soft_qlc_reset                  SOFT_QLC written, then reset under QLC soft reads. The
                                    register reads its reset value in the first normal cycle, the
                                    first QLC soft request after the reset carries it, a write with
                                    WSTRB[0] low changes nothing, and the reset value equals the
                                    model's default. Also from a random start state and on the
                                    other three builds, where the builds without the soft path
                                    check the register alone
=================================== ================================================================

The unit tests check the same rules at the sequencer and the register file. seq_soft_step and
seq_soft_step_2 interleave soft reads of TLC and QLC jobs and check every request's step, first
with the two steps held at different values, then with both changing in every cycle, then with
SOFT_DELTA_QLC written in, and one cycle after, the cycle of a QLC soft read's table read. The
sequencer's checker asserts the same rule (``a_rd_soft_step``), a low cycle of ``m_rd_valid``
after every handshake and a step that holds with its request. regs_soft_qlc runs on the four
builds and checks SOFT_QLC's reset value, every strobe pattern, CAPABILITY.SOFT_QLC, that RETRY
and SOFT_QLC leave each other's step alone, and that 0x05C answers SLVERR. regs_settings_cycle
checks that SOFT_DELTA_QLC, like SOFT_DELTA, shows a write from H + 2. The model's QLC step and
LLR table were chosen by ``make fer`` (see the architecture notes, Cell modes).

Sticky writes
~~~~~~~~~~~~~

The interface note gives each hardware sticky write a window between two port events A and B,
and the outcome of a firmware write to the same entry by the cycle of its later handshake
(section Sticky table and ID_RETIRE). These tests take A, B and the firmware write's handshake
from the ports in every run, with a fixed tR and every port ready so that a case repeats to the
cycle, and aim again at a target cycle that a run misses. Every job's status and reads are
checked against the model's ladder, and pages and entries are chosen by asking the model for
one read at each entry.

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_sticky_firmware_sweep   a job walks two entries past its start and completes OK, in both
                            modes, decoded and read clean. A firmware write of another value to
                            its entry is placed in every cycle from A - 16 to B + 16 and the
                            entry read back: the hardware value up to A, the firmware value
                            from B - 1, either between. Writes to the other table and another
                            die in the same cycles must land
top_sticky_member_window    a rebuild whose first member passes one entry past its start and
                            whose second member ends UNCORRECTABLE or ERASED, in both modes. The
                            job ends UNCORRECTABLE and the first member's entry in the parent's
                            table holds its passing entry, every other entry unchanged. A
                            firmware write swept across the member's window follows the same
                            rule
top_sticky_two_completions  two jobs of one die and mode complete OK at different entries, the
                            later one writing the value that the entry already held. Their
                            delay is swept across the flip of their completion order, also with
                            the completion port held so that they are presented back to back,
                            and the entry must end with the value of the job presented later.
                            Both orders must occur
=========================== ========================================================================

In these runs B - A was 7 cycles for a job and 172 for a member, and inside the window a
firmware write at A + 1 or A + 2 lost to the hardware value and one from A + 3 on was kept, and
for the member one up to B - 10. That is the design's own placement of the write, which the
note leaves free. With the completion port held, B can come long after the job's data, and the
tests then rely only on the order of the presented completions.

Codeword formats
~~~~~~~~~~~~~~~~

The model's handles carry a format, and its encoder, decoders, BF engine, channel, ladder and
statistics reference follow it (see ``dv/model/README.rst``). The testbench keeps every
NS_FORMAT write with the cycle of its later handshake, so that a descriptor or a write-path
first beat in cycle C takes the value written before C. Each tag's format is taken so at its
descriptor handshake, and every read of the tag, its soft read and its rebuild members
included, must carry it on ``m_rd_fmt``, with a codeword index of 0 to 3 for a 4 KiB job. The
channel sequencer answers a 2 KiB read with 73-beat packets from the model's 2 KiB channel or
the stored 2 KiB page, and fails the test if a read's format differs from the stored page's.
On request it sends a packet of the other format's length (146 beats for a 2 KiB read, 73 for
a 4 KiB read), or one beat short or long.

The write-path monitor samples the namespace's format at each codeword's first beat, frames the
input by that format (65 or 130 information beats) and builds the expected output with the
model's encoder. Every output beat must carry that format in ``m_wr_tuser[0]``, and the framing
flag in ``m_wr_tuser[1]`` must be set on the TLAST beat of a framing error and clear on every
other beat. The port checker holds ``m_rd_fmt`` and ``m_wr_tuser`` with their payloads and
requires a packet without the flag to have its format's length.

Rows with ``+fmt=2k`` run an existing test with every job in a 2 KiB namespace, and rows with
``+fmt=mixed`` with half the namespaces 2 KiB. The tests of this table set NS_FORMAT
themselves, most with namespaces 16 to 31 at 2 KiB.

=============================== ====================================================================
Test                            Case
=============================== ====================================================================
top_fmt_registers               NS_FORMAT resets to 0, holds every bit, takes the bytes of WSTRB and
                                clears at reset. CAPABILITY.FORMAT_2K is set and ID gives 1.2
top_fmt_decode_ber1e3,          64 codewords of 2 KiB at Z = 256, hard reads at raw BER 1e-3 and
top_fmt_decode_ber4e3           4e-3, BF off, every released bit against the model
top_fmt_soft_decode_z256        top_soft_decode_z256 in 2 KiB: 64 soft reads at raw BER 8e-3
top_fmt_bf_decode_ber1e3        top_bf_decode_ber1e3 in 2 KiB: every BF result, fallback and
                                released bit against the model
top_fmt_ladder                  64 jobs at Z = 256, four cores, both sizes and both cell modes on the
                                model's channel with the retry walk, soft reads and rebuild (one
                                stripe of four dies at a time, its own page with a bad CRC). Every
                                read request (die, kind, offsets, mode, format, codeword index),
                                status, step, read count and released data against the model, and
                                both sticky tables read back
top_fmt_latency                 16 clean 2 KiB codewords alone, then rounds of a decoded 4 KiB job
                                with a clean 4 KiB and a clean 2 KiB codeword behind it, their
                                packets held back by a delay that steps by 23 cycles, until two
                                bypass packets and a decoded one were open at once three times.
                                Every first beat within 24 cycles of its last input beat
top_fmt_throughput_cores        256 codewords of 2 KiB at raw BER 1e-3, BF off, data out always
                                ready: at least 6 GB/s. The sense port's busy share and the gap
                                from a TLAST to the next first beat are reported
top_fmt_throughput_bf           the same with the tier on: at least 11 GB/s
top_fmt_parity_only_z256        errors in parity columns 65 to 72 only, spread and in each column
                                alone, BF off (top_fmt_bf_parity_only_z256 with the tier on)
top_fmt_ceiling_z256            2 KiB pages of syndrome weight w and w + 1 with SYN_CEILING 2w and
                                2w + 1: weight w decoded, w + 1 UNCORRECTABLE without a decode. A
                                4 KiB page at the whole setting is still decoded
top_fmt_erased                  ERASED_THRESHOLD 256 and 201: 2 KiB pages with 0 zeros and the
                                halved threshold erased, one more not, and 4 KiB pages above the
                                half still erased
top_fmt_soft_rebuild            top_rebuild_corner in 2 KiB: the end of the retry table, a failed
                                soft read, then a rebuild with the 2 KiB members
top_fmt_rebuild_masks           top_rebuild_masks in 2 KiB: odd and even member counts, so the
                                2 KiB start codeword, and the masks that refuse rebuild
top_fmt_reset_mixed             top_rebuild_reset with half the namespaces 2 KiB: reset while every
                                core decodes and a member read is out, with both sizes in flight
top_fmt_reset_4core_busy        top_reset_4core_busy with half the namespaces 2 KiB
top_fmt_wrong_length            146 beats for a 2 KiB read, 73 for a 4 KiB read, and 72 and 74 for
                                a 2 KiB read, each READ_ERROR, with clean jobs of both sizes after
top_fmt_ns_edge                 descriptors of erased pages in one namespace while NS_FORMAT
                                toggles its bit close to the handshake. The read's format
                                must follow H < D, and D = H - 1, H and H + 1 must all occur
top_fmt_ns_switch               jobs of namespace 5 walk the retry table while NS_FORMAT turns it to
                                the other size; they keep their format and later jobs take the new
                                one, in both directions
top_fmt_write_framing           framed codewords, early TLAST and missing TLAST in both formats,
                                NS_FORMAT changed between codewords and once inside one, and a
                                4 KiB codeword cut at beat 72 (73 beats with the flag)
top_fmt_write_edge              2 KiB-length codewords while NS_FORMAT toggles their namespace close
                                to the first beat; F = H - 1, H and H + 1 must occur
top_fmt_stats_mixed             intervals of eight codewords, all 4 KiB, all 2 KiB and three of
                                eight 2 KiB, with known corrected bits. Every snapshot register is
                                computed in the test, STATS_RAW_BER with a 2 KiB codeword's bits
                                counted twice
top_fmt_mixed_4core             top_mixed_4core with half the namespaces 2 KiB
=============================== ====================================================================

The figures of the 2 KiB tests in the default build:

=========================================== ============ =========================================
Figure                                      Target       Measured
=========================================== ============ =========================================
error-free latency, last input beat to      24 cycles    15 cycles, alone and in the rounds of
first output beat (top_fmt_latency)                      top_fmt_latency, two bypass packets and a
                                                         decoded one open twice in 127 rounds
throughput, cores alone                     6 GB/s       8.11 GB/s, sense port busy 64%, mean gap
(top_fmt_throughput_cores)                               39 cycles, 38 of them with the first
                                                         beat held by TREADY
throughput, BF on (top_fmt_throughput_bf)   11 GB/s      11.52 GB/s, sense port busy 91%, gap
                                                         7 cycles after every TLAST, 6 of them
                                                         with the first beat held by TREADY
=========================================== ============ =========================================

With the tier on, the sense port is the limit, as the design review expects: every packet of
73 beats is followed by a gap of exactly 7 cycles, so a codeword takes 80 cycles of the port.

The 2 KiB rows also run on the hard-only build and the build without rebuild (the rows with
``_hard_only`` and ``_no_rebuild``). There top_fmt_ladder leaves out the steps that the build
lacks, and top_fmt_reset_4core_busy stands in for top_fmt_reset_mixed.

What these tests do not reach:

* An NS_FORMAT write in the cycle of a descriptor handshake is checked through the read's
  format, not through the job tracker's state. The unit tests of the job tracker check the tag's
  format directly.
* The write-path monitor treats beats past a missing TLAST as dropped, and does not check the
  CRC field of an unended codeword, which the interface note leaves open.
* The coverage list was chosen again with these tests, and seven of them are on it (see Line
  and branch coverage).

Bounded waits
~~~~~~~~~~~~~

The interface note bounds the wait of every request that loses a fixed-priority choice
(sections Release check order and Bounded waits). These tests drive the case in which the loser
waits longest and fail when a wait exceeds the note's bound or when the case was not reached
often enough. A wait is the number of cycles in which a request is offered and not taken,
from its first offer to its handshake. Where the choice is made inside the block, the testbench reads the request ports
of the unit that makes it, as it reads the dispatcher for the BF tests: the decoded, BF and
final release ports of the release checker (``s_rel``, ``s_brel``, ``s_frel``) and the request, report and final release ports of the rebuild unit (``s_rbreq``,
``m_rbdone``, ``m_frel``, ``s_fdone``). The scoreboard checks every completion, status and data
packet against the model as in the other tests.

=========================== ========================================================================
Test                        Case
=========================== ========================================================================
top_release_wait            320 hard reads at raw BER 1e-3, Z = 256, four cores and two engines,
                            reads always ready at the channel sequencer (tR of 10 to 20 cycles),
                            packets in request order with no gap between them, and data out
                            always ready. From job 20 on, every 40 jobs bring four reads of one
                            page heavier than BF_WEIGHT_LIMIT, back to back, and one page on which
                            the engine stops at BF_MAX_ITER, and every sixth job is a stored
                            codeword with a wrong CRC read with 2 to 12 bit errors, on which the
                            engine converges, the check fails and a core decodes again. Every
                            decoded and BF release request must be taken within 440 cycles of
                            waiting (three passes), with at most one request of the other kind
                            taken ahead of it, and at least 6 decoded requests must meet a BF
                            request at the port. The longest waits are printed as METRIC lines
top_rebuild_report_wait     Z = 64, one core. Eight rebuilds of a four-die stripe in a stream of
                            jobs on dies outside STRIPE_MASK whose reads fail without a decode, so
                            that their rebuild requests are refused, with completions ready in 30%
                            of the cycles. Then 21 rebuilds of a stripe read without noise, each
                            with one refused job timed so that its request comes from 10 cycles
                            before to 10 cycles after the rebuild's final done, from the lags of a
                            rebuild and a refusal run alone. At most four reports may leave the
                            done queue between a rebuild's final done and its own report, none of
                            them for a request taken in or after the cycle of the final done. At
                            least three finished reports must wait while a request is offered, and
                            every final release must be taken within 146 cycles of waiting
top_open_packet_wait        Z = 64, one core. 240 jobs, five error-free codewords to one at raw
                            BER 3e-3, at the sense rate with data out always ready. At most 19
                            bypass packets may start between a decoded packet's first beat and its
                            TLAST, and at least 8 decoded packets must have two or more inside.
                            Seen at the data-out port alone, beside the release checker's
                            assertion of the same bound. At most 6 were seen
top_retry_read_wait         Z = 64, one core. Six bursts of 64 new jobs, each met by 100
                            RETRY_ENTRY reads back to back, so that register reads meet the
                            sequencer's table reads for the read requests. RVALID must come 3 or 4
                            cycles after the AR handshake (one cycle of waiting at most), and at
                            least 4 reads must wait
=========================== ========================================================================

The pages of top_release_wait are chosen on the model before they are queued: a heavy page has
a syndrome weight above BF_WEIGHT_LIMIT and not above SYN_CEILING and decodes on the model's
cores, a fallback page is under the limit and is not converged by the model's engine at
BF_MAX_ITER, and the model's engine results of each job must show that path. The traffic is
shaped so that the case happens at all. A sense packet takes about 152 cycles with its lookup,
a check-engine pass 147, and the check queue holds two requests, so on a run of BF pages alone
the queue has room before the next BF request comes, and a decoded release finds room too. The
slots that waiting decodes hold also slow the sense port down, which thins the BF stream just
when decoded releases queue up. With the channel sequencer's shuffled packet order and groups of
different pages, no decoded request of 28 met a BF request and the longest decoded wait was 107
cycles. Reads of one page in request order release together, and the pages whose BF result
fails its check add a second pass to every sixth read, which keeps the check engine busy.

The test does not show the unbounded wait of the former strict priority (final release, then
BF, then decoded). On that order, with the same traffic and seed, 12 decoded requests met a BF
request, none was passed by more than one BF request, and the longest decoded wait was 286
cycles, inside the bound. The wait that the strict priority allows needs BF requests at the
port whenever the queue has room, for longer than the slots let the sense port run ahead of
the check engine, and this traffic does not bring that about. With the alternating order the
test gave 7 meetings, a longest decoded wait of 141 cycles and a longest BF wait of 284 cycles.

top_rebuild_report_wait needs the timed refusals because a refused request is answered at once,
so in the stream the done queue seldom holds a refusal when a rebuild ends.

What these tests do not reach:

* Final releases at the check queue beside BF and decoded requests. top_release_wait has no
  rebuild, and top_rebuild_report_wait has no BF traffic. That case is left to the release
  checker's unit tests.
* The passes lengthened by a verdict that the output engine cannot take. Data out is always
  ready in top_release_wait, and no codeword is released as read there.
* A rebuild ended by a failing member. The sweep ends every rebuild at its final release.
* The other rows of the interface note's table (core and engine dispatch, core results,
  sequencer events, the soft wait queues, the first beat's slot, the bypass packet's own wait)
  have no top-level test of their own.

Settings across their sampling point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of these tests writes one setting at a time while a probe job runs among clean
background jobs (at most eight, on dies 0 to 27, released as read at entry 0), with the read
port 80% ready, data out 70%, completions 80%, RREADY and BREADY 60%, and pages from the TLC
channel. The write's later handshake H is swept across the point at which the probe samples the
setting, as the interface note's table of sampling points gives it. The policy of the model
gives the probe's completion for the old and for the new value, and the two must differ (for a
retry entry and SOFT_DELTA the request's own field decides, because the two completions may
agree). The scoreboard accepts either completion, and the test then checks the one that came
against the rule:

* at an exact point, with B the last cycle whose write is seen, every H from B-3 to B+3 must be
  reached, H <= B must give the new value and H > B the old one,
* at a window from S0 to S1, every H from S0-3 to S0+3 and from S1-3 to S1+3 must be reached,
  H <= S0 must give the new value, H >= S1 the old one, and each write inside the window is
  counted by the value it gave.

Every probe of a sweep reads the same page, so that its decode time stays the same, and each
write is aimed from the offset and the outcome of the probe before it. The swept register is
read back after each probe. A test fails when fewer than half of its swept writes meet a
background job in flight.

=========================== ========================================================================
Test                        Settings and points
=========================== ========================================================================
top_settings_edge_enable    ENABLE cleared and set, with one descriptor first presented at V from
                            H-2 to H+4. A descriptor presented at or after H+1 must wait after a
                            clearing write and be taken at V after a setting write, and one
                            presented before must be taken at V and at H+1. At least four
                            background jobs are in flight, and no new one is queued while the
                            descriptor is, so that no other descriptor is ahead of it
top_settings_edge_result    SYN_CEILING (the page's weight less one against the reset value) and
                            ERASED_THRESHOLD (the page's zero count against one less), in the
                            window from the TLAST handshake of sense 0 to the first data beat or
                            completion of the probe
top_settings_edge_request   a retry entry (zero offsets against +90 on every level, written by its
                            word 1) and SOFT_DELTA (6 against 60, on the soft read) at R-3, where
                            ``m_rd_valid`` rises at R, READ_TIMEOUT (the reset value against 1,500
                            cycles, with the sense packet held 3,000 cycles) at T-4, where T is
                            the request's handshake, and STICKY (entry 0 against entry 24, whose
                            offsets spoil the read) in the window from the descriptor handshake to
                            the first read request
top_settings_edge_ladder    RETRY_LIMIT (2 against 1, at the first retry read's failure), SOFT_EN
                            (1 against 0), REBUILD_EN (0 against 1) and STRIPE_MASK (probe and
                            member die against the probe die alone), each in the window from the
                            TLAST handshake of the failed read's packet to the next read request
                            or the completion. SYN_CEILING is 1, so that the hard reads fail at
                            their result
top_settings_edge_llr       hard bin 0 of LLR table 0 (+8 against +1), with the tier off, in the
                            window from the TLAST handshake to the first data beat or completion
top_settings_edge_decode    MAX_ITER (20 against 2) and OFFSET (1 against 0) at raw BER 3e-3, and
                            STALL_ITERS (3 against 1) at 4.5e-3, on a hard read, in the same window
top_settings_edge_llr_hard  hard bin 7 of LLR table 0 (-8 against -1) and both hard bins of table 2
                            (+8 against +1, -8 against -1), the table chosen by the probe entry's
                            retry class, in the same window. Then the retry class of the probe
                            entry (0 against 3, with the hard bins of table 3 at +1 and -1),
                            written by word 1, at R-3 as for the entry's offsets
top_settings_edge_llr_soft  bins 1 to 3 (_low) and 4 to 6 (_high) of LLR table 1, each turned to
                            the full scale of the other sign, on the probe's soft read at raw BER
                            4e-3, in the window from the TLAST handshake of sense 6 to the first
                            data beat or completion. SYN_CEILING is 1, so that the hard read fails
                            at its result, and MAX_ITER is 5, so that a spoiled decode ends soon
=========================== ========================================================================

In top_settings_edge_decode, _llr_hard and _llr_soft the probe die starts at retry entry 20, and the tier is off, so that
every decode goes to the core. The page is one on which the model gives the two values different
completions, which for MAX_ITER means a decode that needs more than two iterations.

Four more tests sweep the settings that act on the write path, the interrupt and the read
IDs, with the same background traffic and port settings. Their writes are aimed at a codeword's
first beat, at an offending write-path beat or at a descriptor, and every point from -3 to +3
must be reached:

============================= ======================================================================
Test                          Settings and points
============================= ======================================================================
top_settings_edge_crc_insert  CRC_INSERT (0 to 1 and 1 to 0) at B = F-1, where beat 0 of a codeword
                              is taken on ``s_wr`` in F, for a codeword alone and for one right
                              behind another
top_settings_edge_irq_enable  the WRITE_FRAMING bit of IRQ_ENABLE set and cleared at H = X+1+k,
                              where the offending beat is taken in X. A setting write must raise
                              ``irq`` in X+3+max(k, 0). After a clearing write ``irq`` must rise in
                              X+3 and fall in H+2 for k >= 1, and stay low for k <= 0
top_settings_edge_error_clear a clear of WRITE_FRAMING and a read of ERROR at X+1+k. After the
                              clear the bit must stay set for k <= 0 and be cleared for k >= 1,
                              and ``irq`` must rise in X+3 and fall in H+2 for k >= 1. The read
                              must return the bit for k >= 1
top_settings_edge_id_retire   ID_RETIRE of a tag whose four generations are held, in the window
                              from D-1 (the retire's B handshake, with D the descriptor handshake of
                              the tag's next job) to P-2 (the write's later handshake, with P the
                              first cycle of that job's read request or completion)
============================= ======================================================================

* In top_settings_edge_crc_insert the value that each codeword took is read from its column 129
  against that column as it came in, and the write-path monitor checks every codeword against
  the model's encoder with the value that the rule gives.
* In the interrupt tests the offending beat is a one-beat codeword with TLAST. The interface
  note gives WRITE_FRAMING as reading 1 from X+2, so the bit is set as by a write handshaken in
  X+1, and k = H - (X+1) places the swept access against the set. The testbench models ERROR,
  IRQ_ENABLE and ``irq`` from the ports. A write takes effect in H+1, a read returns the
  registers of its AR cycle, ``irq`` follows the registers of the cycle before, BVALID rises in
  H+2, and a set and a clear in one cycle leave the bit set. ``irq`` is checked in every cycle
  and every read of the two registers against this model, and each probe also checks the edges
  of ``irq`` that the rule gives.
* In top_settings_edge_id_retire four reads of the tag fail on their sense index with no real
  packet to follow, so every generation of the tag is held, and the job comes once their packets
  have passed their TLAST handshakes. A job that the retire reaches reads at the generation
  after the last one used and completes OK. One that it does not reach ends READ_ERROR with
  ERROR.NO_READ_ID and no request. The testbench follows the generations by the interface
  note's rule and checks every read ID of the tag at the read-request port, and no packet may be
  counted as stray. The background keeps off the tag.

What these tests do not reach:

* The end of a window that closes at the probe's first data beat (SYN_CEILING,
  ERASED_THRESHOLD and the decode settings) moves by up to a bypass packet of the background, so
  the probes aimed at that end run with the background paused, and each test prints how many did.
* The decode settings are taken when the dispatcher takes the request, which no port shows, so
  the ports give only their window. regs_settings_cycle keeps the exact check that DECODE and
  LLR entries (six drawn at random) reach the units from H + 1, and dispatch_settings that a request keeps the
  values it was taken with. top_bf_settings_edge sweeps BF_ENABLE, MAX_ITER and hard bin 0 of
  table 0 across the dispatcher's cycle through the hierarchy, one job at a time.
* The retry class is seen at its exact point only through the completion, because the read
  request does not carry it. regs_settings_cycle does not write the retry table.
* Not swept: the soft bins of tables 0, 2 and 3, the hard bins of tables 1 and 3 (table 3 only
  as the new class), bins 0 and 7 on a soft read, and the BF thresholds and BF_WEIGHT_LIMIT at
  the ports.
* Of the ERROR bits only WRITE_FRAMING is swept, because the ports do not show the cycle in
  which DUP_TAG, STRAY or NO_READ_ID is set. A STRAY event in the cycle of its clearing write is
  checked by regs_errors, and ``irq`` from H+2 by regs_settings_cycle.
* ID_RETIRE acts on the read IDs in H+2, inside the block, so the ports show only a window,
  which was eight cycles long in these runs. regs_settings_cycle checks the retire pulse in H+2,
  and seq_retire_same_cycle a retire in the cycle of a command for its tag.
* A window hides a setting that is sampled a cycle late inside it. Only the exact points and
  the ends of a window are seen at the ports.

Units
~~~~~

============= ===================================================================================
Unit          Tests
============= ===================================================================================
regs          regs_defaults, regs_random_rw, regs_errors, regs_retire, regs_retry_table,
              regs_races, regs_reset, regs_all, regs_all_hard_only, regs_header,
              regs_header_hard_only, regs_pipelined_writes, regs_same_cycle, regs_bf_counts,
              regs_table_read_wait, regs_settings_cycle, regs_class_mode, regs_qlc_entries,
              regs_written, regs_written_random_init, regs_table_read_rule,
              regs_table_read_rule_2, regs_table_read_corners, regs_status_cycle,
              regs_reset_port, regs_reset_port_hard_only, regs_soft_qlc, regs_soft_qlc_no_soft,
              regs_soft_qlc_no_rebuild, regs_soft_qlc_hard_only
job_tracker   job_tracker_random, job_tracker_random_2, job_tracker_full, job_tracker_enable,
              job_tracker_reset, job_tracker_modes
seq           seq_decisions, seq_timeout_late_packet, seq_count_enable, seq_timeout_zero,
              seq_timeout_burst, seq_timeout_together, seq_malformed, seq_read_ids, seq_slots, seq_back_to_back,
              seq_random_1, seq_random_2, seq_reset, seq_reset_2, seq_same_tag_burst,
              seq_same_tag_burst_2, seq_soft_decisions, seq_soft_faults, seq_soft_stream_timeout,
              seq_soft_queue, seq_soft_full_table, seq_rebuild_events, seq_read_bound,
              seq_random_ladders, seq_reset_ladders, seq_decisions_hard_only,
              seq_random_ladders_no_soft, seq_reset_ladders_no_soft,
              seq_random_ladders_no_rebuild, seq_reset_ladders_no_rebuild,
              seq_random_ladders_hard_only, seq_soft_claim, seq_stale_result,
              seq_fail_after_end, seq_retire_same_cycle, seq_member_ahead,
              seq_lookup_meets_command, seq_bf_pass, seq_bf_pass_hard_only, seq_member_pass,
              seq_first_beat_passes, seq_event_wait, seq_passed_head,
              seq_member_soft_first, seq_modes, seq_modes_no_soft, seq_soft_step,
              seq_soft_step_2, seq_clean_result_wait, seq_clean_result_wait_hard_only,
              seq_reset_pulse, seq_reset_ladders_pulse_2k, seq_byp_not_behind_decoded
ingest        ingest_hard, ingest_malformed, ingest_reset, ingest_z64, ingest_back_to_back,
              ingest_soft, ingest_soft_back_to_back, ingest_soft_reset, ingest_soft_z64,
              ingest_soft_reset_z64, ingest_malformed_hard_only, ingest_soft_reset_random_init,
              ingest_reset_pulse, ingest_reset_pulse_z64
cw_buffer     cw_buffer_random, cw_buffer_random_2, cw_buffer_reset, cw_buffer_random_z64,
              cw_buffer_reset_z64, cw_buffer_soft, cw_buffer_soft_z64,
              cw_buffer_random_hard_only, cw_buffer_reset_random_init, cw_buffer_reset_pulse
dispatch      dispatch_random, dispatch_members, dispatch_collect, dispatch_reset,
              dispatch_random_3_cores, dispatch_members_3_cores, dispatch_collect_3_cores,
              dispatch_random_1_core, dispatch_reset_1_core, dispatch_fallback,
              dispatch_settings, dispatch_limit, dispatch_fallback_1_core,
              dispatch_settings_3_cores, dispatch_passes, dispatch_passes_3_cores,
              dispatch_passes_1_core, dispatch_reset_pulse, dispatch_reset_pulse_1_core
release       release_mixed, release_latency, release_fairness, release_reset, release_small,
              release_rebuild, release_rebuild_small, release_rebuild_reset,
              release_fairness_start, release_parity_only, release_parity_only_small,
              release_bf, release_bf_small, release_bf_rebuild, release_bf_reset,
              release_bf_rebuild_reset, release_bf_priority, release_bf_stream,
              release_bf_stream_small, release_bf_stream_backpressure, release_open_wait,
              release_reset_pulse, release_reset_pulse_2k, release_byp_check_queue_full,
              release_byp_check_queue_full_4k, release_byp_check_queue_full_bf
rebuild       rebuild_directed, rebuild_directed_backpressure, rebuild_random,
              rebuild_random_small, rebuild_reset, rebuild_random_init, rebuild_unwritten,
              rebuild_unwritten_small, rebuild_done_bound, rebuild_reset_xor
stats         stats_intervals, stats_bins, stats_update_read, stats_control_race,
              stats_saturation, stats_reset, stats_all_random_init, stats_figures,
              stats_control_close, stats_sequence_carry
encoder       encoder_random, encoder_random_crc_off, encoder_random_crc_on, encoder_patterns,
              encoder_rate, encoder_framing, encoder_reset, encoder_random_z64,
              encoder_patterns_z64, encoder_rate_z64, encoder_framing_z64, encoder_reset_z64,
              encoder_reset_at_framing, encoder_reset_at_framing_mixed
core_issue    core_issue_stall_long, core_issue_stall_short, core_issue_stall_long_2k,
              core_issue_stall_short_2k
bf            bf_random_z256_1e3, bf_random_z256_3e3, bf_random_z256_5e3, bf_mixed_z256,
              bf_stop_z256, bf_thresholds_z256, bf_full_z256, bf_release_reads_z256,
              bf_reset_z256, bf_reset_random_init, bf_random_z64_1e3, bf_random_z64_3e3,
              bf_mixed_z64, bf_stop_z64, bf_thresholds_z64, bf_full_z64,
              bf_release_reads_z64, bf_reset_z64, bf_2k_reset_pulse_z256,
              bf_2k_reset_pulse_z64
============= ===================================================================================

regs_settings_cycle writes every control register, sticky entries and LLR entries with each
order of AW and W, and checks every setting output, ``irq``, BVALID and the retire pulse in each
cycle from three before to five after the write's later handshake H. A setting that its unit
samples in the cycle of its event must show the new value from H + 1. CRC_INSERT, SOFT_DELTA,
SOFT_DELTA_QLC and READ_TIMEOUT, which their units take a cycle after the event, must show it
from H + 2, as must
``irq``. The expected values come from the testbench's register model and the interface's
table of sampling points.

regs_table_read_rule and regs_table_read_rule_2 read a random word of either retry window
during bursts of word-1 writes to the read entry and to others, 4,000 reads each, with the
sequencer model idle, reading every other cycle or at random but never in two cycles running.
RVALID must rise 3 to 6 cycles after the AR handshake, and at most 4 when no store takes effect
during the wait, and the data must be the mirror with exactly the word-1 writes handshaken
before R - 3. regs_table_read_corners places one word-1 write from AR - 2 to AR + 6 with each
order of AW and W, on the same entry or another, for each of the four words. A write with its
later handshake in R - 3 never occurs, because its store delays the read, so at the port the
rule cannot be told from one at R - 2. The tests require the neighbours: a write in R - 4 is
seen and one in R - 2 is not. regs_status_cycle changes the active count and CLASS_ACTIVE
inputs in every cycle and requires each STATUS read to return the value of the cycle after its
AR handshake. regs_reset_port and regs_reset_port_hard_only put writes, half writes, pending
responses and waiting table reads across a reset of 1 to 3 cycles and check that a write in
the first reset cycle changes nothing, that no response comes after reset for anything begun
before it, that a lone half sent before reset is dropped, and that the first access after
reset is answered at the usual latency. The register file's reset comes from the top's reset
register a cycle after ``rst_n``, so the tests place the top's first reset cycle in the last
cycle before the unit's reset input falls.

seq_timeout_zero reaches the READ_TIMEOUT = 0 bound by moving the timer's count forward in the
design and in its reference, in place of 2^32 - 41 simulated cycles.

rebuild_done_bound sends refusals back to back through a report port that is ready in a quarter
of the cycles, so the done queue stays full of them, and ends twelve rebuilds among them, every
third by a failing member. From the handshake of each rebuild's last answer the testbench counts
the reports that leave before the rebuild's own. It fails on more than four, on any of them
whose request was taken after that handshake (the bounds of the interface note's Bounded waits
section), and unless a report left behind a full queue. Against the done queue as it was before
the finished report went ahead of refusals, the test failed at its first rebuild, with a
refusal taken after the end reported ahead of the finished report.

seq_timeout_together stalls the sense port while every tag starts a lost read, so all 64 reads
reach READ_TIMEOUT in one cycle. It then lowers READ_TIMEOUT between two groups of reads so that
they reach it close together, and mixes wrong-sense packets with timeouts. From the cycle in
which its own count reaches READ_TIMEOUT, the testbench allows each read 16 cycles to the
sequencer's completion output, two cycles ahead of the completion port and so the 18 of the
interface note, plus 2 for every other job that ends READ_ERROR before it, and fails unless one
read saw all 63 others end first. The longest wait measured was 85 cycles (METRIC
seq_timeout_completion_cycles), inside the 144 of the interface note. With ingest results taken first, every seq unit test also passes
with 15 cycles in place of the 16, and fails with 14 (seq_same_tag_burst, a lone timeout). A bound of 16 cycles plus one per other ending failed at tag 9
(27 cycles).

dispatch_passes closes the cores while seven job requests and a later one fill the queue, opens
the reserved core for the oldest, and sends a member, which passes the other seven, and then a
second member. The testbench counts the decodes given ahead of each waiting request and fails
unless the later job request saw exactly 8 and the second member exactly 7 on the reserved core,
and on any job request passed by a second member. Heavy member traffic follows. It runs with 1,
3 and 4 cores.

Assertions in the units' checkers hold the bounds of that section in every test that binds them:

* the rebuild report's wait, 4 cycles with the report port ready (a_report_bound) and at most
  four reports ahead of it (a_reports_ahead), and no request taken while it waits for room
  (a_no_request_while_report_waits),
* a waiting core request passed only by a member on the reserved core
  (a_passed_only_by_member), and by one at most (a_job_passed_once, a_passed_job_first), at
  most 8 decodes to cores ahead of a job request (a_job_ahead_bound) and 7 to the reserved core
  ahead of a member (a_member_ahead_bound),
* a timer event pending within 10 cycles of its count reaching READ_TIMEOUT
  (a_timer_scan_bound) and taken within 126 cycles in which the completion queue has room and
  no ingest result is taken (a_timer_event_bound),
* no other sequencer event taken while an ingest result is presented (a_result_first), an
  ingest result taken within one cycle of waiting in which the completion queue has room
  (a_result_wait_bound), and the completion queue at two records at most while the completion
  port has been ready since reset (a_fin_queue_level),
* every sequencer event but a timer event taken within 512 cycles in which the completion queue
  has room (a_event_wait).

* the head of the soft job queue passed by one member grant at most while it has a set and a
  job slot (a_job_head_passed_once), a job granted while a member waits only once its head has
  been passed (a_members_first), and a passed head taking the next grant (a_passed_head_next),
* a hard first beat that stays presented passed by one grant per soft-plane set at most
  (a_first_beat_passes),
* a RETRY_ENTRY register read waiting one cycle at most for the table's read port
  (a_table_read_wait), unless an entry is stored or the sequencer reads in two consecutive
  cycles, and the sequencer never reading the table in two consecutive cycles
  (a_table_read_spacing),
* at most 19 bypass packets starting between a decoded packet's first beat and its TLAST while
  data out is ready in every cycle (a_open_decoded_bypass_bound). The release checker counts
  them at the data-out port, so rebuild member reads are not counted. A cycle with data out not
  ready drops the check of the open packet until its TLAST, because the bound does not hold
  for that wait, and the next decoded packet is checked afresh.

release_open_wait sends one decoded release at a time to an idle data-out port, with data out
and the done ports always ready, and meets it with bypass releases every 137 cycles. That is a
130-beat bypass packet and the 7 decoded beats that the interface note gives as the fewest
between two bypass packets, and is closer than the ingest's one codeword per 146 sense beats. A
first pass measures the lag from a request to its first beat on the idle port for each kind,
and each of the eight rounds that follow starts the first bypass packet one beat later into the
decoded packet. The testbench counts the bypass packets that start inside each decoded packet
at the data-out port, fails above 19, and fails unless one packet had 19. The rounds with one
to three decoded beats ahead of the first bypass packet reached 19 and the others 18 (METRIC
release_open_packet_bypass_max). On a copy of the test with 136 cycles between bypass
releases (6 decoded beats), 20 and 21 bypass packets started inside one decoded packet, and
both the testbench and the checker failed. The bound therefore rests on the spacing of the
bypass releases at the unit's port, which the output engine does not enforce.

seq_member_pass holds both soft-plane sets with long soft decodes while a job waits at the soft
step, and lets a rebuild member reach its soft step behind it, then the stripe's second member.
The testbench counts the member soft reads issued while the oldest waiting job has a job slot
free in its own slot model, and fails on more than one and unless one was seen. The second
member reached its soft step while a set was still held and went after the job.

seq_passed_head builds the corner in which a member joins its queue while the job head's grant
event is presented. The testbench holds chosen decode and release results and lets them go
together, so the sequencer takes a burst of results, one per cycle, ahead of the grant. In the
first burst a release frees a set for the waiting head and the first member's sticky decode
fails among four more results, so the member joins while the head's grant waits and then
passes the head. Hard jobs then take every job slot before that member's release frees its set,
and a second burst frees a job slot and fails the second member's sticky decode in the same
way. The test fails unless both members joined while the head's grant event was presented, on
more than one member soft read issued while the head had a job slot free, and unless the soft
reads came in the order of the interface note: the parent, jobs 41 and 42, the first member,
the head and then the second member. On the earlier rule, in which members always went first,
it failed with the head passed twice and the second member read ahead of the head.

seq_member_soft_first turns SOFT_EN on between the parent's failed walk and its member's, so the
member is the first soft read after reset and finds the job queue empty. The test fails unless
the member's soft read is issued and the rebuild completes. It was written for mutant M54, which
starts the wait queues with the pass flag set and survived the other sequencer tests.

seq_first_beat_passes fills every job slot with long decodes, two of them soft decodes holding
both sets, with two more jobs waiting at the soft step, and then sends a hard read whose first
beat waits. The ingest model looks up nothing else while the beat waits, as the sense stream
would. The testbench counts the soft reads issued between the beat's first RETRY answer and its
acceptance, and fails on more than two and unless it saw two.

seq_event_wait lets 56 lost reads reach READ_TIMEOUT together while four decodes end and
release, and presents a new job 200 to 207 cycles after the timer count starts, in eight
rounds, with the completion port always ready. The testbench counts the cycles in which the new
job is presented and not taken, fails above 512, and fails unless the longest wait saw at least
28 completions. The longest wait measured was 73 cycles behind 55 completions (METRIC
seq_new_job_wait_cycles), inside the 512 of the interface note. The timer events take one
cycle each, with a second, inert event for some reads, and the decode and release results of
the four jobs came among them. The test does not reach the two pending timer events per tag
that the timer bound allows.

seq_clean_result_wait starts 40 lost reads while the timer count stands, so they reach
READ_TIMEOUT in one cycle, and holds the ingest result of a clean read of tag 63 until 0 to 21
cycles after that cycle, in eight rounds. Four more rounds also let three held decode results
and three held release results go with the timeouts, and every other round reads a 2 KiB
codeword. From the cycle in which the clean result is presented, the testbench counts the
cycles to the first cycle of its release request and fails above 6, the sequencer's share of
the 24-cycle budget in the design notes (Budgets). It also fails unless a result met at least
20 pending timer events and at least 4 decode and release results. Every round took 4 cycles
(METRIC seq_clean_release_cycles), with up to 33 timer events and 6 decode and release
results waiting, and in the hard-only build with up to 35 timer events. Against the earlier order, in which timer events went
first and ingest results last but one, every round failed, at 57 to 85 cycles. With ingest
results first and a completion queue of four entries, one round failed at 7 cycles, because
the queue stopped E0 for three cycles after four finish records in a row.

seq_byp_not_behind_decoded holds two decoded releases at the sequencer's decoded release port
with ready low and then delivers twelve clean results. Each release as read must appear at its
own port within 4 cycles of its result being taken, in the order taken. Every one took 4 cycles
(METRIC seq_bypass_release_cycles). On a copy that pushed releases as read into the decoded
release queue, as the design did before, the test saw none of the twelve.

The release_byp_check_queue_full tests keep the check queue full with decoded releases (and BF
requests in ``_bf``) and offer releases as read on their own port at the ingest's spacing, 146
cycles for 4 KiB and 73 for 2 KiB. Each must be taken in the cycle it is offered while at most
one other bypass packet is open, and its first beat must leave 4 cycles after the handshake.
Every one of 60, 40 and 60 offers met both. A decoded release was held at its port at 41 and 39
of the offers of the first two, and the check queue was full at 39 of the offers of ``_bf``. With the release port's ready also waiting for the check queue (a copy, as
mutant M101 plants it) the offers were taken 73 to 146 cycles late.

regs_table_read_wait reads RETRY_ENTRY words 400 times while a sequencer model reads the table
in at most every other cycle, and measures each read from its AR handshake to RVALID. It fails
on a read more than one cycle slower than the reads without sequencer reads (3 cycles) and
unless some read took that cycle more. 166 of the 392 reads beside sequencer reads waited.

The release tests whose names contain ``bf`` add BF release requests beside the sequencer's
releases and the final releases. The testbench holds behavioral result buffers, three per
engine, and fails a read of a buffer that is not held, an output read of a result that did not
pass, and both engines reading one buffer. Pass and flips come from the C model. A pass must
give its verdict before any beat, the model's data, the release done and one buffer free after
the last beat. A failure must give its verdict and the buffer free, and no beat and no release
done. Most failed results (60%) then go to a core under the same tag and slot, as a fallback
does, and every BF test except the reset ones fails unless BF passes, BF failures and a passing
fallback were all seen. Every release test checks the check queue order at the ports against
the testbench's own turn bit: no BF or decoded release is taken while a final one waits, and
when a BF and a decoded release both wait, the kind not taken last goes first (BF after reset).
It also counts the requests taken while each one waits, and fails a wait with more than one
final release or more than one request of the other kind ahead. release_bf_priority
offers a final, a BF and a decoded release in the same cycle in each of 12 rounds, then a BF
and a decoded one, and fails unless a final was taken over each of the other two and a BF over
a decoded release. release_bf_stream (and release_bf_stream_small at Z = 64 with one core and
one engine) offers a BF request in every cycle that its port is free, 400 of them (200), a
decoded release every 100 to 500 cycles, failed BF results going on to a core, and rebuild
rounds with decoded members whose final release comes with a BF and a decoded release in the
same cycle. Data out and the done ports are always ready and nothing is released as read, so
the check engine never holds a verdict, and every wait is checked in cycles against the
interface's Release check order: 146 cycles for a final release and 440 for the others. The
test fails unless a decoded release was taken over a waiting BF one, a BF over a waiting
decoded one and a final over both. On its seed the longest waits were 439 cycles for a BF
release, 440 for a decoded one and 137 for a final one (293 for a decoded one at Z = 64), and
the test fails on a copy of the release checker with the earlier fixed order of BF ahead of
decoded releases. release_bf_stream_backpressure runs the same traffic with data out 40%
ready. The check engine then holds verdicts, so the waits are not checked in cycles there (the
checker still counts only the cycles in which the engine moves), and the requests taken ahead
are. In the coverage build it reached c_bf_fail_waits_for_bf_last_beat 5 times, a failed BF
verdict waiting for a BF packet's last beat, which no other release test reached after the
order changed. release_bf_rebuild had reached it by chance before. The BF reset tests
fail unless a reset hit a held BF result. The cw_buffer tests read through two BF engine ports (one at
Z = 64) beside the cores under the one-agent rule and fail with fewer than 1,000 BF reads
checked or 100 beside a core read.

The bit-flipping engine's testbench holds a behavioural codeword buffer, which answers the
engine's slot reads only in the cycle that the read latency names, and a release reader, which
reads every converged buffer through the check port and then the output port and frees it
after the last data is back. Every read is drawn from the model's channel or set by hand, and
the model's engine decodes it with the same limit and threshold rows. The testbench compares
the converged flag, the iterations and every bit of a converged buffer, and checks that the
result names the lowest buffer free at the handshake. It also checks these rules:

* the load reads slot addresses 0 to 72 of the request's slot in consecutive cycles from the
  cycle after the handshake, and nothing else is read,
* the result comes exactly the model's cycles plus one after the handshake cycle, as the
  architecture's Engine schedule states,
* ready is low while a decode runs and while every buffer is held, and it comes within 8
  cycles when a request waits, a buffer is free and the engine is idle. It may rise in the
  stop test, one cycle before the result, and the lowest free buffer is then judged with that
  result's buffer,
* ready does not change between clock edges, so it follows registered state only,
* a stopped decode frees its own buffer, and a held buffer is never written,
* ready is low in every cycle with ``rst_n`` low, and busy, idle_no_buffer, the result and
  the slot reads from the cycle after.

======================= ======================================================================
Test                    Case
======================= ======================================================================
bf_random_*             noisy reads at one raw BER, back to back, with the check port reading
                        146 columns and the output port 130 as in a release. At 1e-3 it
                        prints the engine time per codeword and fails above 300 cycles
bf_mixed_*              clean reads, single errors, the adjacent parity pair and raw BER 1e-3
                        to 5e-3, at random gaps and with bubbles on the release ports
bf_stop_*               0 iterations, single errors in an information column, column 130
                        and a parity column, the parity pair converging in iteration 6, at
                        the limit and stopped at limits 0, 1, 2, 3 and 31, a bit flipped on
                        a syndrome whose commit has not landed, an iteration-2 flip in flight
                        at a stop, and a stopped decode's buffer taken again while the other
                        two are held
bf_thresholds_*         threshold rows near the reset values with entries of 0 and 7, and
                        limits from 0 to 12
bf_full_*               requests back to back with every buffer held. Ready stays low until
                        one or two buffers are freed, and the waiting requests take the lowest
bf_release_reads_*      both release ports read held buffers in every cycle of a decode, and
                        the decode keeps its result and its occupancy (row DR13 of the design
                        review)
bf_reset_*              reset in the load, in the iterations and in the cycle of a result,
                        with two buffers held and read, and a request offered in the first
                        cycle after reset, which must take buffer 0
bf_reset_random_init    the same from a random initial state of the engine
bf_2k_random_*          noisy 2 KiB reads as in bf_random_*. The check port reads 73 columns
                        and the output port 65, and at 1e-3 the test fails above 150 cycles
                        per codeword. Slot columns past 72 hold random bits
bf_2k_stream_mixed_*    noisy reads of both sizes at random, back to back, with requests taken
                        in the stop cycle of a decode of the other size
bf_2k_mixed_*           as bf_mixed_*, with both sizes at random
bf_2k_stop_*            as bf_stop_*, with 2 KiB reads (the parity pair is columns 69 and 70,
                        and the stale-syndrome and in-flight reads stay 4 KiB)
bf_2k_thresholds_*      as bf_thresholds_*, with 2 KiB reads
bf_2k_full_*            as bf_full_*, with both sizes at random
bf_2k_release_reads_*   as bf_release_reads_*, with both sizes at random
bf_2k_reset_*           as bf_reset_* and bf_reset_random_init, with both sizes at random
======================= ======================================================================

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
core_corner_z256, core_corner_z64  LLR +-15 inputs, APP and q clamp at +-63 and never wrap. A
                                   clean page and a cluster of 32 wrong bits at LLR 15 and
                                   offset 0 bring a check's every message to its limit, and
                                   the test fails if no layer did
core_budget_z256                   256 codewords on one core within 1,229 cycles each
core_reset_z256, core_reset_z64    reset in mid-decode
core_reset_random_z256             reset from a random initial state
core_reset_pulse_z256              one cycle of reset in mid-decode
core_reset_pulse_2k_z64            the same on 2 KiB codewords, a known issue
core_hard_random_z64               hard decodes from a random initial state
core_one_cycle_reset_*             a reset of one cycle from a random initial state, then 2,000
                                   to 4,000 idle cycles with the checkers on, in which the core
                                   must stay ready with no channel read, stall or done, then
                                   hard, heavy and soft decodes bit-exact with the model. Four
                                   seeds at Z = 256 and four at Z = 64, two of each with both
                                   formats
core_*_2k_z256, core_*_2k_z64      the hard, soft, stop and corner cases above on 2 KiB
                                   codewords, bit-exact with the model's 2 KiB decoder. The
                                   check reads 73 columns and the output 65, and a channel
                                   read of a column above 72 fails the test
core_budget_2k_z256                256 2 KiB codewords on one core within 614 cycles each,
                                   with the cycles per iteration and the hazard stalls
core_*_mixed_z256 and _z64         both formats drawn per decode, so a decode of one format
                                   starts while a result of the other is held, also around
                                   resets and from a random initial state
model_test                         code properties, CRC check value 0xE3069283, K, encoder,
                                   rebuild start codeword, policy cases
model_code_table_check             the committed code tables equal a fresh run of the generator
model_bf_test                      the BF engine of the model against a plain reference engine
                                   in the test (decisions, trace and cycles), escapes,
                                   staleness, the dispatch rule and the ladder with BF
model_stats_test                   the statistics reference on fixed and worked examples
================================== ==============================================================

Every core test also checks that a decode's cycles, less its stall cycles, exceed the
schedule's pairs by an amount that depends only on the stop layer. The decoder figures
(2,000 codewords per point, fixed-point against floating-point failures) are measured by
``make fer`` on the model, outside ``make test``.

``make fer`` prints every figure first, then the number of required points met and missed and
the name of each missed one, and it fails if any was missed. These 23 points count:

* hard reads at raw BER 1e-3, mean iterations below 4.3 (the throughput budget)
* hard reads at 4e-3 and soft reads at 8e-3, each 99% within the iteration limit and with
  fixed-point failures at most 1.5 times those of floating point
* the BF engine alone at 1e-3, 99% decoded and a mean of at most 300 engine cycles
* the tier (BF ahead of min-sum) at hard 1e-3, hard 4e-3 and soft 8e-3, 99% decoded each
* 2 KiB codewords: mean iterations at 1e-3 below 4.2, hard 4e-3 and soft 8e-3 at 99% and
  1.5 times, the BF engine alone at 1e-3 and the tier at 1e-3 at 99%
* the QLC ladder at the end-of-life shift, where the sticky read must fail on most pages and
  99% must be recovered without rebuild
* QLC soft reads at 8e-3 with SOFT_DELTA_QLC at reset, 99% and 1.5 times
* the QLC ladder with soft reads, where the walk must leave pages undecoded (else the soft
  read is not measured) and no page may be released wrong

The harder points (hard 8e-3 and soft 1.9e-2 for both formats) and the QLC soft reads at the
TLC step lie beyond the requirements, so they are printed for the record and do not count.

Soft path and rebuild
~~~~~~~~~~~~~~~~~~~~~

These tests take every expected value from the model's escalation policy and TLC channel. The
policy walks each job's ladder when the job is queued and lists its reads, and the channel
sequencer model answers every read, soft senses included, from the same channel. Each read
request is checked against that list (die, kind, entry offsets, SOFT_DELTA), and each completion
against the policy's status, step, reads and flips, whatever the status. A fault planned on a
read turns the policy's result into READ_ERROR at that read's step after that many reads.
Stripes are built in the testbench from the encoder: random codewords on the data dies, and on
the parity die their XOR, with the start codeword added when the data dies are even in number.
An OK rebuild in the policy must give back the codeword that the stripe was built from.

The channel's noise is set per die and block. A search over the noise setting finds the one
whose centre read at zero offsets has the asked raw BER on middle pages, and the log gives the
value it found.

=================================== ===============================================================
Test                                Case
=================================== ===============================================================
top_soft_decode_z256                64 codewords at raw BER 8e-3 of the centre read, Z = 256, one
                                    core, RETRY_LIMIT 0, so a failed hard read goes to the soft read
                                    at the same entry; every data beat, status, step, reads, flips
top_soft_mix_4core                  hard and soft jobs on four cores with back-pressure on data
                                    out, completions and read requests
top_soft_ladder                     retention shift with full retry tables and one LLR table per
                                    retry class: sticky, retry walk and soft step, STICKY read back;
                                    every other job sits at a walk entry set for almost no shift
                                    with raw BER 1.2e-2, so that some soft reads pass
top_soft_fail                       a failing soft read with REBUILD_EN 0 ends UNCORRECTABLE at the
                                    soft step after RETRY_LIMIT + 2 reads; later jobs still run
top_soft_sets_busy                  all 64 jobs active and wanting the soft step (SYN_CEILING 1):
                                    soft reads start in the order of the hard reads' results, and
                                    at most two are between request and last sense at once
top_soft_faults                     on the soft read: a timeout while sense 3 stalls halfway,
                                    short and long packets at senses 0, 3 and 6, a wrong sense
                                    index at senses 0, 3 and 6; READ_ERROR at the soft step, the
                                    later senses counted in STRAY_COUNT, then soft jobs again
top_soft_reset                      reset during sense 3 of a soft read, a stray sense-4 packet
                                    offered from the release and a CONTROL read in the first normal
                                    cycle, then soft traffic
top_sense_index_sweep               a hard read answered with sense index 1 to 6 ends READ_ERROR
                                    and is not stray, with the soft step on
top_hard_stall                      a hard packet whose TVALID stops halfway for three times
                                    READ_TIMEOUT still completes as the model says, because the
                                    timer stopped at its lookup (also on the hard-only build)
top_rebuild_corner                  RETRY_LIMIT 31 from sticky entry 7, a failing soft read, then
                                    rebuild OK at the rebuild step with four clean members, and
                                    with three members that need a decode (flips summed)
top_rebuild_masks                   three, two and one member, members that need the soft step,
                                    and masks without the job's die, with only the job's die and
                                    empty (UNCORRECTABLE at the step of the last read, no member
                                    read)
top_rebuild_member_fail             the middle member UNCORRECTABLE, an erased member, a member read
                                    lost and timed out (READ_ERROR), and a parity page from another
                                    stripe, released OK with the model's wrong codeword
top_rebuild_table_full              64 jobs active on four cores with eight rebuilds among decodes
                                    and soft reads, every job done within the cycle watchdog
top_rebuild_order                   two, then three jobs reaching rebuild close together: member
                                    reads of one rebuild never interleave with another's, and
                                    rebuilds start in the order the jobs' own reads ended
top_soft_member_first               a rebuild member whose hard read fails while jobs wait for a
                                    plane set gets the next soft read ahead of them
top_rebuild_reset                   reset with four decodes pending and a rebuild between member
                                    reads, a stray packet offered from the release and a
                                    STRIPE_MASK read in the first normal cycle, then traffic with
                                    rebuilds
=================================== ===============================================================

The ``*_no_rebuild`` tests run the soft tests on the build without rebuild
(``dv/top/tb_top_no_rebuild.f``). There, top_soft_fail also asks for REBUILD_EN, which reads 0,
and the job still ends at the soft step. The ``*_no_soft`` tests run the rebuild tests on the
build without the soft path (``dv/top/tb_top_no_soft.f``), where the job and its members skip the
soft step. top_sense_index_sweep_hard_only runs the sweep on the hard-only build, where a job
whose hard read fails ends UNCORRECTABLE at the sticky step with no soft read.

Some checks are weaker than the rule they stand for:

* A plane set is held until the soft read's decode and release are over, which the ports do not
  show. top_soft_sets_busy counts a soft read from its request to the TLAST of its sense 6 only.
* The time a job reaches rebuild is not seen at the ports either. top_rebuild_order makes every
  own read fail at its last packet without a decode (zero syndrome, failing CRC), so the order of
  those packets is the order of arrival.
* top_rebuild_reset takes a job whose single read has arrived and whose model result is a decode
  as a decode pending. It asks for four of them, which does not show that all four cores are busy.
* No test makes the final release check of a rebuild fail. When every member passes its own
  check, the rebuilt codeword is a valid codeword with a passing CRC, because the code and the
  CRC are linear and the start codeword corrects the CRC for an even member count. A member from
  another stripe is therefore released OK with wrong data, which top_rebuild_member_fail shows.

Coverage
--------

``make coverage`` runs the tests named in ``dv/coverage_tests.txt`` in Verilator, each with the
seed and plusargs of its line in the test lists, and measures line and branch coverage of
``rtl/*.v`` and the cover points below. It runs in CI after ``make test``. Every test of the
lists passes in the simulator in ``make test``, so the coverage step does not run them all a
second time. ``make coverage-all`` runs every ``sim`` line of every list in the same way, and
``make coverage-select`` also chooses the list again from that run and writes it:

* Each passing test's data gives the points of the design that it hit. A point is a line or
  branch point of Verilator's data, named by its file, line, column and kind but not by its
  instance, or a cover point. The merged report's lines and branches follow from these points,
  so a list that hits every point gives the same report as every test.
* Tests are taken one at a time, each time the one with the most points not yet hit per CPU
  second. A test's cost is the CPU time of its run, plus the CPU time of its testbench's build
  if no test chosen before it uses that build.
* This stops when the chosen tests hit every point that all the tests hit together. A chosen
  test whose points the others also hit is then dropped, the dearest first.
* The list's header gives the counts and the CPU times of all the tests and of the chosen ones.

The list goes stale when the RTL or the tests change, so ``make coverage-select`` is run again
with every such change and its list committed with it. The coverage step still fails on any
goal below (90% of lines and of branches, every cover point) that the list misses, and on a
name in the list that is not a ``sim`` line of the test lists. ``dv/coverage.py`` does the
work:

* It builds each pair of testbench top and file list that its tests use once, at ``-O1``. There
  are ten top-level pairs (``pls_tb_z64_c1``, ``pls_tb_z64_c4``, ``pls_tb_z256_c1`` and
  ``pls_tb_z256_c4`` on the file lists that the top-level list uses) and 30 unit and core pairs.
  In one trial at ``-O0`` a top-level build took 11% less time and a run ten times as long, so ``-O1``
  stays. Verilator converts each build
  to C++ on one core, and ``make`` then compiles it on several, so that conversions overlap with
  compiles. ``JOBS`` is the number of cores for the builds and the runs together. A compile
  starts on half its cores when no more are free.
* Cores go first to the step with the longest expected path to its end: a build step's path is
  the build and the longest run of its testbench, and a run's is the run. The long runs thus
  start early and do not end the target alone. The expected times come from the last run in
  the same build folder, else from ``dv/coverage_times.txt`` (the times of an earlier whole
  run), else from a guess. ``make test`` starts its longest tests first, by the times of its
  own last run or else by these.
* Verilator's runtime library (``verilated.cpp`` and the coverage, DPI, thread and timing files)
  is compiled once for each distinct set of compile commands and copied into every build
  folder, where ``make`` links it as it is. The commands come from a dry run of the build's own
  makefile, so the objects are exactly those that the build would compile itself.
* Verilator's logic deduplication is turned off (``-fno-dedup``). It merged nothing in these
  testbenches and took about 250 s of each top-level conversion. The C++ it writes is the same
  with and without it.
* The top-level test program runs each test in a fork of its own, so that Verilator makes one
  coroutine of each test. Most of a top-level build's C++ is these coroutines, so each build
  compiles only the tests that its own lines run. It is given a copy of ``pls_tb_tests.svh``
  whose dispatch leaves out the one-line items of the other tests, found first on the include
  path. Every line of the lists still runs, and a name that the copy lacks ends in the
  dispatch's default and fails.
* Only the design is instrumented. The testbenches, the bound checkers and the generated code
  table carry no line coverage, and the checkers and the port checker carry the cover points.
* The testbenches are built with ``--x-initial unique --x-assign unique``. A line with
  ``random=MODULE`` runs with ``+verilator+rand+reset+2`` and its seed, so it starts from a
  random state drawn from the seed, and every other run starts from zero. Verilator draws the
  random start for every variable of the model, the testbench's own included, and not for the
  named module alone, so the same seed gives another start state than in the simulator of
  ``make test``.
* It merges the data of the passing runs with ``verilator_coverage``, leaves out the lines of
  ``dv/coverage_exclusions.txt``, and writes ``build/coverage/coverage.txt`` (per file and in
  total, and the ten weakest files), ``build/coverage/missed.txt`` (every line and branch not
  reached) and ``build/coverage/covers.txt`` (the hit count of every cover point).

The target fails on a testbench that does not build, a test that does not pass (a test listed
in ``dv/known_issues.txt`` is reported and does not fail it, as in ``make test``), a file of
``rtl/`` that no testbench builds, an exclusion that matches no measured line, a cover point
that is never hit, and below 90% of lines or of branches in total.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` holds every exclusion with its reason. The bound checkers and the
generated code table are not instrumented, and the bodies of the constant functions that build
the CRC matrices in ``pls_crc32c.v`` and ``pls_encoder_crc.v`` are left out, because they run
once at elaboration and Verilator counts them without ever running them. Verilator's
``coverage_off -file`` misses the second and later inclusions of a header, so the target reaches
the code table through a wrapper of the same name in its build folder that turns coverage off
around it.

Results
~~~~~~~

``make coverage-select`` ran on this revision on the eight-core machine with five jobs, beside
other work, in 2,639 s. All 42 builds built, the last 2,517 s after the start, and a top-level
build took 562 to 1,705 s under that load. The target took 11,404 CPU-s: conversion 649 s, the
runtime library 41 s, the C++ compiles 4,703 s and the 370 runs 6,010 s, the longest being
top_bf_throughput_4e3 (437 s of wall time). 369 tests passed and top_duplicate_wrap failed as
its known issue. An earlier run on the cell-mode register file failed most top-level tests in
Verilator alone, on the sticky properties of the register file's checker, which had been folded
into a generate over the two modes. The checker has one property per table again.

With the 2 KiB codewords, a run of every test reached 3,434 of 3,442 lines and 4,122 of 4,131
branches of ``rtl/`` after the exclusions (99.8% each), and 178 of 178 cover points; the lines
missed are in ``pls_bf_ctrl.v`` and listed in ``build/coverage/missed.txt``. Six testbenches failed
in Verilator alone on that run (a loop variable that Verilator keeps static, a failure report
called from a function, and a statistics test whose draws missed a saturated sum in Verilator);
they were fixed, their tests run again into the same data and the list chosen from the whole.
``pls_ldpc_top.v`` counts only its reset register. The 37 tests of the list, on 16 of the 47
testbenches, hit every point that all 514 passing tests hit, and by the full run's CPU times the
list costs 2,744 CPU-s against 17,038 for every test. The two-core CI runs of the coverage step are given under CI below.
The hit count of every point is in ``build/coverage/covers.txt``.

Lines not reached
~~~~~~~~~~~~~~~~~

The last run before this revision missed a few lines and branches. Each now has a test or was
removed as dead:

* Given a test: the rebuild unit's waits for the member start, the final release and the done
  queue (rebuild_directed now holds each handshake), and a rebuilt codeword that fails its
  check (rebuild_directed), the accumulator reading a column that no member wrote
  (rebuild_unwritten, rebuild_unwritten_small), a failure event that finds its read already
  ended (seq_fail_after_end), ID_RETIRE in the cycle of a command for its tag
  (seq_retire_same_cycle), the read-ahead of a first beat's lookup in the cycle that the timer
  abandons its read and ID_RETIRE names its tag (seq_lookup_meets_command), and the carry of
  STATS_SEQUENCE into its high half (stats_sequence_carry, 65,536 intervals of one codeword).
* Excluded with its reason in ``dv/coverage_exclusions.txt``: the BF engine's constant
  function of its group table, which runs at elaboration. The default arm of the register
  file's control-space read decode, which no address reached, was excluded until the read mux
  moved to ``pls_regs_read.v``, which selects the control registers by comparing each word
  index and has no default arm.
* Removed as dead: the default items of the state case statements of the core, the rebuild unit
  and ingest, which only a random start state reached. The idle item now also takes the spare
  encodings and goes to idle, as the default item did. The default item of the sequencer
  decision's event case is gone too, because the eight event kinds fill its selector and the
  item only set a value that is assigned ahead of the case.

The rewritten case statements were compared with the old ones by Yosys's equivalence check. The
rebuild unit was proved equal, and ingest at Z = 64 with and without ``PLS_NO_SOFT`` with its
RAMs as black boxes. For the core at Z = 64, 25,722 of 25,817 signals were proved equal, the
state register among them, and 95 registers that load from the code table's lookups were left
undecided. The sequencer's case was not given a proof.

Cover points
------------

Every cover point is a named SVA cover property, read from the coverage data by the target.
Cover points on internal signals stand in the section ``COVER POINTS`` at the end of each bound
checker in ``rtl/sva``, and those that need several units at once in the port checker of the
top-level testbench, which reads the sequencer, the cores and the rebuild unit through the
hierarchy. Verilator folds the instances of one point together, so c_rail_high and c_rail_low
count the APP values and the variable-to-check values as one point, and c_all_cores_busy counts
the one-core builds with the others. core_corner_z256 and core_corner_z64 compare both against
the model at the rails.

A testbench cannot read a cover count in Verilator, so a directed test aimed at a point keeps
its own count of the same condition and fails when its case was not reached. This holds on
every seed of the lists.

========================================== ================== ==================================
Cover point                                Checker            Case
========================================== ================== ==================================
c_ok_sticky, c_ok_retry                    sequencer          a completion of each status at
                                                              each step that the interface
                                                              note allows. ERASED never comes
                                                              at the rebuild step, because a
                                                              member that ends ERASED fails the
                                                              rebuild
c_ok_soft, c_ok_rebuild                    sequencer          the same
c_erased_sticky, c_erased_retry            sequencer          the same
c_erased_soft                              sequencer          the same
c_uncorrectable_sticky, _retry             sequencer          the same
c_uncorrectable_soft, _rebuild             sequencer          the same
c_read_error_sticky, _retry                sequencer          the same
c_read_error_soft, _rebuild                sequencer          the same
c_one_read, c_two_reads                    sequencer          a completion after one and after
                                                              two reads
c_thirty_three_reads                       sequencer          a completion after the sticky
                                                              read, 31 retries and a soft read
c_weight_at_ceiling                        sequencer          a hard read of weight SYN_CEILING
                                                              is decoded
c_weight_above_ceiling                     sequencer          weight SYN_CEILING + 1 fails the
                                                              step without a decode
c_zeros_at_erased_threshold                sequencer          a first sense whose zero count is
                                                              ERASED_THRESHOLD
c_zeros_above_erased_threshold             sequencer          the same, one above
c_erased_page                              sequencer          a read ends the job ERASED
c_table_end_soft_fail_rebuild              sequencer          a job that walked RETRY_LIMIT 31,
                                                              the whole table, fails its soft
                                                              read and asks for rebuild
c_no_read_id                               sequencer          NO_READ_ID is raised
c_hard_packet_waits_for_slot               sequencer          RETRY for a hard packet while
                                                              slots 0 to 6 are held
c_grant_takes_slot_ahead_of_first_beat     sequencer          RETRY because the head of the
                                                              wait queue claims the only free
                                                              slot
c_timeout_while_sense_stalled              sequencer          a timeout abandons a read while
                                                              the sense port is back-pressured
c_fail_event_after_read_end                sequencer          the failure event of a read that a
                                                              bad-length result already ended
c_tag_events_one_cycle_apart               sequencer          events of one tag decided one
                                                              cycle apart
c_tag_events_two_cycles_apart, _three_,    sequencer          the same, two, three and four
_four_                                                        cycles apart
c_forward_from_write_back                  sequencer          the decision takes its row from
                                                              each forwarding source
c_forward_from_held_copy                   sequencer          the same
c_forward_from_last_write                  sequencer          the same
c_table_read_left_out                      sequencer          the table read is left out while
                                                              the write stage writes the tag
c_header_accept, c_header_drop             read-ID table      each header answer
c_header_fail, c_header_retry              read-ID table      the same
c_late_packet_abandoned_read               read-ID table      a packet of an abandoned read is
                                                              looked up
c_packets_due_reach_zero                   read-ID table      the last packet due of an
                                                              abandoned generation
c_retire_abandoned_ids                     read-ID table      ID_RETIRE of a tag with packets
                                                              due
c_retire_meets_lookup                      read-ID table      ID_RETIRE in the cycle of a lookup
                                                              of its tag
c_retire_meets_command                     read-ID table      ID_RETIRE in the cycle of a
                                                              command for its tag
c_lookup_meets_command                     read-ID table      a first beat is read ahead for
                                                              its lookup in the cycle of a
                                                              command for its tag
c_lookup_meets_command_retire              read-ID table      the same, with ID_RETIRE of the
                                                              tag in that cycle
c_all_slots_busy                           soft slots         all eight slots held
c_sets_busy_job_waits                      soft wait queues   both plane sets held and a job
                                                              waiting
c_member_ahead_of_older_job                soft wait queues   a member granted a set while an
                                                              older job waits
c_member_ahead_of_older_decode             dispatch           the reserved core takes a member
                                                              queued behind an older job
c_all_cores_busy                           dispatch           every core holds a request it has
                                                              taken and not reported
c_fallback_ahead                           dispatch           a fallback goes to a core while a
                                                              later arrival waits for one
c_three_fallbacks                          dispatch           two engine fallbacks and a failed
                                                              verdict in one cycle
c_core_and_engine_issue                    dispatch           a core and an engine are chosen in
                                                              the same cycle
c_parity_only_decode                       release            a decoded codeword passes its
                                                              check with every flipped bit in a
                                                              parity column
c_bypass_between_decoded_beats             release            a bypass packet starts while a
                                                              decoded packet is open
c_fairness_holds_bypass                    release            the fairness rule holds a waiting
                                                              bypass packet back
c_fairness_starts_decoded                  release            the same rule starts a decoded
                                                              packet
c_two_packets_open                         release            a bypass and a decoded packet are
                                                              open at once
c_open_decoded_bypass_bound                release            the 19th bypass packet starts
                                                              inside a decoded packet, with data
                                                              out ready since its first beat
c_byp_past_waiting_decoded                 release            a release as read is taken while
                                                              a decoded release waits at its port
c_byp_and_decoded_taken                    release            a release as read and a decoded
                                                              release are taken in one cycle
c_bf_pass_done                             release            a BF result is released and done
c_bf_fail                                  release            a BF check fails
c_bf_fail_waits_for_bf_last_beat           release            a failed BF verdict waits for a
                                                              BF last beat
c_decoded_waits_for_bf                     release            a decoded release waits for a BF
                                                              release on its turn
c_bf_waits_for_final                       release            a BF release waits for a final
                                                              release
c_bf_waits_for_decoded                     release            a BF release waits for a decoded
                                                              release on its turn
c_bf_and_decoded_wait_for_final            release            a final release is taken while a
                                                              BF and a decoded release wait
c_stop_converged                           core control       the monitor stops on a clean pass
c_stop_max_iter                            core control       the monitor stops at MAX_ITER
c_stop_stall                               core control       the monitor stops on a stalled
                                                              syndrome weight
c_max_iter_zero                            core control       a decode given MAX_ITER 0 stops at
                                                              the limit after one iteration
c_stop_converged_2k                        core control       a 2 KiB decode stops on eight
                                                              clean layers
c_check_message_at_limit                   core control       a check whose smallest magnitude
                                                              is 31, so that every message is
                                                              at its limit
c_rail_high, c_rail_low                    saturation         an APP or variable-to-check value
                                                              reaches +63, and -63
c_hazard_stall                             issue sequencer    a layer-overlap hazard stall
c_stall_2k                                 issue sequencer    a hazard stall in a 2 KiB decode
c_read_while_other_loads                   codeword buffer    a core reads one plane set while
                                                              the other loads
c_read_unwritten_column                    accumulator        the check engine reads a column
                                                              that no member wrote
c_new_job_waits_for_event                  sequencer          a new job waits while E0 takes a
                                                              higher event
c_timer_event_waits_long                   sequencer          the timer event of tag 63 waits
                                                              32 cycles or more
c_member_passes_job_with_room              soft wait queues   a member grant passes the head of
                                                              the job queue while it has a set
                                                              and a job slot
c_passed_head_before_member                soft wait queues   the passed head of the job queue
                                                              is granted while a member waits
c_first_beat_passed_per_set                sequencer          a waiting hard first beat passed
                                                              by a grant on each soft-plane set
c_table_read_waits                         registers          a RETRY_ENTRY read granted after
                                                              waiting one cycle for a sequencer
                                                              read
c_member_waits_for_passed_job              dispatch           a member waits on the reserved
                                                              core for a passed job request
c_timer_waits_for_result                   sequencer          a timer event waits while E0
                                                              takes an ingest result
c_refusal_waits_for_report                 rebuild            a rebuild request waits while a
                                                              finished report is not yet queued
c_report_waits_for_room                    rebuild            a finished report waits for room
                                                              in a full done queue while a
                                                              request is presented
c_report_behind_full_queue                 rebuild            a finished report leaves behind
                                                              the four reports queued at its end
c_interval_meets_control_write             statistics         an interval closes in the cycle
                                                              of a STATS_CONTROL write
c_snapshot                                 statistics         a snapshot is taken
c_snapshot_saturated                       statistics         a snapshot with a saturated sum
                                                              is taken
c_clear_meets_codeword                     statistics         a clear meets a counted codeword
c_write_meets_read                         registers          a write takes effect in the cycle
                                                              a read of the same register takes
                                                              its value
c_error_set_meets_clear                    registers          an ERROR bit is set by its event
                                                              and cleared by W1C in one cycle
c_sticky_collision,                        registers          firmware and the sequencer write
c_sticky_qlc_collision                                        one STICKY or one STICKY_QLC
                                                              entry in one cycle
c_bf_three_fallbacks                       registers          three fallbacks counted in one
                                                              cycle
c_bf_clear_meets_count                     registers          BF_FALLBACKS cleared in a cycle
                                                              with fallbacks
c_bf_pass                                  sequencer          a passing bit-flipping result
                                                              ends a job's decode phase
c_framing_early_last                       encoder            TLAST before column 129
c_framing_missing_last                     encoder            no TLAST on column 129
c_framing_drop_ends                        encoder            a dropped packet ends
c_timeout_mid_hard_packet                  port checker       a hard read's timer expires while
                                                              its packet is open
c_timeout_mid_soft_packet                  port checker       a timeout abandons a soft read
                                                              whose packet is open
c_reset_cores_and_members                  port checker       reset while all four cores decode
                                                              and a member ladder of a rebuild
                                                              runs
c_offer_at_reset_release                   port checker       an input offered in the first
                                                              cycle with ``rst_n`` high
c_reset_one_cycle                          port checker       one cycle of ``rst_n`` low
c_sense_stalled, c_data_stalled            port checker       a stream port stalled
c_cpl_stalled, c_wr_in_stalled             port checker       the same
c_wr_out_stalled                           port checker       the same
c_axil_read_stalled                        port checker       RVALID held against RREADY low
c_back_to_back                             BF engine          a request taken while the engine
                                                              decodes the previous one
c_all_held                                 BF engine          a request waits while all three
                                                              buffers are held
c_not_converged                            BF engine          a result that did not converge
c_release_both                             BF engine          the check and the output engine
                                                              read the buffers in one cycle
c_bf_buffers_full_waiting                  port checker       a BF request waits with every
                                                              engine's buffers held
c_bf_check_fail                            port checker       a BF result fails the release
                                                              check
c_bf_check_fail_cores_busy                 port checker       the same while every core decodes
c_class_mode_while_active                  registers          a CLASS_MODE bit written while
                                                              its class has an active job
c_ext_staged_committed                     registers          extension words stored by a
                                                              word-1 write
c_ext_cleared_then_plain_commit            registers          a word-1 write after the staging
                                                              was cleared by the previous one
c_commit_over_ext_entry                    registers          a release 1.0 write over an entry
                                                              with nonzero levels 8 to 15
c_ext_partial_strobe                       registers          a partial-strobe extension write
c_seq_bypass_ext                           registers          a sequencer read of the entry being
                                                              written, with extension levels
c_qlc_job, c_mixed_modes                   job tracker        a QLC job active, and TLC and QLC
                                                              jobs active at once
c_mode_changed_while_active                job tracker        a class's mode changed while one of
                                                              its jobs is active
c_all_classes_active                       job tracker        a job of every class active
c_qlc_read, c_qlc_member_read              sequencer          a QLC read request, and one of a
                                                              rebuild member
c_tlc_read_upper_levels_zeroed             sequencer          a TLC request whose entry holds
                                                              nonzero levels 8 to 15
c_qlc_sticky_write                         sequencer          an OK completion writes STICKY_QLC
c_byp_passes_held_rel                      sequencer          a release as read leaves while a
                                                              decoded release is held at its port
c_qlc_member_start                         sequencer          a member of a QLC parent starts
                                                              where the member die's TLC and QLC
                                                              entries differ
c_fmt2k_read, c_fmt2k_soft_read            port checker       a 2 KiB read request, and a 2 KiB
                                                              soft read
c_fmt2k_read_cw7                           port checker       a 2 KiB read of codeword 7
c_fmt2k_member_read                        port checker       a rebuild member read of a 2 KiB
                                                              job
c_fmt2k_ladder_soft                        port checker       a soft read of a 2 KiB job seen by
                                                              the channel sequencer
c_fmt2k_sense_73, c_fmt2k_sense_146        port checker       a 2 KiB read answered with 73 and
                                                              with 146 beats
c_fmt4k_sense_73                           port checker       a 4 KiB read answered with 73 beats
c_fmt2k_data_65                            port checker       a 65-beat data-out packet
c_fmt2k_write, c_fmt2k_write_framing       port checker       a framed 2 KiB write-path packet,
                                                              and one with the framing flag
c_fmt4k_write_framing_73                   port checker       a 73-beat 4 KiB write-path packet
                                                              with the framing flag
c_fmt2k_write_ns, c_fmt_job_ns             port checker       a nonzero namespace on the write
                                                              path and on a descriptor
c_fmt_ns_write_active                      port checker       NS_FORMAT changes a namespace with
                                                              a job active
c_fmt_ns_write_write_path                  port checker       NS_FORMAT written inside a
                                                              write-path codeword
c_fmt_mixed_interval                       port checker       a statistics interval of both sizes
                                                              closes
c_fmt_reset_mixed                          port checker       reset with jobs of both sizes in
                                                              flight
c_fmt_bypass_over_bypass                   scoreboard         a bypass packet opens inside
                                                              another bypass packet
c_fmt_three_open                           scoreboard         two bypass packets and a decoded
                                                              packet open at once
========================================== ================== ==================================

The hazard stall is never reached with the generated column order of either format, so it is
hit only by the issue sequencer's own tests (core_issue_stall_short, core_issue_stall_long and
their 2 KiB runs). A hard read's timer
stops when the lookup of its only packet is accepted, so the interface note rules out an abandon
of a hard read whose packet is open. c_timeout_mid_hard_packet therefore asks for the timer's
expiry while the packet is open, which the note allows in the 16 counted cycles after expiry,
where the outcome is free. top_hard_stall shows the other side, a hard packet stalled for three
times READ_TIMEOUT that still completes.

Murphi models
-------------

``make model`` runs both models with rumur, compiles the verifiers with ``-O2 -mcx16`` and fails
on any error, deadlock, liveness violation or a run past five minutes. Fields that a state does
not use are undefined, so equal states are stored once.

The ladder model (``dv/murphi/ladder.m``) holds two tags, one of which runs two jobs, the
sequencer, the ingest with its header lookup, two job slots and the member slot, one soft-plane
set with its wait queue, the rebuild unit with its queue and one member, two cores of which the
last takes members first, one bit-flipping engine, and the release checker. The channel holds up
to three packets and loses, delays and reorders them between reads, and it duplicates one packet
per run. Outcomes of reads, decodes and checks are chosen freely. It checks that no job has two
reads outstanding, every job completes exactly once within the read bound, no decision or
release uses data of another read, no late packet is taken for a later read, members use the
member slot, one rebuild runs at a time, only hard reads of a job's own die reach the engine, a
decode request keeps its place in the queue until a core or a passing engine result ends it, no
state is stuck, and from every state every job can still complete. The engine's result buffers
are not modelled, because two tags never hold all three. It leaves out the retry walk (its
transitions repeat the sticky read's), uses two generations instead of four and two senses per
soft read instead of seven, and does not model reset, timing, data or the duplicate-descriptor
path. Duplicates are delivered only while their read is outstanding, and a duplicate still in
flight when its ID is issued again is removed, because the interface excludes both (row M2 of
the design review).

The pipeline model (``dv/murphi/seq_pipe.m``) follows the sequencer as built, cycle by cycle: E0
arbitration in the event order, the state-table RAM that returns the old row, the read left out
when E2 writes the same tag, E1 with its three forwarding sources, the hold while the event's
tag is looked up, E2, the read-ID table with its lookup, the slot and set allocator with its
packets in flight, and the two wait queues with the claim and the grant event. The channel,
ingest, timer, cores, release checker, rebuild unit and firmware answer after any delay. A
passing bit-flipping result may take the place of a decode result for a hard read of the job's
own die. It holds two tags, two generations, two senses per soft read, two job slots and the
member slot, one soft-plane set, two pending ingest results, at most three jobs per run and one
member per rebuild. It checks that every E1 decision sees the row that the events before it
left, field by field, that a slot or set is taken only when free and released only by its
holder, that a grant finds its job waiting, and that every job can complete. For the wait
queues it checks that each grants in push order and that a member goes first, except that a
member grant made while the job at the head had a set and one of the job slots free passes
that head, which then has the next grant. A head is therefore passed by one member grant at
most. The passed-head flag is modelled as the sequencer sets and clears it. It leaves out the
retry walk, malformed and duplicated packets, ID_RETIRE, bad packet lengths, erased pages,
failed releases, refused rebuilds, the finish and member-report queues with their stall, and
the read-request queue. The forwarding paths it reaches are in the design notes (Recovery
sequencer).

At this size a member grant passes a job head, but no later member can meet the passed head.
That needs a second member of the stripe and a third tag that holds the only free job slot
while the second member reads, because the head otherwise takes the set that the first member
frees before the second member reaches its queue. With three tags, one job slot, a job queue
of three and two members per rebuild (the constants ``TAGS``, ``JOB_SLOTS``, ``WAIT_DEPTH``
and ``MEMBERS``), the model reaches that case, and no assertion or invariant fails while it
explores about 17.3 million states in two minutes. With the earlier select, in which members
always went first, it fails "member granted ahead of a passed job head" on a trace of 83 steps
(51 clock cycles). The liveness check at that size still had 13.7 of 16.8 million constraints
open after five minutes, so ``make model`` runs the smaller size, and the second member at a
passed head is left to seq_passed_head and the proof of ``pls_seq_wait``.

============ =============================== ==========================
Model        States                          Run time (``make model``)
============ =============================== ==========================
ladder       5,767,410                       140 s
seq_pipe     3,862,092                       125 s
============ =============================== ==========================

Counterexamples and their tests:

========================================================= ===================================
Counterexample                                            Test
========================================================= ===================================
ID_RETIRE while a late packet waits at the ingest (M1)    top_id_retire_presented
a duplicate outlives its generation (M2)                  top_malformed, top_duplicate_wrap
failing packet counted as a due sense (M3)                top_sense_index_fail
row read in the write cycle of the same tag (M4)          top_same_tag_events
soft reservations hold every job slot (M5)                top_slots_contend, top_soft_sets_busy
a read ID issued again while a result of its last use     seq_stale_result
waits at the ingest (M6)
========================================================= ===================================

Mutants
-------

``dv/mutants/mutants.tsv`` holds the one-line faults, deliberate test bugs that are applied to a
copy of the RTL and never to the product. ``dv/mutants/draw.py`` draws the lines with shuf from a
fixed seed, half in control units and half in datapath units, and picks each fault from a fixed
list of operators. Rows M01 to M30 were drawn over the first eight units and rows M31 to M38
over the rebuild unit, the statistics unit, the soft planes and the encoder. Each row was
committed before it was first run. A row follows its text when edits above it move the line.
Rows M28, M30, M34 and M36 have left the table because their lines are gone: the codeword
buffer's bin select was rewritten for the soft planes, the statistics maximum for the split
counters, and the soft planes' read address when its hit and address were registered. Where a
row's text stands more than once in its file, its line number picks the place, so the line
numbers of moved rows are kept up to date (M19 and M35 each have a twin in the other branch or
bank).
``make mutants`` runs every row against the tests it names, and CI runs the same set. Each row
gets a copy of the tree with its fault, and each of its testbenches is compiled once to tell a
build error from a kill. The test lines of all rows then share one pool of ``JOBS`` runs, the
shortest first, and a row is caught when one of its tests fails by a check of its own, other
than a test listed as a known issue. Such a check is a FAIL line of the testbench, its cycle
watchdog included, or a failed assertion or ``$error`` of a testbench or bound checker. A test
that fails without one (a build error in the run, a crash, a model library that does not load)
or that reaches the runner's wall-clock limit is an error of its row, which then fails the
target unless another test catches it. Once a row is caught, its tests that have not started are left out, because the
row's verdict cannot change. A row that survives has run every test of its list. A row whose line
is gone fails the target until it leaves the table, and a survivor gets a new test, a proof
that it is equivalent, or a waiver with its reason in ``dv/mutants/waivers.txt``, at most two in
all. A survivor named in ``dv/mutants/equivalent.txt`` with a proof of ``dv/mutants/proofs/``
runs that proof on its copy once its tests have passed. The proof's harness instantiates the
unit and a copy of it with the fault under another name, and SymbiYosys must show that their
outputs agree in every cycle after reset. A proved row passes the target and is reported as
equivalent, and a proof that fails or gives no answer fails it. Rows M47 to M52 were drawn
with ``--since`` over the lines that the bounded check queue, the reserved core rule and the
rebuild done queue added. Row M53 was drawn with ``--files rtl/pls_release_out.v``, which keeps
the draw to the named files of a unit, over the output engine's lines. It stops the decoded
column count, and release_parity_only_small and release_small caught it first. Run alone on
the same copy, release_open_wait failed too, with a_open_decoded_bypass_bound among the failed
assertions. Rows M54 and M55 were drawn with ``--since`` over the lines of the passed-head rule
of the soft wait queues. M55 was caught by seq_passed_head. M54 survived its first run and is
caught by seq_member_soft_first, which was added for it. Row M56 was drawn with ``--since`` over
the encoder's framing register and was caught by encoder_patterns_z64 and encoder_rate_z64.
Rows M57 to M62 were drawn with ``--since`` over the lines that the cell modes added to the
register file, the sequencer's read-out and the job tracker (the draw found only one candidate
line in the sequencer). All six were caught. M57, M59 and M60 have since left the table, because
the register file's address decodes were rewritten from the map's base addresses and the
read-out's width name was renamed. Rows M63 to M66 were drawn with ``--since`` over those
rewritten lines, the read channel that moved to ``pls_regs_read.v`` and the read-out (the job
tracker had no candidate line). M65 sets the retry table's word-0 staging to all ones at reset.
It survived its first run, and regs_written now writes word 1 alone after reset and requires
zero levels 1 to 4, which catches it. M62 sets the job tracker's mode flags to 1 at reset.
The flags are written at every accepted descriptor before they are read, so at first no test
saw it, and the job tracker's checker now asserts that a reset cycle clears them
(a_mode_reset), as it does for the other control state it checks. M09, M11 and M64 stand twice
in their files of the register file, and their line numbers follow the moved lines. When the
core, the sequencer and the register file were split into more modules, rows M01, M02, M11, M12,
M58 and M66 moved with their lines, with the same old and new text. Rows M67 to M74 were drawn
with ``--since`` over the lines that the splits and the QLC soft step added in the three units,
and M75 with ``--files rtl/pls_seq_read_out.v`` over the read-out's soft step. All nine were
caught, M69 (the SOFT_QLC write decode) by regs_header and M75 (the step of a hard read) by the
sequencer's timeout tests. M74 makes phase 2 write bank A without a valid pair, which the core's
checkers fail from the first cycle. It kept core_reset_z64 running for many minutes with an
assertion failing in every cycle, so the runner now ends a mutant's test once it has failed a
thousand checks, since its verdict cannot change. The runner keeps the first
and last 256 KiB of a longer test log and notes the cut, and the encoder testbench stops at 20
errors or after 2,000 cycles in which no beat moves, so that a hung encoder whose assertions fail
in every cycle does not fill the disk.

Rows M76 to M93 were drawn with ``--since`` over the lines that the 2 KiB codewords added or
changed in eleven units. The job tracker and the bit-flipping datapath had no candidate line, so
the draw gave 18 of the 22 rows asked for, nine in control units and nine in datapath units. The
core's rows M85 to M87 name its 2 KiB and mixed Z = 64 tests beside the 4 KiB ones, because
their lines depend on the format's schedule or layer count. The same changes moved the
lines of most older rows, and their line numbers were moved with them from the diff, with the
same old and new text. The old text of M03, M11 and M61 now stands more than once in its file,
so their line numbers pick the place. Row M18 has left the table because its line is gone: the
core's issue stage now ends an iteration on a flag of the schedule entry instead of comparing
the entry index with the last one. Fourteen of the new rows were caught on their first run. Four
survived it:

* M90 loads the syndrome accumulator's format on every column instead of the first. The ingest
  and the release checker hold the format over a codeword, so no test of the block saw it. The
  accumulator's own rule gives the format with the first column only, and
  ingest_synd_acc_fmt_first, which drives the accumulator alone with the other format on every
  later column and compares each weight with the model's, now catches it.
* M82 resets the rebuild accumulator's 4 KiB start flag to 1. In the block a start always comes
  before a read. rebuild_reset_read and rebuild_reset_read_small now read every column in the
  first cycle after a reset, once before any rebuild and once after a rebuild of each format and
  member-count parity, and require zero, since a reset empties the accumulator. They catch it.
* M91 and M93 mark a parity column as an information column at the encoder's table lookup, at
  the first parity column and at every 4 KiB parity column. The marks only select row hits, and
  the row sums take the hits only under the same comparison three stages later, so both faults
  are equivalent. The proof ``pls_encoder_fold`` (abc pdr at Z = 64, about four minutes on one
  core) passes for both. The same harness fails M37 at step 7. The equivalence checker (``make
  eq-rtl`` on the copy of M91) gave no answer within 600 s at Z = 256 or at Z = 64. It found
  registers of the two copies that differ while no port shows it, and no relation between them,
  so SymbiYosys stands in for it here.

The release checker's rows were drawn after its output engine's last change. Rows M94 to M96
fall on the lines of the output engine that the 2 KiB order rule added (the count of open bypass
packets, the take-over of a bypass packet and the finish rule), and the release unit tests catch
all three on their first run. Rows M24, M26, M27 and M53 moved with their lines.

Rows M97 and M98 were drawn over the lines of the sequencer's E0 arbitration that put ingest
results first. M97 drops the rebuild-done event from the E0 load, and seq_member_soft_first
catches it. M98 lets a timer event go while E0 is closed, and seq_timeout_zero catches it. The
same change moved M01, M76 and M77 in ``pls_seq_front.v`` and M02, M67 and M68 in
``pls_seq_queues.v``, with the same old and new text. All 14 sequencer rows were run again on
this design and caught.

Rows M99 to M102 were drawn over the split of releases as read from decoded releases. M99 also
pushes a release as read into the decoded release queue and M100 pops the release-as-read queue
on the decoded port's ready, and the sequencer unit tests catch both (seq_stale_result and
seq_byp_not_behind_decoded). M101 makes the release-as-read port wait for the check queue and
M102 lets a decoded release ignore the BF turn, and the release unit tests catch both
(release_reset, release_bf_reset). Rows M02, M67 and M68 in ``pls_seq_queues.v`` and M47 to M49
in ``pls_release.v`` moved with their lines.

With these, 90 of the 94 rows are caught, M91 and M93 are proved equivalent, and M05 and M45
remain the two waived rows.

Formal proofs
-------------

``make formal`` runs every proof in ``formal/`` with SymbiYosys and fails unless each one ends
with PASS within ten minutes (``FORMAL_TIME_LIMIT``). A time-out, an UNKNOWN or an ERROR fails
the target. CI runs the same set (``make formal-ci`` is another name for it), and a new proof
is one more word in ``FORMAL_PROOFS`` of ``formal/formal.mk``. A harness instantiates the
unchanged RTL, holds reset in the first cycle and lets it assert again in any later cycle,
constrains the inputs by the rules that the neighbouring units keep, and follows the unit with
a shadow model of its own. Each property is also a concurrent assertion in the unit's bound
checker, where the simulation tests run it. The properties of the read-ID and ownership proofs
are in the sequencer's checker.

Every proof is unbounded. The queues, the slot allocator and the dispatch result proof are
proved by property-directed reachability (abc pdr), and so are the read-ID table and the
ownership proof. For these two, ABC first merges the registers that the harness and the unit
hold twice by signal correspondence (``dc2; scorr; dc2``) and ORs the properties into one
output, so that pdr proves them together. A failure of that output still gives a trace that
names the failing assertion. The job tracker, the wait queues, the rebuild control, the
release checker and four of the five dispatch proofs are proved by k-induction with smtbmc, on
Yices except the release checker and dispatch, which run on Bitwuzla because Yices gave no
result for them within ten minutes. Their harnesses add strengthening invariants that read the
unit's queues and registers through hierarchical names and tie them to the shadow model, for
example that a queue holds exactly the tags of one shadow state, each once. The invariants are asserted and proved with the properties. The depth given for these
proofs is the induction length, and the base case checks the same number of cycles from reset.
Because the invariants name the internal layout of the queues, the checkers repeat only two
kinds of them, the job tracker's queue levels and its active flags. Every property listed
below is in a checker, except the data of decoded beats, which needs a model of the core's
hard decisions. The simulation scoreboard checks every released bit against the C model.

The harnesses redefine sizes from ``pls_defs.vh``:

* The job tracker, the wait queues and the rebuild control run with ``PLS_TAG_W`` = 2, which
  gives four tags and queues of four entries. The rebuild control also runs with four dies, so
  a stripe has up to three members.
* The release checker runs with four tags, Z = 1, one core and packets of ``PLS_INFO_COLS`` = 2
  or 4 beats (members 4 or 6 beats) in place of 130 and 146. Its check engine is replaced by an
  abstract one (``formal/pls_release_abstract_check.v``) that takes requests in order into a
  queue of two, may refuse a request in any cycle, and gives each request one verdict in order
  after a free delay with a free pass bit. The syndrome and CRC arithmetic is therefore not
  part of the proof, which proves the gating on the control: whatever the check decides, only
  a passed verdict or a bypass release lets a beat out. The harness gives the core's two
  hard-decision halves and one BF engine of four buffer indices constant contents, read
  with the core's latency of two cycles. With two BF engines each task took about twice the
  processor time (27 to 33 s against 13 to 17 s) and up to 192 s on the loaded machine, too
  close to the time limit under load, so the proof now runs one engine. The release unit tests
  and the top-level tests check the selection between two engines.
* The slot allocator is proved at its full size of eight slots and two soft-plane sets. The
  queues are proved with 2-bit data at the depths listed.

Dispatch is proved with two cores, so core 1 is the reserved core, and with its built queue of
eight entries and eight slots. Its harness redefines ``PLS_TAG_W`` to 2. Two tags and one slot
are chosen freely at the start and followed, and the other tags are left unconstrained, so
they may even be queued twice. Because the tracked tags and slot are arbitrary, a property of
them holds for every tag and slot. The LLR tables are tied to zero, and the decoder settings
are not checked. The read-ID table is proved with two tags (``PLS_TAG_W`` redefined to 1), its
four generations and 3-bit counts. The ownership proof runs the read-ID table and the slot
allocator together, with two tags, two sets and four slots (``PLS_SLOTS`` redefined to 4): three
job slots and the member slot. Every job slot follows the same rules, so three of them stand for
the seven of the full size.

The properties in detail:

* ``pls_fifo`` and ``pls_seq_fifo``. The harness picks one entry at random at its push and
  counts the entries ahead of it. That entry leaves with its own data when it reaches the head,
  so no entry is lost, duplicated or reordered. ``s_ready`` is high exactly when fewer than
  DEPTH entries are held, ``m_valid`` is low when none is held, and the head is valid and
  stable from the second cycle after its push.
* ``pls_seq_slots``. A free slot has no owner and no packet in flight. A slot that its owner
  released, with no packet in flight and none accepted in the cycle, is free in the next cycle.
  A set is free exactly when it has not been granted since its slot last became free, a held
  set is paired with a held slot, and two held sets are on different slots.
* ``pls_seq_wait``. ``job_level`` and ``member_level`` equal the tags waiting in each queue. A
  grant goes to a waiting tag that no older tag of its queue precedes, and no grant is offered
  while one is in flight. The harness counts the member grants taken while a job waits and a
  set and one of slots 0 to 6 are free, and clears the count as the head is popped. The count
  never exceeds one, a job is granted while a member waits only when it is not zero, and while
  it is not zero every grant goes to a job, so the head of the job queue is passed at most
  once and then served next. A grant has a free
  set, claims exactly one free slot, and takes the member slot if and only if it serves a
  member. With no grant in flight, every slot and a set free, and every waiting tag pushed two
  or more cycles earlier, a grant is offered. The invariants tie each queue's head register and
  RAM entries, from the read pointer on, to the waiting tags of its kind, oldest first, and the
  head of the queue in service to the granted tag, and the unit's pass flag to the count.
* ``pls_job_tracker``. ``s_fin_ready`` is high whenever a finish is offered. Every completion
  carries a tag that is finished, and its handshake makes the tag idle, so an accepted job
  completes exactly once and its tag can then be reused. ``err_dup_tag`` is set in the cycle
  after a descriptor exactly when that descriptor's tag was active, with its tag in
  ``err_dup_tag_value``. ``active_jobs`` counts the tags between acceptance and completion.
  Each accepted job gives one new-job event, and a pending new-job event or completion is valid
  on its port from the second cycle after it was queued. A descriptor lookup of an active tag,
  or of the tag written in the same cycle, returns that job's descriptor in the next cycle.
  The mode taken from CLASS_MODE at the accepting handshake comes out with the job's new-job
  event and with every lookup of the tag, the tag's mode flag holds it while the job is active,
  and CLASS_ACTIVE equals the OR over the active tags of their class.
* ``pls_dispatch`` (five proofs, two cores and two BF engines). Queue: a tracked request is
  held exactly once from its handshake until a core takes it or its BF result passes the
  check, in an entry whose class matches the request's state (waiting for a core, waiting for
  an engine, with an engine, converged, in the check) or in the core output stage, with the
  fields and every decode setting of its handshake. A core takes it only while it waits for a
  core, an engine only while it is eligible and waits for one, and the release checker only
  after its engine converged, with that engine and buffer. So every request ends in exactly
  one result, a core result (which the result proof passes on) or a passing verdict, and it
  is never with a core and an engine at once. ``bf_fallback_inc`` equals the number of
  engine results that did not converge plus failed verdicts. Order: a request enters the core
  output stage only if no older request of its kind waits for a core, and a job request only
  if no older request waits for one at all, so jobs keep arrival order, a fallback goes ahead
  of every later arrival and members overtake only jobs. When the reserved core is given a
  request while a member waits, the request is a member. A request enters the engine output
  stage only if no older eligible request waits for an engine. Progress: with an output stage
  empty, a request waiting for its kind of decoder and a core or engine that showed ready in
  the previous cycle and took nothing in the two cycles before, a request is in that output
  stage in the next cycle. Slot: a request is given to a core only while no other core
  decodes its slot. Result: a result taken from a core is on the decode result port in the
  next cycle with its tag and core, and the port holds exactly the results taken and not yet
  passed on.
* ``pls_seq_rid``. A tag's outstanding flag is set exactly while its newest read expects
  packets: from the issue until its last sense is accepted, a wrong sense fails it or it is
  abandoned. The generation of a live read is the one issued. A packet is accepted only for
  the newest read of its tag, in sense order and never past the read's last sense, and a
  lookup fails only a live read. A hard packet takes a free slot, slot 7 for a member read and
  one of 0 to 6 for a job read. A result is stale exactly when an earlier read of its tag is
  still owed one. Member reads use the parent's entry, so the rule of one read per entry
  covers them.
* ``pls_seq_owner``. A slot is taken, by a hard packet's lookup or by a grant, only while no job
  holds it, so a slot belongs to one job at a time. A packet is accepted only into a slot that
  its own job holds (a hard packet into the slot it takes in that cycle), and a soft packet
  only into the held set that is paired with that slot, so a set belongs to one read.
* ``pls_rebuild``. A request is popped only while queued, a rebuild ends only while running,
  and a report is offered only for a tag whose report is queued, so every accepted request,
  refused or run, ends with exactly one report. One rebuild runs at a time. A member result
  with members left offers the next member start in the following cycle, and the last member's
  result offers the final release in the following cycle. The report of a rebuild leaves
  within 3 cycles of its failed member result or its final-release result, counting only
  cycles in which ``m_rbdone_ready`` is high and no refused request is accepted.
* ``pls_release``. A data-out beat leaves only for a tag with an accepted bypass release or a
  passed verdict whose report has not been taken, never after that tag's TLAST, and never for
  a stripe member. A failed verdict, of a decoded codeword or of a rebuilt one, is reported with
  no beat of its tag sent. A passed report comes after the TLAST. A member report comes with no
  beat sent. Every beat of a decoded codeword carries, in column order, the hard decisions of
  the core half or BF result buffer named by its passed verdict. A BF verdict comes only for
  an open BF release. A failed BF verdict comes with no beat of its tag sent, and from then
  until the tag is released again no beat and no release done carry the tag. A BF release is
  never reported failed on the release done port. A BF buffer free names the buffer of an open
  BF release, and comes after the TLAST of a passed result or with the verdict of a failed one. Fairness: from a bypass TLAST issued while
  another bypass packet waits and a decoded packet is open or at the head of the decoded queue
  (ready to start), that decoded packet's TLAST leaves data-out within
  4 x ``PLS_INFO_COLS`` + 12 cycles, counting only cycles in which ``m_data_tready``,
  ``m_rdone_ready`` and ``m_fdone_ready`` are all high. At 130 columns that is 532 cycles.
  Check queue order: no BF or decoded release is taken while a final release is offered, and
  while a BF or a decoded release is offered and not taken, at most one request of the other
  kind is taken. The harness counts those takes, and the turn bit has passed to the waiting
  kind once one was taken. Because the abstract engine may refuse a request in any cycle, the
  proof bounds the requests taken ahead of a waiting one, not the cycles. The bound in passes
  and the one final release ahead rest on the real engine and on rebuild, and are asserted by
  the checker in simulation.

The fairness bound comes from the proof's measure of the work left (four cycles per column still
to issue, a few for the reads and beats ahead), so it is loose. The slack of 12 covers a packet
that has not started, with up to four beats and reads of other packets ahead of it. With a slack
of 8 or 10 the induction step failed, which may come from the measure's looseness and not from a
real trace. In release_fairness and release_fairness_start the checker's assertion passes with
the bound set to 150 counted cycles and fails at 120, because the rule now also starts before
the first beat of a decoded packet, which then has all 130 beats to send. release_mixed passes
at 50. The bounds of the checkers at full size are 532 for the fairness rule and 4 for the
rebuild report, which is one more than the proof gives at four tags, because with 64 tags the
done queue can be full when a rebuild ends. That value is checked by simulation only.

The input rules that the harnesses assume:

* ``pls_seq_slots``. A slot is allocated or granted only while free, a grant takes a free set
  and never the slot allocated in the same cycle, a packet is accepted only into a held slot,
  a slot has at most seven packets in flight, and a result comes only for a packet in flight.
  A slot is released by its owner, or again by the result of a read that has ended, which
  gives back the slot of its packet while the slot is still held.
* ``pls_seq_wait``. A tag is pushed only while it does not wait, at most two members wait, and
  ``done`` comes only for a grant in flight while its slot and set are still free.
* ``pls_job_tracker``. A finish comes once per job, only for an active tag whose new-job event
  was taken.
* ``pls_dispatch``. A tag is pushed only while no decode of it is in flight (from its push to
  its core result or its passing verdict), and the tracked slot likewise. A core shows ready
  only while it decodes nothing, offers a result only for the request it took, answers with
  that request's tag, and holds the result until it is taken. An engine shows ready only while
  it decodes nothing and gives one result pulse, with the tag, for the request it took. A
  verdict comes only for a BF release request that was taken and not yet answered.
* ``pls_seq_rid``. An event is never applied to the tag being looked up. A read is issued only
  while its tag has none outstanding and a generation is usable, and abandoned only while
  outstanding. A result is taken only for an accepted packet, and fewer than seven results of
  one tag wait at the ingest.
* ``pls_seq_owner``. The read-ID rules above. At most one slot is claimed, and only a free one.
  A grant takes the slot claimed in its cycle and the one before, with a free set, in the
  decision that issues the job's soft read. A job releases only its own slot, and only once its
  read expects no packets or together with that read's abandon. The result of an ended read
  gives back the slot of its packet. A slot has at most six packets in flight.
* ``pls_rebuild``. A tag is requested only while it has no request or report outstanding, a
  member result comes only for the member started last and carries the running tag, and a
  final-release result comes only after the final release.
* ``pls_release``. A tag is released only while it has no release or report outstanding, a
  member is released only while no other member is open, a final release only while none is
  open and never for the tag of a release offered in the same cycle, decodes name built cores
  only, and the core's hard decisions do not change. A BF release names a tag with no release
  outstanding and not offered on another port in the same cycle, a built engine and one of its
  three buffers that no open BF release holds, and the buffers do not change.

Every proof must end within a third of its limit (200 s) under the full load of CI. The figures
below were measured on this revision. CPU is the CPU time of the proof's own target (``make
formal-pls_seq_wait.`` and so on) run alone, and the wall time of that run follows it. The other
columns give the wall time of each proof in ``.ci/run`` on a clean clone, confined to two cores
(one proof at a time, with the bulk steps at nice 10) and on all eight (two at a time, the bulk
steps at nice 19, as ``.ci/run`` then set them), beside the tests and the coverage builds. The
machine was shared with other jobs throughout (load average 50 to 130 on eight cores), so the
wall times measure the machine as much as the proofs, and the CPU times are the figures to
compare. An earlier eight-core run with four proofs at a time and the bulk steps at nice 10 took
up to 250 s for a dispatch proof and 372 s for a release proof at the same load. k is the
induction length.

===================== =================== ================ ============ ========= ===== ====== ====== ======
Proof                 Unit                Size             Kind         Engine    CPU   Alone  CI, 2  CI, 8
===================== =================== ================ ============ ========= ===== ====== ====== ======
pls_fifo_depth3       ``pls_fifo``        depth 3, 2-bit   unbounded    abc pdr   2 s   28 s   3 s    1 s
pls_fifo_depth4       ``pls_fifo``        depth 4, 2-bit   unbounded    abc pdr   3 s   18 s   4 s    2 s
pls_seq_fifo_depth2   ``pls_seq_fifo``    depth 2, 2-bit   unbounded    abc pdr   1 s   6 s    1 s    1 s
pls_seq_fifo_depth4   ``pls_seq_fifo``    depth 4, 2-bit   unbounded    abc pdr   2 s   16 s   1 s    2 s
pls_seq_slots         ``pls_seq_slots``   8 slots, 2 sets  unbounded    abc pdr   4 s   14 s   3 s    4 s
pls_seq_wait          ``pls_seq_wait``    4 tags           unbounded,   smtbmc    2 s   2 s    2 s    n/r
                                                           k = 3
pls_seq_rid           ``pls_seq_rid``     2 tags           unbounded    abc pdr   20 s  71 s   16 s   51 s
pls_seq_owner         read IDs and slots  2 tags, 4 slots  unbounded    abc pdr   36 s  45 s   82 s   100 s
pls_dispatch_queue    ``pls_dispatch``    2 cores, 2 BF    unbounded,   smtbmc    30 s  48 s   49 s   46 s
                                          engines, 4       k = 6
                                          entries, 8 tags
pls_dispatch_order    ``pls_dispatch``    as above         unbounded,   smtbmc    29 s  50 s   64 s   51 s
                                                           k = 6
pls_dispatch_progress ``pls_dispatch``    as above         unbounded,   smtbmc    33 s  51 s   38 s   76 s
                                                           k = 6
pls_dispatch_slot     ``pls_dispatch``    as above         unbounded,   smtbmc    20 s  30 s   27 s   58 s
                                                           k = 6
pls_dispatch_result   ``pls_dispatch``    as above         unbounded    abc pdr   3 s   5 s    3 s    6 s
pls_job_tracker       ``pls_job_tracker`` 4 tags           unbounded,   smtbmc    9 s   15 s   19 s   10 s
                                                           k = 6
pls_rebuild           ``pls_rebuild``     4 tags, 4 dies   unbounded,   smtbmc    20 s  32 s   68 s   42 s
                                                           k = 14
pls_release_cols2     ``pls_release``     4 tags, 2 beats, unbounded,   smtbmc    15 s  21 s   13 s   12 s
                                          1 BF engine      k = 3
pls_release_cols4     ``pls_release``     4 tags, 4 beats, unbounded,   smtbmc    15 s  25 s   13 s   13 s
                                          1 BF engine      k = 3
===================== =================== ================ ============ ========= ===== ====== ====== ======

The smtbmc proofs use Yices, except the release and dispatch proofs, which use Bitwuzla. With
Yices the dispatch queue proof took 9.5 minutes at a queue of four and gave no result within ten
minutes at eight entries. All seventeen proofs together take about 290 CPU-s. The CI columns
come from runs in which the proofs ran beside the tests and the coverage builds. In the two
clean-clone runs of this revision confined to two cores, in which the proofs share the cores with
lint and elab alone, all seventeen passed, the longest (pls_seq_owner) in 42 and 34 s, and the
job tracker proof, which now also covers the mode flags, in 3 and 4 s. The
release rows give the proof with the check queue order and one BF engine. Their two-core figures
come from the first of those runs, and their eight-core figures from an earlier clean-clone run
in which the whole formal step took 132 s. The wait-queue row gives the proof with the pass
bound, run alone with ``make formal-pls_seq_wait.`` on a machine with a load of about 21 on
eight cores, and in the first two-core run. It has not run in an eight-core CI run (n/r), where
the earlier wait proof took 5 to 6 s.

The wait queues, the read-ID table and the ownership proof failed the rule before this revision.
In a CI run under load the first and the last gave no result within the limit. Run alone under
plain abc pdr on the loaded machine, the wait queues took 89 CPU-s and the read-ID table 40, and
the ownership proof again gave no result within the limit.
The wait queues are now proved by k-induction on the harness's queue invariants. The read-ID
table and the ownership proof keep pdr behind signal correspondence. At eight slots that
ownership proof had no result after 84 CPU-s, so it now runs at four.

The proofs kept losing their share of the cores in CI for a second reason. The test runner
started every simulation in a session of its own, and the kernel gives each session its own
scheduling group, so each test took as large a share as the whole of CI with its proofs. The
runner now starts each simulation in a process group of its own. ``.ci/run`` now runs the proofs
in its first step with lint and elab alone, within the cores, and the tests, the coverage runs
and the mutants only after it (see CI).

Each release proof runs the check queue order with one BF engine at an induction length of 3
(two engines and k = 6 before). With two engines the induction's last query took about 30 s of
processor time and, under CI load, 275 s of wall time. Yices, Boolector, Bitwuzla with ``--stbv``,
``--unroll`` or without presat, and a narrower flip count each took as long or longer.

abc pdr was tried first for the job tracker, the rebuild control and the release checker. On the job tracker it found an invariant in 100 to
368 s in three of four runs and gave no result within ten minutes in the fourth, and two more
runs on the loaded machine gave none within fifteen minutes. It gave no result within ten
minutes for an earlier form of the rebuild proof without invariants, nor within 500 s for the
release proof at 4-beat packets. With Yices the release proof took 60 to
158 s before the data property was added, and no result within ten minutes after.

Each proof was also run on a copy of its unit with one planted fault, which is a deliberate test
bug and not part of the design. Every run ended without PASS, so the target fails on each. A
failed base case gives a trace from reset, and a failed induction step gives a trace that
shows which invariant no longer holds. The faults were:

* ``pls_seq_fifo`` with the head kept valid after a pop, or ``s_ready`` high when full.
* ``pls_fifo`` with the output taken only from the hold register, or the read pointer wrapped
  at 4 for a depth of 3. For these two the trace could not be written out, because the witness
  conversion stopped with an error, so the run ended with ERROR.
* ``pls_seq_slots`` with a slot freed while packets are in flight, or a set freed by the
  slot's old free flag.
* ``pls_seq_wait`` with the served queue chosen by the member queue's head valid in place of
  its level (a job is then granted ahead of a member still being fetched). The earlier unit,
  in which members always went first, was run at depth 12 without the invariant on the pass
  flag, which it lacks. Its base case fails a_passed_head_next at step 6, and without that
  property a_job_head_passed_once at step 7. Two more faults set the pass flag on a member
  grant for which the head had no room, or clear it at the end of the passing member's grant.
  The proof gives no PASS on either, because the induction breaks the invariant on the flag,
  and at depth 12 without that invariant their base cases fail a_members_first and
  a_passed_head_next at step 6.
* ``pls_job_tracker`` with the duplicate test removed (base case fails), with the lookup bypass
  register never set (base case fails), and with a completion queue of three entries
  (induction fails).
* ``pls_rebuild`` with the report bound set to 2 (base case fails), with the end report given
  the done queue's write port ahead of a refusal, with the rebuild taken to the final release
  after its first member, and with the end state left without queuing the report (induction
  fails for the last three).
* ``pls_release`` with a failed verdict pushed to the output engine as if it passed (base case
  fails), with stripe members written into the beat FIFO, with the fairness rule removed, with
  the fairness rule applied only to an open decoded packet (the earlier rule), with the output
  engine reading the other core half, and with decoded beats taken from the slot read data
  (induction fails for the last five). Two more faults hit the BF path: a failed BF check
  reported on the release done port like a failed core check, and a failed BF verdict pushed to
  the output engine (base case fails for both, at 2-beat packets), and the buffer free of a sent
  BF packet naming the buffer of the verdict in the check engine (induction fails). These ran
  with two BF engines and k = 6 and were not run again at one engine and k = 3. The check
  queue with BF requests always ahead of decoded ones, the earlier order, was run at one engine
  and k = 3 at 2-beat packets (induction fails on the count of BF requests taken while a
  decoded one waits, so the target gives no PASS).
* ``pls_dispatch`` on its earlier queue, before the BF engines, with the core request's tag
  taken from the queue head for a member, the member's entry left in place at its issue, or
  the count not lowered at an issue (queue), the member search starting from the youngest
  entry, or the member choice tied to core 0 in place of the reserved core (order), an entry
  waiting while it is alone in the queue (progress), and a result taken while the output
  register is full (result). On the queue with the BF engines: a failed verdict that drops
  the entry, a threshold row taken from the register at the engine request, and a fallback
  count without the failed verdict (queue), an engine given any eligible entry in place of
  the oldest, and a failed verdict that leaves the entry with the engines (order). A choice of
  engine that ignores the grant of two cycles before still passes the queue proof, because
  the harness's engines drop their ready in the cycle after a handshake.
* ``pls_seq_rid`` with the outstanding flag cleared one sense late, member reads given job
  slots, or an issue that does not move the results owed to the current read to the earlier
  ones.
* ``pls_seq_owner`` with the job slot search ignoring the free flags, a soft packet answered
  with slot 0, or a set freed by slot 0 in place of its own slot.

What the proofs do not cover:

* The queues at the depths they are built with (64 entries for the completion, rebuild and job
  wait queues). abc pdr gave no result within five minutes for ``pls_seq_fifo`` at 64 entries
  of 6 bits.
* The job tracker, the wait queues and the rebuild control at 64 tags, and the rebuild control
  at 32 dies.
* The release checker's check engine. Its syndrome and CRC-32C, and its reads of the core half
  named in its verdict, are checked against the model in simulation only. The release proof
  shows that the bits released are those of that half, not that they are the bits checked.
  It also leaves out full-length packets, Z > 1, more than one core or BF engine, the data of
  bypass and rebuilt packets, and a core half that changes while its codeword is released.
* The rebuild report bound counts no cycle in which a refused request is accepted, because a
  refusal takes the done queue's write port first. At the unit's ports, refusals that arrive
  while the done queue is full can hold a finished rebuild's report back for as long as they
  continue. In the block each refusal needs a job that has walked its whole ladder, so this is
  bounded by the number of tags, but that was not proved.
* The sequencer's engine (``pls_seq`` with ``pls_seq_decide``) has no proof. That a read is
  issued only while its tag has none outstanding, members included, is an input rule of the
  read-ID proof. It is checked in simulation by ``a_one_read_outstanding`` and at message level
  by the ladder model's invariant "one outstanding read per job" (``make model``). A proof of
  the whole sequencer was not tried, because it holds the 64-deep read-request queue, the
  state table and the 32-bit read timer.
* No proof shows that an abandoned generation is issued again only after its packets still due
  have arrived or been retired (rows DR3 and M3 of the design review).
* Exclusive ownership of slots and sets is proved on the read-ID table and the slot allocator
  together. The wait queues' part, that the claimed slot is free and a grant has a free set,
  is proved by the wait proof and is an input rule of the ownership proof. That the claimed
  slot stays free from the grant event until the grant takes it is an input rule of both, and
  the engine's releases are input rules, so no proof runs the whole sequencer.
* The codeword buffer has no proof. Its agents (ingest, cores, release checker) are checked
  against one another only by ``a_one_agent`` in simulation.
* Dispatch is proved with two of its four cores, two engines, a queue of four entries in
  place of eight, 8 tags and narrowed settings (1-bit LLR entries, threshold rows and
  iteration fields, 4-bit weights), which only travel with their request.
  The rule that the sequencer pushes a tag or a slot only while none of it is in flight, and
  the engines' and the release checker's answer rules, are assumed, not proved. The dispatch
  checker applies its request properties only while those rules have held since reset. The
  unit tests number their tags, so every request property runs in them. They draw slots at
  random, and a slot soon repeats while in flight, so the slot property is checked there only
  until then. In top_mixed_4core, top_soft_mix_4core, top_rebuild_order and
  top_reset_4core_busy, where it was counted before the BF engines, the rule held throughout.
* The input rules above are assumed, not proved. The unit checkers assert most of them in
  simulation, but no assertion checks that at most two members wait or that a finish comes
  after the job's new-job event was taken.

Synthesis and layout
--------------------

These runs are outside CI. Their figures are in the README with the target that measured them.

``make synth`` synthesizes the full size (Z = 256, four cores, two BF engines) at the slow
corner with the RAM macros and times it by the synthesis layout estimate, which adds wires, the
clock tree and port buffers. It fails if the estimate misses the clock or shows negative slack
on any of its paths, and also if synthesis does not end cleanly or a figure of its log cannot
be read (``tools/README.rst`` lists the checks). It also reports the worst path into each unit
with ideal wires and fan-out loads, before any repair, and these figures do not fail it. Those
unit figures show where the next fix belongs, not the margin, because synthesis gives spare
time back as area and leaves the buffering of large fan-outs to layout. Between two runs they
moved by up to 300 ps, also in units whose RTL did not change.

We measure the margin with the same target and ``syn/pls_ldpc_margin.sdc``, which sets the
clock to 2,110 ps, 110 ps under the stated clock, and then sources the synthesis constraints
(``make synth SYNTH_SDC=syn/pls_ldpc_margin.sdc``). The target then fails on negative slack at
2,110 ps as it does at 2,220 ps. On ``pls_crc32c`` alone (``make synth-unit``) the two files
give required times 110 ps apart on the same path. The unit figures below come from the run
with the margin constraints on this revision, at 2,110 ps with ideal wires:

=============== ========= ============================================================
Unit            Slack     Worst endpoint
=============== ========= ============================================================
BF engine       -972 ps   the flip stage's restore register
decoder core    -721 ps   phase 2's table look-ahead
sequencer       -543 ps   read data of a timer bank's stamp memory
rebuild unit    -446 ps   the done queue
encoder         -403 ps   the parity fold's lookup shift register
job tracker     -361 ps   the completion FIFO's count
registers       -337 ps   the read channel's data register
accumulator     -281 ps   a RAM tile's read address
dispatch        -275 ps   the format of a core request
release checker -251 ps   the output engine's bypass queue
codeword buffer -228 ps   a slot tile's enable
statistics      -91 ps    the snapshot mean
ingest          +195 ps   the CRC term
=============== ========= ============================================================

``make pnr`` takes the reduced build (Z = 64, one core, one BF engine, every feature, 90 RAM
macros) through synthesis, the stock OpenROAD flow with the settings of ``syn/config.mk``, the sign-off check,
equivalence of the routed netlist with the RTL, and the gate-level test. The sign-off check
reads the final stage's report and the router's log and fails on a missing or unparsed line, an
unrouted net, a router DRC violation, or negative setup or hold slack at WC or BC.

The reset register's fan-out is left out of timing until the clock tree step, because it has
no buffer tree before placement, and the clock tree step's hook times it from there on. The
report therefore gives the reset in two parts for setup and for hold at each corner: the path
from the ``rst_n`` port to the reset register, which is timed in every stage, and the paths
from the reset register to every other endpoint. The check fails if either part has no timed
path or negative slack, so a fan-out that stayed out of timing through routing fails.

The whole netlist of about 490,000 cells is too large for the equivalence checker to relate its
registers to those of the RTL, so ``make pnr-eq`` proves the routed netlist equal to the RTL in
two links. Synthesis keeps thirteen modules apart with the ports of their text: the register
file, job tracker, sequencer, ingest, codeword buffer, dispatcher, decoder core, BF engine,
release checker, rebuild unit, rebuild accumulator, statistics and encoder. Nothing is
optimised across their ports, and the flow keeps them as modules through layout
(``OPENROAD_HIERARCHICAL``).

* The synthesized netlist against the RTL: one proof for each unit's module against its RTL
  module with the parameters of its instance, and one for the top's own logic (the reset
  register and the wiring between units) with every unit a black box compared at its pins. Each
  takes the RTL's x as a free value that the netlist has to match whatever it holds, never as
  a don't-care, and lets every register of the netlist start from any power-up value that the
  RTL could also take.
* The routed netlist against the synthesized one, whole and register by register from the first
  clock. Layout only resizes and buffers, so each register of one has its twin in the other.

The RAM macros are black boxes compared at their pins in every proof. The fifteen proofs run in
parallel, each with its own wall budget, and a proof that gives no answer fails the step as a
difference does. Each prints one line with its name, PASS or FAIL and its time. The RAM wrappers
read zero for an address past the last entry of a flop array whose depth is not a power of two.
Before that, such a read gave x in the RTL, and the BF engine's proof, whose stores have 36 and
37 entries, gave no answer in 666 s and in 900 s. It now passes in about 160 s.

The register files have their pins on one M4 edge, 24 nm wide and 24 nm from the macro's own M4
supply straps. Where an M5 track crossed a pin, the router dropped its via onto the pin and the
via's pad reached a strap, and a route coming in over the macro did the same on the next track
inside the edge. This left thousands of spacing violations whatever the width of the channel in
front of the pins. ``syn/pls_ldpc_macro_grid.tcl`` therefore moves every macro, after the flow
has placed it, by less than one track, so that the nearest M5 track runs 20 nm outside the pin
edge and the pin centres sit on M4 tracks, and it keeps vias out of the strip between the pins
and the macro's obstruction. It stops the run if a macro is turned or two macros overlap.

Hold is repaired with 10 ps to spare (HOLD_SLACK_MARGIN), because nothing repairs hold after
detailed routing, and routing takes a few picoseconds from the register files' 50 ps hold on
their write addresses. The fast-corner library of the simple cells lacks some XOR2 and XNOR2
arcs, which the timer skips with a warning, so hold through those cells at BC is checked less
closely than the rest.

CI
--

``.ci/run`` installs the Debian packages it uses, checks that every tool is on the path, builds
the C model's library and then runs four steps one after another. Each step takes every core
that the run may use (``JOBS``, from ``nproc``, which taskset and cgroups limit), so no more jobs
run than there are cores:

* ``make checks``: lint, elab and the proofs in one make with ``-j JOBS``, the proofs first, so
  that the longest start early. A proof's limit of 600 s is the closest wall-clock limit to the
  time it guards, more than ten times the longest proof in the two-core runs, and the proofs
  still share the cores with lint and elab alone. The other limits (an hour a test, an hour a coverage build, 90 minutes
  a coverage run) are more than ten times the longest time they guard.
* ``make test``, longest tests first.
* ``make coverage``, the tests of the coverage list.
* ``make mutants``, every row's tests in one pool, shortest first.

A failed step does not stop the later ones, so one run reports every step. Each step prints its
wall time and the CPU time of its processes, and the run ends with the test step's count line.
Earlier the steps ran side by side at different priorities, which put up to five jobs per core
on the machine and made the proofs' time depend on the load.

Two runs of ``.ci/run`` on clean clones with an empty HOME, confined with taskset to cores 0
and 1 and to cores 2 and 3 of the eight-core machine, both passed while synthesis, the layout
and ``make fer`` ran on the other cores. The second run started 30 minutes after the first,
because two runs that start together meet on the package manager's lock. Wall time and CPU
time of each step:

========================================== ==================== ====================
Step                                       Two cores, run 1     Two cores, run 2
========================================== ==================== ====================
``make checks`` (lint, elab, 17 proofs)    145 s, 275 CPU-s     124 s, 243 CPU-s
``make test`` (373 passed, 1 known issue)  1,446 s, 2,889 CPU-s 1,385 s, 2,768 CPU-s
``make coverage`` (35 tests)               853 s, 1,592 CPU-s   818 s, 1,512 CPU-s
``make mutants`` (68 rows)                 107 s, 203 CPU-s     101 s, 189 CPU-s
whole run                                  2,561 s              2,434 s
========================================== ==================== ====================

The whole run takes about 5,000 CPU-s. The two-core runs took 43 and 41 minutes. The tests are
the largest step, and the top-level tests take most of it. The longest proof took 26 s.

Known issues
------------

``dv/known_issues.txt`` holds one line per test that fails on the design as it stands: the test
name, then the reason. A listed test still runs in every ``make test`` and is reported as a
known issue, but it does not fail the target. A listed test that passes is reported as such,
so its line can be removed. The list holds top_duplicate_wrap, whose failure the
specification leaves to the channel sequencer (row KI1 of the design review), and
core_reset_pulse_2k_z64. After one cycle of reset in a 2 KiB decode, phase 2 of the core holds
the prefetched schedule entries of the 2 KiB table while its format register reads 4 KiB,
because its reset reloads them in the format that the same edge clears. a_p2_entry_current
fails until the next accept reloads them, and no decode uses the stale entries. The mend
belongs in the RTL, which should reload the entries in the 4 KiB format in reset.
top_settings_edge_irq_enable and top_settings_edge_error_clear failed when they were written:
ERROR.WRITE_FRAMING was set a cycle earlier than the interface note gives, so after an offending
write-path beat taken in X the bit read as 1 with the AR handshake in X+1 and ``irq`` rose in
X+2. The encoder now passes the framing error through one more register, and both tests pass
(row T5 of the design review).
top_rebuild_report_wait failed here at first: in its sweep a refused request taken in the cycle
of a rebuild's final done, or in the cycle after it, was reported ahead of the finished rebuild.
The request port is now also closed in those cycles (row F3 of the design review).

Not covered yet
---------------

* Verilator folds the instances of a cover point together, so the hits of a point bound in
  several builds are summed. c_all_cores_busy also counts the one-core builds, in which a single
  busy core meets it. The three- and four-core dispatch tests show the real case.
* A ``random=`` line draws a random start for the whole model in Verilator, and for the named
  module only in the simulator of ``make test``, so the two runs of a line start from different
  states.
* The formal proofs run at small sizes only, and the release proof abstracts the check
  engine, as the Formal proofs section says.
* Completion at READ_TIMEOUT = 0 after 2^32 - 1 simulated cycles is not checked.
* A rebuilt codeword whose final release check fails cannot be built from a stripe whose members
  pass their own checks (row R3-8 of the design review). The failing final check is exercised
  in the unit tests of the sequencer, the release checker and the rebuild unit only.
* Statistics counts and bins never reach 0xFFFFFFFF in simulation. The sum saturates in the
  statistics unit test. The carry of STATS_SEQUENCE into its high half is checked in the
  statistics unit test, and its wrap in the C reference only.
* The builds without the soft path, without rebuild and with neither run the register tests,
  the sequencer's ladder tests and the ``*_no_soft``, ``*_no_rebuild`` and ``*_hard_only``
  lines of the top-level list. The other tests run the default build.
* The Murphi models leave out what is listed above. Reset is covered only by simulation.
