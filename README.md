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
took 988 s on the eight-core machine it was measured on, while two layout
runs shared the machine. A machine with fewer cores runs fewer jobs at a time
and takes longer (not measured). Other targets:

| target | what it does |
| --- | --- |
| `make test-<name>` | one test, for example `test-top-modes` or `test-sched` |
| `make accuracy` | SER sweep of the bit-exact against the double model (about 5 minutes) |
| `make mutants` | runs the mutant table |
| `make synth` | synthesis and slow-corner timing of every unit of the full build |
| `make syn-stage` | synthesis and slow-corner timing of one level stage |
| `make pnr` | layout of the reduced build, part by part, at both corners |
| `make gate-reset` | reduced netlists of four units started from X in Icarus, control outputs known in reset |
| `make synth-reduced` | reduced build synthesized by parts and stitched into one netlist |
| `make gate-reset-top`, `make gate-smoke` | the stitched netlist from X in Icarus, and the smoke test of the C++ harness on it |
| `make measure-soak`, `make measure-release` | long soak runs over several seeds, and the ring index wrap test |
| `make coverage` | line, branch and cover-point coverage of the top-level tests |
| `make formal` | SymbiYosys proofs at small sizes and the same properties as SVA in Verilator |
| `make measure-latency`, `make measure-rate`, `make measure-isolation` | print the latency, rate and isolation figures of their tests |

`make lint` runs Verilator -Wall and slang on both builds and checks that
every RTL file is in Verible's format. Verilator 5.052, slang, Yosys,
SymbiYosys with Yices and Bitwuzla, Verible, g++ and Python 3 with NumPy are
needed. The OpenROAD flow with ASAP7 is needed for `make synth`,
`make syn-stage`, `make synth-reduced`, `make pnr` and the gate-level
targets, and Icarus for `make gate-reset` and `make gate-reset-top`.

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
| group issue to last LLR beat, K 16, alone | 400 cycles | 346 (QPSK), 348 (64QAM, Nt 8) cycles worst over 8 groups, seed 1 (356 and 358 from the last sample beat) | `test-top-latency` |
| the same with the 15 other contexts backlogged | 400 cycles | 348 cycles worst over all 983 groups of the 16 contexts, seeds 1 and 2 | `test-top-iso_latency_loaded` |
| sorted QR, 16 x 8 with write-back | 384 cycles | 351 cycles worst | `test-sqrd-full` |
| level stage latency (lvl and bmrg) | 18 cycles | 16 cycles (15 in the reduced build) | `test-lvl` |
| fixed-point SER gap at SER 1e-2, 8 x 16, 64QAM, K 16, i.i.d. Rayleigh | 0.2 dB | 0.001 dB | `accuracy` |
| the same on the coupled-beam channel of `doc/model.rst` | 0.2 dB | 0.001 dB | `accuracy` |
| RTL line and branch coverage, top-level tests, and the test plan's cover points | 90%, every point | 98.90% lines, 98.98% branches, 9 of 9 points and 63 of 63 mode bins | `coverage` |
| proofs at small sizes | every proof decided | 18 proofs, all unbounded (PDR or k-induction), see `doc/formal.rst` | `formal` |
| deliberate one-line RTL faults of `dv/mutants/mutants.tsv` | 30 rows, each killed or shown equivalent, at most two waived | 30 rows: 26 killed (9 by an RTL assertion, 17 by a testbench check), M24 and M28 equivalent, M18 and M30 waived | `mutants` |
| full build, every unit synthesized alone, slow corner, 400 MHz | no negative setup slack | no unit negative, worst +493.4 ps (`jmd_sqrd`), see the synthesis table | `synth` |
| reduced build laid out part by part, 400 MHz, WC and BC | every net routed, no DRC, no negative setup or hold slack | met by the 14 parts of the layout table, worst WC setup +386.6 ps (`jmd_bmrg`); the other parts not laid out on this tree (see known issues) | `pnr` |
| reduced netlist, synthesized by parts and stitched | one top-level test passes, control outputs known from X | both pass | `gate-smoke`, `gate-reset-top` |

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
| `jmd_csr` | 29,906 | 3,670.8 | +1554.7 ps | `synth-jmd_csr` |
| `jmd_ctx` | 18,307 | 2,520.1 | +1739.4 ps | `synth-jmd_ctx` |
| `jmd_jobq` | 48,246 (10 macros) | 9,372.7 | +1296.7 ps | `synth-jmd_jobq` |
| `jmd_sqrd` | 336,930 | 43,847.8 | +493.4 ps | `synth-jmd_sqrd` |
| `jmd_chst` | 117,890 (23 macros) | 52,035.2 | +1361.4 ps | `synth-jmd_chst` |
| `jmd_sched` | 45,469 | 5,348.8 | +944.8 ps | `synth-jmd_sched` |
| `jmd_ingress` | 37,812 (17 macros) | 52,097.0 | +910.6 ps | `synth-jmd_ingress` |
| `jmd_rot` | 266,309 | 34,038.2 | +717.6 ps | `synth-jmd_rot` |
| `jmd_level`, stage 15 (one of 16) | 175,797 | 21,553.8 | +655.0 ps | `syn-stage` |
| `jmd_soft` | 36,985 | 4,283.5 | +748.6 ps | `synth-jmd_soft` |
| `jmd_egress` | 84,359 (4 macros) | 21,133.7 | +1323.5 ps | `synth-jmd_egress` |
| `jmd_top` glue | 2 | 0.5 | +2246.8 ps | `synth-glue` |
| connections between units | 147 pairs | | 0 failing, worst +451.8 ps | `syn/ports.py` on the rows' timing reports |

