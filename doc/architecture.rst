Pulsatilla-LDPC architecture
============================

Pulsatilla-LDPC sits between the NAND channel sequencer and the buffer manager of an enterprise
NVMe controller. Each job is one codeword, of 4 KiB user data and 64 bytes of metadata, or of 2
KiB and 32 bytes in a namespace set to the smaller format. The block reads it, checks it at line
rate while it is buffered, decodes it on one of four layered min-sum cores when it is not clean,
and escalates through re-reads, a soft read and a die-stripe rebuild until it can release
correct data or report an exact failure. The whole block runs in one clock domain at 450 MHz
with one synchronous reset. What is seen at the ports and registers is in the interface note of
this folder. This note covers the units, the code, the decoder arithmetic, the memories and the
budgets.

Block diagram
-------------

::

                     descriptors                               completions
                          |                                        ^
                          v                                        |
   AXI4-Lite <--> pls_regs ---cfg, tables---+         pls_job_tracker
                  ^  ^   ^                  |           |  new   ^ fin
        pls_stats-+  |   | sticky, retire   v           v        |
            ^        |   +------------- pls_seq  (ladder, read IDs, slots, --> read requests
            |        |                      ^  |  soft sets, wait queues)
            |        |        hdr, res      |  |  dec       rbreq, mdone  ^ rdone
   sense in ----> pls_ingest ---------------+  v           mstart, rbdone |  | rel
            |        | buf_wr, plane_wr  pls_dispatch         |           |  v
            |        v                      | creq    ^ cdone  pls_rebuild  pls_release ---> data out
            |   pls_cw_buffer <--ch_rd-- pls_core x NUM_CORES   | acc       ^  ^   |
            |   (slots, soft planes)          |  hd rd          v           |  |   |
            |        |                        +---------> pls_rebuild_acc <-+  |   |
            |        +------------------- raw rd (check, output) ------------+   |
            +------------------------------- rdone (pass, flips) ----------------+

   write in --> pls_encoder --> write out

Units
-----

=============== ==================================================================================
Unit            Job
=============== ==================================================================================
pls_regs        AXI4-Lite registers, retry table, LLR tables, sticky tables, CLASS_MODE, NS_FORMAT,
                error bits and counters
pls_job_tracker tag check, descriptor store, mode and format per tag, completion queue, active
                count and active classes
pls_seq         ladder state per tag, read IDs, slot and soft-set ownership, wait queues, read timer,
                member ladders of a rebuild
pls_ingest      header lookup, slot write, syndrome, zero count and CRC at line rate
pls_cw_buffer   eight codeword slots in banks A and B, two soft-plane sets with the soft-read
                assembler (pls_soft_planes, pls_soft_assembler)
pls_dispatch    decode queue of eight, core and BF engine assignment, fallbacks, decode results
pls_core        layered offset min-sum on 512 lanes with its convergence monitor
pls_release     check engine and output engine, data-out packets, member and rebuilt releases
pls_rebuild     rebuild request queue, entry rule, member order, flip sum, accumulator start
                (pls_rebuild_acc holds the accumulator)
pls_stats       error-weight histogram, minimum, maximum, sum, mean and raw BER per interval,
                snapshot registers
pls_encoder     write-path encoder, CRC insertion and dual-diagonal parity at one column per cycle
=============== ==================================================================================

The builds without the soft path or without rebuild leave out the soft planes and the soft
step, or the rebuild unit and its accumulator, as the Builds section below says.

Job tracker
~~~~~~~~~~~

The tracker keeps one bit per tag for active jobs and a 64-entry store of descriptors. A new
tag becomes active and is passed to the sequencer through a 4-entry new-job queue, and
``s_job_ready`` falls while that queue is full. A tag that is already active is consumed and
reported, also in the cycle of its completion handshake. The sequencer reads the stored fields
one cycle after it gives the tag, and a lookup of the tag accepted in that same cycle returns
the new descriptor. Finish records from the sequencer go into a 64-deep queue that feeds the completion
port, so the sequencer is never held by a slow completion reader, and the tag becomes inactive
at the completion handshake.

Recovery sequencer
~~~~~~~~~~~~~~~~~~

The sequencer is event driven and takes one event per cycle. When several are waiting, the
first in this order goes:

1. ingest result,
2. timer (a read timeout or a malformed packet),
3. release done,
4. decode done,
5. rebuild done, then member start, both from the rebuild unit,
6. grant for the head of a soft wait queue,
7. new job.

Ingest results go first because the error-free latency budget gives the sequencer 6 cycles,
from the result to the release request, and a result takes 4 of them when it does not wait. A
burst of timer events or decode results would otherwise hold a clean codeword for as many
cycles as it has events. The ingest gives one result per sense packet, so the results take at
most one cycle in 73 from the other events. A result waits only while the event in E1 is held
for a lookup of its tag, which is one cycle, because the ingest's lookups are at least four
cycles apart.

It is split into these modules:

================= ==========================================================================
Module            Work
================= ==========================================================================
pls_seq           connects the front, the queues and the read-ID, slot, wait and timer units
pls_seq_front     E0 arbitration, the E1 event registers and the hold of a back-to-back event
pls_seq_state     the state table, its E2 write-back register and the forwarding to E1
pls_seq_decide    the E1 decision, one event at a time
pls_seq_queues    E2 action registers, the retry class per tag and the completion, decode,
                  release and rebuild queues
pls_seq_wait      the two soft wait queues, the grant event and the slot claim
pls_seq_slots     codeword slots and soft-plane sets, with packets in flight per slot
pls_seq_rid       read IDs, generations and the header lookup
pls_seq_timer     read timer and its scan
pls_seq_read_out  read-request queue with the retry-table and descriptor lookups and the
                  soft step of the job's mode
================= ==========================================================================

Pipeline
^^^^^^^^

The state row of the event's tag goes through three stages:

===== ==============================================================================
Stage Work
===== ==============================================================================
E0    state-table read issued
E1    row arrives and is forwarded if needed, the decision is made
E2    state-table write, pushes into the output queues
===== ==============================================================================

In E1 the row is taken from the event in E2 when it has the same tag, else from the copy
captured while the event was held, else from the row written in the previous cycle, else from
the RAM. The table RAM returns the old row when it is read in the cycle it is written, and a
read in the cycle its entry is written is left out, so an event that follows another of its tag
by one or two cycles needs the first or the third source.

Header lookups from the ingest are answered in the cycle after the first beat and update the
read-ID table. An event whose tag is being looked up in the same cycle waits one cycle, so that
the lookup is applied first. The read-ID table is flops, so the decision sees every command and
lookup of earlier cycles without forwarding.

We checked which of the three forwarding sources the event sequences reach. The sequencer
tests count every cycle in which each source is selected, and the counts are printed in their
logs:

* the held copy is selected in seq_back_to_back and seq_same_tag_burst, where results and
  duplicate lookups of one tag meet,
* the E2 copy and the previous write are selected in seq_timeout_burst, where queued timer
  events meet their own tags,
* no source is selected in the soft and rebuild tests, as expected, because each new event
  kind (grant, member start, rebuild done) answers a push from E2 that passes a queue and, for
  the rebuild events, the rebuild unit first, at least four cycles after the E1 that caused it.

With each source removed in turn from a copy of the design, all 31 sequencer tests still
pass. In every sequence we found, the events that reach a forwarding source either end a job that
has already ended, which the read-ID view stops, or leave the fields that the next decision
uses unchanged. We keep the three sources, because without them the design would be correct
only through the latency of the ingest and the rebuild unit, which neither unit promises.

The pipeline model of ``make model`` settles it. It reaches all three sources, and with any one
removed it finds a counterexample:

* without the E2 row, a result that follows the timeout of its soft read by one cycle reads
  the row from before the timeout, stores its sense-0 flags and writes the read phase back over
  the ended job, and the slot is then freed under it,
* without the held copy, an event held for a lookup of its tag has no valid row, because the
  RAM is not read again while E1 holds,
* without the written row, an event taken while E2 writes its tag has no valid row, because
  that RAM read is left out.

A grant takes only the held copy. The only other events a waiting job receives are results of
reads it no longer owns, and those write no row, so the model asserts that a grant never needs
the E2 or the written row.

Queues and sampling
^^^^^^^^^^^^^^^^^^^

The outputs are queued: read requests 64 deep, decode requests, decoded releases and releases
as read 8 each, rebuild requests 64, member reports 4 and finish records 8. E0 stops while the
finish or member-report queue could not take what E1 and E2 may still push, which for the
finish queue is above five records. A finish record stays two cycles in the queue while the completion port to the job
tracker is ready, and it always is, because the tracker's completion queue has an entry for
every tag. The finish queue therefore holds two records at most and never stops E0 in the
block.

