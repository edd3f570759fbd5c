# Pulsatilla-LDPC

Pulsatilla-LDPC is the read-recovery and LDPC decode subsystem of an enterprise NVMe SSD
controller. It takes raw NAND sense data for one 37,376-bit codeword at a time (4 KiB of user
data, 64 bytes of metadata and a CRC-32C), decides whether the data can be released as read,
decoded or must be read again, and ends every job with exactly one completion. Four layered
offset min-sum cores decode a quasi-cyclic code with 256-bit circulants and a 16 x 146 base
matrix. Everything runs in one clock domain at 450 MHz. The RTL is Verilog-2005, the testbenches
are SystemVerilog, and the reference model is C, reached over DPI. This is release 1.0 (see
below for what was run for it).

## Block diagram

```
 job descriptors ──► job tracker ───────────────────────────► completions
                        │   ▲ sticky retry entry per die
                        ▼   │
 AXI4-Lite ──► registers ─► recovery sequencer ◄──────────► XOR rebuild
     ▲                       ▲   │        │  read requests    │ accumulator
 statistics                  │   │        ▼                   ▼
     ▲      sense stream ──► ingest     dispatch ──► min-sum core x4
     │                  │ syndrome,│                    │ hard decisions
     │                  ▼ zeros,CRC▼                    ▼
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
  read is issued. Jobs that wait for a set sit in FIFO wait queues, rebuild members first, and
  a grant wakes the queue head.
- XOR rebuild from the rest of the die stripe: one job at a time, the members read in die order
  under the parent's tag in the reserved slot, the reserved core taking members first, the
  accumulator started from the constant codeword for an even member count, and the rebuilt
  codeword released only after the release check.
- Ingest with the syndrome weight, zero count and CRC-32C computed at line rate while the
  codeword is buffered. A zero syndrome with a good CRC bypasses the decoder, a weight above
  SYN_CEILING skips to the next retry entry, and a near-all-ones page completes ERASED.
- Four layered min-sum cores, two circulant columns per cycle on 512 lanes, 7-bit saturating APP
  values, compressed check state, a pending-column hazard mask and a convergence monitor that
  stops on sixteen clean layers, at MAX_ITER or on a stalled syndrome weight.
- Release checker that recomputes the syndrome and the CRC on the exact bits released and counts
  the corrected bits. Bypass packets preempt decoded packets between beats, a decoded packet is
  finished before a second bypass packet in a row, at most two packets are open, and the job tag
  is carried in TID and TUSER.
- Statistics: a 16-bin error-weight histogram with minimum, maximum, sum and count over
  intervals of a power-of-two number of codewords, copied whole to snapshot registers with the
  interval's mean error weight and its raw BER estimate (corrected bits over bits read), both
  exact quotients computed without a divider.
- Write-path encoder at one 256-bit column per cycle with CRC insertion and framing checks.
- AXI4-Lite registers with the retry, LLR and sticky tables, and the C register header
  `include/pls_ldpc_regs.h`.
- Builds without the soft path (`PLS_NO_SOFT`, the hard-only part) and without rebuild
  (`PLS_NO_REBUILD`).

## Using it

The specification is `doc/interface.rst` (ports, registers, statuses, error cases and the
outcome wherever requests meet), the design notes are `doc/architecture.rst`, and the review
of the plan is `doc/design_review.rst`. The test plan is `doc/verification.rst`.

| command | what it does |
|---|---|
| `make test` | model tests, unit tests and top-level tests on the four builds in the simulator; prints `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the four builds, Verible format check |
| `make elab` | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | every test of every list built and run again in Verilator: line and branch coverage of `rtl/` (at least 90% each) and every cover point of the test plan hit |
| `make formal` | the SymbiYosys proofs of `formal/` at small sizes, every one unbounded (`make formal-ci` is the same set) |
| `make mutants` | every row of `dv/mutants/mutants.tsv` applied to a copy of the tree and run against its tests |
| `make model` | the Murphi models of the escalation ladder and the sequencer pipeline (Debian package rumur) |
| `make fer` | decoder figures on the bit-exact model, about ten minutes |
| `make synth` | full size (Z = 256, four cores) at 450 MHz on ASAP7 with RAM macros |
| `make synth-unit` | one unit alone with the same script and constraints |
| `make pnr` | the reduced build (Z = 64, one core, every feature) through synthesis, layout under the stock OpenROAD flow, the sign-off check, equivalence and the gate-level test (`make pnr-synth`, `pnr-layout`, `pnr-check`, `pnr-eq`, `gate` run the steps alone) |