The `jmd_csr`, `jmd_ctx`, `jmd_jobq`, `jmd_sched` and glue rows were
synthesized from this tree. The other rows come from earlier runs of the same targets, on
trees whose RTL of that unit differs from this one only in comments,
formatting and simulation-only assertions (the `jmd_chst` run was repeated
on one such tree with identical results). The `jmd_chst`
and `jmd_rot` rows predate the split of those units into parts, which moved
their logic into submodules without changing it. In the reduced build that
split took `synth-reduced-jmd_chst` from 44,263 to 45,015 cells and
`synth-reduced-jmd_rot` from 73,271 to 72,469, with the same flip-flops,
because the gates are mapped and buffered differently. One
`make synth` of the whole list on this tree was started and stopped after
two and a half hours, with `jmd_sqrd` unfinished, because the machine was
shared with the layout runs. Counting stage 15, the largest, sixteen times,
the full build is at most about 3.8 million cells (stage 0 alone is about
92,000).

`make synth-reduced` synthesizes the reduced build by parts with the same
config and SDC: every unit, each of the eight level stages (`jmd_level` with
STAGE 0 to 7, whose rows differ) and the glue of `jmd_top` with the units as
black boxes. `syn/gate/stitch.py` renames the stages (for example
`jmd_level_stage3`), checks that every black box gets exactly one netlist
whose ports match the glue bit for bit, that no module is defined twice and
that every cell and macro has a model, and writes one netlist of about
796,000 instances whose top has the RTL's ports. Two checks run on it.

* `make gate-reset-top` starts it from X in Icarus with the platform's cell
  models. The thirteen outputs that the interface holds low in reset are low
  from the first edge and known throughout, and `o_scr_clear`, which is not
  reset and is defined only with `o_scr_valid`, is known whenever
  `o_scr_valid` is high.
* `make gate-smoke` runs the smoke test of the C++ harness on the same
  netlist. Verilator cannot take the netlist with the cell models in 24 GB,
  so each part is first turned into logic from the Liberty functions and
  mapped exactly onto 6-input lookup tables by Yosys and ABC. That model is
  two-state, so X is checked only by the Icarus run.