* The start entry is read when a new-job or member-start event is decided, from the die's entry
  in the sticky table of the descriptor's mode for a new job and of the row's mode (the
  parent's) for a member. The sequencer's own sticky write, made in E2, is not passed on, so an
  event decided in the cycle of that write starts from the entry before it. The interface
  leaves that order free.
* The offsets, the retry class and SOFT_DELTA are sampled when a request enters the output
  stage of the read-request port, after its queue.
* SYN_CEILING and ERASED_THRESHOLD are compared when the ingest result event is taken.
* RETRY_LIMIT is compared in E1 each time a step fails, and SOFT_EN, REBUILD_EN and
  STRIPE_MASK are sampled in the E1 whose failure reaches their step.

Ladder
^^^^^^

The retry walk takes entries S+1, S+2 and so on, modulo 32, for at most RETRY_LIMIT reads.
Every hard read of the ladder that neither ends the job nor fails its packet updates the best
weight and its entry, the read being decided included, with a strict comparison so that the
earliest read wins a tie. When the walk fails, the next step is chosen in the same E1:

* soft, when the build has the soft path and SOFT_EN is 1, at the best entry,
* rebuild, for a job (never for a member) when the build has rebuild and REBUILD_EN is 1,
* otherwise the ladder ends UNCORRECTABLE.

Soft step
^^^^^^^^^

A job that reaches the soft step always enters a wait queue, even when a set and a slot are
free, and is woken by a grant event. This keeps the reservation out of the deep E1 decision
path. The cost is about four cycles per soft read, against 1,022 beats of sense data (511 for a
2 KiB read).

There are two FIFO queues, one for members (depth 2, since rebuild serves one job at a time)
and one for jobs (64, one entry per tag). The head served is the member head whenever a member
is in its queue, counted from the cycle after its push, and it stays fixed from the grant event to
its E1. The exception is a passed job head. A member grant taken while the job queue is not
empty, in a cycle with a free set and a free slot of 0 to 6, sets a flag that serves the job queue
until its head's grant ends in E1, so no job head is passed twice. The flag is a register, so the
queue select gains one gate and no path from the slot or set state. A grant event is raised when no other grant is in flight and the head has a free set and a
free slot of its kind (slot 7 for a member, the lowest free slot of 0 to 6 for a job). From then on the slot it will
take is claimed, which hides it from the header lookup, so a hard first beat in that cycle gets
RETRY and waits for the next slot. In E1 the grant reserves the slot and the set and issues
the soft read with its soft, set and slot fields in the read-ID table. When no generation is
usable, nothing is reserved and the job ends READ_ERROR at the soft step.

The sense packets of a soft read are accepted in order into the reserved slot and set. The
result of sense 0 stores its erased, zero-weight and CRC flags in the row, the results of
senses 1 to 5 change nothing, and the result of sense 6 decides from the stored flags with the
rows of the decision table, the ceiling row left out. A result with a bad packet length at any
sense ends the ladder READ_ERROR and abandons the read ID with the senses not yet accepted
counted as due. A wrong sense index fails the read at its lookup and ends through the timer
event path, as for a hard read.

Slot and set ownership
^^^^^^^^^^^^^^^^^^^^^^

Each slot keeps a count of packets written into it whose result has not been taken, and a
pending flag set by the sequencer when its owner is done with it. A slot is freed in the cycle
in which it is pending and the count is zero, so a release never frees a slot that an accepted
packet still streams into. A set is paired with the slot of its soft read and frees with it.

The owner is done with a soft read's slot and set after a failed decode, after the release
done, after a sense-6 decision that ends or fails the step, or when its job ends by a timeout,
a malformed packet or a bad length. A result that arrives for a read that is no longer live
counts its slot down and marks it pending, so the last packet of an abandoned read frees the
slot and the set. Hard reads take their slot at the first beat as before and go through the
same count.

A read ID can be issued again while a result of its last use still waits for the sequencer, for
example after a soft read times out with a sense mid-stream. To keep such a result from being
taken for the new read, the read-ID table keeps two 3-bit counts per tag: results owed to the
current read and results owed to earlier reads. An accepted lookup adds one to the first. A read
issue moves the first into the second. A result taken in E1 counts the second down while it is
not zero and is then stale, so it only gives back its slot, otherwise it counts the first down.
This is exact because the ingest returns results in packet order, so a tag's stale results come
before any result of its current read. A single count of the current read, cleared at the issue,
is not enough, because the ingest can accept the new read's first packet before the old result
is taken (a copy of the pipeline model with that rule fails). We did not count pending results
into the abandoned generation's due count either, because that needs the same per-tag count,
must also act where a read ends without being abandoned, and keeps generations blocked longer.

Rebuild
^^^^^^^

At the rebuild step the job sends a rebuild request with its tag, its own die and STRIPE_MASK,
and its row waits in the rebuild phase. The rebuild unit checks the entry rule and starts the
members in order.

============== ===========================================================================
Event          Action of the sequencer
============== ===========================================================================
member start   starts steps 1 to 3 at the member die, from the member die's entry in the
               sticky table of the row's mode, under the parent tag, and marks the row as a
               member
member end     sends a member report (OK after the release done of the member codeword,
               ERASED, UNCORRECTABLE or READ_ERROR) and waits for the next member start
rebuild done   completes the job with the status and, for OK, the flips of the rebuild done
============== ===========================================================================

Member reads carry the member die on the read-request port and use slot 7, member decodes and
releases carry the member flag, and a member OK writes the member die's entry in the sticky
table of the row's mode. The die field of the row holds the member die while a member runs,
because the job's own die is not needed after the rebuild request. The completion reports the
rebuild step once a member ladder was started (a member whose first read found no read ID
included), else the step of the last read. Reads count over the job and all members, at most
1,056.

Under ``PLS_NO_SOFT`` the soft step is never chosen, and under ``PLS_NO_REBUILD`` a job whose
walk or soft read fails ends UNCORRECTABLE at the step of its last read. The wait queues and
the rebuild ports stay in place and are never used.

Read IDs and the read timer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read is outstanding until the lookup of its last expected packet is accepted. When a read is
abandoned, its generation records the number of senses not yet looked up, and every late packet
dropped for it counts the number down. A packet with the wrong sense index abandons the read at
its lookup and is not counted as due. When ID_RETIRE and a new abandonment of the same tag meet
in one cycle, the new count is kept. After reset the first read of every tag uses generation 0.

The timer keeps one count for the whole block, which advances in the cycles in which the sense
port is ready or idle. Each read stores its deadline on that count when its request is
handshaken, and the deadline is dropped when the read's last expected packet is accepted (for a
hard read, at its first beat). A scanner compares the deadlines of eight tags per cycle, so it
visits all 64 tags in eight cycles, and a timeout is seen at most 10 cycles after the count
reaches the limit. It then enters as a timer event. Pending timer events are taken lowest tag
first. The scan can find a read again in the few cycles before the abandonment of its taken
event clears the read, so a read raises at most two timer events, and the second is inert. A packet whose lookup is answered after the
count reached READ_TIMEOUT but before the timer event reaches the engine is still accepted, and
the job completes normally, because the timeout takes effect only when the engine processes it.

Per tag the state row holds the step, the walk count, the current entry, the best entry and
its weight, the read-ID generation in use, the kind of read and the next expected sense, the
slot and soft set, the reads count, and the rebuild member index. Per tag and generation a
3-bit count of packets still due marks abandoned read IDs.

Ingest and codeword buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~

Packets arrive whole, so the ingest needs one set of accumulators. It looks up the first beat,
then writes one column per beat into the slot and folds the column into 16 rotating row
accumulators, the zero count and the CRC. The accumulator selects each column's rows and shifts
from the code table by the column's two one-hot nibbles, which the ingest keeps beside its beat
count, because a decode of the binary count missed the clock. The result reaches the sequencer 7
cycles after the last beat, and the first beat of the next packet is taken about 7 cycles after
the previous TLAST. Only sense 0 is accumulated, so senses 1 to 6 report a weight and a zero
count of 0. A long packet's weight and zero count cover the columns of its read's format (its
first 146 or 73 beats), and the CRC is reported good only for a packet that is good.

The lookup answer also says whether the read is soft and which soft-plane set it holds. For a
soft read the ingest passes each of the format's first beats of every sense to the soft-read
assembler on the plane write bus (set, sense index, column, Z data), one cycle after the beat's
handshake. Sense 0 is also written to the slot exactly as a hard read, so the syndrome weight,
the zero count, the CRC, a release as read and the flip count all use the raw sense-0 bits.
Senses 1 to 6 are written to the planes only. Every sense reports a result, and for senses 1 to
6 good means that the packet had exactly the length of its format.

The buffer holds eight slots of 146 x Z bits, split into bank A and bank B so that a core reads
a pair of columns per cycle while the ingest writes another slot. A 2 KiB codeword uses the
first 73 columns of its slot, at the bank and address of the 4 KiB columns of the same index.
Its contents survive reset, and a column that was never written reads undefined. Slot 7 is kept
for rebuild members. A hard read takes a slot at its first beat. In the plan, a soft read
reserves a slot and a soft-plane set when it is issued, because its later senses can queue
behind other packets. Soft reads therefore hold at most two of the seven job slots, one per
soft-plane set. A hard packet that waits at the ingest for a slot then waits only for decodes
and releases, never for packets queued behind itself. The ladder model deadlocks when the sets
are as many as the job slots. A slot belongs to one agent at a time: the ingest while loading,
one core during its first iteration or a BF engine during its load, then the release checker.

Each BF engine has a read port of its own on the buffer. It names a slot and one bank address,
and gets the hard bits of that address in bank A and in bank B two cycles later, as a core does
for a hard read. The port takes no soft-plane path and exists in every build. Its bits are
selected by a one-hot slot code registered per group of 32 lanes, as for the cores' bins. At
most one agent uses a slot bank in a cycle, and the buffer's bound checker counts the engines
with the other agents.

Soft planes
^^^^^^^^^^^

The buffer also holds two soft-plane sets. A set keeps a 3-bit bin for every bit of a codeword,
banked A and B with the column map of the slots, one word of Z bins (3 x Z bits) per column. Each
set and bank is one 1R1W RAM behind the RAM wrapper, because the assembler reads and writes in
the same cycle. A set is loaded by the assembler from the first beat of sense 0 to the last beat
of sense 6, and is then read by one core during its first iteration. The two never use a set at
the same time, so a core reads one set while the other loads.

The soft-read assembler (pls_soft_assembler) is a two-stage read-add-write pipeline that takes
one beat per cycle and never stalls the sense port:

- Stage 1 maps the column to its bank and address and reads the word of the set. A sense-0 beat
  reads nothing.
- Stage 2 writes bin = bit for sense 0 and bin + bit for senses 1 to 6.

After seven senses each bin is the number of senses that read 1, so a bubbled pattern counts
like a thermometer code. A beat writes its column one cycle after reading it, so the beat that
directly follows must name another column of the set. Beats of a packet go to increasing
columns and the first-beat lookup separates packets, so no bypass is built. The ingest checker
asserts that distance, and the RAM wrapper's checker flags a read and a write of one address in
the same cycle. The last write of a set lands 2 cycles after its beat enters the buffer, and the
buffer checker flags a core read of the set that enters the buffer sooner.

A core read with soft = 1 returns the bins of its set and leaves the slot banks alone. With
soft = 0 it returns bin 0 or 7 from the slot. Both arrive ``PLS_BUF_RD_LAT`` (2) cycles after the
request. Reset cuts a load in progress, and the set must then be loaded again from sense 0.
Under ``PLS_NO_SOFT`` the planes and the assembler are left out, the ingest writes no plane, and
every core read returns hard bins.

Dispatch and cores
~~~~~~~~~~~~~~~~~~

Dispatch holds up to eight decode requests in a table whose entries never move. An 8 x 8 age
matrix keeps their arrival order. A new request takes the lowest free entry, its row records
every entry already held, and its column is cleared in the other rows. The oldest entry of any
subset is then the one with no older entry in that subset, an AND over eight bits per entry,
so no search runs along the queue.

In the handshake cycle of a request, dispatch copies every decode setting into its entry:
MAX_ITER, STALL_ITERS, OFFSET, the LLR table of the read's retry class, BF_MAX_ITER and the
three threshold rows. It also fixes the entry's class there. The request is BF-eligible when it
is a hard read, not a rebuild member, BF_ENABLE is set and ``s_dec_weight`` is at most
BF_WEIGHT_LIMIT, or BF_WEIGHT_LIMIT >> 1 for a 2 KiB request. Every other request is core class.
A register write after the handshake never changes the request, also not after a fallback.

Core-class requests are served as they were before the engines. Dispatch chooses from the
cores' ready signals of the previous cycle, makes at most one core assignment every two cycles
and takes the lowest free core first. It gives the oldest core-class entry, except that core
NUM_CORES - 1 serves the oldest waiting rebuild member first. A job entry that such a member
passes is flagged, and while a flagged entry waits no member is chosen, so the flagged entries
go first and no entry is passed twice. An entry leaves the table when it is chosen for a core.

Eligible requests go to the BF engines, oldest first, by the same rule on the engines' readies
and at most one engine assignment every two cycles. This choice runs beside the core choice, so
a core and an engine can each get a request in the same cycle. An eligible request never takes
a core directly. Its entry stays in place, parked, until the engine decode ends:

=========================== ==================================================================
Event                       Action on the parked entry
=========================== ==================================================================
result, converged           records engine and buffer, waits for a BF release request
result, not converged       becomes core class (a fallback)
verdict, pass               leaves the table, the step ends with the release
verdict, fail               becomes core class (a fallback)
=========================== ==================================================================

A parked entry keeps its age, so a fallback is served ahead of every request that arrived after
it, and it never needs a free entry to come back. BF release requests go to the release checker
one at a time, the oldest converged entry first, and the tag, slot, engine and buffer hold until
the handshake. Engine results and verdicts are pulses without a ready. They are registered on
arrival and matched to their entry by tag, which is unique in the queue, so a fallback joins the
core class two cycles after its pulse. Two engine results and a verdict can arrive in one cycle.
``bf_fallback_inc`` gives the number of fallbacks of the cycle (0 to 3) and ``bf_decode_inc``
marks the cycle after an engine handshake, for the BF_FALLBACKS and BF_DECODES counters. The
handshake is registered first so that an engine's ready, which follows its stop test, does not
reach the counter's adder. ``bf_waiting`` is high
while an eligible entry waits for an engine.

Results are collected from the cores by a rotating token. Each core has
two hard-decision halves, so a finished codeword waits for the release checker while the core
decodes the next.

Statistics
~~~~~~~~~~

pls_stats sits beside the register file. Its input is the rdone handshake from the release
checker to the sequencer with pass set, and the weight is that report's flip count. These are
the codewords that the interface note counts. A codeword released as read reports 0 flips, a
stripe member's rdone follows its addition to the accumulator, and the rebuilt codeword's done
goes to the rebuild unit, so it never reaches this port. At most one codeword is counted per
cycle, and a burst may count one in every cycle.

