# Juvisy-MUD

Juvisy-MUD is a multi-user MIMO uplink detector for a satellite gateway
demodulator. It detects up to 8 co-channel QAM streams received on up to 16
feeds with an MMSE sorted QR, a K-best search with K up to 16 and max-log
soft output. One instance takes one vector per four-cycle frame at 400 MHz
(100 million vectors per second) and is shared by 16 isolated contexts. The
RTL is hand-written SystemVerilog for ASAP7.

```
 samples --> jmd_ingress ==sample SRAM==> jmd_rot --> [jmd_lvl -> jmd_bmrg] x 16 --> jmd_soft --> jmd_egress --> LLRs
 credits <--'     ^                          ^               ^                            ^             ^  <-- credits
                  |                          |               |                            |             |
 AXI4 <--> jmd_jobq --> jmd_sqrd --> jmd_chst (Q^H, R rows, soft parameters, bank states)-'             |
                  |                                                                                     |
          jmd_sched (group issue, QR grant, egress reservation) ----------------------------------------'
          jmd_ctx (context states, reset, statistics)     jmd_csr <--> AXI4-Lite, interrupt
```

## Features

- Sample input on a 256-bit AXI4-Stream (two beats per vector, TDEST context,
  TUSER block and vector markers) with per-context credits and a credit clear.
- 128 KB shared sample SRAM in pages, with a 4 KB reserve per context, a
  shared ceiling and counted drops and protocol errors.
- 128-bit AXI4 read master with 8 trackers, any response order, read-data
  interleaving, 4 KB burst split, a per-context read limit and quiesce.
  An AXI error faults only its own context.
- Per-context descriptor rings, a configuration commit bound to a descriptor
  index, and per-context channel buffers fetched as soon as a descriptor is
  read.
- Fixed-point MMSE sorted QR (modified Gram-Schmidt with minimum-norm column
  selection) on 16 complex multipliers with a pipelined reciprocal square
  root. Deficient and zero columns give defined zero rows.
- Double-buffered channel state per context with bank states and a block
  sequence number, so a QR overlaps the drain of the old block.
- Rotation on 32 complex multipliers, 16 level stages with Schnorr-Euchner
  enumeration and a bitonic merge with a deterministic tie-break, and max-log
  LLRs with counter-hypothesis clamp, scaling, de-permutation and Gray mapping.
- Nr 4 to 16, Nt 2 to min(8, Nr), QPSK, 16QAM and 64QAM, K 4, 8 or 16 and the
  LLR scale chosen per context at run time.
- Weighted deficit round robin in vector slots with committed-rate and
  ceiling token buckets, and the same shares on the QR engine.
- 128-bit LLR output with TID, TLAST and TKEEP, per-context egress reserves
  counted in pages, downstream credits and an abort on context reset.
- Context enable, drain and reset while the other contexts run, epochs that
  discard stale work, statistics, W1C events and one interrupt.

The specification is in `doc/`: `interface.rst` (ports, registers,
arithmetic), `units.rst` (internal interfaces), `architecture.rst`,
`design_review.rst`, `model.rst` and `coverage.rst`. The C register
header is `sw/jmd_regs.h`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | the design, `jmd_full.f` and `jmd_reduced.f` file lists, `common/` RAM wrappers and helpers, `asap7/` macro simulation models |
| `dv/model/` | bit-exact and double-precision C++ models, NumPy QR cross-check, accuracy sweep |
| `dv/tb/`, `dv/harness/` | top-level C++ Verilator harness and its tests |
| `dv/unit/` | unit testbenches |
| `dv/formal/`, `dv/coverage/`, `dv/mutants/` | proofs, coverage flow, mutant table |
| `syn/` | elaboration script and the level-stage timing flow |

## Running

The test command used by CI is

```
make lint test elab
```

`.ci/run` installs what is missing and runs it. Other targets:

| target | what it does |
| --- | --- |
| `make test-<name>` | one test, for example `test-top-modes` or `test-sched` |
| `make accuracy` | SER sweep of the bit-exact against the double model (about 5 minutes) |
| `make mutants` | runs the mutant table |
| `make syn-stage` | synthesis and slow-corner timing of one level stage |
| `make coverage` | line, branch and cover-point coverage of the top-level tests |
| `make formal` | SymbiYosys proofs at small sizes and the same properties as SVA in Verilator |

Verilator 5.052, slang, Yosys, Verible, g++ and Python 3 with NumPy are
needed. The OpenROAD flow with ASAP7 is needed for `make syn-stage` only.

## Measured results