`make gate-smoke` passes on this tree (696 cycles, the same count as the RTL
run). The gate-level model took about 18 minutes and 3.2 GB to build, and it
also passed the other 13 reduced-build top-level tests at seed 1 when run by
hand on the netlist of the tree before the register-timing change of
`jmd_csr`, `jmd_ctx` and `jmd_jobq_ctx`. `make gate-reset-top` passes on
this tree's netlist (2,219 cycles from X; on the earlier netlist it took
1,596 s and 8.1 GB to compile in Icarus).

`make gate-reset` checks the reduced netlists of the four units that drive
the top's control outputs (`jmd_csr`, `jmd_jobq`, `jmd_ingress`,
`jmd_egress`) alone in the same way, in seconds. It passes.

`make pnr` takes the reduced build (Nr 8, Nt 4, K 8, four contexts) through
placement and routing part by part, because the whole reduced top is far
past what routes in 24 GB. A layout passes when every net is routed, the
router reports no DRC violation and no setup or hold slack is negative at
either corner (`CORNERS = WC BC`). A part without a clock port
(`jmd_sqrd_wb`) is timed against a virtual clock with the same port budgets.
The SDC has no timing exceptions.

A unit of more than 40,000 cells in the reduced build is laid out as its
submodules, and the logic it holds around them is not laid out. The table
below says how much of each unit that covers.

| unit (reduced build) | cells | laid out as | cells not laid out |
| --- | --- | --- | --- |
| `jmd_sqrd` | 90,818 | `jmd_rsqrt`, `jmd_sqrd_scalar`, `jmd_sqrd_ctrl`, `jmd_sqrd_wb`, `jmd_sqrd_lane` (x4), `jmd_sqrd_tree` (x3) | about 27,000 (the working matrix, operand steering and accumulators of `jmd_sqrd_dp`) |
| `jmd_rot` | 72,469 | `jmd_rot_operand`, `jmd_cmul` (x8), `jmd_rot_sum` (no logic of its own) | none |
| `jmd_level` | 63,779 | `jmd_lvl` and `jmd_bmrg` at stage 7 (no logic of its own) | `jmd_lvl` (44,542), not laid out yet |
| `jmd_egress` | 47,015 | `jmd_egress_pack`, `jmd_egress_out`, `jmd_page_pool` | about 30,600 (the word stores, page chains and reservation) |
| `jmd_chst` | 45,015 | `jmd_chst_control`, `jmd_chst_qh_store`, `jmd_chst_row_lower`, `jmd_chst_row_upper`, `jmd_chst_soft_store` (no logic of its own) | none |

Cell counts of parts are from `make synth-reduced-<part>`, and a unit's own
logic is its count less its parts', so those are estimates. The `jmd_rot`
and `jmd_chst` counts are from `synth-reduced-jmd_rot` and
`synth-reduced-jmd_chst` on this tree. `jmd_chst_row_lower` and
`jmd_chst_row_upper` are the two `jmd_chst_row_store` instances, for level
stages 0 to 3 and 4 to 7, each with its own synthesis and layout target. The
parts of `jmd_chst` and `jmd_rot` synthesize as follows, and none of them has
been laid out yet.

| part (reduced build) | cells | worst setup slack | make target |
| --- | --- | --- | --- |
| `jmd_chst_control` | 2,391 | +1719.7 ps | `synth-reduced-jmd_chst_control` |
| `jmd_chst_qh_store` | 1,665 (2 macros) | +2052.1 ps | `synth-reduced-jmd_chst_qh_store` |
| `jmd_chst_row_lower` | 14,257 | +1958.2 ps | `synth-reduced-jmd_chst_row_lower` |
| `jmd_chst_row_upper` | 26,153 | +1949.8 ps | `synth-reduced-jmd_chst_row_upper` |
| `jmd_chst_soft_store` | 2,282 | +1982.9 ps | `synth-reduced-jmd_chst_soft_store` |
| `jmd_rot_operand` | 4,121 | +2029.3 ps | `synth-reduced-jmd_rot_operand` |
| `jmd_rot_sum` | 7,447 | +1654.2 ps | `synth-reduced-jmd_rot_sum` |