The unit has three input stages, four figure stages that follow the closing sum, and a late
stage that replays stage 3 four cycles later for the histogram, the minimum and the maximum.

1. The input register takes the pulse and the weight. STATS_CONTROL loads on the same edge.
2. The weight is shifted right by BIN_SHIFT and clamped to bin 15, and the bin is registered
   one-hot. The interval length is registered as the mask 2^INTERVAL_SHIFT - 1, together with
   INTERVAL_SHIFT itself.
3. The count and the sum add the codeword. When the running count equals the mask, the codeword
   closes the interval, the count and the sum are emptied, and the closing sum and
   INTERVAL_SHIFT enter the figure stages. The pulse, the one-hot bin, the weight, the close and
   the empty flags enter a four-stage delay.
4. Figure stages F1 to F4 compute STATS_MEAN and STATS_RAW_BER (below).
5. The late stage adds the delayed codeword to the 16 bins, the minimum and the maximum. On a
   delayed close it copies them to the snapshot registers, together with the sum, the count
   (2^INTERVAL_SHIFT), the two figures from F4, and steps STATS_SEQUENCE, all on one edge.

The sum and the raw BER sum (see 2 KiB codewords) are the only figures that can saturate. An
interval closes at 2^INTERVAL_SHIFT codewords, at most 2^31, so the count and the bins never
reach 0xFFFFFFFF and have no saturation logic. The sum takes a 16-bit weight into a 32-bit
saturating add. The add is about 1.1 ns at the slow corner and the carry-out select and the
empty select follow it, which leaves margin in the 2.22 ns cycle. The interval end is a flag
register that is set one codeword ahead, when the incremented count equals the interval length,
because a compare in front of the clear enables missed the clock. For the same reason the count,
the 16 bins and STATS_SEQUENCE each step in two 16-bit halves, with a flag register that marks a
low half of all ones and carries into the high half on the next step. Both halves load on one
edge, so every read sees a whole value. The running minimum starts at 0xFFFF when an interval is
emptied, while the snapshot minimum resets to 0 as the register table gives it.

Figures
^^^^^^^

STATS_COUNT is 2^k for k = INTERVAL_SHIFT of the closed interval, so the mean is the sum shifted
left by 8 and right by k. For a power-of-two Z the raw BER is
floor(S x 2^B / 146 / 2^k), where S is the raw BER sum and B = 32 - log2(Z) (24 at Z = 256, 26 at
Z = 64). No divider is built. The sum is multiplied by the constant
R = ceil(2^(B + 23) / 146), the product is shifted right by 23 and then by k:

=========== ======================================================================
Stage       Work
=========== ======================================================================
F1          twelve partial products, each sum byte times a 16-bit chunk of R
            (8 x 16 bits), and the two hold flags
F2          three carry-save levels take the six rows of products to two vectors,
            and the low 40 bits are added
F3          the high bits are added with the low carry, giving the quotient
F4          the quotient and the mean are shifted right by k, and a held figure
            becomes 0xFFFFFFFF
=========== ======================================================================

R is 40 bits at Z = 256 and 42 bits at Z = 64. The quotient is exact, by this bound. R is too
large by less than 1, so the quotient before the floor is too large by e < S / 2^(23 + k). For
k <= B the exact quotient is a multiple of 1/146, and a raw BER below 2^32 needs
S < 146 x 2^(32 + k - B), so e < 146 x 2^(9 - B), which is below 1/146 for every Z up to 256.
For k > B the exact quotient is a multiple of 2^(B - k) / 146, and e < 2^(9 - k) stays below
that step. A held figure needs no exact quotient, because the flags are decided from the sum
alone in F1: the mean is held when S >= 2^(24 + k), and the raw BER when
S >= 146 x 2^(32 - B + k). With 39 fraction bits instead of 23 the quotient would be exact
before the shift too, for every sum, but the products would be a third wider.

The widest single-cycle steps are the 8 x 16 constant products in F1 and the 40-bit adds in F2
and F3. The count of figure stages fixes the late-stage delay at four, so that the figures and
the rest of the snapshot are copied in one cycle, including a saturated sum.

Snapshot timing
^^^^^^^^^^^^^^^

A write to STATS_CONTROL takes effect in cycle W, the cycle after its later handshake. The
write pulse is registered beside the stage-1 codeword, and it empties the running interval on
the edge where stage 3 adds the codeword that is one stage older. That older codeword came
before the write, so it may still close its interval and make a snapshot, and the write then
discards whatever it left. The codeword whose pulse falls in cycle W is binned with the new
BIN_SHIFT, compared with the new interval length, and starts the new interval. Every write
to STATS_CONTROL empties the interval, also one whose strobes change no field. The late stage
sees the same close and empty flags four cycles later, so the histogram empties in step.

A read of a snapshot register takes the word offset on the AR handshake edge into a register of
pls_stats. In the next cycle the value is selected from that register and the register file
copies it to RDATA, so the statistics read path starts at a register, and RVALID rises at the
same time as for every other register. A read of STATS_CONTROL goes through the register file's
own path, so that a write and a read of it meet as they do on every other writable register.

The timing below is what a testbench needs. Cycle C is the cycle of the rdone handshake that
closes an interval.

============================================== =========================================
Event                                          Cycle
============================================== =========================================
snapshot update (late-stage load enable high)  C + 6
register read, AR handshake at or before C + 5 returns the snapshot from before the
                                               update
register read, AR handshake at C + 6 or later  returns the new snapshot
STATS_CONTROL written with effect in W         codewords counted in W and later are in
                                               the new interval
============================================== =========================================

The interface note promises the snapshot from the cycle in which ``m_cpl_valid`` first presents
the closing job's completion. That completion cannot come sooner than C + 6: the sequencer
decides the rdone event in C + 1 and pushes the finish record in C + 2, its finish queue
presents it in C + 4, and the job tracker's completion queue presents it in C + 6. The rule
therefore holds with no cycle to spare, and any shortening of that path, or a longer statistics
pipeline, breaks it. In one run of top_stats_races, a monitor bound to the top for that run
only, and not part of the test suite, measured a least distance of 6 cycles over 193
completions.

The unit holds about 2,010 flops at Z = 256 by unit synthesis (``make synth-unit``), against
1,390 before the figures: the running interval, the snapshot and STATS_SEQUENCE as before, 140
in the four-stage delay, and the rest in the figure stages and the two new snapshot registers. Reset clears the control fields to 0x00000A02, the pipeline valids, the
running interval, the snapshot and STATS_SEQUENCE. The figure stages hold data only and are
not reset.

The unit testbench (dv/unit/stats) drives the pulse directly and checks every read against a
reference model in the testbench, which computes the mean and the raw BER by integer division.
A second unit built for Z = 64 sees the same codewords and writes, and its read port is checked
against the same model at Z = 64. We simulate the sum's saturation with 2^17 codewords of
weight 0xFFFF. The sum reaches 0xFFFFFFFF at the 65,537th and holds there. Intervals longer than
2^17 are not simulated to their end, because 2^31 codewords cannot be run in a unit test. For
INTERVAL_SHIFT 0, 7, 8, 9, 16, 17 and 31 the figures test instead puts a running count a few
codewords short of the end and a sum that such a count can reach (often the largest, up to
0xFFFFFFFF) straight into the count and sum registers of both units and the model, and then
closes the interval with real codewords. The sum-hold assertion is switched off for that cycle.
The directed test stats_control_close puts the last codeword of an interval of four from
three cycles before to two cycles after the effect cycle of a STATS_CONTROL write and checks
STATS_SEQUENCE, STATS_COUNT and STATS_SUM against the rule above.

Register file
~~~~~~~~~~~~~

==================== ===========================================================================
Module               Work
==================== ===========================================================================
pls_regs             the control space, CAPABILITY, read-ID retirement and the table instances
pls_regs_write       the AXI4-Lite write channel, the write decode, the flags taken with the
                     address and the byte merge
pls_regs_config      CONTROL, DECODE, the ladder and BF settings, CLASS_MODE, SOFT_QLC and the LLR
                     tables, with the settings passed on as they are written
pls_regs_status      ERROR, IRQ_ENABLE and ``irq``, STRAY_COUNT, DUP_TAG and the BF counters
pls_regs_read        the read channel and its mux
pls_regs_sticky      both sticky tables
pls_regs_retry_table the retry table RAM, its staging and its written flags
==================== ===========================================================================

A write is decoded from the registered AW address in the cycle after both halves are in, and
most registers take the merge of the write data and the addressed register's current value by
WSTRB. The sticky entries, the LLR entries and the STATS_CONTROL fields each lie within one
byte, so they take the write data directly under their own strobe, and the table flags are
decoded from AWADDR when the address is taken. This keeps the register mux and the address
decode off the 160 sticky and 160 LLR enables and off the path to the statistics settings,
with the same result as the merge.

A unit that samples a setting in the cycle of its event must see a write that takes effect in
that cycle. The register file therefore passes on the value being written, merged from the
setting's own register under a flag decoded when the address is taken, in the cycle in which the
write takes effect: the CONTROL enables, SYN_CEILING, ERASED_THRESHOLD, RETRY_LIMIT,
STRIPE_MASK, CLASS_MODE, NS_FORMAT, the firmware writes of both sticky tables and every decode
setting. CRC_INSERT, SOFT_DELTA, SOFT_DELTA_QLC and READ_TIMEOUT leave from their registers,
because the encoder, the read-request output stage and the read timer take them a cycle after
the event that samples them. Register reads and write merges use the registers, never the values
being written.

Cell modes
~~~~~~~~~~

QLC pages change only what a read request carries and where the ladder starts. The codeword,
the sense packets, the decoders, the soft fold and the ladder's steps are the same for both
modes, so the change stays in the register file, the job tracker and the sequencer's edges.

* CLASS_MODE is one register of four bits. The job tracker takes the bit of the descriptor's
  class at the accepting handshake and keeps it in a flop per tag, beside a copy of the class,
  so STATUS.CLASS_ACTIVE is the OR over active tags of a class match.
* The read-request stage takes ``m_rd_mode`` from the tracker's flop, looked up by the tag of
  the read beside the descriptor fields. A member reads under its parent's tag, so its reads
  carry the parent's mode.
* The mode also goes to the sequencer with the new-job event and is stored in the job's row,
  and a member start keeps it there.
* The retry table grows to 122 bits per entry in the same single RAM (4 x 32 words), with
  the 128 written flags that reset clears. The extension window has two staging registers of
  its own. The word-1 write builds the whole entry from the word-0 staging, word 1 and the
  extension staging, and clears the extension staging in the same cycle. The sequencer's read
  and its same-cycle commit bypass keep their latency, now over 120 offset bits.
* The read-request stage zeroes levels 8 to 15 of a TLC job's request, so a TLC job never
  depends on what the extension window holds.
* The same stage picks the soft step by the job's mode, SOFT_DELTA for TLC and SOFT_DELTA_QLC
  for QLC, in the cycle in which it takes the entry, so both steps keep the sampling point
  that SOFT_DELTA had.
* The sticky table becomes two tables of 32 x 5 flops, indexed by die and selected by the
  row's mode for the start entry of a job or member and for the write at an OK completion.
  The sequencer's write wins a same-cycle firmware write within its own table only.

The register address grows to 13 bits for the extension window at 0x1000. STICKY_QLC uses the
hole at 0x180, CLASS_MODE the word after BF_FALLBACKS and SOFT_QLC the word after CLASS_MODE,
so every address of release 1.0 keeps its meaning. SOFT_DELTA_QLC has a register of its own
rather than the free byte of RETRY, because firmware that writes RETRY whole would clear it.

