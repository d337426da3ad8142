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
  ceiling token buckets, and the same shares on the QR engine. Committed
  rates may fill the pipeline less 1.5/256 for each committed context, and a
  `RATE` write outside that region is refused with an error event.
- 128-bit LLR output with TID, TLAST and TKEEP, per-context egress reserves
  counted in pages, downstream credits and an abort on context reset.
- Context enable, drain and reset while the other contexts run, epochs that
  discard stale work, statistics, W1C events and one interrupt.
- A priori LLR input for iterative detection and decoding: a 128-bit
  AXI4-Stream with TKEEP and per-context credits, a 64 KB a priori SRAM in
  pages with a reserve per context and a shared ceiling, a priori blocks
  paired in order with the blocks whose descriptor has the A PRIORI flag, and
  extrinsic LLRs from the final list re-sorted by its a posteriori metric. A
  block without the flag is detected exactly as before, and a decoder that
  withholds a priori LLRs stalls only its own context.

## Documents

| document | content |
| --- | --- |
| `doc/interface.rst` | the specification at the ports: ports, registers, contexts, shares and bit-exact arithmetic |
| `doc/architecture.rst` | units, block lifecycle, detection pipeline, memories and budgets |
| `doc/units.rst` | ports and timing between units, and the parts of the large units |
| `doc/model.rst` | the bit-exact and double-precision C++ models and the accuracy sweep |
| `doc/design_review.rst` | findings of the design review, their fixes and the tests that cover them |
| `doc/coverage.rst` | code coverage, cover points, the soak test and the feature test plan |
| `doc/formal.rst` | proofs, their assumptions, the SVA testbench and fault probes |
| `doc/implementation.rst` | synthesis, layout, timing between parts and gate-level runs |
| `dv/mutants/README.md` | the mutant table and how it is run |

## Folders

| folder | content |
| --- | --- |
| `rtl/` | the design, `jmd_full.f` and `jmd_reduced.f` file lists, `common/` RAM wrappers and helpers, `asap7/` macro simulation models |
| `dv/model/` | bit-exact and double-precision C++ models, NumPy QR cross-check, accuracy sweep |
| `dv/tb/`, `dv/harness/` | top-level C++ Verilator harness and its tests |
| `dv/unit/` | unit testbenches |
| `dv/formal/`, `dv/coverage/`, `dv/mutants/` | proofs, coverage flow, mutant table |
| `syn/` | elaboration script, OpenROAD flow configuration and SDC, synthesis, layout and gate-level scripts |
| `sw/` | C register header `jmd_regs.h` |

## Running

The test command used by CI is

```
make lint test elab coverage formal mutants
```

`.ci/run` installs g++, make and NumPy where they are missing, checks that
the EDA tools are on PATH, and runs it. The Makefile runs as many
jobs at a time as `nproc` gives, unless `JOBS` is set, and prints the output of
each job in one piece.

Both harness builds of `jmd_top` (full and reduced) are verilated in the RAM
configuration that is synthesized and laid out. `JMD_ASAP7` is defined, so
every RAM above 4,096 bits (the sample SRAM, the `Q^H` store, the channel
buffers, the egress word store and the a priori SRAM among them) is tiled
from fakeram7 and fakeregfile macros, simulated by the models in
`rtl/asap7`. The top-level tests and `make coverage` therefore run the
macros. The unit testbenches, which every testbench row of `make mutants`
runs, keep the flop arrays that the wrappers give without the define, and
`test-common-macro` runs the testbench of the wrappers on every macro model.
The full-build harness library carries the coverage points, so
`make coverage` reads the runs of `make test` instead of building and
running the design again.

On a clean clone with an empty HOME, `.ci/run` took 26 min 47 s with
`JOBS=4` on the eight-core machine it was measured on, while a layout run
shared the machine. With `JOBS=3` on the same kind of shared machine,
`make test` took 14 min 31 s with the macro models and 17 min 30 s with flop
arrays. A machine with fewer cores runs fewer jobs at
a time and takes longer (not measured). Other targets:

