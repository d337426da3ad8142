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
| `syn/` | elaboration script, OpenROAD flow configuration and SDC, synthesis, layout and gate-level scripts |

## Running

The test command used by CI is

```
make lint test elab coverage formal mutants
```

`.ci/run` installs g++, make and NumPy where they are missing, checks that
the EDA tools are on PATH, and runs it. The Makefile runs as many
jobs at a time as `nproc` gives, unless `JOBS` is set, and prints the output of
each job in one piece. The full-build harness library carries the coverage
points, so `make coverage` reads the runs of `make test` instead of building
and running the design again. On a clean clone with an empty HOME, `.ci/run`
took 479 s on the eight-core machine it was measured on. A machine with fewer
cores runs fewer jobs at a time and takes longer (not measured). Other targets:

| target | what it does |
| --- | --- |
| `make test-<name>` | one test, for example `test-top-modes` or `test-sched` |
| `make accuracy` | SER sweep of the bit-exact against the double model (about 5 minutes) |
| `make mutants` | runs the mutant table |
| `make synth` | synthesis and slow-corner timing of every unit of the full build |
| `make syn-stage` | synthesis and slow-corner timing of one level stage |
| `make pnr` | layout of the reduced build, unit by unit, at both corners |
| `make gate-reset` | reduced netlists started from X in Icarus, control outputs known in reset |
| `make coverage` | line, branch and cover-point coverage of the top-level tests |
| `make formal` | SymbiYosys proofs at small sizes and the same properties as SVA in Verilator |
| `make measure-latency`, `make measure-rate`, `make measure-isolation` | print the latency, rate and isolation figures of their tests |

`make lint` runs Verilator -Wall and slang on both builds and checks that
every RTL file is in Verible's format. Verilator 5.052, slang, Yosys,
SymbiYosys with Yices and Bitwuzla, Verible, g++ and Python 3 with NumPy are
needed. The OpenROAD flow with ASAP7 is needed
for `make synth`, `make syn-stage`, `make pnr` and `make gate-reset`, and Icarus
for `make gate-reset`.

## Measured results

All figures are from the full build unless the row says otherwise, on the
tree they describe. Each names the make target that measured it. Group
latency is measured from issue by a monitor bound into both harness builds
(`dv/tb/tb_latency_monitor.sv`). Where a figure is taken at the ports (LLR
vector completions), the test says so in its output.

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| sustained rate, one context, Nr 16, Nt 8, 96-vector blocks | 4 cycles per vector | 4.000 cycles per vector | `test-top-rate_one_ctx` |
| sustained rate, 16 contexts of mixed modes, blocks of 96 to 200 vectors, no backpressure | 4 cycles per vector | 4.000 cycles per vector over 13,895 vectors (from LLR vector completions) | `test-top-iso_mixed16` (`measure-isolation`) |
| rate of the other 15 contexts while one decoder withholds credits | 4 cycles per vector | 3.998 cycles per vector (from LLR vector completions) | `test-top-withhold` |
| rate of the other contexts while one decoder grants one beat at a time | 4 cycles per vector | 4.000 (QPSK Nt 2), 3.972 (64QAM Nt 8) cycles per vector | `test-top-trickle`, `test-top-trickle_heavy` |
| slot share, 8:4:2:2, every 16,384-cycle window, lengths multiples of 16 | 3 points | 0.02 points worst (0.0% of the share) | `test-top-iso_fairness` (`measure-isolation`) |
| the same, lengths not multiples of 16 | 3 points | 0.66 points worst (5.1% of the share) | `test-top-iso_fairness_odd` (`measure-isolation`) |
| committed 25% against 15 flooding contexts, every 16,384-cycle window | at least 25% | 25.24% worst window, 25.59% overall | `test-top-iso_committed` (`measure-isolation`) |
| committed 25% beside a context of one-vector blocks (a QR job per vector) | at least 25% of slots and of QR time | 75.83% of slots in the worst window, 49.23% of QR time over the run | `test-top-iso_qr_share` (`measure-isolation`) |
| group issue to last LLR beat, K 16, alone | 400 cycles | 346 (QPSK), 348 (64QAM, Nt 8) cycles worst over 8 groups, seeds 1 and 2 (356 and 357 from the last sample beat) | `test-top-latency` |
| the same with the 15 other contexts backlogged | 400 cycles | 348 cycles worst over all 983 groups of the 16 contexts, seeds 1 and 2 | `test-top-iso_latency_loaded` |
| sorted QR, 16 x 8 with write-back | 384 cycles | 351 cycles worst | `test-sqrd-full` |
| level stage latency (lvl and bmrg) | 18 cycles | 16 cycles (15 in the reduced build) | `test-lvl` |
| fixed-point SER gap at SER 1e-2, 8 x 16, 64QAM, K 16, i.i.d. Rayleigh | 0.2 dB | 0.001 dB | `accuracy` |
| the same on the coupled-beam channel of `doc/model.rst` | 0.2 dB | 0.001 dB | `accuracy` |
| RTL line and branch coverage, top-level tests, and the test plan's cover points | 90%, every point | 98.90% lines, 98.16% branches, 9 of 9 points and 63 of 63 mode bins | `coverage` |
| proofs at small sizes | every proof decided | 16 proofs, all unbounded (PDR or k-induction), see `doc/formal.rst` | `formal` |
| deliberate one-line RTL faults of `dv/mutants/mutants.tsv` | 30 rows, each killed or shown equivalent, at most two waived | 30 rows: 26 killed (9 by an RTL assertion, 17 by a testbench check), M24 and M28 equivalent, M18 and M30 waived | `mutants` |
| full build, every unit synthesized alone, slow corner, 400 MHz | no negative setup slack | no unit negative, worst +493.4 ps (`jmd_sqrd`), see the synthesis table | `synth` |
| reduced build laid out unit by unit, 400 MHz, WC and BC | every net routed, no DRC, no negative setup or hold slack | met by `jmd_ctx`, `jmd_csr`, `jmd_jobq`, `jmd_sched` and `jmd_soft`, the other units not laid out yet | `pnr` |