We chose the reset value of SOFT_DELTA_QLC on the model's QLC channel, on fresh wordlines with
the noise raised to 153% of nominal, where the centre sense reads at raw BER 8e-3 (8.06e-3 by
the state distributions, 6.5e-3 to 9.5e-3 by page type). Each step from 1 to 6 was decoded with
the reset LLR table and with the channel's bin LLRs scaled to magnitudes 8 to 12.

==== ============================== =====================================
Step 8e-3, 2,000 pages, reset table 1.6e-2, 400 pages, fixed / float fails
==== ============================== =====================================
1    100%, 3.09 iterations          87 / 22
2    100%, 2.89 iterations          0 / 0
3    100%, 3.35 iterations          95 / 0
5    48.9%, 8.22 iterations         400 / 35
6    0%, 5.98 iterations            400 / 134
==== ============================== =====================================

Step 2 is the only one at which the reset table stays within 1.5 times floating point at every
point we tried (211 against 201 failures at 2.2e-2), so SOFT_DELTA_QLC resets to 2. The outer
senses then sit about 1.5 sigma of a QLC state from the level, and the bins' true LLRs (9.3,
5.1, 3.1 and 1.0) fall close to the reset table. Bins 0 and 7 are also the hard LLRs of every
walk read of the class, and a magnitude of 12 there failed 7 of 1,000 hard reads at 4e-3, so we
keep the reset table for QLC. The model puts its QLC entries in retry class 1, so that firmware
can tune their table apart from TLC. At the TLC step of 6 the same pages decode 0%, because
the outer senses land past the middle of the next state.

On the model's ladder at the end-of-life shift with 15% more noise (raw BER 8.7e-3 at entry 16),
the walk recovers 1,201 of 2,000 pages and the soft read rescues the other 799, none released
wrong. ``make fer`` reports both figures.

We kept the ladder, the read-ID rules and the sequencer's event order unchanged for QLC jobs.
The mode is one more field that stays with a job, like its class, so the Murphi models of the
ladder and the sequencer pipeline need no change.

2 KiB codewords
~~~~~~~~~~~~~~~

A namespace can be set to 2 KiB codewords, which carry 2,048 bytes of user data and 32 bytes of
metadata at the code rate of the 4 KiB codeword, so a small read senses, decodes and sends half
as much. Both formats are in every build and mix freely in the job table, the buffer, the
decoders and the stream ports. We kept one slot size, one bank map and one set of memories, and
one format bit travels with every request, so a unit changes only where it counts columns, rows
or layers.

Format per job
^^^^^^^^^^^^^^

* NS_FORMAT holds one bit per namespace and is passed on as written, like CLASS_MODE. The job
  tracker takes the bit of the descriptor's namespace at the accepting handshake and keeps it in
  a flop per tag beside the mode, so every read of a job, its soft read and its rebuild members
  included, has one format.
* The sequencer gets the format with the new-job event and the descriptor lookup, and sends it
  with each request it makes for the job: the read request, the header answer to the ingest and
  the decode, release and rebuild requests. Rebuild members run under the parent's tag, so they
  are read in the parent's format.
* The ingest takes the format from the header answer. The syndrome accumulator gets it with the
  first column and selects one of its two column tables from a register, so the result keeps its
  8-cycle budget. A packet of the other format's length fails as malformed.
* SYN_CEILING and ERASED_THRESHOLD in the sequencer and BF_WEIGHT_LIMIT in dispatch count checks
  or bits over the whole codeword. For a 2 KiB codeword they are compared with the setting
  shifted right by one, which is the same test as comparing twice the count, at equality and
  for odd settings alike.

Fixed bank map
^^^^^^^^^^^^^^

A 2 KiB column c is stored at the bank and address of 4 KiB column c. The slots, the soft
planes, the core memories, the BF engine banks and result buffers and the rebuild accumulator
therefore need no second map, and a 2 KiB codeword takes the first 73 columns of each (bank A
addresses 0 to 31, bank B addresses 0 to 40). The cost is an uneven split of 32 columns in bank
A and 41 in bank B, with 118 and 159 edges per iteration, so no 2 KiB matrix can take fewer than
159 pairs per iteration on this map, where the plan assumed about 140. We kept the
map, because a second one would add an address function to every unit that reads a slot, and
the budget below still holds with a wide margin.

Code and schedule
^^^^^^^^^^^^^^^^^

The structure is given under 2 KiB code. The plan put every information column in the four even
rows or the four odd rows, so that consecutive layers would share only their parity column, as
in the 4 KiB code. In the model that placement failed 639 of 2,000 codewords at raw BER 4e-3 on
hard reads, where the 99% target allows 20 (row D1). Floating-point min-sum failed about as
often, so the fault was in the code and not in the quantization. The even and odd rows decode
almost apart, and a failing codeword had one half stuck with about 40 wrong bits. A search over
shifts did not cure it, and the one shift set that passed at 4e-3 failed 60% at 5e-3. We
therefore placed 16 information columns on pairs of consecutive rows, two per pair with rows 7
and 0 counted as a pair. The model then decodes all 2,000 codewords at 4e-3, in 5.7 iterations
on average, and needs 2.53 iterations at 1e-3 (``make fer``).

Consecutive layers now share two information columns and one parity column, where the plan
allowed only the parity column. The schedule under 2 KiB code orders them so that the generator
can prove no hazard stall for write-back latencies of 1 to 16 cycles. The core tests measure no
stall in any 2 KiB decode (core_stop_2k_z256 and core_budget_2k_z256 report it), and the closest
read of a shared column comes 7 cycles after its write-back, against 5 in the 4 KiB schedule. An
iteration therefore takes 159 cycles, one per pair.

Decoders
^^^^^^^^

* Dispatch copies the format into the entry with the decode settings and passes it to the core
  or the BF engine and with a BF release. A fallback keeps it.
