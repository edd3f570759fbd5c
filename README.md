# Pulsatilla-LDPC

Pulsatilla-LDPC is the read-recovery and LDPC decode subsystem of an enterprise NVMe SSD
controller. It takes raw NAND sense data for one 37,376-bit codeword at a time (4 KiB of user
data, 64 bytes of metadata and a CRC-32C), decides whether the data can be released as read,
decoded or must be read again, and ends every job with exactly one completion. Four layered
offset min-sum cores decode a quasi-cyclic code with 256-bit circulants and a 16 x 146 base
matrix. Everything runs in one clock domain at 450 MHz. The RTL is Verilog-2005, the testbenches
are SystemVerilog, and the reference model is C, reached over DPI.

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
  the corrected bits. Bypass packets preempt decoded packets between beats, at most two packets
  are open, and the job tag is carried in TID and TUSER.
- Statistics: a 16-bin error-weight histogram with minimum, maximum, sum and count over
  intervals of a power-of-two number of codewords, copied whole to snapshot registers.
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
| `make test` | model tests, unit tests and top-level tests on the four builds; prints `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the four builds, Verible format check |
| `make elab` | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make formal` | the formal proofs of `formal/` at small sizes (`make formal-ci` is the same set) |
| `make coverage` | line and branch coverage of the RTL from the testbenches built in Verilator (does not pass yet, see known issues) |
| `make synth` | full size (Z = 256, four cores) at 450 MHz on ASAP7 with RAM macros |
| `make model` | the Murphi models of the escalation ladder and the sequencer pipeline (needs the Debian package rumur) |
| `make fer` | decoder figures on the bit-exact model, about seven minutes |

CI runs `.ci/run`, which installs what it needs and calls `make lint`, `make elab`, `make test`,
`make formal-ci` and the mutants of every unit. The builds are selected with `PLS_NO_SOFT` and
`PLS_NO_REBUILD` (file lists `rtl/pls_ldpc_{full,no_soft,no_rebuild,hard_only}.f`). The
simulator, synthesis and the other tools that the flow calls, with their versions, are listed in
`tools/README.rst`.

## Measured results

Every figure below was measured on this design by the make target named with it. Targets are
the requirements' figures, or the architecture's budgets where the requirements give none.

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
| full-size synthesis, ASAP7 slow corner | 450 MHz (2,220 ps) | met by the synthesis layout estimate with 2 ps to spare, 1.75 M cells, 971 RAM macros | `make coverage` | line and branch coverage of the RTL from the testbenches built in Verilator (does not pass yet, see known issues) |
| `make synth` |
| one-line RTL faults | at least 30, at most two waived | 34 of 35 caught, 1 waived | `make mutants` |
| Murphi models of the ladder and the sequencer pipeline | no error, under five minutes each | no error: 5.27 M and 3.30 M states | `make model` |

Because the fixed-point and floating-point decoders both have no failure at the two required
points, `make fer` also runs harder points: hard reads at raw BER 8e-3 give a ratio of 1.45
(170 against 117) and soft reads at 1.9e-2 give 5.67 (17 against 3), which is listed below.

Worst path of each unit in full-size synthesis, with ideal wires and before any buffering,
from `make synth`. The whole design meets the clock only after synthesis buffers the large
fan-outs, by its layout estimate.

| unit | worst slack before repair | path |
|---|---|---|
| decoder core | -4,969 ps | phase-2 layer flag to the read enables of the 64 variable-to-check FIFO tiles |
| codeword buffer | -2,924 ps | soft assembler write address to the 48 soft-plane tiles |
| sequencer | -681 ps | header lookup answer through the event hold to the soft-set free flags |
| registers | -658 ps | read-request ready port to the retry table's read register |
| statistics | -271 ps | weight register to the saturating sum |
| ingest | -113 ps | header lookup answer to the slot register |
| rebuild unit | -109 ps | header lookup answer through the sequencer's event hold to the member mask |
| accumulator | -41 ps | check engine column to the accumulator tile read address |
| job tracker | -39 ps | header lookup answer through the sequencer's event hold to the new-job queue read |
| encoder | +158 ps | CRC step |
| release checker | +248 ps | check engine column to the syndrome table select |
| dispatch | +351 ps | core grant to the queue shift |

## Known issues

The same list holds failing tests, missed figures and work not done. The failing tests are also
in `dv/known_issues.txt`, so that `make test` runs and reports them without failing.

- `top_duplicate_wrap` fails: a repeated sense packet of a read that ended normally is taken for
  a later read with the same read ID once the tag's 2-bit generation wraps, and another page's
  data is released OK. The specification forbids the channel sequencer to repeat packets, and the
  block cannot tell such a packet from a fresh one.
- A rebuilt codeword is checked only as a codeword with a valid CRC. A stripe whose parity page
  is stale or misplaced rebuilds to wrong data that passes the check and is released OK
  (`top_rebuild_member_fail` shows it). The specification leaves the check of the metadata to
  firmware.
- At soft reads of raw BER 1.9e-2, beyond the required point, the fixed-point decoder fails 5.67
  times as often as floating point. Hard reads share the LLR table entries 0 and 7 and the offset
  with soft reads, and two tuning rounds found no setting that serves both.
- Full-size synthesis meets 450 MHz by 2 ps in the synthesis layout estimate, so the margin is
  within the run-to-run spread of that estimate (about 10 ps). The latest path runs in the core
  from the schedule pair register through phase 1's old-message removal. Two rounds of changes
  to the core's issue sequencer and phase 2 moved the latest path there, and the next step
  would be to read the check state one stage earlier. No layout has been run (`make pnr` is not
  written), so there is no routed figure.
- The core's hazard stall is never reached with the generated column order, so the core testbench
  cannot see it. The stall logic is exercised by the issue sequencer's own test (core_issue_*).
- A completion after 2^32 - 1 counted cycles with READ_TIMEOUT = 0 is checked only in the
  sequencer's unit test, which advances the count. The top-level test checks that the timer does
  not expire within 60,000 cycles.
- The formal proofs run at small sizes: the queues at depths 2 to 4, the job tracker, wait
  queues and rebuild control with four tags, and the release checker with 2- and 4-beat packets
  and an abstract check engine, so the syndrome and CRC arithmetic is checked by simulation only.
  The fairness bound proved for the output engine (528 counted cycles at 130 columns) is loose.
- Two progress limits were found by reasoning and are not proved away. A decoded packet that has
  not started waits while bypass packets follow one another without a gap. With data out held
  back, clean codewords can arrive as fast as bypass packets leave, so a decoded packet can
  then wait for as long as clean traffic lasts, which the fairness rule of the specification
  does not allow. A finished rebuild's report waits while refused requests keep taking the full
  done queue, which the number of tags bounds, because each refusal needs a job that walked its
  whole ladder. No test shows either case.
- `make coverage` fails and is not in CI. On the unit and core testbenches it measures 96.6% of
  the lines and 96.4% of the branches of the files they reach, but sixteen unit tests
  (codeword buffer, rebuild, one sequencer and one release test) fail when built in Verilator
  although they pass in the simulator, and the cause has not been found. The top-level
  testbench was not part of that run.
- Layout (`make pnr`), equivalence of a netlist and the gate-level test have not been run.
- One mutant (M05, the job tracker's bypass reset value) survives and is waived in
  `dv/mutants/waivers.txt`. Rows M28, M30 and M34 left the mutant table because their lines
  were rewritten.