The scheduler's own testbench gives the same targets with behavioural
neighbours (`test-sched`): 25.22% worst window for one committed context,
0.00 and 0.81 points for 8:4:2:2.

## Synthesis and layout

Synthesis and layout run through the OpenROAD flow on ASAP7 with one config
(`syn/config.mk`) and one SDC (`syn/constraint.sdc`) for every run. The full
build is near three million cells, so `make synth` synthesizes each unit of
`jmd_top` on its own (Yosys with yosys-slang, `SYNTH_ARGS = -noabc`) and times
each netlist with OpenSTA at the slow corner with an ideal clock and no wires.
The RAM wrappers map every array above 4,096 bits to the fakeram7 and
fakeregfile macros listed in the config. One level stage stands for all
sixteen: stage 15 works on row 0 with the fifteen levels above it, so it has
the widest interference sum and the longest path. The glue of `jmd_top` is
synthesized with every unit as a black box.

Each unit is timed with separate minimum and maximum input and output delays
that stand for the flip-flop or macro on the other side of the port, plus
100 ps of wire. Because each unit assumes only a register on the other side,
`syn/ports.py` pairs every unit output with the inputs it drives in `jmd_top`
and checks that the logic on both sides still fits the 2.5 ns period. Before
placement only data pins are timed, because the reset input has no buffer
tree until placement.

| unit | cells | area (um^2, macros included) | worst setup slack | make target |
| --- | --- | --- | --- | --- |
| `jmd_csr` | 31,379 | 3,792.1 | +1457.7 ps | `synth-jmd_csr` |
| `jmd_ctx` | 18,521 | 2,537.4 | +1720.0 ps | `synth-jmd_ctx` |
| `jmd_jobq` | 48,352 (10 macros) | 9,391.0 | +1340.5 ps | `synth-jmd_jobq` |
| `jmd_sqrd` | 336,930 | 43,847.8 | +493.4 ps | `synth-jmd_sqrd` |
| `jmd_chst` | 117,890 (23 macros) | 52,035.2 | +1361.4 ps | `synth-jmd_chst` |
| `jmd_sched` | 43,406 | 5,041.6 | +1241.6 ps | `synth-jmd_sched` |
| `jmd_ingress` | 37,812 (17 macros) | 52,097.0 | +910.6 ps | `synth-jmd_ingress` |
| `jmd_rot` | 266,309 | 34,038.2 | +717.6 ps | `synth-jmd_rot` |
| `jmd_level`, stage 15 (one of 16) | 175,797 | 21,553.8 | +655.0 ps | `syn-stage` |
| `jmd_soft` | 36,985 | 4,283.5 | +748.6 ps | `synth-jmd_soft` |
| `jmd_egress` | 83,788 (4 macros) | 21,100.0 | +1328.8 ps | `synth-jmd_egress` |
| `jmd_top` glue | 1 | 0.4 | +2274.0 ps | `synth-glue` |
| connections between units | 148 pairs | | 0 failing, worst +451.8 ps | `synth-report` |