* A core keeps the request's format in a register for the whole decode and uses it as the top
  address bit of the schedule ROM that holds both codes, so no per-cycle path grows (see the
  core's Pipeline). A 2 KiB decode converges on 8 clean layers in a row.
* A BF engine keeps its banks and its group rule. A 2 KiB load reads slot addresses 0 to 40 in
  41 cycles, an iteration is 21 groups, and groups 16 to 20 carry bank B columns only. Columns 0
  to 64 take the weight-4 threshold row, column 65 the weight-3 row and columns 66 to 72 the
  weight-2 row, over syndrome rows 0 to 7. The engine's cycle counts follow the 4 KiB formulas
  with 41 load cycles and 21 groups, 46 for a clean load and 50 + 21i after i iterations, as in
  the model.

Release and output
^^^^^^^^^^^^^^^^^^

The check engine reads the 73 columns of a 2 KiB codeword in a pass of 74 cycles, and data out
sends columns 0 to 64 with TLAST on beat 64.

The output engine needed a new order (row DR22). A clean 4 KiB codeword's bypass packet of 130
beats can still be open when a clean 2 KiB codeword behind it reaches the release, about 80
cycles after the 4 KiB codeword's last beat. Under the earlier rule a bypass packet could not
take the output from another bypass packet, so the 2 KiB packet waited about 66 cycles, and up
to 130 more behind a decoded packet that ran to its TLAST. A 2 KiB bypass packet taken while
another bypass packet is open now goes first and takes the port from that packet, which resumes
after its TLAST. At most two bypass packets and one decoded packet are open, and the release
port holds a bypass release while two bypass packets are open or waiting. A 2 KiB bypass packet
of 65 beats ends before the next codeword's last sense beat, so with data out ready each
error-free codeword keeps its 24-cycle budget in mixed traffic.

Everything else keeps the order of release 1.1. Bypass packets start in the order of their
codewords' last sense beats, a
bypass packet takes the port from the decoded packet, and at a bypass TLAST with another bypass
packet waiting the decoded packet runs to its TLAST (the finish rule of rows R2-4 and F1). The
finish rule now starts only where the packet left waiting is a 4 KiB one that has not started,
because a waiting 2 KiB packet would otherwise lose the budget again. The 2 KiB take-over
applies only while data out has not been back-pressured. After data out holds a beat while a bypass packet is
open or waiting, the order of release 1.1 applies to both sizes until no bypass packet is left.
A second started bypass packet is therefore always a 2 KiB one, which the release proof shows,
so a stream of 4 KiB codewords keeps the order of release 1.1 with at most two packets open. The
interface's release bounds were worked out again for mixed sizes, and the output engine's
checker and proof cover the new order and open-packet counts.

Write path
^^^^^^^^^^

The encoder takes a codeword's format with its first beat, from the NS_FORMAT bit of the
namespace on ``s_wr_tuser`` as the register file passes it on. CRC_INSERT is taken a cycle later
from its register, and both follow the same rule for a write around the first beat. A 2 KiB codeword has 65 information beats
and 8 parity beats, with the CRC in column 64 and the parity of the 2 KiB code. The output TUSER
is new (row DR23). With two valid lengths a cut packet can have the length of a whole one (a
4 KiB write with TLAST on beat 72 gives 73 beats), so the encoder sends the sampled format on
every beat and a framing flag on the TLAST beat, and the interface's integration rule has the
buffer manager discard a packet on that flag and never on its length.

Statistics
^^^^^^^^^^

The histogram, the minimum, the maximum, the sum and the mean take a codeword's corrected bits
once in either format. The raw BER comes from a second sum, to which a 2 KiB codeword adds its
corrected bits twice, and the st bus carries the format beside the weight for it. STATS_RAW_BER
then keeps its constant divisor of 146 x Z bits per codeword, so the figure stages stay one
multiply by the constant R, and the figure is the mean over the interval's codewords of
corrected bits per bit read. It is exact for an interval of one size, and a true ratio over a
mixed interval would need a divisor that varies with the mix.

Budget
^^^^^^

============================================ ==============================================
2 KiB budget                                 Figure
============================================ ==============================================
6 GB/s of 2,048-byte codewords               2.93 M codewords/s, 153 cycles each
per core with four cores                     614 cycles per codeword
one iteration                                159 pairs, 159 cycles without stalls
start and drain                              30 cycles
mean iterations allowed at raw BER 1e-3      (614 - 30) / 159 = 3.67
11 GB/s with BF on                           84 cycles per codeword
sense stream at 11 GB/s                      73 beats and a gap of about 7 cycles, 95% busy
check engine, output engine                  74 and 65 cycles per codeword
============================================ ==============================================

The plan allowed 4.2 iterations with about 140 cycles per iteration and 20 of drain. The fixed
bank map's 159 pairs and the measured 30 cycles of start and drain lower that to 3.67 (row D2),
which the measured figures below still clear.

================================================ =========================== ======================
Figure, raw BER 1e-3, hard reads                 Measured                    Run
================================================ =========================== ======================
mean iterations, 2,000 codewords                 2.53                        ``make fer``
core cycles per codeword, 256 codewords          430.9 (2.52 iterations, no  core_budget_2k_z256
                                                 hazard stall)
BF engine alone, 2,000 codewords                 99.75% decoded, 93.3 cycles ``make fer``
                                                 on average
================================================ =========================== ======================

The sense stream is the tight figure with BF on (row DR24). The ingest takes a packet's first
beat about 7 cycles after the previous TLAST, so a 2 KiB packet costs about 80 of the 84 cycles,
and that gap is the first to shorten if 11 GB/s is missed. The check engine then has about 10
cycles to spare between codewords.

Write-path encoder
~~~~~~~~~~~~~~~~~~

The encoder (``pls_encoder``) issues every output beat at one point, either an input beat or
one of the 16 parity slots that follow beat 129. A beat is issued only when the 8-entry output
FIFO has room for it, counting every beat still in the pipeline, so the stages behind the issue
point never stall. ``m_wr_tready`` therefore reaches only the credit count and the FIFO, and
``s_wr_tready`` is decoded from the issue state and the credit count. Seven beats are in flight
between issue and output at full rate, which leaves one credit spare.

===== ====================================================================================
Cycle Work
===== ====================================================================================
0     input handshake or parity slot, column count
1     input register, CRC data terms, CRC_INSERT taken after column 0
2     CRC state and closing value, row and shift lookup in the constant table
3     CRC inserted into column 129, coarse rotation (shift bits 7:4) of four edges, row decode
4     fine rotation (shift bits 3:0)
5     row accumulation or parity column, FIFO write
7     earliest output beat
===== ====================================================================================

The CRC register runs over whole columns. Column 129 is run with its top 32 bits forced to
zero, and 32 backward steps of the register then remove those zero bits, which gives the CRC of
the first 130 x Z - 32 bits. The backward steps are folded into the forward matrix at
elaboration, so the closing value costs one XOR level more than an ordinary column.

The 16 row accumulators sit in the cycle 5 stage. Column 0 loads them, and every later
information column adds its four aligned edges. The parity slots then pass through the same
stage in column order:

* column 130 is the XOR of all 16 rows and is also kept for columns 131 and 139,
* column 131 is row 0 XOR column 130 rotated by one,
* each later column is the next row XOR the previous parity column, with column 130 added
  again at column 139.

The rows shift down by one after each of columns 131 to 145, so the next row is always row 0.
The accumulators are not double-buffered. The next codeword's column 0 always reaches the
accumulation stage after column 145 of the previous one, because parity slots and input beats
share the issue point, so one bank is enough and no output cycle is lost.

The issue state is one of three:

======== ===================================================================================
State    Behaviour
======== ===================================================================================
INFO     ready while a credit is free, takes beats 0 to 129
PARITY   not ready, issues slots 130 to 145, one per free credit
DROP     always ready, consumes beats up to and including the next TLAST, issues nothing
======== ===================================================================================

An input TLAST before beat 129 ends the output packet on that beat and returns to column 0. A
beat 129 without TLAST ends the output packet there and enters DROP. Either case raises
``err_write_framing`` for one cycle, one cycle after the handshake. A packet cut at beat 129
still carries the CRC in column 129 when CRC_INSERT was set at its beat 0.

The unit tests (``dv/unit/encoder``, run by ``make test``) compare every output beat with the
model's encoder at Z = 256 and 64. With the input always valid and the output always ready they
measure:

============================================ ============== =================
Figure                                       Measured       Test
============================================ ============== =================
output beats per cycle, 32 codewords         4,672 / 4,672  encoder_rate
input ready cycles, codewords 2 to 31        3,900 / 4,380  encoder_rate
============================================ ============== =================

XOR rebuild
~~~~~~~~~~~

``pls_rebuild`` runs one stripe rebuild at a time. It applies the entry rule to each request as
it arrives. A refused request is answered UNCORRECTABLE at once and starts no member. Accepted
requests wait in a 64-entry FIFO, which cannot overflow because each tag has at most one
request. Refusals and finished rebuilds share a 4-entry done queue, so rbdone reports leave in
the order in which they arose, and the request port is not ready while that queue is full. It
is not ready in END either, nor in the cycle in which the final done or a failing member's done
ends the rebuild, so the finished report takes the first free entry and a run of refusals cannot
keep it out. The report then leaves behind at most the four reports queued when
the rebuild ended.

=========== ==================================================================
State       Work
=========== ==================================================================
IDLE        take the next request from the FIFO, load the other dies of its mask
START       start the accumulator
MEMBER      mstart for the lowest remaining die (priority encoder on the mask)
MEMBER_WAIT wait for mdone, add the flips, saturating at 0xFFFF
FINAL       final release request to the release checker
FINAL_WAIT  wait for the final done
END         push the report into the done queue
=========== ==================================================================

A member that ends ERASED or UNCORRECTABLE ends the rebuild UNCORRECTABLE, and READ_ERROR ends
it READ_ERROR. No further member is started in either case. A rebuild that reaches the final
release ends OK with the summed flips when the check passes, else UNCORRECTABLE with flips 0.
The next request is taken only after the report was queued, and by then the final packet's last
beat has been handshaken, so the accumulator belongs to one rebuild at a time.

``pls_rebuild_acc`` holds one codeword of 146 x Z bits behind the 1R1W RAM wrapper. The start
value follows the parity of the member count, which is the XOR of the remaining mask: the
constant codeword of the code table (``pls_rebuild_init_col``) for an even count, zero for an
odd one, and ``pls_rebuild_init_col_2k`` for an even count of a 2 KiB job, whose rebuild uses
columns 0 to 72 only. The start takes one cycle. It sets a 146-bit mask of unwritten columns, and an
unwritten column reads as its start value, so the RAM is never filled. The release output
engine adds one member column per cycle. The old column is read in the cycle of the request,
and the sum is registered and written two cycles later to keep the RAM output off the write
path. Requests less than three cycles apart must therefore name different columns, which holds
in column order. The check and output engines read the accumulator with the
buffer's 2-cycle latency. A read looks up the unwritten mask in its data cycle, which keeps the
column decode off the path from the check engine's column register. Reads and XOR writes never
meet, because a rebuild's members have all ended before its final release, and the checker
asserts that no sum is written in the cycle of a read request. Reset marks every column
unwritten with a zero start value, so a read before the first start returns zero.

Release checker
~~~~~~~~~~~~~~~

The check engine reads a decoded codeword one column per cycle, recomputes the syndrome with the
ingest's accumulator module (its column nibbles are registered one stage ahead), computes the
CRC and counts bits that differ from the raw read in the slot. A failed check still reports its
flip count to the sequencer. The output engine sends the information columns of the codeword's
format (0 to 129, or 0 to 64) with the tag on TID and TUSER. The two engines work on different
codewords at once. A codeword released as read skips the check engine, because the ingest
checked those same bits, and may take the output from any open packet between beats (see 2 KiB
codewords). It comes from the sequencer on a queue and port of its own, so it never waits behind
a decoded release that the check queue holds, and its first beat leaves 4 cycles after the
release request. The release-done report to
the sequencer and the free of the core's hard-decision half follow one cycle after the TLAST
handshake. Both engines take the hard decisions of a core or a BF engine through an AND-OR
select over the cores and engines that are built, so a build with fewer of them than the
request's index can name never indexes past the end of a hard-decision bus.

The output engine keeps two queues of two entries, one for bypass releases and one for passed
decoded releases, and issues one column per cycle into a 4-entry beat FIFO. The two read cycles
count against the FIFO, so at most four beats are issued and not yet out, and a beat is issued
only after the beat four places ahead of it has left. Bypass beats are issued first unless the
finish rule holds them, and bypass packets start in the order taken, apart from the one
exception for 2 KiB bypass packets (see Release and output under 2 KiB codewords). The finish
rule covers a decoded packet that has not started too, because bypass packets that follow one another under back-pressure would
otherwise hold it, and its job's completion, until the clean traffic ended. With the check
engine idle and room in the decoded queue, a passed 4 KiB release is queued 157 cycles after its
request, which is 146 column reads and the check pipeline.

A stripe member (``rel_member``) is checked the same way, or skips the check when it is released
as read. The output engine then reads all columns of the format (146 or 73) and sends each one
into the rebuild accumulator instead of the beat FIFO. A member therefore needs no FIFO room and
never reaches the data-out port. Its release done, with the flip count of a decoded member or 0,
and the free of its core half follow once the last column has been added. Members come one at a
time, because the sequencer reads the next member only after the previous one's done, so one
report register serves them.

The final release of a rebuilt codeword is requested by the rebuild unit on its own port and
enters the check queue ahead of a BF or decoded request in the same cycle. The check engine
reads it from the accumulator and reads no slot, and its flip count is discarded. On a pass the
output engine sends the information columns from the accumulator like a decoded packet, under
the same preemption and fairness rules. Its done goes only to the rebuild unit, after the TLAST
handshake or at a failed check, and it frees no core half.

BF results
^^^^^^^^^^

A converged BF decode comes from the dispatcher as a BF release request with its tag, slot,
engine and result buffer. The checker treats the engine as one more decoder. A request names its
decoder as {bf, core or engine, half or buffer}, and the check and output engines read a BF
result buffer on the engine's own read ports (``chk_bf``, ``out_bf``) with the same 2-cycle
latency and column order as a core half. The check is the same as for a core result, so a BF
result is still checked in 146 cycles and sent in 130 (73 and 65 for 2 KiB), and its flip count
is taken against the raw read in the slot.

The check queue takes one request per cycle. The final release of a rebuilt codeword goes
first. Between a BF release request and a decoded release request of the sequencer, one turn
bit (``bf_turn_reg``) gives the cycle to the kind that was not taken last, and it is set at reset
so that a BF request goes first. A release as read does not use the check queue and is never
held by the other two. At the measured BF throughput the check engine is busy about 95% of the
time and a BF request waits at almost every free entry, so a fixed order of BF ahead of decoded
releases would hold a decoded release back for as long as a run of BF-eligible pages lasts.
With the turn bit a decoded release waits for at most one BF request and one final release,
three passes of 147 cycles, which the interface note states and the bound checker asserts.

The outcome of a BF check is reported to the dispatcher as a verdict pulse (``bver``) one cycle
after the verdict leaves the check engine:

* A pass is reported when the output engine takes the verdict. The packet is then sent as a
  decoded one, under the same preemption and fairness rules, and its release done (pass and
  flips) goes to the sequencer after the TLAST handshake exactly as for a core result. The
  engine's buffer is freed by ``bf_free`` in the cycle the release done is first offered, and
  no core half is freed.
* A failure sends no data and no release done, and does not use the report register of failed
  core checks. The verdict pulse and ``bf_free`` come in the same cycle. The failure waits while
  the last beat of a BF packet is at the head of the beat FIFO, so that the two frees of
  ``bf_free`` never meet. The wait ends when data-out takes that beat, which needs only
  data-out and the release done port to be ready.

The check and output engines work on different codewords, so when both read the same engine
they read different buffers, which the bound checker asserts.

Reset
~~~~~

The top level samples ``rst_n`` into one register (``rst_n_reg``), and that register drives the
``rst_n`` input of every unit in place of the port. The port's 600 ps input delay therefore ends
at one flop, and the reset gating of the units and the RAM enables gets a whole cycle from the
register. Every unit resets its control registers synchronously and gates its valid and ready
outputs and its RAM enables with its own ``rst_n``, and the register file gates ``irq`` the same
way, so no port output depends combinationally on the ``rst_n`` port. The whole block sees reset
exactly one cycle after the port. The cycle in which the port first goes low is still a normal cycle, and the block stays in
reset in the first cycle after the port returns high.

A reset of one cycle is a whole reset. In that cycle every other register still holds its
power-up value, so every reset value is a constant. Phase 2 of the core therefore loads the
start entries of the 4 KiB schedule in reset, which match the reset format of the core, and not
those of the format register, which is cleared at the same edge.

The reset register has no reset of its own and holds a sampled value from the first clock edge
on. Its fan-out has no buffer tree before placement, so the constraints leave it untimed in
synthesis and placement and time it from the clock tree step to sign-off. The path from the port
to the register is timed throughout.

Internal buses
~~~~~~~~~~~~~~

Every bus below is valid/ready unless it is marked as a pulse or a fixed-latency read.

================ ======================= ================================================================
Bus              From, to                Payload
================ ======================= ================================================================
new              tracker, sequencer      tag, die, class, mode, format
lookup           sequencer, tracker      tag in cycle t, die, block, page, cw, class, mode, format in
                                         t+1
fin              sequencer, tracker      tag, status, step, reads, flips, one per job
hdr (pulse)      ingest, sequencer       read ID, sense index
hdr_resp (pulse) sequencer, ingest       action (ACCEPT, DROP, FAIL, RETRY), slot, soft, set, format
                                         of the tag's read, in t+1
res              ingest, sequencer       read ID, sense, good, slot, weight, zeros, CRC ok
buf_wr           ingest, buffer          slot, global column, Z data
dec              sequencer, dispatch     tag, slot, soft, set, retry class, member, format
creq             dispatch, cores         shared payload, one-hot valid: tag, slot, soft, set, LLR table,
                                         MAX_ITER, STALL_ITERS, OFFSET, format
cdone            cores, dispatch         tag, half, stop reason, layers run
dd               dispatch, sequencer     tag, core, half, stop reason, layers run
hd_discard       sequencer, cores        core, half (pulse), for a decode that did not converge
rel              sequencer, release      tag, slot, core, half, member, format of a decoded codeword
byp              sequencer, release      tag, slot, member, format of a codeword released as read
rdone            release, sequencer      tag, pass, flips, after the last beat's handshake or a failed
                                         check
hd_free (pulse)  release, cores          core, half
ch_rd            cores, buffer           slot, soft, set, bank A and B address, bins back after 2 cycles
chk_raw, out_raw release, buffer         slot, column, data back after 2 cycles
chk_hd, out_hd   release, cores          one-hot core, half, column, data back after 2 cycles
brel             dispatch, release       tag, slot, engine, buffer, format of a converged BF decode
bver (pulse)     release, dispatch       tag, pass, when a BF verdict is taken or dropped
bf_free (pulse)  release, BF engines     engine, buffer, after a BF packet or a failed BF check
chk_bf, out_bf   release, BF engines     one-hot engine, buffer, column, data back after 2 cycles
bf_rd            BF engines, buffer      slot, bank address, hard bits of banks A and B back after
                                         2 cycles
rt_rd            sequencer, regs         class, entry in t, offsets of levels 1 to 15 and retry class
                                         in t+1
sticky_wr        sequencer, regs         die, entry, mode (pulse)
retire (pulse)   regs, sequencer         tag written to ID_RETIRE
err_* (pulse)    units, regs             DUP_TAG with its tag, STRAY, NO_READ_ID, WRITE_FRAMING
cfg_*            regs, all               current register values
st (pulse)       release, stats          weight (rdone flips) and format, on an rdone handshake with
                                         pass
stats_ctl        regs, stats             STATS_CONTROL fields with a write pulse, current value back
stats_rd         regs, stats             word offset on the AR handshake, snapshot value in t+1
================ ======================= ================================================================

The code
--------

The code is quasi-cyclic with a 16 x 146 base matrix. Both circulant sizes share the structure
and differ only in the shifts. 2 KiB codewords use a second code of 8 x 73 at the same Z
(2 KiB code below).

=========================== ================= ==================
Parameter                   Full size         Layout build
=========================== ================= ==================
circulant size Z            256               64
codeword bits               37,376            9,344
information columns         130               130
user data, metadata         4,096 B, 64 B     1,024 B, 16 B
decoder cores               4                 1
=========================== ================= ==================

Columns 0 to 127 carry user data, 128 and 129 metadata and 130 to 145 parity. One stream beat is
one column in column order, and bit j of beat c is codeword bit c x Z + j. Byte k of the
codeword is bits 8k+7 to 8k of the stream. A bit value of 1 is a cell read as 1, so an erased
page reads all ones.

The CRC is CRC-32C (reflected polynomial 0x82F63B78, initial value 0xFFFFFFFF, final XOR
0xFFFFFFFF, check value 0xE3069283 for the bytes "123456789"). It covers the first
130 x Z - 32 bits in stream order, bit 0 of byte 0 first. The value is stored in the top 32 bits
of column 129 with crc[0] at bit Z - 32. K is the CRC-32C of an all-zero message of that length
(0x79119058 for Z = 256, 0xB3AA9398 for Z = 64).

The ingest and the check engine run the CRC over all 130 information columns, the stored CRC
included, and compare the result with the fixed CRC-32C residue. This is equivalent to
comparing the CRC of the first 130 x Z - 32 bits with the stored value.

Structure
~~~~~~~~~

Check j of row block r, through column c with shift s, involves bit (j + s) mod Z of column c.
Aligning column c for row r is a right rotation by s, aligned[j] = x[(j + s) mod Z].

* Information columns have weight 4, and the rows of one column are at least 3 apart cyclically
  over the 16 rows. Row information degrees are 32 or 33.
* Column 130 has weight 3, in rows 0, 8 and 15 with shifts 1, 0 and 1. Column 131 + j
  (j = 0 to 14) sits in rows j and j + 1 with shift 0. Layer l therefore shares only parity
  column 131 + l with layer l + 1, and layer 15 shares column 130 with layer 0.
* Girth is at least 6: no two columns meet in two rows r1, r2 with
  s(r1, c1) - s(r2, c1) = s(r1, c2) - s(r2, c2) mod Z.
* Encoding takes the row accumulations lambda_r, the XOR over the information columns of row r
  aligned for r. Column 130 is the XOR of all lambda_r. Column 131 is lambda_0 XOR column 130
  aligned with shift 1, and column 131 + j is lambda_j XOR column 130 + j, with column 130
  (shift 0) added once more at j = 8. The model's encoder is the reference.

Constant table
~~~~~~~~~~~~~~

The model's matrix search checks girth and row spacing and writes two files in one run:
``rtl/pls_code_table.vh`` for the RTL and ``dv/model/pls_code_table.h`` for the model. Both are
committed with the generator and say so in their first line. The RTL file is included inside a
module body and holds functions of case statements, which synthesize to ROMs.

====================== ======================================================================
Item                   Content
====================== ======================================================================
schedule, 280 entries  layer, first and last pair of the layer, valid, column, first
                       appearance and shift of side A and side B, per entry index n
column tables          weight, rows in ascending order, shifts, bank, address in the bank
rebuild start          the start codeword of an even member count, per column
====================== ======================================================================

Every column belongs to bank A or bank B, 73 columns each, and a column's address in its bank is
its rank among that bank's columns in column order. Layer l is issued as ceil(d_l / 2) pairs of
one A and one B column, and one side of a pair may be empty. The column shared with the next
layer goes in the first pair, and the column shared with the previous layer in the last. One
iteration is 280 pairs, and the entry index n also addresses the edge-sign memories. An edge is
a first appearance if it is the first edge of its column in layer and pair order, and every
column has exactly one.

2 KiB code
~~~~~~~~~~

A 2 KiB codeword has 73 columns at the same Z (18,688 bits at Z = 256). Columns 0 to 63 carry
user data, column 64 metadata and 65 to 72 parity, and its data-out packet is columns 0 to 64.
The CRC covers the first 65 x Z - 32 bits and sits in the top 32 bits of column 64, by the rule
above. K is 0x1563EEC2 for Z = 256 and 0xB84E1C9B for Z = 64.

* The base matrix has 8 rows, and every information column has weight 4. For each pair of
  consecutive rows (a, a + 1), 7 and 0 included, two columns lie in rows a, a + 1 and two
  other rows, no two of which are adjacent. The other columns lie in rows 0, 2, 4 and 6 (25
  columns) or 1, 3, 5 and 7 (24 columns). Consecutive layers therefore share two information
  columns and one parity column. Row information degrees are 32 or 33.
* Column 65 has weight 3, in rows 0, 4 and 7 with shifts 1, 0 and 1. Column 66 + j (j = 0 to 6)
  sits in rows j and j + 1 with shift 0.
* Girth is at least 6, by the rule above.
* Encoding is that of the 4 KiB code with 8 rows. Column 65 is the XOR of all lambda_r, column
  66 is lambda_0 XOR column 65 aligned with shift 1, and column 66 + j is lambda_j XOR column
  65 + j, with column 65 added once more at j = 4.

A 2 KiB column is stored at the bank and address of the 4 KiB column of the same index, so the
2 KiB table has no bank or address functions. Its functions and localparams carry a ``_2k``
suffix and keep the signatures of the 4 KiB ones (``pls_sched_col_a_2k``,
``PLS_SCHED_LEN_2K`` and so on). Columns 0 to 72 fall 32 in bank A and 41 in bank B, so an
iteration is 159 pairs, the number of bank B edges, with 19 or 20 pairs per layer
(``PLS_MAX_LAYER_PAIRS_2K`` is 20). A layer issues the columns shared with the next layer first
and those shared with the previous layer last. Between them come the columns that layer l + 2
issues among its first, then the others in column order, then the columns that layer l - 2
issued among its last. The empty slots of the short bank A side precede the last two groups.
With phase 2 writing pair p of a layer 12 + p cycles after the layer's last issue, no read
meets a pending column, and the generator proves this for every write latency up to 16 cycles.

Decoder arithmetic
------------------

The model and the RTL core are both written from this section and agree on every bit.

=========================== ======= ===========
Value                       Width   Range
=========================== ======= ===========
channel LLR                 5       -15 to 15
APP                         7       -63 to 63
variable-to-check q         7       -63 to 63
check message               1 + 5   sign, magnitude 0 to 31
min1, min2                  5       0 to 31, before the offset
idx                         6       edge position in the layer
=========================== ======= ===========

sat7 clamps to -63 to 63 and the magnitude clamp limits to 31. Nothing wraps. A positive value
means bit 0, and the hard decision is hd(v) = 1 when v < 0, else 0.

Each bit has a 3-bit bin b. A hard read gives bin 0 for a bit read as 0 and bin 7 for a bit read
as 1. A soft read gives the number of its seven senses that read 1, so a thermometer code and a
bubbled one map alike. The channel LLR is table[b], from the 8-entry table of the decode.

The edge position pos(e) is 2 x (pair index in the layer) + side, with side 0 for A and 1 for
B. Per layer l and lane j the core keeps min1, min2 and idx, and per edge and lane the sign of
the last check message.

For iteration i = 1 to MAX_ITER and layer l = 0 to 15 (0 to 7 for 2 KiB), every edge e of the
layer (column c, shift s) and every lane j, with t = (j + s) mod Z:

Phase 1, in schedule order::

  app   = (i == 1 and e is the first appearance of c) ? LLR(bin[c][t]) : APP[c][t]
  m     = max(((pos(e) == idx[l][j]) ? min2[l][j] : min1[l][j]) - offset, 0)
  r_old = (i == 1) ? 0 : (sgn[e][j] ? -m : m)
  q     = sat7(app - r_old)
  parity[j] ^= hd(app)
  mag   = min(|q|, 31);  neg = (q < 0)
  if mag < min1:      min2 = min1; min1 = mag; idx = pos(e)
  else if mag < min2: min2 = mag
  sp ^= neg

At the start of a layer min1 = min2 = 31, idx = 0, sp = 0 and parity = 0.

Phase 2, after every edge of the layer went through phase 1::

  m_new  = max(((pos(e) == idx_new) ? min2_new : min1_new) - offset, 0)
  s_new  = sp ^ neg(e)
  app'   = sat7(q(e) + (s_new ? -m_new : m_new))
  APP[c][t] = app';  HD[c][t] = hd(app');  sgn[e][j] = s_new
  flip  |= hd(app') != hd(app(e))

Then min1_new, min2_new and idx_new are stored for layer l. The layer is clean when parity is
zero over all Z lanes and no bit flipped. The iteration's syndrome weight adds popcount(parity)
over its layers.

Every edge of the first iteration uses an old check message of zero, so nothing of the previous
codeword leaks in. The stop rules are checked after each layer's phase 2, first match wins:

1. Converged, when 16 consecutive layers were clean (8 for a 2 KiB codeword). The run counts across iteration
   boundaries, and an unclean layer resets it.
2. MAX_ITER, after the last layer (15, or 7 for 2 KiB) of iteration MAX_ITER (0 acts as 1).
3. Stall, after the last layer of iteration i >= 2: stall_run is incremented when the weight equals
   that of iteration i - 1 and cleared otherwise, and the core stops when STALL_ITERS is not 0
   and stall_run equals it.

The result is the HD array after the stop layer's phase 2, the layers run (the stop layer
included, at least one iteration's layers), the stop reason (0 converged, 1 MAX_ITER, 2 stall) and the flipped-bit
count against the raw hard read in the slot, which is sense 0 also for a soft read.

Pipeline
~~~~~~~~

Phase 1 reads an A and a B column of APP, rotates both to the layer's alignment in a two-stage
barrel rotator, subtracts the old check message, keeps min1, min2, idx and the sign product per
lane, and pushes q into the variable-to-check FIFO. Phase 2 of a layer runs while phase 1 of the
next layer reads. It selects the new check message, adds it to q, rotates back and writes APP,
the sign and the hard decision.

Each entry of the variable-to-check FIFO holds both columns of a pair, 16 bits per lane (two
7-bit q values and the two phase-1 hard decisions). The check state is stored with the offset
already applied, 16 bits per lane, which gives the same messages as the equations above.

The core is built from these modules:

===================== ========================================================================
Module                Work
===================== ========================================================================
pls_core              connects the units below and selects the hard decisions for release
pls_core_request      the decode request, the run state, the settings kept for the decode and
                      the result
pls_core_issue        schedule prefetch, pending mask and the hazard stall
pls_core_phase1_ctrl  the phase-1 stages after issue, the sign reads and the channel load
pls_core_phase1       phase-1 lanes: channel mapping, rotation, old-message removal, minimum
pls_core_phase2_ctrl  the finished-layer state, the phase-2 schedule and the write-back enables
pls_core_phase2       phase-2 lanes: new check message, APP update, flip test, rotation back
pls_core_rotator      the two-stage barrel rotator of both phases
pls_core_mem          APP, edge-sign, check-state and FIFO arrays with their tile-group copies
pls_core_monitor      layer parity, flips and the stop rules
pls_core_hd_mem       the two hard-decision halves
===================== ========================================================================

Without stalls an iteration takes exactly 280 cycles, one per pair. From request to done a
decode takes one cycle per pair of the layers it ran, plus its stall cycles, plus 28 cycles of
start and drain. A 2 KiB decode takes 159 cycles per iteration and 30 of start and drain.

The request carries the codeword format (``s_req_fmt``), and the core keeps it in a register for
the decode. The issue sequencer and the phase-2 schedule read one table for both codes, with the
format as its top address bit, so the select between the codes is part of the ROM read and the
stage after it sees no extra mux. The table is read through five kept copies of the fetch index
and format, one per group of fields (flags, and the shift and column of each side), because the
doubled table behind three copies made the read of the full core about 110 ps (issue) and 630
ps (phase 2) slower before buffering. With five copies the issue read is 7 ps slower than with
the 4 KiB table alone and the phase-2 read 35 ps faster, by synthesis of the core at 450 MHz at
the slow corner. The iteration ends on a table bit that marks the last entry, the phase-2 index wraps on
the entry that ends the last layer, and each fetch index wraps on a flag set one entry ahead, so
the schedule length of the format enters no compare of a running index. The convergence run
compares its count with 7 or 15 before the late flip of the pair is added. A 2 KiB decode reads
the channel and writes APP and hard decisions in columns 0 to 72 only, at their 4 KiB bank
addresses.

The issue sequencer prefetches the schedule three entries deep. The schedule table gives the
columns of an entry, and the column table turns them into bank addresses one stage later, so
the two lookups never share a cycle. The first three entries are constants, and the first pair
still issues in the cycle after the request.

Phase 2 chooses the check-message magnitude of each side (min1 or min2 of the layer) in the
cycle in which the pair is popped, and registers it. The first pair of a layer takes it from the
finished phase-1 state, because the phase-2 copy of that state loads in the same cycle. Stage A
then only adds and saturates.

A 146-bit pending mask is set when a column is read in phase 1 and cleared when phase 2 writes
it. Phase 1 stalls alone when it reaches a pending column, so the RTL reads every value after
its write, exactly as the sequential description does. A column written back in one cycle may
be read from the next cycle on. With the pair order above only the parity column shared by
consecutive layers can be pending in a 4 KiB decode, and in a 2 KiB decode also the two shared
information columns. With the generated tables the stall is never reached, because such a
column is written back about 12 cycles after the layer's last issue and read no sooner than 17
cycles after it (19 in a 2 KiB decode). The stall logic is exercised by the issue sequencer's own
tests (core_issue_stall_short, core_issue_stall_long and their 2 KiB runs), which delay the
write back at random. The
layer that overlaps the stop layer must write no hard decision, so that the released decisions
are exactly those that the clean window checked.

Phase 2 announces every write-back one cycle before it lands. The issue sequencer decodes the
announcement into a registered clear mask and decides the hazard of the next cycle for both the
held entry and the one that follows, and issue only picks between the two. Issue is therefore an
AND of flops, although it enables the schedule prefetch and the pending mask. We register the
decoded mask rather than a copy of the write-back address, because synthesis merges such a copy
with the APP write-address register and its fan-out to the RAM macros.

The check state of a layer is read with its first pair at stage 2, one stage ahead of the edge
signs, so phase 1 picks each side's old magnitude (min1 or min2, or zero in the first iteration)
at stage 3 while the rotator finishes. Stage 4 then only subtracts and saturates.

Control registers that would drive a whole array or column are kept once per group: the FIFO
and check-state enables and addresses per eight register-file tiles, the channel select and the
running minimum's first-pair flag per 16 lanes. Each copy is written in an always block with
the ``keep`` attribute, because synthesis otherwise joins equal registers and restores the
single net. The RAM wrapper takes one enable and address per group of tile columns.

None of the stages added for timing (the third prefetch entry, the registered magnitude and the
clear mask) lies between the issue of a pair and its write-back, or between phase 1 and phase 2.
The 280-cycle iteration, the 28 cycles of start and drain, the write-back timing above and the
FIFO depth rule under Memories are therefore unchanged.

Bit-flipping decoder
--------------------

A hard decode can go first to a bit-flipping (BF) engine, which needs about 160 cycles for a
codeword at raw BER 1e-3 where a min-sum core needs about 770. The engine either converges
on a codeword that passes the release check, or the request falls back to a min-sum core that
reads the slot again. The ladder does not change, because the sequencer still gets exactly one
result per decode request. BF_ENGINES engines are built, two at full size and one in the
layout build, and the tier is on from reset. The reference model holds the engine and the
dispatch rules below (``dv/model/pls_bf.c``), and the RTL follows it bit for bit.

Dispatch
~~~~~~~~

A decode request is BF-eligible when all of these hold:

* the read is hard,
* the job is not a rebuild member,
* BF_ENABLE is 1,
* the ingest syndrome weight is at most BF_WEIGHT_LIMIT, or BF_WEIGHT_LIMIT >> 1 for a 2 KiB
  codeword (equal is eligible).

An eligible request waits for a free engine and never takes a core directly. When the engine
converges, the check engine recomputes the syndrome and the CRC on its decisions. If both pass,
the decisions are released and the corrected-bit count is the number of bits that differ from
the raw hard read. If the engine stops at BF_MAX_ITER, or the check fails, the request goes to
a core, ahead of every request that arrived after it, and the core's result goes through the
check as any other. The slot is held throughout, so a BF miscorrection costs no read and never
moves the sticky entry.

Every decode setting is sampled once, when the dispatcher takes the decode request: MAX_ITER,
STALL_ITERS, OFFSET and the LLR table of the read's retry class for the core, and BF_ENABLE,
BF_WEIGHT_LIMIT, BF_MAX_ITER and the three threshold rows for the engine. A fallback uses the
values sampled with its request, whatever was written since.

================ ======= ========== ========================================================
Field            Bits    Reset      Meaning
================ ======= ========== ========================================================
BF_ENABLE        1       1          eligible hard decodes go to a BF engine first
BF_WEIGHT_LIMIT  16      431        largest ingest syndrome weight sent to BF
BF_MAX_ITER      5       8          iteration limit of an engine decode, 0 acts as 1
BF_THRESHOLD_W4  24      0x6DB6DC   thresholds of the weight-4 columns, 4 3 3 3 3 3 3 3
BF_THRESHOLD_W3  24      0x6DB6DB   threshold of column 130, 3 3 3 3 3 3 3 3
BF_THRESHOLD_W2  24      0x499493   thresholds of columns 131 to 145, 3 2 2 2 1 3 2 2
================ ======= ========== ========================================================

Each threshold row holds eight 3-bit values. Iteration i uses bits 3m + 2 to 3m with
m = (i - 1) mod 8, so iteration 1 is in bits 2:0 and the row repeats after iteration 8.

Engine schedule
~~~~~~~~~~~~~~~

The engine keeps a channel copy and a decision store in four banks and the 16 x Z syndrome in
flops. The banks follow the slot: bank A0 holds the slot's bank A columns at even addresses, A1
those at odd addresses, and B0 and B1 likewise for bank B, each at the slot address divided by
two. Group g is address g of all four banks, that is slot addresses 2g and 2g + 1 of both
banks. There are 37 groups, and group 36 holds only the two columns at slot address 72. The
groups are close to column order (group 0 holds columns 0, 1, 2 and 4, group 10 holds
column 37, and groups 32 to 36 hold columns 128 to 145).

Cycle 0 is the engine's first load cycle. In load cycle k (0 to 72) the engine reads slot
address k of banks A and B, writes both columns to the channel copy and the decision store at
address k / 2 of banks A(k mod 2) and B(k mod 2), and passes them through the same stages as a
flip vector, so pair k is in the syndrome at the end of cycle k + 4. The syndrome is complete
at the start of cycle 77.

From cycle 77 the engine issues one group per cycle without gaps. Group n of the decode
(iteration i = n / 37 + 1, group g = n mod 37) issues in cycle t = 77 + n:

===== ======= ==========================================================================
Stage Cycle   Work
===== ======= ==========================================================================
S1    t       syndrome rows of the group's edges read, first half of the rotation to the
              column alignment
S2    t + 1   second half of the rotation, decision and channel read
S3    t + 2   energy and compare, flip vector
S4    t + 3   first half of the rotation of the flip vector back to the row alignment
S5    t + 4   second half, then the commit: syndrome XOR at the end of the cycle, and the
              decision write, registered and made in cycle t + 5
===== ======= ==========================================================================

A group reads the syndrome as it stands at the start of its S1 cycle. Group n therefore sees
every commit of groups up to n - 5 and none of groups n - 4 to n - 1. This holds across the
iteration boundary as well, so group g < 4 of iteration i + 1 does not see the commits of groups
33 + g to 36 of iteration i. The decision and channel bits that a group reads are never in
flight, because a column comes back only 37 cycles later.

For every column c of the group, with weight w and edges k in row r_k with shift s_k, and every
lane t::

  u_k    = S[r_k][(t - s_k) mod Z]                 k = 0 .. w - 1
  energy = u_0 + ... + u_(w-1) + (d[c][t] != ch[c][t])
  flip   = energy >= T_w(i)

and the commit is::

  d[c][t] ^= flip
  S[r_k][(t - s_k) mod Z] ^= flip                  for every edge k

Weight 4 covers columns 0 to 129, weight 3 column 130 and weight 2 columns 131 to 145. The
syndrome always equals H times the stored decisions at a cycle boundary.

The stop test is made in the cycle after the last commit of the load or of an iteration, that
is in cycle 77 after the load and in cycle 81 + 37i after iteration i:

1. Converged, when the syndrome is zero. The decisions handed on are those after that last
   commit, with i iterations (0 after the load).
2. BF_MAX_ITER, when i equals it (0 acts as 1), not converged.

Otherwise the engine goes on. At the test, groups 0 to 4 of the next iteration are in S5 to
S1 (after the load, group 0 in S1), and on a stop none of them commits. This matters, because those groups read a syndrome
from before the last commits of the iteration, and can flip bits of a codeword that has already
converged.

An engine decode occupies the engine for 78 cycles when the load is clean and 82 + 37i cycles
after i iterations, counted from cycle 0 to the test inclusive, and the next load can start in
the following cycle. A decode that stops at BF_MAX_ITER = 8 takes 378 cycles.

At the ports, cycle 0 is the cycle after the request handshake, and the load's buffer read of
slot address k is ``ch_rd_en`` in cycle k. Its data arrives ``PLS_BUF_RD_LAT`` (2) cycles
later, in the cycle of the pair's S3, so the RTL keeps the schedule above without a shift. The
result pulse follows the test by one cycle. With ``cycles`` the model's figure above (the
``cycles`` output of ``pls_bf_decode``), ``m_res_valid`` is therefore asserted exactly
``cycles + 1`` cycles after the handshake cycle. ``s_req_ready`` can be high in the test cycle,
when a result buffer is free for the next request, so back-to-back handshakes are ``cycles``
apart and the engine does not idle between decodes while a buffer is free.