| target | what it does |
| --- | --- |
| `make test-<name>` | one test, for example `test-top-modes` or `test-sched` |
| `make accuracy` | SER sweep of the bit-exact against the double model (about 5 minutes) |
| `make accuracy-apriori` | extrinsic mutual information of both models with Gaussian a priori LLRs (about 2 minutes) |
| `make mutants` | runs the mutant table |
| `make synth` | synthesis and slow-corner timing of every unit of the full build |
| `make syn-stage` | synthesis and slow-corner timing of one level stage |
| `make pnr` | layout of the reduced build, part by part, at both corners |
| `make gate-reset` | reduced netlists of four units started from X in Icarus, control outputs known in reset |
| `make synth-reduced` | reduced build synthesized by units and stitched into one netlist |
| `make sta-reduced` | the routed parts stitched under the reduced top with their parasitics and timed, setup at WC and hold at BC (`SYN_STA_TOP=jmd_level_stage7` for a trial on one level stage) |
| `make gate-reset-top`, `make gate-smoke` | the stitched netlist from X in Icarus, and the smoke test of the C++ harness on it |
| `make measure-soak`, `make measure-release` | long soak runs over several seeds, and the ring index wrap test |
| `make coverage` | line, branch and cover-point coverage of the top-level tests |
| `make formal` | SymbiYosys proofs at small sizes and the same properties as SVA in Verilator |
| `make measure-latency`, `make measure-rate`, `make measure-isolation` | print the latency, rate and isolation figures of their tests |

`make lint` runs Verilator -Wall and slang on both builds, with flop arrays
and with the macro models, and checks that every RTL file is in Verible's
format. Verilator 5.052, slang, Yosys, SymbiYosys with Yices and Bitwuzla,
Verible, g++ and Python 3 with NumPy are needed. The OpenROAD flow with
ASAP7 is needed for `make synth`, `make syn-stage`, `make synth-reduced`,
`make pnr`, `make sta-reduced` and the gate-level targets, and Icarus for
`make gate-reset` and `make gate-reset-top`.

## Measured results