The rows were synthesized from trees whose RTL of that unit equals this one,
except for one simulation-only assertion in `jmd_bmrg`. Counting stage 15,
the largest, sixteen times, the full build is at most about 3.8 million
cells (stage 0 alone is about 92,000).

`make pnr` takes the reduced build (Nr 8, Nt 4, K 8, four contexts) through
placement and routing unit by unit, because the whole reduced top is far past
what routes in 24 GB. A unit of more than 40,000 cells in the reduced build
(`jmd_egress` 47,015, `jmd_chst` 44,263, `jmd_level` 63,779, `jmd_rot` 73,271,
`jmd_sqrd` 90,818) is laid out as its submodules. A layout passes when every
net is routed, the router reports no DRC violation and no setup or hold slack
is negative at either corner (`CORNERS = WC BC`).

| unit (reduced build) | cells | utilization | WC setup / hold | BC setup / hold | DRC | unrouted | make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `jmd_ctx` | 5,140 | 42.0% | +1505.3 / +36.4 ps | +1963.4 / +32.9 ps | 0 | 0 | `pnr-jmd_ctx` |
| `jmd_csr` | 8,542 | 44.9% | +1399.9 / +53.0 ps | +1943.7 / +41.5 ps | 0 | 0 | `pnr-jmd_csr` |
| `jmd_sched` | 11,927 | 40.9% | +1078.3 / +45.7 ps | +1689.9 / +36.4 ps | 0 | 0 | `pnr-jmd_sched` |
| `jmd_jobq` | 14,807 | 42.3% | +1239.4 / +37.9 ps | +1814.8 / +2.0 ps | 0 | 0 | `pnr-jmd_jobq` |
| `jmd_soft` | 14,570 | 40.1% | +588.2 / +22.1 ps | +1417.4 / +1.3 ps | 0 | 0 | `pnr-jmd_soft` |

`make gate-reset` starts the reduced netlists of the four units that drive the
top's control outputs (`jmd_csr`, `jmd_jobq`, `jmd_ingress`, `jmd_egress`)
from X in Icarus with the platform's cell models and checks that every valid,
ready and interrupt output is known from the first reset edge. It passes.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a missing
feature, with its reason.

- Fairness is read as 3 percentage points of the weight's share. With block
  lengths that are not multiples of 16 the worst window is 0.66 points off,
  which is 5.1% of the share, so the relative reading of 3% is missed.
- The committed share of QR time holds over a run, but a single 16,384-cycle
  window can fall up to two jobs short (`test-sched`). The committed slot
  share is guaranteed for committed rates that sum to at most 75% and a
  ceiling of 0 or at least `RATE` + 2. Only the 75% case is in a test.
- The rank threshold (a squared norm below 64) sits near the rounding noise,
  so with zero noise variance an exactly dependent column can be normalized
  from noise instead of being flagged deficient. Both models agree on the
  result.
- The pool proof shows what the page pool does when an unheld page is freed
  (and that a page freed while it is being allocated is handed out twice).
  `jmd_ingress` and `jmd_egress` are proved never to free a page of a context
  in the cycle its pages are flushed, nor to allocate to it then. That they
  never free a page they do not hold, never free one twice and leak none is
  written as a proof (`make formal-chain`) but was undecided after 3,600 s,
  so it is checked only by simulation assertions, and the chain proofs assume
  that a page is taken only while the pool offers one.
- Mutants M24 and M28 are shown equivalent by a SymbiYosys proof and a Yosys
  netlist comparison, not by eqy, which did not finish on these modules.
  M18 and M30 are waived because their saturation bounds are never reached.
- `make pnr` has laid out only `jmd_ctx`, `jmd_csr`, `jmd_jobq`, `jmd_sched`
  and `jmd_soft` (all pass). `jmd_csr` changed after its layout and was
  synthesized again but not laid out again. `jmd_ingress` and the submodules of `jmd_egress`, `jmd_chst`, `jmd_level`, `jmd_rot` and
  `jmd_sqrd` have not been laid out, so the release check of the layout is
  not met.
- The reduced top was not synthesized as a whole (stopped after an hour in
  Yosys), so no top-level test has run on a netlist. `make gate-reset` checks
  the four units that drive the control outputs instead, and
  `make gate-reset-top` has never run.
- The synthesized flip-flops show about 100 ps clock to output at the slow
  corner, against the 65 ps that each unit's port budget assumes.
  `syn/ports.py` uses the measured figure, but a unit timed alone does not.
- The last level stage is about 176,000 cells, so the full build is up to
  about 3.8 million cells. Most of a stage is the survivors' symbol paths and
  the merge network.