The pipeline depth is chosen for 450 MHz. The 16 rotations in each direction take two stages
each, as in the core's barrel rotator, and a stage of energy and compare (a five-input count
and a 3-bit compare per lane) lies between them. The commit in S5 is the fine rotation, a
16-row XOR of at most four rotated vectors into the syndrome flops, and the zero test of every
row on the XOR's result, registered. The stop test in the next cycle is then a 16-input AND of
these row flags. A stop gates the four decision writes of the group in S5 and ends the groups
in S1 to S4, but it does not gate the syndrome XOR, because the syndrome is cleared in the
following cycle, before the next load's first commit.

The stop and the request handshake reach only the stage valid bits, the request registers and
the registered write enables. The row selects, shift selects and weight classes of S1 are read
for the group that the running schedule issues next, whether it issues or not, because a load
ignores them and a stop leaves S1 empty. This keeps the stop test off the 1,024 row-select
registers at Z = 256.

Thresholds and limits
~~~~~~~~~~~~~~~~~~~~~

We chose the reset values with ``make fer`` on 2,000 hard codewords per raw BER and fixed seeds.
With a single error in a weight-4 column, the bit has energy 4 and every other bit at most 1,
because of girth 6. The first iteration therefore uses 4 on the weight-4 columns, so that only
bits with every check unsatisfied flip, and 3 from then on. Staying at 4 left most codewords
undecoded (13% at 1e-3). Starting at 5 cost 29 cycles per codeword at 1e-3 and decoded 62% at
3e-3, and starting at 3 decoded 80% at 3e-3 and 12% at 4e-3.