All figures are from the full build on this tree unless the row says
otherwise, and each names the make target that measured it. The accuracy
rows measure the two C++ models, which this tree did not change. Group
latency is measured from issue by a monitor bound into both harness builds
(`dv/tb/tb_latency_monitor.sv`). Where a figure is taken at the ports (LLR
vector completions), the test says so in its output.

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| sustained rate, one context, Nr 16, Nt 8, 96-vector blocks | 4 cycles per vector | 4.000 cycles per vector | `test-top-rate_one_ctx` |
| sustained rate, 16 contexts of mixed modes, blocks of 96 to 200 vectors, no backpressure | 4 cycles per vector | 4.000 cycles per vector over 13,895 vectors (from LLR vector completions) | `test-top-iso_mixed16` (`measure-isolation`) |
| rate of the other 15 contexts while one decoder withholds credits, once that context's egress space (its reserve and shared pages up to its ceiling) is full. Until then it takes its own turns | 4 cycles per vector | 3.998 cycles per vector (from LLR vector completions) | `test-top-withhold` |
| rate of the other contexts while one decoder grants one beat at a time. That context takes its own turns while its egress space (its reserve and shared pages up to its ceiling) can be reserved, and in these runs it has sent its last beat by early in the measured span (see known issues) | 4 cycles per vector | 4.000 (QPSK Nt 2), 3.972 (64QAM Nt 8) cycles per vector | `test-top-trickle`, `test-top-trickle_heavy` |
| slot share, 8:4:2:2, every 16,384-cycle window, lengths multiples of 16 | 3 points | 0.02 points worst (0.0% of the share) | `test-top-iso_fairness` (`measure-isolation`) |
| the same, lengths not multiples of 16 | 3 points | 0.81 points worst (4.7% of the share) | `test-top-iso_fairness_odd` (`measure-isolation`) |
| committed 25% against 15 flooding contexts, every 16,384-cycle window | at least 25% | 25.27% worst window (LLR vector completions), 25.57% overall | `test-top-iso_committed` (`measure-isolation`) |
| committed 25% against 15 flooding contexts whose sinks grant LLR credits in bursts, every 16,384-cycle window in which it was eligible throughout | at least 25% | 26.44% worst window (seeds 1 to 3, slots counted at issue) | `test-top-iso_committed_bursty` (`measure-isolation`) |
| committed 25% beside a context of one-vector blocks (a QR job per vector) | at least 25% of slots and of QR time | 75.83% of slots in the worst window, 49.23% of QR time over the run | `test-top-iso_qr_share` (`measure-isolation`) |
| every context committed, the sum of `2 R + 3` at its bound of 512, all backlogged, every 16,384-cycle window | at least `R`/256 each | 1.009 of `R` worst (context 0 at `R` = 116) | `test-top-iso_committed_all` |
| wait for the next group after a 25% commitment is removed, 15 contexts of weight 16 flooding | 1,152 cycles (the specification's bound) | 559 cycles worst over 3 removals | `test-top-rate_removed` |
| `RATE` writes outside the committed region | refused, register unchanged, `EVENT.RATE_ERR` | every such write refused, every write inside taken | `test-top-rate_refused` |
| group issue to last LLR beat, K 16, alone | 400 cycles | 348 (QPSK), 350 (64QAM, Nt 8) cycles worst over 8 groups, seed 1 (357 and 358 from the last sample beat) | `test-top-latency` |
| the same with the 15 other contexts backlogged | 400 cycles | 350 cycles worst over all 983 groups of the 16 contexts, seed 1 | `test-top-iso_latency_loaded` |
| sorted QR, 16 x 8 with write-back | 384 cycles | 351 cycles worst | `test-sqrd-full` |
| level stage latency (lvl and bmrg) | 18 cycles | 16 cycles (15 in the reduced build) | `test-lvl` |
| sustained rate, all 16 contexts flagged with a priori LLRs supplied, Nt 8, 64QAM, beats of three contexts in every frame | 4 cycles per vector | 4.000 cycles per vector over 2,486 to 2,518 vectors, seeds 1 to 3 (from LLR vector completions) | `test-top-apri_rate16` |
| rate of the other 15 contexts while one decoder withholds a priori LLRs | 4 cycles per vector | 4.000 cycles per vector, seeds 1 to 3 | `test-top-apri_withhold` |
| group issue to last LLR beat, K 16, with a priori LLRs, alone and with the other contexts flagged and backlogged | 400 cycles | 350 cycles alone, 350 cycles loaded over 788 groups | `test-top-apri_latency`, `test-top-apri_latency_loaded` |
| extrinsic mutual information of the bit-exact against the double model, Gaussian a priori LLRs of I_A 0, 0.5 and 0.9, 8 x 16, 64QAM, K 16, SNR of SER 1e-2, both channels | 0.02 bit | 0.00015 bit worst (LLR scale 16), 0.00005 bit (LLR scale 64) | `accuracy-apriori` |
| fixed-point SER gap at SER 1e-2, 8 x 16, 64QAM, K 16, i.i.d. Rayleigh | 0.2 dB | 0.001 dB | `accuracy` |
| the same on the coupled-beam channel of `doc/model.rst` | 0.2 dB | 0.001 dB | `accuracy` |
| RTL line and branch coverage, top-level tests with the RAM macro models, and the test plan's cover points | 90%, every point | 99.01% lines, 99.28% branches (every line and branch of the macro read steering and of the four macro models the full build uses hit), 9 of 9 points and 63 of 63 mode bins | `coverage` |
| proofs at small sizes | every proof decided | 20 proofs, all unbounded (PDR or k-induction), see `doc/formal.rst` | `formal` |
| deliberate one-line RTL faults of `dv/mutants/mutants.tsv` | 30 rows, each killed or shown equivalent, at most two waived | 37 rows (30 drawn first, later draws added): 32 killed (14 by an RTL assertion, 17 by a testbench check, 1 by the cycle watchdog), M24, M28 and M40 equivalent, M18 and M30 waived | `mutants` |
| synthesis of the full build, every unit alone, slow corner, 400 MHz (see Implementation) | no negative setup slack, and every connection between units, chained through any feedthrough, fits the period | worst unit +467.2 ps (`jmd_sqrd`), 167 connections between units of which none fails, worst +722.5 ps (every unit from 79b7664, `jmd_sched` from c41a274, the same RTL as this tree) | `synth` |
| layout of the reduced build part by part, 400 MHz, WC and BC (see Implementation) | every part: every net routed, no DRC, no negative setup or hold slack | the release RTL (915ab42) passes in all 37 parts, worst WC setup +339.5 ps (`jmd_bmrg`) and worst hold +1.5 ps (`jmd_lvl_cancel`, BC); `jmd_chst_qh_store` and `jmd_egress_store` were laid out on 915ab42 and the other parts on earlier commits with the same RTL. Of this tree, whose a priori input adds `jmd_apri` and changes the vector tag and mode that eleven parts read, only `jmd_lvl_cancel` at stages 2 to 7 and `jmd_bmrg` at stage 7 are laid out so far, all passing (see known issues) | `pnr` |
| timing of the reduced build from its routed parts, each layout's parasitics on every instance and the SDC's 100 ps wire budget on every net between parts, setup at WC and hold at BC (see Implementation) | no negative setup or hold slack | not run on the full top, because most layouts of this tree are missing. On level stage 7 from its four layouts (aa10673): worst setup +331.7 ps and worst hold +1.2 ps, worst crossing setup +331.7 ps and hold +33.8 ps, no failing endpoint | `sta-reduced` (`SYN_STA_TOP=jmd_level_stage7`) |
| gate level, reduced netlist synthesized by units and stitched (see Implementation) | one top-level test passes, control outputs known from X | the stitched netlist of ba15c04, before the falling-edge write data of `jmd_chst_qh_store` and the a priori input, leaves reset with its 13 control outputs known over 2,219 cycles from X (`gate-reset-top`), and so do the four units that drive them, alone (`gate-reset`). The smoke test passes on the netlist in 702 cycles, as on the RTL (`gate-smoke`) | `gate-reset`, `gate-smoke`, `gate-reset-top` |

The scheduler's own testbench gives the same targets with behavioural
neighbours (`test-sched`): 25.17% worst window for one committed context,
0.00 and 0.93 points for 8:4:2:2. When the decoders hold back the read-out of
egress words, in bursts or at a rate that walks, the worst window in which a
committed context was eligible throughout is 25.02% (three contexts
committed, seeds 1 to 3), except for the case below (`test-sched-shortfall`).
A context of weight 16 whose next QR job is ready only about one job after
its grant gets 47.7% to 50.2% of the QR jobs against 3 or 15 contexts of
weight 1, and its share of the engine time comes within 0.5 points of a QR
ceiling of 24, 76 or 87/256 (seeds 1 to 3). With QR jobs of 900 to 1,000
cycles, a context with a QR ceiling of 24 or 76, alone or beside three
others, stays within the ceiling row in every span of the run, at most
2,859 cycles above `C`/256 against the 3,047 to 3,048 allowed. When the 25%
commitment of a weight-1 context among 15 contexts of weight 16 is cleared,
its next QR grant comes 2 cycles after the job running in the engine ends,
at most 980 cycles after the write. A weight-16 context beside three of
weight 1 whose source sends at most 17 or 18 vectors ahead of its issue
gets 47.07% of the slots (seeds 1 to 3).

The synthesis, layout, timing between parts and gate-level runs are
described in Implementation (`doc/implementation.rst`), with their tables by
unit and by part.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a missing
feature, with its reason.

- Fairness is read as 3 percentage points of the weight's share. With block
  lengths that are not multiples of 16 the worst window is 0.81 points off,
  which is 4.7% of the share, so the relative reading of 3% is missed.
- The committed share of QR time holds over a run, but a single 16,384-cycle
  window can fall up to two jobs short (`test-sched`).
- Committed rates may add up to the pipeline less 1.5/256 for each committed
  context (the sum of `2 R + 3` at most 512), so 16 committed contexts hold
  232/256 (90.6%) between them. One group in flight per context costs only
  1/256 of a 16,384-cycle window, which would allow 240/256. A margin of
  1/256 gave 23.97% in the worst window for a 25% commitment with the
  round-robin order of committed picks that came before, and it was not
  tried with the owed-most order used now.
- The egress reservation leaves `jmd_sched` a cycle after the group start,
  and the next eligibility sample counts a reservation in flight for another
  context as 16 words a page, more than it may take. When egress space is
  short this can delay an issue by a frame. That cost alone was not
  measured. With every context at its minimum reserve and no shared pages,
  and sinks that withhold credits, a group inside a block issued at most 170
  cycles after its pages were free with 8 contexts competing (median 8 to 10
  cycles), and 5 to 8 cycles with one context (`test-top-llr_egress_short`,
  seeds 1 to 3).
- `make sta-reduced` has not run on the full top, so there is no release
  tag. It needs the layouts of every part of one tree on one machine, and
  only some were there (see Timing between parts in Implementation). On
  level stage 7 of the release RTL it passes. The paths between the new
  layout of `jmd_sched` and its neighbours are therefore timed only in
  pieces, by each layout against its port budgets, and by `syn/ports.py`
  on the full-build synthesis.
- `make pnr` has not run on this tree as a whole. The layouts of the
  release RTL pass, but the a priori input adds `jmd_apri` and changes
  `jmd_soft` (42,250 cells, above the 40,000 at which a unit is laid out by
  parts), `jmd_sched`, `jmd_jobq`, `jmd_csr`, `jmd_ctx`, and the vector tag
  and mode read by `jmd_ingress`, `jmd_bmrg`, `jmd_lvl_cancel`,
  `jmd_chst_control`, `jmd_rot_operand` and `jmd_sqrd_job`. Of these,
  `jmd_apri`, `jmd_sched`, `jmd_jobq`, `jmd_csr`, `jmd_ctx`, `jmd_ingress`,
  `jmd_chst_control`, `jmd_rot_operand`, `jmd_sqrd_job`, `jmd_lvl_cancel` at
  every stage and `jmd_bmrg` at stage 7 are laid out on this tree and pass
  (see Layout in Implementation). `jmd_soft` and `jmd_bmrg` at stages 0 to 6
  are not. The gate-level runs (`gate-reset`,
  `gate-reset-top`, `gate-smoke`) have not run on this tree.
- `test-sched-shortfall` fails and is listed in `KNOWN_FAIL`. With the
  egress read-out of every context held back in bursts and 11 pages for each
  committed context, seed 4 leaves context 1, one of three committed to 25%,
  with 1,023 of 4,096 slots (24.98%) in a 16,384-cycle window in which it was
  eligible throughout. Its committed bucket was at -9.7 tokens when the
  window began, just after a 16-vector group taken with 2.2 tokens, and at
  +15.3 when it ended, after a 6-vector group at a block end and a wait
  behind one group of each other committed context, which were owed more.
  The fill of `(R + 1.5)/256` leaves a window 24 slots of margin and this
  swing takes 25, so the margin covers the wait behind one group but not a
  turn of the other committed contexts. No bucket was clamped and no slot
  went unused, and `jmd_sched` and `jmd_sched_share` do what the
  specification says, so the RTL was not changed. A fix needs a larger
  margin or another order of committed picks, which changes the
  specification. The first run of the same target fails too, because its
  single committed context runs short of its own egress space and no window
  counts. The 24.83% seen earlier with another decoder stimulus was not
  reproduced. `test-sched` at seeds 1 to 3, and its four withheld runs alone
  at seeds 4 to 8, stay at 25.02% or more.
- `WEIGHT` acts only in part on the slots of a context whose next group
  closes a few cycles after its last one ends, and the specification bounds
  no window of a weighted share, so no test fails on it. Such a context
  keeps its credit while its block is open, but the frame of the gap goes
  to another context. A weight-16 context beside three of weight 1 that may
  send at most 17 or 18 vectors ahead of its issue gets 46.88% to 51.93% of
  the slots and each weight-1 context 16.02% to 17.94%, against 84.2% for
  its weight. With 20 or 24 vectors ahead it gets 81.25% in the full build
  and 83.96% to 84.77% in the reduced one, and with no limit 83.59% to
  84.77% (`make measure-slot-gap`, seeds 1 to 3).
- Parts synthesized alone add up to about 3% more cells than the reduced
  build (833,433 with every level stage against 811,413 on 740bb2c),
  because no logic is shared or removed across a part's ports.
- The rank threshold (a squared norm below 64) sits near the rounding noise,
  so with zero noise variance an exactly dependent column can be normalized
  from noise instead of being flagged deficient. Both models agree on the
  result.
- The pool proof shows what the page pool does when an unheld page is freed
  (and that a page freed while it is being allocated is handed out twice).
  `jmd_ingress` and `jmd_egress` are proved never to free a page of a context
  in the cycle its pages are flushed, nor to allocate to it then. That they
  never free a page they do not hold, never free one twice and leak none is
  proved at 2 contexts and 8 pages only (with a sample reserve of 2 pages,
  not 4, so that a shared part remains), and checked at the build sizes by
  simulation assertions. These chain proofs assume that a page is taken only
  while the pool offers one, which is not proved.
- Mutants M24 and M28 are shown equivalent by a SymbiYosys proof and a Yosys
  netlist comparison with the RAMs on macros, not by eqy, which did not
  finish on these modules.
  M18 and M30 are waived because their saturation bounds are never reached.
- The gate-level smoke model is two-state, so it does not check X. The
  Icarus run from X (`make gate-reset-top`) does.
- The last level stage is about 179,000 cells, so the full build is up to
  about 4.1 million cells. Most of a stage is the survivors' symbol paths and
  the merge network.
- The extrinsic mutual-information target is weak at its operating point.
  At the SNR of SER 1e-2 the channel alone gives about 0.99 bit, so a
  bit-exact model that ignored its a priori LLRs would still come within
  0.02 bit. The exhaustive comparisons of `test-model` and
  `test-top-apri_exhaustive` pin the arithmetic down instead.
- An output LLR depends only on the smallest a posteriori metric on each
  side of its bit, so the stability of the re-sort for equal metrics and
  the 8191 limit on the scaled channel difference never show in the LLRs.
  The assertions of `jmd_soft_sort` check the order, and `test-model`
  checks it through the model's trace.
- When the soft store's permutation names one user twice, the model's
  a priori soft output gives the user that no stream names the clamp value,
  while the RTL and the release model give 0. A QR always writes a true
  permutation, so only the unit testbench of `jmd_soft` reaches this, and it
  takes those positions from the release model.
- The rate of the other contexts beside a sink that still grants one beat
  at a time is not measured. In `test-top-trickle` and
  `test-top-trickle_heavy` context 0 receives only six blocks of 60 vectors
  (1,080 beats), and its sink takes them at about 4 to 6 cycles a beat, so
  the last one leaves near the start of the span over which the other
  contexts' rate is measured. In a run of each at seed 1 with the block
  completions printed, context 0 had sent every beat by cycle 5,562, where
  the span of `trickle` began, and by cycle 6,232 of the span from 5,760 to
  15,292 of `trickle_heavy`.
- `test-top-iso_committed_bursty` stresses the committed context little.
  The flooding contexts' sinks withhold about 87% of the time, so the
  committed context gets about 33% of the slots.
- `make elab` and `make formal` read the RAM wrappers without `JMD_ASAP7`,
  as flop arrays, so the macro tiling and its read steering are simulated
  but not proved. In the mutant table only the `netlist-macro:` check of M28
  reads the macros, and every testbench row runs a unit testbench on flop
  arrays.
