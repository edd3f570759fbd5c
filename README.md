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
 job descriptors ──► job tracker ──────────────────────► completions
                        │   ▲ sticky retry entry per die
                        ▼   │
 AXI4-Lite ──► registers ─► recovery sequencer ─────────► read requests
                             ▲   │        │
 sense stream ──► ingest ────┘   │        ▼
                    │  syndrome, │     dispatch ──► min-sum core x4
                    │  zeros,    │                     │ hard decisions
                    ▼  CRC       ▼                     ▼
              codeword buffer ──────────► release checker ──► decoded data out
              8 slots, banks A/B            check engine, output engine
```

## Features

Built and tested:

- Job tracker with 64 tags, out-of-order completion by tag and duplicate-tag detection.
- Recovery sequencer: a hard read at the die's sticky retry entry, then the retry walk over the
  32-entry table of the job's block class (at most RETRY_LIMIT reads), read IDs with generations
  kept across jobs, abandoned IDs and the ID_RETIRE register, a read timer that counts only
  cycles in which the sense port is ready or idle and cannot be disabled.
- Ingest with the syndrome weight, zero count and CRC-32C computed at line rate while the
  codeword is buffered. A zero syndrome with a good CRC bypasses the decoder, a weight above
  SYN_CEILING skips to the next retry entry, and a near-all-ones page completes ERASED.
- Codeword buffer of eight slots in banks A and B, slot 7 reserved for rebuild members.
- Four layered min-sum cores, two circulant columns per cycle on 512 lanes, 7-bit saturating APP
  values, compressed check state, a pending-column hazard mask and a convergence monitor that
  stops on sixteen clean layers, at MAX_ITER or on a stalled syndrome weight.
- Release checker that recomputes the syndrome and the CRC on the exact bits released and counts
  the corrected bits. Bypass packets preempt decoded packets between beats, at most two packets
  are open, and the job tag is carried in TID and TUSER.
- AXI4-Lite registers with the retry, LLR and sticky tables, and the C register header
  `include/pls_ldpc_regs.h`.

Not built yet (see Known issues): the soft-read assembler and soft step, XOR rebuild,
statistics, and the write-path encoder. The write-path ports exist and hold ready and valid
low. A job whose retry walk ends without success completes UNCORRECTABLE.

## Using it

The specification is `doc/interface.rst` (ports, registers, statuses, error cases and the
outcome wherever requests meet), the design notes are `doc/architecture.rst`, and the review
of the plan is `doc/design_review.rst`. The test plan is `doc/verification.rst`.

| command | what it does |
|---|---|
| `make test` | model tests, unit tests and top-level tests; prints `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the four builds, Verible format check |
| `make elab` | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make synth` | full size (Z = 256, four cores) at 450 MHz on ASAP7 with RAM macros |
| `make model` | the Murphi models of the escalation ladder (needs the Debian package rumur) |
| `make fer` | decoder figures on the bit-exact model, about seven minutes |

CI runs `.ci/run`, which installs what it needs and calls `make lint`, `make elab`, `make test`
and the mutants of the units whose tests pass. The builds are selected with `PLS_NO_SOFT` and
`PLS_NO_REBUILD` (file lists `rtl/pls_ldpc_{full,no_soft,no_rebuild,hard_only}.f`). The
simulator, synthesis and the other tools that the flow calls, with their versions, are listed in
`tools/README.rst`.

## Measured results

Every figure below was measured on this design by the make target named with it. Targets are
the requirements' figures, or the architecture's budgets where the requirements give none.

| figure | target | measured | measured by |
|---|---|---|---|
| error-free codeword, last input beat to first output beat | at most 24 cycles | 15 cycles, idle and with decoded packets streaming | `make test` (top_bypass_latency) |
| user data throughput, four cores, hard reads at raw BER 1e-3, 256 codewords | at least 6 GB/s | 9.29 GB/s | `make test` (top_throughput) |
| hard reads at raw BER 4e-3, decoded within 20 iterations, 2,000 codewords | at least 99% | 100% (mean 5.59 iterations) | `make fer` |
| soft reads at raw BER 8e-3 of the centre sense, within 20 iterations, 2,000 codewords | at least 99% | 100% (mean 2.93 iterations) | `make fer` |
| fixed-point failures against floating-point min-sum at those two points | at most 1.5 times | 0 against 0 at both | `make fer` |
| mean iterations, hard reads at raw BER 1e-3 | below 4.3 (throughput budget) | 2.64 | `make fer` |
| core cycles per codeword at raw BER 1e-3, 256 codewords | at most 1,229 (budget per core) | 771 | `make test` (core_budget_z256) |
| cycles per iteration without stalls | 280 (the schedule) | 280 | `make test` (core tests) |
| RTL against the bit-exact model | every bit on 64 codewords | every bit on 64 codewords at raw BER 1e-3 and at 4e-3 (Z = 256) | `make test` (top_decode_ber1e3, top_decode_ber4e3) |
| full-size synthesis, ASAP7 slow corner | 450 MHz (2,220 ps) | missed by 10 ps in the synthesis layout estimate, 1.71 M cells, 969 RAM macros (see known issues) | `make synth` |
| one-line RTL faults | 30, at most two waived | 29 caught, 1 waived | `make mutants` |
| Murphi models of the ladder and the sequencer pipeline | no error, under five minutes each | no error: 5.27 M and 2.51 M states | `make model` |

Because the fixed-point and floating-point decoders both have no failure at the two required
points, `make fer` also runs harder points: hard reads at raw BER 8e-3 give a ratio of 1.45
(170 against 117) and soft reads at 1.9e-2 give 5.67 (17 against 3), which is listed below.

## Known issues

The same list holds failing tests, missed figures and features not built yet. The failing
tests are also in `dv/known_issues.txt`, so that `make test` runs and reports them without failing.

- `top_duplicate_wrap` fails: a repeated sense packet of a read that ended normally is taken for
  a later read with the same read ID once the tag's 2-bit generation wraps, and another page's
  data is released OK. The specification forbids the channel sequencer to repeat packets, and the
  block cannot tell such a packet from a fresh one.
- The soft-read path is not built: no soft-read assembler, no soft planes, no soft step. SOFT_EN
  has no effect and a failed retry walk ends UNCORRECTABLE.
- XOR rebuild is not built. REBUILD_EN and STRIPE_MASK have no effect.
- Statistics are not built. The statistics space reads zero.
- The write-path encoder is not built. The write ports hold ready and valid low and WRITE_FRAMING
  is never set.
- At soft reads of raw BER 1.9e-2, beyond the required point, the fixed-point decoder fails 5.67
  times as often as floating point. Hard reads share the LLR table entries 0 and 7 and the offset
  with soft reads, and two tuning rounds found no setting that serves both.
- Full-size synthesis misses 450 MHz by 10 ps in the layout estimate of synthesis. Its latest
  path runs in the statistics unit from the interval-end enable through the 32-bit increment of
  STATS_SEQUENCE. The statistics counts were then split into 16-bit halves with a registered
  carry, which shortens that path, and no full-size run has been made since. The next paths of
  the estimate are in the cores, 7 to 11 ps inside the clock. Before repair, with ideal wires and
  no buffering, the worst path is -5.1 ns, from the write-back address register through the
  pending-column clear decode of a core's issue sequencer, a high-fan-out net. No layout has
  been run yet.
- The core's hazard stall is never reached with the generated column order, so the core testbench
  cannot see it. The stall logic is exercised by the issue sequencer's own test (core_issue_*).
- A completion after 2^32 - 1 counted cycles with READ_TIMEOUT = 0 is checked only in the
  sequencer's unit test, which advances the count. The top-level test checks that the timer does
  not expire within 60,000 cycles.
- The Murphi pipeline model follows the planned four-stage sequencer pipeline, not the three
  stages with a hold that were built.
- Line and branch coverage, formal proofs, layout (`make pnr`), equivalence of a netlist and the
  gate-level test have not been run. They join once every unit runs at the top level.
- One mutant (M05, the job tracker's bypass reset value) survives and is waived in
  `dv/mutants/waivers.txt`.
- The sequencer's three forwarding paths of job state are not reached by any event sequence of
  this build, so no test fails when one is removed. No equivalence proof has been run.