The weight-2 columns start at 3, so the parity bits wait one iteration while the information
errors clear. Starting at 2 gave the same figures at 1e-3 but 89% instead of 92% at 3e-3 and
49% instead of 70% at 4e-3. Two adjacent parity columns wrong on the same lane leave each of
the two bits one unsatisfied check, energy 1, which no threshold of 2 or more can move. With 2
throughout, this pair caused most failures at low raw BER (0.9% at 1e-3). Iteration 5 therefore
uses 1, so that every weight-2 bit next to an unsatisfied check flips, and iteration 6 uses 3,
so that the two outer bits (energy 2 + 1) flip back while the two inner ones (energy 1 + 1)
stay. This raised BF alone at 1e-3 from 99.10% to 99.60%. Column 130 uses 3 throughout.

BF_MAX_ITER is 8, so the threshold rows run exactly once. A limit of 12 decodes no more at
1e-3 and 0.1% more at 2e-3. A limit of 10 adds 2% at 3e-3 and 8% at 4e-3, where most pages
are above BF_WEIGHT_LIMIT, and costs 74 more cycles on every failed decode.

BF_WEIGHT_LIMIT is 431. Pooled over the five raw BER points, BF alone decoded at least 89% of
the codewords in every band of 16 syndrome weights up to 431, 85% at 432 to 447, and less
above, falling to 59% at 528 to 543.