CI runs `.ci/run`, which installs what it needs and calls `make lint`, `make elab`, `make test`,
`make coverage`, `make formal` and `make mutants`, and prints the wall time of each step. On a
clean clone with eight cores it took 2,491 s, about 42 minutes: lint 118 s, elab 15 s, test
506 s (244 passed, 1 known issue), coverage 1,305 s (241 passed, 1 known issue), formal 102 s (17
proofs) and mutants 440 s (35 rows). The builds are selected with `PLS_NO_SOFT` and
`PLS_NO_REBUILD` (file lists `rtl/pls_ldpc_{full,no_soft,no_rebuild,hard_only}.f`). The layout
settings and constraints are in `syn/`. The simulator, synthesis, the router, the equivalence
checker and the open tools that the flow calls, with their versions and the step each one runs,
are listed in `tools/README.rst`.

## Measured results

Every figure below was measured by the make target named with it, on this revision unless its row
says otherwise. Targets are the requirements' figures, or the architecture's budgets where the
requirements give none. The layout rows (`make pnr` and its steps) were measured on an earlier
revision, before this release's changes to the core, the statistics unit, the output engine and the
encoder, and were not run again. The `make model` and `make fer` rows were also measured on an
earlier revision and not run again. Neither reads the RTL: the Murphi models are written from the
specification, and `make fer` runs the C model's decoder, which has not changed since.