Each part alone counts a little more than its share of the flattened unit,
because no logic is shared or removed across its ports. The parts of
`jmd_chst` add up to 46,748 cells against 45,015 for the unit, and those of
`jmd_rot` to 75,416 (with 7,981 per `jmd_cmul` from `synth-reduced-jmd_cmul`
on this tree) against 72,469.

| part (reduced build) | cells | utilization | WC setup / hold | BC setup / hold | DRC | unrouted | laid out from | make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `jmd_csr` | 8,774 | 44.7% | +1370.0 / +51.1 ps | +1931.6 / +40.6 ps | 0 | 0 | 8ac3023 | `pnr-jmd_csr` |
| `jmd_ctx` | 5,245 | 42.7% | +1511.3 / +40.3 ps | +1970.3 / +34.9 ps | 0 | 0 | 8ac3023 | `pnr-jmd_ctx` |
| `jmd_egress_out` | 4,725 | 42.0% | +1518.2 / +66.1 ps | +2005.2 / +45.9 ps | 0 | 0 | 2f56bf8 | `pnr-jmd_egress_out` |
| `jmd_ingress` | 27,540 (2 macros) | 40.5% | +573.5 / +16.7 ps | +1485.3 / +19.0 ps | 0 | 0 | c903d59 | `pnr-jmd_ingress` |
| `jmd_sched` | 11,927 | 40.9% | +1078.3 / +45.7 ps | +1689.9 / +36.4 ps | 0 | 0 | an earlier tree | `pnr-jmd_sched` |
| `jmd_soft` | 14,570 | 40.1% | +588.2 / +22.1 ps | +1417.4 / +1.3 ps | 0 | 0 | an earlier tree | `pnr-jmd_soft` |
| `jmd_bmrg`, stage 7 | 25,918 | 40.9% | +386.6 / +60.7 ps | +1445.7 / +33.6 ps | 0 | 0 | c903d59 | `pnr-jmd_bmrg` |
| `jmd_cmul` | 7,869 | 40.1% | +751.6 / +48.1 ps | +1574.7 / +37.9 ps | 0 | 0 | 6c6970e | `pnr-jmd_cmul` |
| `jmd_rsqrt` | 3,530 | 39.6% | +832.3 / +59.8 ps | +1714.5 / +41.2 ps | 0 | 0 | 6c6970e | `pnr-jmd_rsqrt` |
| `jmd_sqrd_scalar` | 4,842 | 41.6% | +1179.8 / +42.8 ps | +1895.6 / +33.9 ps | 0 | 0 | 6c6970e | `pnr-jmd_sqrd_scalar` |
| `jmd_sqrd_ctrl` | 1,434 | 42.6% | +1472.4 / +16.0 ps | +1950.5 / +16.0 ps | 0 | 0 | 6c6970e | `pnr-jmd_sqrd_ctrl` |
| `jmd_sqrd_wb` | 6,854 | 13.2% | +973.3 / +92.1 ps | +1647.3 / +54.3 ps | 0 | 0 | bce2f1e | `pnr-jmd_sqrd_wb` |
| `jmd_sqrd_tree` | 1,272 | 46.3% | +1718.3 / +54.6 ps | +2043.6 / +41.2 ps | 0 | 0 | 6c6970e | `pnr-jmd_sqrd_tree` |
| `jmd_page_pool`, as in `jmd_egress` | 1,830 | 40.7% | +1515.2 / +78.7 ps | +1957.3 / +44.7 ps | 0 | 0 | 6c6970e | `pnr-jmd_page_pool` |