Figures
~~~~~~~

``make fer`` reports these after the min-sum figures, with the reset values above. BF alone
runs the engine on every codeword, and the tier runs the model's decode request, with the
failures counted at MAX_ITER = 20.

BF alone counts a decode as successful when it converges on the codeword that was sent. Its
mean iterations include the failures at 8, and the most iterations are those of a successful
decode. No decode converged on another codeword.

============== ================ ========== ========== ============= ==================
BF alone, hard Decoded          Mean       Most       Mean engine   Target
raw BER                         iterations iterations cycles
============== ================ ========== ========== ============= ==================
5e-4           99.95% (1,999)   1.939      7          153.7
1e-3           99.60% (1,992)   2.172      7          162.4         99%, 300 cycles,
                                                                    both met
2e-3           97.70% (1,954)   3.080      8          196.0
3e-3           92.45% (1,849)   4.583      8          251.6
4e-3           69.70% (1,394)   6.696      8          329.8
============== ================ ========== ========== ============= ==================

=========== ========= ====== ========== ========== ========================= =============
Tier        Eligible  By BF  Fallbacks  Failures   Core iterations per       Target
                                                   codeword, BF on / off
=========== ========= ====== ========== ========== ========================= =============
hard 1e-3   2,000     1,990  10         0          0.015 / 2.645
hard 4e-3   74        62     12         0          5.452 / 5.604             99%, met
soft 8e-3   0         0      0          0          2.936 / 2.936             99%, met
=========== ========= ====== ========== ========== ========================= =============

Every fallback came from a decode that stopped at BF_MAX_ITER, and none from a failed check.
At hard 4e-3 most pages are above BF_WEIGHT_LIMIT, and the tier takes 2.7% of the core
iterations away. The core figures of the min-sum section are unchanged, because a fallback
decodes the same slot with the same settings. The BF part of ``make fer`` takes about 80
seconds, most of it in the min-sum decodes of the tier.

Engine memories
~~~~~~~~~~~~~~~

The channel copy is one set of banks A0, A1, B0 and B1 (37, 36, 37 and 36 words of Z bits). The
decision store has three result buffers, each with its own four banks, so a converged codeword
stays in its buffer for the check engine and the output engine while the engine loads and
decodes the next ones. A load or an iteration group writes exactly one word of each bank it
touches per cycle, so every bank is a 1R1W array.

* The engine reads the decisions and the channel bits of a group in S2 and writes them in the
  cycle after S5, both at the group's address, so a read and a write in one bank are always
  four groups apart.
* The store registers the writes of S5 once more, with its own enable and address registers
  for every bank and every 64 lanes (the RAM wrapper's groups, one tile column each), so that
  no register drives every tile and the stop reaches the enables through a register only. The
  last write of a decode lands in its test cycle, before the result pulse, and a load's
  channel write lands before the first group reads it.
* The release ports read only held buffers, and the engine only the buffer it decodes. The
  check and output ports must not name the same buffer in one cycle, which holds because they
  work on different codewords, so every bank serves one read per cycle.
* A release read registers the column's bank and address in the request cycle, reads the
  bank in the next one, and selects among the twelve banks' registered outputs in the cycle
  after, which gives data ``PLS_HD_RD_LAT`` (2) cycles after the request, as from a core.
* The lowest-numbered free buffer is taken at the request. A non-converged decode frees its
  buffer in its test cycle, so a request in that cycle can take it again.

Memories
--------

Arrays of up to 4,096 bits sit in flops behind the RAM wrapper. Larger ones use the PDK's
one-port SRAM macros where one access per cycle is enough (codeword buffer banks) and its 1R1W
register-file macros, tiled in width and depth, elsewhere. Phase 2 writes two columns per cycle,
so every core array is banked A and B.

=============================== ================================== ==========
Array, full size                Organisation                       Bits
=============================== ================================== ==========
APP, per core                   A and B, 73 x 1,792 each, 1R1W     261,632
edge signs, per core            A and B, 280 x 256 each, 1R1W      143,360
check state, per core           16 x 256 x 16 (min1, min2, idx)    65,536
variable-to-check FIFO          32 x 4,096, 1R1W                   131,072
hard decisions, per core        2 halves x A and B x 73 x 256      74,752
codeword slots                  8 x A and B x 73 x 256, 1 port     299,008
soft planes                     2 sets x A and B x 73 x 768, 1R1W  224,256
rebuild accumulator             146 x 256, 1R1W                    37,376
retry table                     4 classes x 32 x 122, 1R1W         15,616
=============================== ================================== ==========

A core holds 676,352 bits, so four cores hold 2.71 Mbit. The codeword buffer holds 0.52 Mbit.
The edge-sign arrays are addressed by the schedule index, so the 7 empty pair sides of a
280-entry schedule leave 7 words unused (553 edges are stored in 560 words). A 2 KiB decode
uses words 0 to 158 of the same arrays. The variable-to-check FIFO must hold one layer (at most
18 pairs, 20 in the 2 KiB schedule) plus the pairs that phase 1 pushes before phase 2 starts
popping, so the phase 1 to phase 2 latency must stay below 12 cycles.

Budgets
-------

================================================ ============================================
Budget                                           Figure
================================================ ============================================
clock                                            450 MHz, 2.22 ns
6 GB/s of 4,096-byte codewords                   1.465 M codewords/s, 307 cycles each
per core with four cores                         1,229 cycles per codeword
one iteration                                    280 pairs, 280 cycles without stalls
mean iterations allowed at raw BER 1e-3          (1,229 - 28 start and drain) / 280 = 4.3
sense stream, hard reads                         146 beats per codeword, 48% busy
check engine, output engine                      146 and 130 cycles per codeword, 48% and 42%
error-free latency, last input to first output   24 cycles: ingest 8, sequencer 6, release 6,
                                                 spare 4
barrel rotator, popcount of 4,096, 256-bit CRC   2, 3 and up to 2 stages
================================================ ============================================

Two of these figures are measured by ``make test`` at Z = 256:

+-----------------------------------------------+--------------+----------------------+
| Figure                                        | Measured     | Test                 |
+===============================================+==============+======================+
| error-free latency, idle and with decoded     | 15 cycles    | top_bypass_latency   |
| packets streaming out                         |              |                      |
+-----------------------------------------------+--------------+----------------------+
| user data rate, four cores, raw BER 1e-3, 256 | 9.29 GB/s    | top_throughput       |
| codewords, data out always ready              |              |                      |
+-----------------------------------------------+--------------+----------------------+

The other figures are design values. core_budget_z256 checks that one core stays within 1,229
cycles per codeword over 256 codewords. Every core test checks that a decode's cycles, less its
stall cycles, exceed the schedule's pairs by an amount that depends only on the stop layer.

Convergence needs 16 clean layers in a row (8 for 2 KiB), so a codeword corrected in its first
iteration stops at the end of its second. The 4.3-iteration budget is therefore a mean over mostly
two-iteration decodes, and the throughput test covers it on 256 codewords at raw BER 1e-3.
A soft read carries seven packets, 1,022 beats, and is not part of the throughput target. The
2 KiB budgets are given under 2 KiB codewords.

Builds
------

The default build has everything. ``PLS_NO_SOFT`` leaves out the soft-read assembler, the soft
planes and the soft step, and rebuild members then skip the soft step. ``PLS_NO_REBUILD``
leaves out the rebuild unit, the accumulator and the rebuild step, so a ladder that fails its
last step ends UNCORRECTABLE. The statistics unit and the encoder are in every build. All four
combinations are linted by ``make lint`` and read by ``make elab``. ``make test`` runs the
default build in full and the other three in the register tests, the sequencer's ladder tests
and the top-level tests whose names end in ``_no_soft``, ``_no_rebuild`` and ``_hard_only``.
CAPABILITY tells software which parts are present.

The layout build sets Z = 64 and NUM_CORES = 1 and uses SRAM macros for the large arrays. It
uses the Z = 64 shifts of the same table. The full size is synthesized and timed.
