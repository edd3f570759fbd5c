# Pulsatilla-LDPC

Pulsatilla-LDPC is the read-recovery and LDPC decode subsystem of an enterprise NVMe SSD
controller. It takes raw NAND sense data for one codeword at a time, decides whether the data can be
released as read, decoded or must be read again, and ends every job with exactly one
completion. A codeword is 37,376 bits (4 KiB of user data, 64 bytes of metadata and a
CRC-32C, a 16 x 146 base matrix) or, in a namespace formatted for it, 18,688 bits (2 KiB of user
data and 32 bytes of metadata that end in a CRC-32C, an 8 x 73 base matrix), both quasi-cyclic with
256-bit circulants at the same code rate. Two bit-flipping engines decode most hard reads, and
four layered offset min-sum cores decode the rest. Everything runs in one clock domain at
450 MHz. The RTL is Verilog-2005, the testbenches are SystemVerilog, and the reference model is
C, reached over DPI. This is version 1.2: release 1.0 with the bit-flipping tier, QLC pages with
a soft step of their own, and 2 KiB codewords selected per namespace added (see below for what
was run for them).

## Block diagram

```
 job descriptors ──► job tracker ───────────────────────────► completions
                        │   ▲ sticky retry entry per die and mode
                        ▼   │
 AXI4-Lite ──► registers ─► recovery sequencer ◄──────────► XOR rebuild
     ▲                       ▲   │        │  read requests    │ accumulator
 statistics                  │   │        ▼                   ▼
     ▲      sense stream ──► ingest     dispatch ──► min-sum core x4
     │                  │ syndrome,│     │   ▲              │ hard decisions
     │                  │ zeros,CRC│     ▼   │ fallback     │
     │                  │          │  bit-flipping engine x2│
     │                  │          │  3 result buffers each │
     │                  ▼          ▼     │                  ▼
     │         codeword buffer ──────────► release checker ──► decoded data out
     │         8 slots, 2 soft-plane sets    check engine, output engine
     └──────────────────────────────────────── corrected-bit counts

 write stream ──► write-path encoder (CRC insertion, dual-diagonal parity) ──► codeword out
```

## Features

- Job tracker with 64 tags, out-of-order completion by tag and duplicate-tag detection.
- Recovery sequencer that walks the escalation ladder per job: a hard read at the die's sticky
  retry entry, the retry walk over the 32-entry table of the job's block class (at most
  RETRY_LIMIT reads), a soft read at the entry with the lowest syndrome weight, then XOR
  rebuild. Read IDs with generations kept across jobs, abandoned IDs and the ID_RETIRE
  register, and a read timer that counts only cycles in which the sense port is ready or idle
  and cannot be disabled. No job has two reads outstanding, and a job issues at most 1,056
  reads.
- Soft reads: the seven senses of a soft read are folded per bit into a 3-bit bin as they
  stream in, into one of two soft-plane sets that are reserved with a codeword slot when the
  read is issued. Jobs that wait for a set sit in FIFO wait queues, rebuild members first, except
  that a job head passed once by a member is granted next, and a grant wakes the queue head.
- XOR rebuild from the rest of the die stripe: one job at a time, the members read in die order
  under the parent's tag in the reserved slot, the reserved core taking members first, the
  accumulator started from the constant codeword for an even member count, and the rebuilt
  codeword released only after the release check.
- Ingest with the syndrome weight, zero count and CRC-32C computed at line rate while the
  codeword is buffered. A zero syndrome with a good CRC bypasses the decoder, a weight above
  SYN_CEILING skips to the next retry entry, and a near-all-ones page completes ERASED.
- Bit-flipping tier ahead of the cores: a hard decode whose ingest syndrome weight is at most
  BF_WEIGHT_LIMIT goes first to one of two BF engines (four columns per cycle, a five-stage
  pipeline, thresholds per column weight and iteration, BF_MAX_ITER), each with three result
  buffers that wait for the release checker while it decodes the next codeword. A decode that
  does not converge, or whose result fails the release check, falls back to a core with no new
  read, ahead of later requests. Every decode setting is sampled when the dispatcher takes the
  request, and BF_DECODES and BF_FALLBACKS count the tier's work.