| figure | target | measured | measured by |
|---|---|---|---|
| error-free codeword, last input beat to first output beat | at most 24 cycles | 15 cycles, idle and with decoded packets streaming | `make test` (top_bypass_latency) |
| user data throughput, four cores, hard reads at raw BER 1e-3, 256 codewords | at least 6 GB/s | 9.20 GB/s | `make test` (top_throughput) |
| hard reads at raw BER 4e-3, decoded within 20 iterations, 2,000 codewords | at least 99% | 100% (mean 5.59 iterations) | `make fer` |
| soft reads at raw BER 8e-3 of the centre sense, within 20 iterations, 2,000 codewords | at least 99% | 100% (mean 2.93 iterations) | `make fer` |
| fixed-point failures against floating-point min-sum at those two points | at most 1.5 times | 0 against 0 at both | `make fer` |
| mean iterations, hard reads at raw BER 1e-3 | below 4.3 (throughput budget) | 2.64 | `make fer` |
| core cycles per codeword at raw BER 1e-3, 256 codewords | at most 1,229 (budget per core) | 771 | `make test` (core_budget_z256) |
| cycles per iteration without stalls | 280 (the schedule) | 280 | `make test` (core tests) |
| RTL against the bit-exact model, hard reads | every bit on 64 codewords | every bit on 64 codewords at raw BER 1e-3 and at 4e-3 (Z = 256) | `make test` (top_decode_ber1e3, top_decode_ber4e3) |
| RTL against the bit-exact model, soft reads | every bit on 64 codewords | every bit on 64 codewords at raw BER 8e-3 of the centre sense (Z = 256) | `make test` (top_soft_decode_z256) |
| write-path encoder rate, both streams always ready | 146 output beats in 146 cycles, input 130 of 146 (specification) | 146 of 146 and 130 of 146 | `make test` (encoder_rate, top_write_full_rate) |
| tests in the simulator, four builds | every test passes | 244 passed, 1 known issue | `make test` |
| line and branch coverage of `rtl/`, every test in Verilator | at least 90% each | 100% of lines (2,525) and of branches (3,025), 241 passed and 1 known issue, 1,318 s at `JOBS=8` | `make coverage` |
| cover points of the test plan | every one hit | 84 of 84 hit | `make coverage` |
| formal proofs at small sizes | every proof decided | 17 of 17 proved unbounded, 117 s for the whole set | `make formal` |
| one-line RTL faults | at least 30, at most two waived | 34 of 35 rows caught, 1 waived (M05) | `make mutants` |
| Murphi models of the ladder and the sequencer pipeline | no error, under five minutes each | no error: 5.27 M states in 255 s and 3.30 M states in 191 s | `make model` |
| full-size synthesis, ASAP7 slow corner, layout estimate | 450 MHz (2,220 ps), slack at least 110 ps | missed by 48 ps on this revision (latest path: the statistics figures' high add), 1.76 M cells, 971 RAM macros, 190 s; -8 ps on the previous revision with the same latest path, +51 ps and 0 ps on two before it | `make synth` |
| reduced build (Z = 64, one core) synthesized | 450 MHz | met by the layout estimate with 28 ps, 224,631 cells, 89 RAM macros, 95,541 um² | `make pnr-synth` |
| reduced build laid out and routed | every net routed, no router DRC violation, no negative slack at WC and BC | not met: 3,084 router DRC violations left (best pass 1,115) and unrouted nets at the RAM macros' pins, so no sign-off timing | `make pnr-layout`, `make pnr-check` |
| reduced build after global route, placement wire estimates | no negative slack | WC setup -42.7 ps (reset to a register-file write register), WC hold +44.6 ps, BC setup +481.1 ps, BC hold +17.5 ps | `make pnr-layout` |
| equivalence of the laid-out netlist with the RTL | proved | proved for the netlist after global route (759 s), macros compared at their pins; there is no routed netlist | `make pnr-eq` |
| synthesized netlist in the simulator from X | one top-level test bit-exact, every control output known after reset | top_backpressure with 32 codewords bit-exact, every valid, ready and interrupt output known in all 22,221 cycles after reset | `make gate` |

Because the fixed-point and floating-point decoders both have no failure at the two required
points, `make fer` also runs harder points: hard reads at raw BER 8e-3 give a ratio of 1.45
(170 against 117) and soft reads at 1.9e-2 give 5.67 (17 against 3), which is listed below.

Worst path of each unit in full-size synthesis, with ideal wires and before any buffering,
from `make synth`: before the copies of the high fan-out control registers (an earlier revision)
and on this revision. Synthesis trades spare time for area, so these figures move from run to
run. Between the previous revision and this one they moved by up to 300 ps, also in units
whose RTL did not change (dispatch went from +28 ps to -198 ps).

| unit | before | this revision | path on this revision |
|---|---|---|---|
| decoder core | -4,777 ps | -2,101 ps | issue's first-iteration flag to the 28 APP tile read enables |
| sequencer | -471 ps | -745 ps | read-ID table's header queue to its entries |
| codeword buffer | -2,924 ps | -643 ps | soft assembler's column to the soft-plane tile read address |
| rebuild unit | -464 ps | -533 ps | sequencer's rebuild request queue to the done queue |
| statistics | -362 ps | -305 ps | to the running sum |
| job tracker | -214 ps | -288 ps | tag input to the descriptor store's read register |
| registers | -572 ps | -232 ps | read address to the read data register |
| dispatch | -76 ps | -198 ps | queue count to the queue's class entries |
| ingest | +171 ps | -99 ps | read-ID table's header queue to the slot register |
| accumulator | +36 ps | +67 ps | release checker's column to the tile row register |
| encoder | +126 ps | +82 ps | CRC column to the fold lookup |
| release checker | +248 ps | +219 ps | decoded column to the decoded queue |

## Release 1.0

The ID register reads 0x504C5310, version 1.0. Every feature of the requirements is built and
every target above has a figure. These were run for it, each on this revision unless its row
says otherwise:

| check | result |
|---|---|
| `make lint` | clean on the four builds |
| `make elab` | no latch, loop, undriven or multiply driven net on the four builds |
| `make test` | 244 passed, 1 known issue (top_duplicate_wrap, outside the contract) |
| `make coverage` | passes: every line and branch of `rtl/`, 84 of 84 cover points, 241 passed and 1 known issue |
| `make formal` | 17 of 17 proofs pass |
| `make mutants` | 34 of 35 rows caught, M05 waived |
| `make model` | both Murphi models without error |
| `make fer` | both required points met |
| `make synth` | 450 MHz missed by 48 ps by the layout estimate, short of the 110 ps aim |
| `make pnr` | on an earlier revision: fails at the router (DRC violations at the RAM macros' pins); synthesis, equivalence after global route and the gate-level test pass |

The sign-off of the requirements also asks for a routed layout with every net routed, no router
DRC violation and no negative slack at either corner. This release does not have one, so it is
not signed off for layout. Equivalence of a routed netlist was not run, because no routed
netlist exists.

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
- The reduced layout does not route. After two attempts (macro halo 2 um, then 6 um) the router
  left 3,084 DRC violations (best pass 1,115) and unrouted nets, most at the register-file macros'
  pin edges, so `make pnr` fails at its sign-off check and there are no routed timing or
  net figures. A unit-by-unit layout was not tried, because the unit that holds the core meets
  the same 73 register files. The next step is the floorplan: macros turned so that their pins
  face wide channels, and the upper power straps kept out of the pin channels.
- The reset input reaches the register-file write enables through logic after its 600 ps input
  delay, and is the worst setup path after global route (-42.7 ps at WC). A reset register at
  the top would give it a whole cycle. The 56,755 hold buffers of the reduced layout come from
  the 50 ps minimum input delays against the clock tree's delay.
- With one core, the release checker reads past the end of the cores' hard-decision bus
  (`pls_release_check.v` and `pls_release_out.v` index it by core), which gives X in the RTL of
  that build. The value is never used, and equivalence was run with X in the RTL as don't care.
- Full-size synthesis misses 450 MHz by 48 ps in the synthesis layout estimate on this
  revision, short of the aim of 110 ps. The latest path is the high add of the statistics unit's
  figure pipeline, as on the previous revision (-8 ps), whose statistics RTL is the same. After
  two rounds of register copies and an earlier check-state read, two earlier revisions reached
  +51 ps and 0 ps. Synthesis gives spare time back as area, so the estimate is not a measure of
  the RTL's margin. Splitting the statistics high add over one more stage, the core's worst unit
  path (one issue flag to 28 APP tile read enables), the soft-plane read address and the
  read-ID table's header queue are the next steps.
- At soft reads of raw BER 1.9e-2, beyond the required point, the fixed-point decoder fails 5.67
  times as often as floating point. Hard reads share the LLR table entries 0 and 7 and the offset
  with soft reads, and two tuning rounds found no setting that serves both.
- The core's hazard stall is never reached with the generated column order, so the core testbench
  cannot see it. The stall logic is exercised by the issue sequencer's own tests (core_issue_*).
- A completion after 2^32 - 1 counted cycles with READ_TIMEOUT = 0 is checked only in the
  sequencer's unit test, which advances the count. The top-level test checks that the timer does
  not expire within 60,000 cycles.
- The statistics snapshot of a closing codeword loads in the first cycle in which that job's
  completion can be presented, with no cycle to spare. A faster completion path would break the
  specification's rule that the snapshot is readable from that cycle. top_stats_derived checks
  the rule on its traffic. A saturated sum and a held raw BER are checked in the unit and model
  tests only, because the top level would need over 459,000 codewords.
- The formal proofs run at small sizes: the queues at depths 2 to 4, the job tracker, wait
  queues and rebuild control with four tags, dispatch with two cores, the read-ID table with two
  tags, and the release checker with 2- and 4-beat packets and an abstract check engine, so the
  syndrome and CRC arithmetic is checked by simulation only. The sequencer's decision engine has
  no proof: one read outstanding per job is an input rule of the read-ID proof, checked by an
  assertion in simulation and by the ladder model. The output fairness bound (532 counted
  cycles at 130 columns) is loose.
- A finished rebuild's report can wait while refused rebuild requests keep taking the full done
  queue. The number of tags bounds this, because each refusal needs a job that walked its whole
  ladder, but no proof or test shows it.
- CI aims at half an hour on a clean clone and took 42 minutes (2,491 s), within its two-hour
  limit. Coverage is half of it: 38 Verilator builds and 242 runs, close to the 8 cores' work
  for them. Verilator's logic deduplication, which merged nothing, and compiling every test
  into every top-level build had made it far longer. Building Verilator's runtime library once
  for all builds (about 950 CPU-s of the run) is the next step.
- One mutant (M05, the job tracker's bypass reset value) survives and is waived in
  `dv/mutants/waivers.txt`. Rows M28, M30 and M34 left the mutant table because their lines
  were rewritten.