All figures are from the full build unless the row says otherwise. Each
names the make target that measured it.

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| sustained rate, one context, Nr 16, Nt 8, 96-vector blocks | 4 cycles per vector | 4.000 cycles per vector | `test-top-rate_one_ctx` |
| rate of the other contexts while one decoder withholds credits | 4 cycles per vector | 4.000 cycles per vector | `test-top-withhold` |
| rate of the other contexts while one decoder grants one beat at a time | 4 cycles per vector | 4.000 (QPSK Nt 2), 3.972 (64QAM Nt 8) cycles per vector | `test-top-trickle`, `test-top-trickle_heavy` |
| last sample beat to last LLR beat, 16-vector group, K 16 | 400 cycles (from group issue) | 352 cycles (includes the ingress, so an upper bound) | `test-top-latency` |
| sorted QR, 16 x 8 with write-back | 384 cycles | 351 cycles worst | `test-sqrd-full` |
| level stage latency (lvl and bmrg) | 18 cycles | 16 cycles (15 in the reduced build) | `test-lvl` |
| one level stage at the slow corner, 400 MHz, after synthesis | no negative slack | +516 ps, 183,275 cells (ideal clock, no layout) | `syn-stage` |
| fixed-point SER gap at SER 1e-2, 8 x 16, 64QAM, K 16, i.i.d. Rayleigh | 0.2 dB | 0.001 dB | `accuracy` |
| the same on the coupled-beam channel of `doc/model.rst` | 0.2 dB | 0.001 dB | `accuracy` |
| slot share, 8:4:2:2, every 16,384-cycle window, lengths multiples of 16 | 3 points | 0.39 points worst | `test-sched` |
| the same, lengths not multiples of 16 | 3 points | 0.95 points worst | `test-sched` |
| committed 25% against 15 flooding contexts | at least 25% | 25.1 to 25.3% overall, 24.61% in the worst window | `test-sched` |
| RTL line and branch coverage, top-level tests | 90% | 98.57% lines, 97.65% branches | `coverage` |

The scheduler figures come from its unit testbench with behavioural
neighbours, not from the top level.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a missing
feature, with its reason.

- The committed-rate target is met over a whole run but not in every
  16,384-cycle window: the worst window gave the committed context 24.61%
  against 25% (`test-sched`, behavioural neighbours).
- Fairness, committed rate and the 16-context mixed throughput are measured
  only by the scheduler's unit testbench, not yet by the top-level harness.
- No directed top-level test yet for sixteen contexts whose egress writes are
  misaligned by a one-vector block, nor for Nt 2, QPSK, 81-vector blocks with a
  withholding decoder. The design counts and allocates whole pages at issue
  for both.
- `make coverage` measures 98.57% of lines and 97.65% of branches but fails on
  its cover points: no test issues a zero-column channel, 23 of the 63 mode,
  K and Nt combinations are never issued. It is not in CI yet.
- `make formal` passes (11 unbounded proofs of the FIFO, arbiter, page pool,
  bank state machine, merge network and AXI tracker, see `doc/formal.rst`)
  but is not in CI yet. `make mutants` is not in CI either. The mutant table
  (`dv/mutants/mutants.tsv`) holds 30 deliberate test bugs, and its runs take
  about an hour on two cores, which does not fit the CI budget alongside the
  rest. It was run once, on a working tree whose three sorted-QR files
  differed from the committed ones: 22 rows were killed, M18 (`jmd_sqrd_scalar`
  saturation compare), M27 (`jmd_soft` hit flag reset value) and M28 (a
  tile-count function of `jmd_ram_1r1w`, evaluated only at elaboration)
  survived and have no new test yet, M17, M24 and M30 were not run because
  their lines had moved (the table now gives the new line numbers), and the
  kills of M08 and M10 do not count because the context testbench failed
  without them at that time. All of it has to be run again on the committed
  tree.
- The rank threshold (a squared norm below 64) sits near the rounding noise,
  so with zero noise variance an exactly dependent column can be normalized
  from noise instead of being flagged deficient. Both models agree on the
  result.
- Size: one full-build level stage synthesizes to about 183,000 cells, so the
  16-stage chain is about 2.9 million cells. z is carried through every stage
  and costs about 1,600 flops each.
- `jmd_rot` uses three-operand adds in some stages and multiplies the Q^H
  macro output without a register in between. Its timing has not been run.
- Only the level stage has a committed timing run (`make syn-stage`). There
  is no `make synth` or `make pnr` yet, so the whole design has not been
  synthesized, timed or laid out from this tree.
- CI takes well over the ten minutes it aims at, mostly to compile the
  full-build top for the harness.