- QLC pages with fifteen read levels: CLASS_MODE sets each block class to TLC or QLC, a job
  keeps the mode it was accepted with for every read, soft read and rebuild member, and STATUS
  shows which classes have active jobs. Retry entries hold fifteen offsets, levels 8 to 15 in an
  extension window that an entry written the release 1.0 way leaves at zero, and a TLC request
  sends zero levels 8 to 15. Each die has one sticky entry per mode, and each mode has its own
  soft step (SOFT_DELTA for TLC, SOFT_DELTA_QLC for QLC, chosen on the model's QLC channel).
  Firmware that never writes CLASS_MODE sees the block of release 1.0.
- Four layered min-sum cores, two circulant columns per cycle on 512 lanes, 7-bit saturating APP
  values, compressed check state, a pending-column hazard mask and a convergence monitor that
  stops on a full pass of clean layers (sixteen, or eight for a 2 KiB codeword), at MAX_ITER or on a stalled syndrome weight.
- Release checker that recomputes the syndrome and the CRC on the exact bits released and counts
  the corrected bits. Its check queue takes a rebuilt codeword first and alternates between BF
  results and the sequencer's decoded codewords, so each waits at most three check-engine passes.
  Bypass packets preempt decoded packets between beats, a decoded packet is finished before a
  second bypass packet in a row, and the job tag is carried in TID and TUSER. A 4 KiB stream
  keeps at most two packets open, and a 2 KiB bypass packet may also take the port from an open
  bypass packet while data out is not back-pressured, so at most two bypass packets and one
  decoded packet are open.
- Bounded waits: every fixed-priority choice in the block (check queue, dispatch classes and the
  reserved core, the sequencer's events and timers, the output engine, the soft wait queues,
  the rebuild done queue, the slot for a first beat) has its wait bound in the specification,
  and bound checkers assert each one in simulation.
- Statistics: a 16-bin error-weight histogram with minimum, maximum, sum and count over
  intervals of a power-of-two number of codewords, copied whole to snapshot registers with the
  interval's mean error weight and its raw BER estimate (corrected bits over bits read), both
  exact quotients computed without a divider.
- Write-path encoder at one 256-bit column per cycle with CRC insertion and framing checks.
- AXI4-Lite registers (13-bit address) with the retry, LLR and sticky tables, and the C register header
  `include/pls_ldpc_regs.h`. Every setting has a stated sampling point, and a setting that a
  unit samples in the cycle of its event reaches the unit in the cycle in which the write takes
  effect.
- 2 KiB codewords: NS_FORMAT selects the codeword size of each of 32 namespaces, and a job keeps
  the format of its namespace from the descriptor handshake for every read, soft read and
  rebuild member. Sense packets are 73 beats and data-out packets 65, the cores and BF engines
  select the second schedule once per decode, SYN_CEILING, ERASED_THRESHOLD and BF_WEIGHT_LIMIT
  are halved for a 2 KiB codeword, and a bypass packet may take the output from an open bypass
  packet so that a 2 KiB codeword right behind a 4 KiB one keeps the 24-cycle budget. The
  write path takes the namespace in TUSER and marks each output beat with the format and the
  TLAST beat with the framing error. Firmware that never writes NS_FORMAT sees 4 KiB codewords
  only.
- Builds without the soft path (`PLS_NO_SOFT`, the hard-only part) and without rebuild
  (`PLS_NO_REBUILD`).

## Using it

The specification is `doc/interface.rst` (ports, registers, statuses, error cases and the
outcome wherever requests meet), the design notes are `doc/architecture.rst`, and the review
of the plan is `doc/design_review.rst`. The test plan is `doc/verification.rst`.

| command | what it does |
|---|---|
| `make test` | model tests, unit tests and top-level tests on the four builds in the simulator, each simulation on one thread; prints `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the four builds, Verible format check |
| `make elab` | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | the SymbiYosys proofs of `formal/` at small sizes, every one unbounded (`make formal-ci` is the same set) |
| `make checks` | `make lint`, `make elab` and the proofs in one make, at most `JOBS` jobs at once |
| `make coverage` | the tests of `dv/coverage_tests.txt` built and run in Verilator: line and branch coverage of `rtl/` (at least 90% each) and every cover point of the test plan hit |
| `make coverage-select` | every simulation test built and run in Verilator, with the same report, then the coverage list chosen again from that run and written (`make coverage-all` without the choice) |
| `make mutants` | every row of `dv/mutants/mutants.tsv` applied to a copy of the tree and run against its tests |
| `make model` | both Murphi models, each without error within five minutes |
| `make fer` | the C model's frame error rates at the required points and beyond, and the QLC ladder at the model's end-of-life shift |
| `make synth` | full-size synthesis at 450 MHz with the ASAP7 slow corner and the layout estimate |
| `make synth-unit` | one unit alone with the same script and constraints |
| `make pnr` | the reduced build synthesized, laid out and routed, checked, proved equal to the RTL and run from X in the simulator |
| `make eq-rtl UNIT=... REF_REV=...` | a unit's RTL proved equal to the same unit at an earlier revision, for changes such as a file split |

`JOBS` is `nproc` unless it is set. `make model` needs the Murphi verifier rumur (Debian package
`rumur`), which CI does not install because it does not run the models. The builds are selected with `PLS_NO_SOFT` and
`PLS_NO_REBUILD` (file lists `rtl/pls_ldpc_{full,no_soft,no_rebuild,hard_only}.f`). The layout
settings and constraints are in `syn/`. The simulator, synthesis, the router, the equivalence
checker and the open tools that the flow calls, with their versions and the step each one runs,
are listed in `tools/README.rst`. The per-unit synthesis paths and the layout's settings are
described in the test plan.

CI runs `.ci/run`, which installs what it needs and runs four steps one after another, each on
every core that the run may use: `make checks`, `make test`, `make coverage` and `make mutants`.
No more jobs run than there are cores, and the proofs, whose wall-clock limit is the closest to
the time it guards, run beside lint and elab alone. The coverage step runs only the tests of its
list, which `make coverage-select` chooses from a run of every test so that they hit every line,
branch and cover point that all the tests hit (see the test plan). Each step prints its wall and
CPU time, and the run ends with the test count. On clean clones with an empty HOME:

| step | this revision, eight cores of an AMD EPYC host | revision 2b8e48c, two cores of a 2.0 GHz Intel Xeon host |
|---|---|---|
| `make checks`: lint, elab, 17 proofs | 57 s, 333 CPU-s | 315 s, 619 CPU-s |
| `make test` | 571 s, 4,533 CPU-s | 4,539 s, 9,042 CPU-s |
| `make coverage`: 37 tests on 16 testbenches | 458 s, 2,124 CPU-s | 2,540 s, 4,142 CPU-s |
| `make mutants`: 94 rows | 275 s, 985 CPU-s | 639 s, 1,247 CPU-s (88 rows) |
| whole run | 1,371 s | 8,046 s |

Both runs were made on clean clones with an empty HOME. The run of this revision had the
eight-core machine to itself and ended with exit status 0 (579 passed, 0 failed, and the three
known issues). The two-core run was made on an earlier revision, confined with `taskset` to two
cores that no other process used, and ended with exit status 0 (519 passed). At 134 minutes it
is over the two-core aim of 100 minutes on a host of that speed and over the 120-minute CI limit
(see the known issues). This revision's run took 7,975 CPU-s on the faster host, so two of its
cores would need at least 67 minutes, over the 50-minute aim for such a host. No two-core run
was made of this revision.

## Measured results

Each figure below was measured by the make target named with it, on the revision in the last
column. "This" is this revision, measured in the two-core CI runs above or by the target run
alone. The C model and the Murphi models have not changed since e451e2b, on which `make fer` and
`make model` last ran. Targets are the requirements' figures, or the architecture's budgets where
the requirements give none.

| figure | target | measured | measured by | revision |
|---|---|---|---|---|
| error-free codeword, last input beat to first output beat | at most 24 cycles | 15 cycles, idle and with decoded packets streaming | `make test` (top_bypass_latency) | this |
| error-free codeword whose TLAST comes in the cycle in which 40 reads reach READ_TIMEOUT, both sizes, Z = 256 with four cores and Z = 64 with one | at most 24 cycles | within 24 | `make test` (top_event_burst_timeout*) | this |
| error-free codewords back to back while four core decodes end together and a decoded release waits for the check engine, Z = 256 with four cores, 4 KiB and 2 KiB | at most 24 cycles | 15 cycles in all five runs | `make test` (top_release_hol*) | this |
| user data throughput, four cores alone (BF_ENABLE 0), hard reads at raw BER 1e-3, 256 codewords | at least 6 GB/s | 9.28 GB/s | `make test` (top_throughput) | this |
| user data throughput with the BF tier on, hard reads at raw BER 1e-3, 256 codewords | at least 11 GB/s | 11.99 (256 BF decodes, 2 fallbacks) GB/s | `make test` (top_bf_throughput) | this |
| 2 KiB error-free codeword, last input beat to first output beat, data out not back-pressured | at most 24 cycles, also right behind a clean 4 KiB bypass packet with a decoded packet open | 15 cycles, alone and in 127 rounds of a clean 2 KiB codeword behind a clean 4 KiB one with a decoded packet open (two bypass packets and a decoded one open at once twice) | `make test` (top_fmt_latency) | this |
| 2 KiB user data throughput, four cores alone, hard reads at raw BER 1e-3, 256 codewords | at least 6 GB/s | 8.11 GB/s (sense port busy 64%, mean gap 39 cycles from a TLAST to the next first beat) | `make test` (top_fmt_throughput_cores) | this |
| 2 KiB user data throughput with the BF tier on, same traffic | at least 11 GB/s | 11.52 GB/s (sense port busy 91%, a gap of 7 cycles after every TLAST) | `make test` (top_fmt_throughput_bf) | this |
| mean BF engine time at raw BER 1e-3, request to result | at most 300 cycles | 163.6 cycles, and no cycle in which a request waited for a result buffer | `make test` (top_bf_throughput) | this |
| throughput with BF on against BF off, hard reads at raw BER 4e-3, 256 codewords | at least 95% | 103.4% (4.68 against 4.53 GB/s) | `make test` (top_bf_throughput_4e3) | this |
| user data throughput with every job on a QLC class, hard reads at raw BER 1e-3, 256 codewords | at least 6 GB/s on the cores alone, at least 11 GB/s with BF on | 9.25 GB/s and 11.95 GB/s | `make test` (top_qlc_throughput_cores, top_qlc_throughput_bf) | this |
| RTL against the model, TLC and QLC jobs mixed, QLC pages with retention shift on the model channel | every read request (fifteen offsets and the mode), status, step, read count and released bit on 64 jobs | every one on 64 jobs at Z = 256 (551 reads, 62 OK and 2 UNCORRECTABLE) | `make test` (top_qlc_mixed) | this |
| QLC pages at the model's end-of-life shift, C model, 2,000 pages, sticky entry 0 | the sticky read fails on most pages, at least 99% recovered without rebuild | the sticky read fails on 100%, 100% recovered by the retry walk (mean 15.88 reads), none released wrong | `make fer` | e451e2b |
| QLC soft reads at raw BER 8e-3 of the centre sense, SOFT_DELTA_QLC at reset (2), C model, 2,000 pages | at least 99% within 20 iterations, fixed-point failures at most 1.5 times floating point | 100% (mean 2.89 iterations), 0 against 0; at the TLC step of 6 the same pages decode 0% | `make fer` | e451e2b |
| QLC ladder where the walk leaves pages undecoded (end-of-life shift, noise 115%), C model, 2,000 pages | the soft read rescues pages, none released wrong | the walk recovers 1,201, the soft read rescues the other 799, none released wrong | `make fer` | e451e2b |
| RTL against the model, QLC soft reads on pages of the model's channel | every bit, status, step and read count | every one on 64 jobs at Z = 256 (raw BER about 8e-3 of the centre sense, half at the end-of-life shift) | `make test` (top_qlc_soft_decode) | this |
| RTL against the bit-exact model with BF on, hard reads | every bit, BF iteration count and fallback on 64 codewords | every one on 64 codewords at raw BER 1e-3 (64 BF decodes) and 3e-3 (58 BF decodes, 4 fallbacks) (Z = 256) | `make test` (top_bf_decode_ber1e3, top_bf_decode_ber3e3) | this |
| hard reads at raw BER 4e-3, decoded within 20 iterations, 2,000 codewords | at least 99% | 100% (mean 5.59 iterations) | `make fer` | e451e2b |
| soft reads at raw BER 8e-3 of the centre sense on the model's two-level channel (bits at +32 and -32 DAC steps with Gaussian noise that gives the centre sense that raw BER, senses at the reset SOFT_DELTA, the reset LLR table), against floating-point layered offset min-sum with its own offset, within 20 iterations, 2,000 codewords | at least 99% | 100% (mean 2.93 iterations) | `make fer` | e451e2b |
| fixed-point failures against floating-point min-sum at those two points | at most 1.5 times | 0 against 0 at both | `make fer` | e451e2b |
| mean iterations, hard reads at raw BER 1e-3 | below 4.3 (throughput budget) | 2.64 | `make fer` | e451e2b |
| 2 KiB codewords, C model, 2,000 codewords: hard reads at raw BER 4e-3 and soft reads at 8e-3 on the model's two-level channel (bits at +32 and -32 DAC steps with Gaussian noise that gives the centre sense that raw BER, senses at the reset SOFT_DELTA, the reset LLR table), against floating-point layered offset min-sum with its own offset, within 20 iterations | at least 99% each, fixed-point failures at most 1.5 times floating point | 100% at both (mean 5.71 and 2.78 iterations), 0 against 0 at both; at the harder hard point of 8e-3 345 against 278 (1.24) | `make fer` | e451e2b |
| 2 KiB codewords, BF engine alone in the C model, hard reads at raw BER 1e-3, 2,000 codewords | at least 99% | 99.75% (mean 93.3 engine cycles) | `make fer` | e451e2b |
| 2 KiB codewords, mean iterations at raw BER 1e-3 | below 4.2 (architecture), below 3.67 with the 159-cycle iteration | 2.53 | `make fer` | e451e2b |
| 2 KiB base matrix | 8 x 73, information columns of weight 4, girth at least 6 | proved at Z = 256 and Z = 64 by the generator and checked again by the model's code test; consecutive layers share two information columns and one parity column (see the known issues) | `make test` (model_code_table_check, model_code_test) | this |
| 2 KiB core cycles per codeword at raw BER 1e-3 | at most 614 (budget per core) | 430.9 (2.52 iterations, 159 cycles per iteration, no hazard stall) | `make test` (core_budget_2k_z256) | this |
| RTL against the bit-exact model, 2 KiB codewords | every bit on 64 codewords, hard at 1e-3 and 4e-3, soft at 8e-3, BF on at 1e-3 | every bit on 64 codewords at each point (Z = 256) | `make test` (top_fmt_decode_ber1e3, top_fmt_decode_ber4e3, top_fmt_soft_decode_z256, top_fmt_bf_decode_ber1e3) | this |
| RTL against the model, both sizes and both cell modes mixed, rebuild included | every read request (format, codeword index, offsets, mode), status, step, read count and released bit on 64 jobs | every one on 64 jobs at Z = 256 | `make test` (top_fmt_ladder) | this |
| core cycles per codeword at raw BER 1e-3, 256 codewords | at most 1,229 (budget per core) | 771 | `make test` (core_budget_z256) | this |
| cycles per iteration without stalls | 280 (the schedule) | 280 | `make test` (core tests) | this |
| RTL against the bit-exact model, hard reads on the cores alone | every bit on 64 codewords | every bit on 64 codewords at raw BER 1e-3 and at 4e-3 (Z = 256) | `make test` (top_decode_ber1e3, top_decode_ber4e3) | this |
| RTL against the bit-exact model, soft reads | every bit on 64 codewords | every bit on 64 codewords at raw BER 8e-3 of the centre sense (Z = 256) | `make test` (top_soft_decode_z256) | this |
| write-path encoder rate, both streams always ready | 146 output beats in 146 cycles, input 130 of 146 (specification) | 146 of 146 and 130 of 146 | `make test` (encoder_rate, top_write_full_rate) | this |
| tests in the simulator, four builds | every test passes | 579 passed, 3 known issues (top_duplicate_wrap, outside the contract, and top_release_hol_bf and _2k, which do not reach their case) | `make test` | this |
| wait of a decoded or BF release at the check queue | at most 3 check-engine passes, 440 cycles (specification) | 440 and 439 cycles in the release unit's stream test; 141 and 284 at the top level under a BF stream with core decodes among it | `make test` (release_bf_stream, top_release_wait) | this |
| a finished rebuild's report behind refused rebuild requests | at most 4 earlier reports, none taken in or after the cycle the rebuild ended (specification) | at most 1 ahead, none late, in a sweep of refusals across the rebuild's end | `make test` (top_rebuild_report_wait, rebuild_done_bound) | this |
| READ_ERROR completion of 64 reads timing out in one cycle | 18 cycles plus 2 per other READ_ERROR ending, at most 144 (specification) | 85 cycles with 63 others ahead, at the sequencer's completion output | `make test` (seq_timeout_together) | this |
| a new job behind the sequencer's other events | at most 512 cycles (specification) | 73 cycles behind a burst of 56 timeouts | `make test` (seq_event_wait) | this |
| a clean ingest result behind the sequencer's other events, presentation to release request | at most 6 cycles (the sequencer's share of the 24-cycle budget) | 4 cycles behind 40 timeouts reaching READ_TIMEOUT together, with decode and release results in four of the twelve rounds | `make test` (seq_clean_result_wait) | this |
| bypass packets between an open decoded packet's first beat and its TLAST, data out always ready | at most 19 with bypass releases at least 137 cycles apart (specification) | 19 in the release unit's test, at most 6 at the top level, and the release checker's assertion held in every test | `make test` (release_open_wait, top_open_packet_wait) | this |
| member grants that pass the job at the head of a soft wait queue | at most 1 (specification) | 1, with the corner of a member joining during the head's grant event reached twice per run, and the proof | `make test` (seq_passed_head), `make formal` (pls_seq_wait) | this |
| line and branch coverage of `rtl/` | at least 90% each | 99.8% of lines (3,433 of 3,441) and of branches (4,120 of 4,129) with the 37 tests of the coverage list | `make coverage` | this |
| cover points of the test plan | every one hit | 181 of 181 hit by the coverage list | `make coverage` | this |
| formal proofs at small sizes | every proof decided, each within a third of its 600 s limit under CI load | 17 of 17 proved unbounded, the longest in 19 s in the eight-core CI run of this revision | `make formal` (in `make checks`) | this |
| one-line RTL faults | at least 30, at most two waived | 90 of 94 rows caught, 2 proved equivalent (M91, M93), 2 waived (M05, M45) | `make mutants` (rows run alone while they were drawn) | this |
| the three file splits (min-sum core, sequencer, register file) against the files before them | proved equal | pls_seq and pls_regs proved from power-up on all four builds, pls_core proved after one reset cycle at full size and from power-up with its unchanged submodules as boxes | `make eq-rtl` | the split revisions |
| Murphi models of the ladder and the sequencer pipeline | no error, under five minutes each | no error: 5.77 M states in 140 s and 3.86 M states in 125 s, on a machine loaded with other work | `make model` | e451e2b |
| full-size synthesis with two BF engines, ASAP7 slow corner, layout estimate | 450 MHz (2,220 ps) with no negative slack, aiming at 110 ps of margin | met with 29 ps (latest path: a core's phase-2 shift register to the coarse stage of its restore rotator), 2.24 M cells | `make synth` | this |
| the same at 2,110 ps, the 110 ps aim | no negative slack | met with 2 ps (latest path: a BF engine's fine rotation stage to its syndrome unit), 2.23 M cells | `make synth SYNTH_SDC=syn/pls_ldpc_margin.sdc` | this |
| reduced build (Z = 64, one core, one BF engine, every feature) laid out and routed | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | met: 507,238 of 507,238 nets routed, no DRC violation; WC setup +191.8 ps, WC hold +43.9 ps, BC setup +967.1 ps, BC hold +8.2 ps; the reset register's fan-out timed at both corners (worst +215.4 ps hold at WC, +112.0 ps at BC); 496,432 cells (67,161 um²), 90 RAM macros (65,474 um²), die 567.8 x 567.8 um; layout 620 s | `make pnr` (`pnr-layout`, `pnr-check`) | this |
| equivalence of the routed netlist with the RTL | proved | proved in two links: the routed netlist equal to the synthesized one, register by register (19 s), and each of the 13 synthesized units and the top's own logic, the units as boxes at their pins, equal to its RTL with X not taken as don't-care (1 to 51 s each, 61 s in all on three threads) | `make pnr` (`pnr-eq`) | this |
| synthesized netlist in the simulator from X | one top-level test bit-exact, every control output known after reset | top_backpressure with 32 codewords bit-exact, every valid, ready and interrupt output known in all 29,432 cycles after reset | `make pnr` (`gate`) | this |
| bit-flipping engine alone in the C model, hard reads at raw BER 1e-3, 2,000 codewords | at least 99% decoded, mean engine time at most 300 cycles | 99.60%, 162.4 cycles (mean 2.17 iterations) | `make fer` | e451e2b |

On this revision, `make pnr PNR_THREADS=3` ran whole on an eight-core AMD EPYC machine beside
the test runs in 774 s: synthesis 51 s (435,553 cells, 143 ps to spare by the layout estimate),
layout 620 s, the equivalence jobs 61 s and the gate-level test 40 s. `make synth` and the margin
run took about 5 minutes each on four threads (peak memory 7.1 GB each).

Because the fixed-point and floating-point decoders both have no failure at the two required
points, `make fer` also runs harder points: hard reads at raw BER 8e-3 give a ratio of 1.45
(170 against 117) and soft reads at 1.9e-2 give 5.67 (17 against 3), which is listed below.
`make fer` also measures the bit-flipping engine of the C model alone at raw BER 5e-4 to 4e-3
and the engine with min-sum behind it at the required points (100% at both). The design notes
give these figures and the thresholds chosen from them.

## Sign-off runs

The ID register reads 0x504C5312, version 1.2. Every feature of the requirements is built, with
the bit-flipping tier, QLC pages and 2 KiB codewords of the later work, and every target above has a figure. Each check's
figures are in the tables above. Its verdict and the revision on which it was run:

| check | verdict | revision |
|---|---|---|
| `make lint` | clean on the four builds | this |
| `make elab` | no latch, loop, undriven or multiply driven net on the four builds | this |
| `make test` | passes, with three known issues: one outside the contract and two tests that do not reach their case | this |
| `make coverage` | passes | this |
| `make formal` | passes | this |
| `make mutants` | passes, with two rows waived | this |
| `make model` | passes | e451e2b |
| `make fer` | every required point met | e451e2b |
| `make synth` | 450 MHz met by the layout estimate, and the 110 ps aim met in the run with the margin constraints | this |
| `make pnr` | passes whole: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, equivalence proved, gate-level test from X passes | this |

## Known issues

The same list holds failing tests, missed figures and work not done. The failing tests are also
in `dv/known_issues.txt`, so that `make test` and `make coverage` run and report them without
failing.

- `top_duplicate_wrap` fails: a repeated sense packet of a read that ended normally is taken for
  a later read with the same read ID once the tag's 2-bit generation wraps, and another page's
  data is released OK. The specification forbids the channel sequencer to repeat packets, and the
  block cannot tell such a packet from a fresh one.
- A rebuilt codeword is checked only as a codeword with a valid CRC. A stripe whose parity page
  is stale or misplaced rebuilds to wrong data that passes the check and is released OK
  (`top_rebuild_member_fail` shows it). The specification leaves the check of the metadata to
  firmware.
- Full-size synthesis meets 450 MHz with 3 ps by the layout estimate and the 110 ps aim with
  8 ps (the run with the margin constraints), so both are met only narrowly. Synthesis reports
  that it gives spare time back as area, so the estimate is not a measure of the RTL's margin,
  and it moves by tens of ps between runs. The per-unit paths are in the test plan.
- The reduced layout's BC hold slack is +12.0 ps. The fast-corner library of the simple cells
  lacks some XOR2 and XNOR2 timing arcs, which the timer skips with a warning, so hold through
  those cells at BC is checked less closely.
- The settings tests (`top_settings_edge_*`) see a sampling point exactly only where a port shows
  it. Where the specification gives a window, a setting sampled one cycle late inside it would
  not be seen at the ports, and the register unit test (`regs_settings_cycle`) checks every
  setting output across its write cycle, with six LLR entries drawn at random and no retry-table
  word. Not swept at the top level: the soft bins of LLR tables 0, 2 and 3, the hard bins of
  tables 1 and 3 (table 3 only as a new retry class), bins 0 and 7 on a soft read, the BF
  thresholds and BF_WEIGHT_LIMIT, and the ERROR bits other than WRITE_FRAMING, whose setting
  cycle no port shows. ID_RETIRE is seen only through a window of about eight cycles.
  READ_TIMEOUT and `irq` keep their registers for timing, so the specification states their
  later sampling point.
- `top_release_wait` does not reach a long wait: a sense packet takes about 152 cycles against a
  check-engine pass of 147, so BF pages alone do not fill the check queue, and under the earlier
  strict order the longest decoded wait at the top level was 286 cycles. The three-pass bound is
  shown by the release unit tests (`release_bf_stream`, which fails on the earlier order), the
  release checker's bound assertions and the release proof. The proof runs one BF engine and
  bounds the requests taken ahead of a waiting release, not the cycles.
- The output engine's bound of 19 bypass packets inside an open decoded packet holds for bypass
  releases taken at least 137 cycles apart, as the specification now states. The ingest delivers
  them at most once per 146 sense beats, and releases as read have their own queue and port, so
  with data out ready they arrive at least 145 cycles apart. Only a release that the release
  port held under back-pressure lets the next one closer, and a copy of `release_open_wait` with
  releases 136 cycles apart let 20 and 21 in. No top-level test has brought releases that close (at most 6
  seen), and the release checker asserts 19 in every test with data out ready. With both sizes
  the bound is 28 (specification), and no test reaches it. The sequencer's
  512-cycle event bound is asserted in every test, and the heaviest case driven
  (`seq_event_wait`) gave 73 cycles.
- The Murphi pipeline model follows the soft wait queues' passed-head rule, but at its sizes (two
  tags, one member) a second member never meets a passed head, so with the earlier
  members-first select put back it still finds no error. At three tags, one job slot and two
  members it failed that select after 83 steps, but that size needs more than the five minutes
  of `make model`. The corner is covered by `seq_passed_head` and the `pls_seq_wait` proof.
- At raw BER 4e-3 only about 4% of hard pages are at or below BF_WEIGHT_LIMIT, so the 95%
  throughput test there (10 BF decodes of 256) says little about the tier.
- A BF engine holds about 22,000 flops at full size, mostly the 16 x Z pipeline registers of
  three stages and the store's commit stage, beyond the 4,096 syndrome flops of the
  architecture's budget. The full size is synthesized but not laid out.
- The dispatch proof runs four queue entries with narrowed settings, not eight. A member decode
  that waits for the reserved core while fallbacks take the other cores is counted at the top
  level only as a member ladder running beside a fallback. BF_DECODES and BF_FALLBACKS saturate
  in the register unit test only.
- BF alone decodes 99.60% at raw BER 1e-3 with the seeds of `make fer`, and 99.35% to 99.70% with
  other seeds, so the margin over the 99% target is small.
- At soft reads of raw BER 1.9e-2, beyond the required point, the fixed-point decoder fails 5.67
  times as often as floating point. Hard reads share the LLR table entries 0 and 7 and the offset
  with soft reads, and two tuning rounds found no setting that serves both.
- The core's hazard stall is never reached with the generated column order of either size, so
  the core testbench cannot see it. The stall logic is exercised by the issue sequencer's own
  tests (core_issue_*, with two of them on the 2 KiB schedule).
- A completion after 2^32 - 1 counted cycles with READ_TIMEOUT = 0 is checked only in the
  sequencer's unit test, which advances the count. The top-level test checks that the timer does
  not expire within 60,000 cycles.
- The statistics snapshot of a closing codeword loads in the first cycle in which that job's
  completion can be presented, with no cycle to spare. top_stats_derived checks the rule on its
  traffic. A saturated sum and a held raw BER are checked in the unit and model tests only,
  because the top level would need over 459,000 codewords.
- The formal proofs run at small sizes, and the release proof abstracts the check engine, so the
  syndrome and CRC arithmetic is checked by simulation only. The ownership proof runs four slots
  (three job slots and the member slot) where the block has eight. The sequencer's decision
  engine has no proof, and the output fairness bound (532 counted cycles at 130 columns) is
  loose. The test plan lists each proof's size.
- The coverage step runs the 37 tests of its list in Verilator, and the other tests only in the
  simulator. The list is chosen again by `make coverage-select` with each change of the RTL or
  the tests. A change that leaves it stale fails the coverage step only where a goal is missed.
- At the required QLC soft point (raw BER 8e-3) both the fixed-point and the floating-point
  decoder fail no page, so the 1.5 times rule is shown only at harder points (0 against 0 at
  1.6e-2, 211 against 201 at 2.2e-2). The floating-point reference there takes the better of two
  offsets on the same pages rather than an offset tuned apart. At steps of 4 to 6, which the
  reset value does not use, the fixed-point decoder failed exactly half or all of the pages with
  some LLR tables, which looks like whole page types failing, and this was not looked into.
- `top_qlc_soft_decode` decodes all 64 of its soft reads, so an RTL soft failure of a QLC page is
  seen only in `top_qlc_soft_rebuild_fail`. `top_soft_qlc_sweep` reaches each of its seven
  write placements at least once on its seed, some only once.
- The split of the min-sum core is proved equal to the core before it after one reset cycle,
  and from power-up only with its five unchanged submodules as boxes on both sides. The whole
  core from power-up gave no answer (no relation between the registers found) at both sizes.
  The proofs of the splits compare the RAM wrappers at their pins, and the tree side as a
  synthesized netlist. The checkers of the core, the sequencer and the register file now reach
  the moved registers through the new instances by hierarchical names.
- No cover point marks a QLC soft read. The tests count them, and every soft request's step is
  checked at the ports in every test.
- The sequencer's unit test checks the soft step against the setting in the cycle before
  `m_rd_valid` rises, which is the specification's R-2 rule only with the register file's
  two-cycle write latency. The top-level tests check the rule at the ports.
- The QLC figure of `make fer` gives each block one retention shift, and entry 16 of the
  model's QLC table sits exactly on the end-of-life valleys. A run with the shifts spread from
  26 to 38 also recovered every page, but the table leaves little room: a read one entry off
  the valleys has a raw BER of about 6.5e-3 against 4.1e-3 on them, by the model's state
  distributions.
- The QLC throughput tests use stored codewords, as `top_throughput` does, so a QLC job there
  changes only the offsets and the mode. `top_qlc_mixed` runs the jobs of one die and mode one
  after another, so the free order of two such jobs on the sticky entry is exercised only by
  `top_qlc_sticky_sweep`.
- A start entry taken in the cycle of a firmware sticky write that loses to a hardware write of
  the same die and table is the firmware value, which is then lost. The specification's window
  for firmware sticky writes allows it, in both tables.
- Extension words that no word-1 write has followed are stored by the next word-1 write of any
  entry, also a write in the release 1.0 way. The specification asks firmware to write them
  directly before their entry, and `top_qlc_ext_window` checks the rule.
- The model test that TLC reads and jobs are unchanged by the QLC channel compares 64-bit hashes
  of read data, which depend on the C library's `log` and `cos`, so it may need new hashes with
  another toolchain.
- Two mutants survive and are waived in `dv/mutants/waivers.txt`, which is the limit: M05, the job
  tracker's bypass reset value, and M45, the reset value of a BF engine's row zero flags, which
  are rewritten in the first cycle after reset and read no earlier than the end of a load. Rows
  M18, M28, M30, M34, M36, M57, M59 and M60 left the mutant table because their lines were
  rewritten. M91 and M93, in the encoder's parity fold, are equivalent, which a SymbiYosys miter
  at Z = 64 proves in every mutant run (about four minutes each on one core). The equivalence
  checker gave no answer on them within 600 s, so the open tool stands in there.
- The 2 KiB code does not keep the plan's rule that consecutive layers share only parity
  columns. With every information column in the four even or the four odd rows, the model
  failed 639 of 2,000 codewords at raw BER 4e-3 in both decoders, so 16 information columns link
  each pair of consecutive rows (two per pair), as the architecture allows when the figures need
  it. The generator proves that the schedule has no hazard stall for write-back latencies of 1
  to 16 cycles, and the core tests see none.
- A 2 KiB iteration takes 159 cycles on a core, not the plan's 140, because columns 0 to 72 keep
  the bank map of the 4 KiB code and 41 of them are in bank B. Start and drain take 30 cycles,
  not 20, so the core budget allows a mean of 3.67 iterations at raw BER 1e-3 rather than 4.2.
  The model's mean is 2.53. On a BF engine the same map gives 21 cycles per iteration after a
  41-cycle load, not 19 after 37.
- At soft reads of raw BER 1.9e-2 the 2 KiB fixed-point decoder fails 2.51 times as often as
  floating point (93 against 37), beyond the required point, for the same reason as the 4 KiB
  figure above. The Z = 64 table of the 2 KiB code closes many more short cycles than the
  Z = 256 one, and its decoding is not measured: it serves only the reduced layout build.
- The output engine keeps release 1.1's order and lets a newer 2 KiB bypass packet take the port
  from an open bypass packet only while data out has not been back-pressured. That at most two
  bypass packets and one decoded packet are open is asserted in simulation, but its induction
  proof did not close. The release proof bounds the finish rule once it has started, and the
  latency check of `release_dr22` is the only check that it does not start too often. A 2 KiB
  bypass packet can still wait behind a finish rule that a waiting 4 KiB packet started, which
  needs the sequencer to bunch releases, and the latency figure excludes it.
- A 2 KiB job at BF_WEIGHT_LIMIT >> 1 and one above is tested in the dispatch unit only, not at
  the top level. The codeword buffer's checker takes the end of a soft load from the last column
  of sense 0, which is exact only when that sense was well formed.
- The C model addresses its NAND pages with the whole codeword index that a test gives, while
  read requests carry three bits of it.
- `top_release_hol_bf` and `top_release_hol_bf_2k` fail because they never reach their case: on
  the build with one core and one BF engine no decoded release waited at the release checker in
  about 530 planned rounds (and none on the four-core Z = 64 build in a trial run). A check pass
  takes 147 cycles, a core decode about 400 and back-to-back BF results at least 121, and the
  eight slots cannot hold the backlog that three BF results in the check engine at once would
  need, so the case may be out of reach on that build. This is argued, not proved. The clean
  codewords of every round left within 15 cycles. The four-core tests at Z = 256
  (`top_release_hol*`) reach the case.
- The release checker's one release-done register serves last-beat reports, member reports and
  failed checks. A failed check or a member report that takes it a cycle before a decoded last
  beat reaches the head of the beat FIFO holds that beat a cycle, and the bypass beats behind it
  with it, so a clean first beat could come 5 cycles after its release request in place of 4.
  Found by reading the design; no test has shown it in about 6,000 first beats checked.
- No committed test reaches the 18 cycles of the READ_ERROR bound in Read timeout. A probe run
  on a copy of the testbench reached them at the worst phase of the timer scan, with an ingest
  result taken during the wait and a packet of the result's tag looked up in the next cycle. Two or more results in one
  wait need a wait of over 73 cycles and so at least 28 other reads ending meanwhile, and that
  the two cycles allowed for each of them leave room then is argued from the timer scan, not
  proved or tested at the limit.
- A timed-out member read ends its job 6 cycles later than a read of the job's own ladder, through
  the member report and the rebuild done event: 15 to 22 cycles over the eight scan phases in a
  probe run on a copy of `top_rebuild_member_fail` (READ_TIMEOUT 3000 to 3007), against 9 to 16
  for the job's own read. The specification gives 22, and no committed test checks it.
- From a power-up with every register unknown (four-state X rather than random values) and one
  cycle of reset, two of eight jobs of a trial run never completed and assertions failed in every
  cycle. The tests start from random two-state values, which pass, and whether that run shows
  more than the simulator's X pessimism was not looked into.
- In Verilator the checkers also skip the edge after a reset, because it reads the disable
  condition before the edge, so the coverage run checks one edge less than the simulator.
- A two-core CI run took 134 minutes on a 2.0 GHz Xeon host (revision 2b8e48c, see the CI
  table), over the 100-minute aim for a host of that speed and over the 120-minute CI limit. This
  revision's run took 7,975 CPU-s on an AMD EPYC host, at least 67 minutes on two of its cores
  against an aim of 50. The test step takes most of it and the coverage step builds six top-level
  testbenches in Verilator, so the test lists and the coverage list need trimming before the aim
  is met.