The "laid out from" column names the commit of each run. The RTL of every
part listed equals this tree's except in comments, formatting and
simulation-only assertions. `jmd_sched` and `jmd_soft` were laid out on an
earlier tree whose commit was not recorded, so instead their reduced
netlists from this tree (`synth-reduced-jmd_sched`, `synth-reduced-jmd_soft`)
were compared with the netlists of those layout runs, and they are identical
files. Since those runs, only `jmd_csr`,
`jmd_ctx`, `jmd_jobq_ctx` and the glue of `jmd_top` have changed in logic.

Not laid out: `jmd_jobq` on this tree (it passed on the tree before the
register-timing change of `jmd_jobq_ctx`, and its run on this tree had not
finished), `jmd_egress_pack` and `jmd_sqrd_lane` (started late), `jmd_lvl`
(about 44,000 cells, which would not finish in the time left), the parts of
`jmd_chst`, `jmd_rot_operand` and `jmd_rot_sum` (not started), and the own
logic of `jmd_egress` and `jmd_sqrd_dp` in the table above.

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
- A context whose committed `RATE` is set back to 0 after it lived on its
  committed share waits until its deficit climbs back from the floor (up to
  17 rounds of the weighted shares at weight 1). In a full-build soak run
  (`measure-soak`, seed 2) such a context delivered nothing for 213,530
  cycles while it held LLR credit and a whole group. It is not a hang, but
  the wait is long.
- The rank threshold (a squared norm below 64) sits near the rounding noise,
  so with zero noise variance an exactly dependent column can be normalized
  from noise instead of being flagged deficient. Both models agree on the
  result.
- The pool proof shows what the page pool does when an unheld page is freed
  (and that a page freed while it is being allocated is handed out twice).
  `jmd_ingress` and `jmd_egress` are proved never to free a page of a context
  in the cycle its pages are flushed, nor to allocate to it then. That they
  never free a page they do not hold, never free one twice and leak none is
  proved at 2 contexts and 8 pages only, and checked at the build sizes by
  simulation assertions. These chain proofs assume that a page is taken only
  while the pool offers one, which is not proved.
- `jmd_sched` keeps one path from an input to an output, from `i_ctx_state`
  to `o_rd_valid` (`synth-jmd_sched` lists it as its only feedthrough). Reads
  leave from a register a cycle after they are decided, and a reset command
  or a fault can stop the context in that cycle. `jmd_ctx` takes no issue
  from a stopped context, so the read is gated by the live state. The path
  goes away only if `jmd_ctx` accepts an issue in the cycle after its state
  leaves RUNNING and DRAINING. Until then `syn/ports.py` fails the
  connections of `o_rd_valid` to `jmd_ingress` and `jmd_ctx` once their
  timing logs are given.
- Mutants M24 and M28 are shown equivalent by a SymbiYosys proof and a Yosys
  netlist comparison, not by eqy, which did not finish on these modules.
  M18 and M30 are waived because their saturation bounds are never reached.
- `make pnr` is incomplete, so the release check of the layout is not met.
  Every part laid out passes, but the parts listed as not laid out under
  "Synthesis and layout" have no layout on this tree, and neither does the
  logic that `jmd_egress` and `jmd_sqrd_dp` hold around their submodules
  (about 57,600 cells of the reduced build). `jmd_lvl` is just over the
  40,000 cells that a run should hold and has no submodules to split it by.
- `make synth` was not run to the end on this tree (see "Synthesis and
  layout"), so its table combines runs of this tree and of trees whose RTL
  differs only in comments and simulation-only code.
- The gate-level smoke model is two-state, so it does not check X. The
  Icarus run from X (`make gate-reset-top`) does.
- The synthesized flip-flops show about 100 ps clock to output at the slow
  corner, against the 65 ps that each unit's port budget assumes.
  `syn/ports.py` uses the measured figure, but a unit timed alone does not.
- The last level stage is about 176,000 cells, so the full build is up to
  about 3.8 million cells. Most of a stage is the survivors' symbol paths and
  the merge network.
