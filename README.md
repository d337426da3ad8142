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
took 1,197 s on the eight-core machine it was measured on, while three
layout runs shared the machine. A machine with fewer cores runs fewer jobs at a time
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
| rate of the other 15 contexts while one decoder withholds credits | 4 cycles per vector | 3.998 cycles per vector (from LLR vector completions) | `test-top-withhold` |
| rate of the other contexts while one decoder grants one beat at a time | 4 cycles per vector | 4.000 (QPSK Nt 2), 3.972 (64QAM Nt 8) cycles per vector | `test-top-trickle`, `test-top-trickle_heavy` |
| slot share, 8:4:2:2, every 16,384-cycle window, lengths multiples of 16 | 3 points | 0.02 points worst (0.0% of the share) | `test-top-iso_fairness` (`measure-isolation`) |
| the same, lengths not multiples of 16 | 3 points | 0.66 points worst (5.1% of the share) | `test-top-iso_fairness_odd` (`measure-isolation`) |
| committed 25% against 15 flooding contexts, every 16,384-cycle window | at least 25% | 25.24% worst window, 25.59% overall | `test-top-iso_committed` (`measure-isolation`) |
| committed 25% beside a context of one-vector blocks (a QR job per vector) | at least 25% of slots and of QR time | 75.82% of slots in the worst window, 49.23% of QR time over the run | `test-top-iso_qr_share` (`measure-isolation`) |
| every context committed, the sum of `2 R + 3` at its bound of 512, all backlogged, every 16,384-cycle window | at least `R`/256 each | 1.009 of `R` worst (context 0 at `R` = 116) | `test-top-iso_committed_all` |
| wait for the next group after a 25% commitment is removed, 15 contexts of weight 16 flooding | 1,152 cycles (the specification's bound) | 552 cycles worst over 3 removals | `test-top-rate_removed` |
| `RATE` writes outside the committed region | refused, register unchanged, `EVENT.RATE_ERR` | every such write refused, every write inside taken | `test-top-rate_refused` |
| group issue to last LLR beat, K 16, alone | 400 cycles | 346 (QPSK), 348 (64QAM, Nt 8) cycles worst over 8 groups, seed 1 (356 and 358 from the last sample beat) | `test-top-latency` |
| the same with the 15 other contexts backlogged | 400 cycles | 348 cycles worst over all 983 groups of the 16 contexts, seed 1 | `test-top-iso_latency_loaded` |
| sorted QR, 16 x 8 with write-back | 384 cycles | 351 cycles worst | `test-sqrd-full` |
| level stage latency (lvl and bmrg) | 18 cycles | 16 cycles (15 in the reduced build) | `test-lvl` |
| fixed-point SER gap at SER 1e-2, 8 x 16, 64QAM, K 16, i.i.d. Rayleigh | 0.2 dB | 0.001 dB | `accuracy` |
| the same on the coupled-beam channel of `doc/model.rst` | 0.2 dB | 0.001 dB | `accuracy` |
| RTL line and branch coverage, top-level tests, and the test plan's cover points | 90%, every point | 98.85% lines, 99.01% branches, 9 of 9 points and 63 of 63 mode bins | `coverage` |
| proofs at small sizes | every proof decided | 18 proofs, all unbounded (PDR or k-induction), see `doc/formal.rst` | `formal` |
| deliberate one-line RTL faults of `dv/mutants/mutants.tsv` | 30 rows, each killed or shown equivalent, at most two waived | 30 rows: 26 killed (9 by an RTL assertion, 17 by a testbench check), M24 and M28 equivalent, M18 and M30 waived | `mutants` |
| full build, every unit synthesized alone, slow corner, 400 MHz | no negative setup slack | not run to its end on this tree; `jmd_csr`, `jmd_sched` and `jmd_egress` run on this tree with the 101 ps budget, worst +944.8 ps (`jmd_sched`) | `synth` |
| unit-to-unit paths start and end at a register or macro | no feedthrough | 6 feedthroughs left in `jmd_sched`, `jmd_jobq` and `jmd_csr` (see known issues) | `synth-<unit>` |
| reduced build laid out part by part, 400 MHz, WC and BC | every net routed, no DRC, no negative setup or hold slack | met by the 14 parts laid out with the 101 ps budget, worst WC setup +339.5 ps (`jmd_bmrg`); the other parts not laid out (see known issues) | `pnr` |
| reduced netlist, synthesized by units and stitched | one top-level test passes, control outputs known from X | both passed on the tree before the splits, not run on this tree | `gate-smoke`, `gate-reset-top` |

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
100 ps of wire. The flip-flop's slow clock to output is the 101 ps that
synthesis gives its own flip-flops (DFFHQx4), not the 65 ps liberty figure
of DFFHQNx1 that earlier runs used. Because each unit assumes only a
register on the other side, `syn/ports.py` pairs every unit output with the
inputs it drives in `jmd_top` and checks that the logic on both sides still
fits the 2.5 ns period. The timing script also lists every feedthrough (a
path from an input port to an output port of a unit), and `syn/ports.py`
fails a connection that such a path crosses, because it does not start and
end at a register or macro. Before placement only data pins are timed,
because the reset input has no buffer tree until placement.

| unit | cells | area (um^2, macros included) | worst setup slack | feedthroughs | make target |
| --- | --- | --- | --- | --- | --- |
| `jmd_csr` | 30,924 | 3,796.4 | +1309.2 ps | 4 | `synth-jmd_csr` |
| `jmd_sched` | 45,469 | 5,348.8 | +944.8 ps | 1 | `synth-jmd_sched` |
| `jmd_egress` | 84,359 (4 macros) | 21,133.7 | +1323.5 ps | not listed | `synth-jmd_egress` |
| `jmd_ctx` | 18,307 | 2,520.1 | +1739.4 ps | not listed | `synth-jmd_ctx` |
| `jmd_jobq` | 48,246 (10 macros) | 9,372.7 | +1296.7 ps | not listed | `synth-jmd_jobq` |
| `jmd_sqrd` | 336,930 | 43,847.8 | +493.4 ps | not listed | `synth-jmd_sqrd` |
| `jmd_chst` | 117,890 (23 macros) | 52,035.2 | +1361.4 ps | not listed | `synth-jmd_chst` |
| `jmd_ingress` | 37,812 (17 macros) | 52,097.0 | +910.6 ps | not listed | `synth-jmd_ingress` |
| `jmd_rot` | 266,309 | 34,038.2 | +717.6 ps | not listed | `synth-jmd_rot` |
| `jmd_level`, stage 15 (one of 16) | 175,797 | 21,553.8 | +655.0 ps | not listed | `syn-stage` |
| `jmd_soft` | 36,985 | 4,283.5 | +748.6 ps | not listed | `synth-jmd_soft` |
| `jmd_top` glue | 2 | 0.5 | +2246.8 ps | not listed | `synth-glue` |

Only the first three rows were synthesized and timed on this tree, with the
101 ps budget. The `jmd_egress` run is from the tree that split it into
parts, whose `jmd_egress` RTL is this tree's, and came before the
feedthrough listing. The other rows are from earlier trees, timed with the
65 ps budget, so their input-path slack is up to 36 ps lower now. Every one
of them had more than +490 ps, so none can turn negative from the budget
alone. Since those runs, `jmd_chst`, `jmd_rot`, `jmd_level` and `jmd_sqrd`
were split into parts that hold the same logic (the reduced-build counts
below moved by under 10%), `jmd_jobq_ctx` took named widths in place of
literals, and `jmd_jobq` and `jmd_soft` moved a register to their outputs to
the scheduler and the channel-state store, so those two rows describe
slightly different logic. `make synth` has not been run to its end on this tree, and
`syn/ports.py` has not been run over all units with the feedthrough
listing, so no figure for the connections between units is given.

The reduced-build runs of the units list their feedthroughs too. Those of
`jmd_ctx`, `jmd_ingress`, `jmd_soft` and the level stage's `jmd_bmrg` have
none. `jmd_csr` has four (`i_evt_drain_done` and `i_evt_reset_done` to
`o_cfg_pending_valid` and `o_ring_prod`), `jmd_jobq` one (`i_quiesce` to
`o_quiesced`) and `jmd_sched` one (`i_ctx_state` to `o_rd_valid`), all
listed in the known issues. Inside the units that only connect parts,
feedthroughs of parts join their neighbours within the unit:
`synth-reduced-<part>` lists 45 in `jmd_egress_store` (the output pick from
the ready counts and credits), 2 each in `jmd_egress_chain` and
`jmd_egress_rsv`, 1 in `jmd_egress_out`, 4 in `jmd_lvl_cancel`, 3 in `jmd_rot_operand`, 3 in
`jmd_sqrd_ctrl` and 15 in `jmd_sqrd_wb`, which has no clock, and none in
the other parts synthesized since the listing was added. `syn/ports.py`
reads only the connections of `jmd_top`, so these paths between parts are
not yet checked as a whole. The remaining `jmd_sqrd` parts were
synthesized before the listing.

`make synth-reduced` synthesizes the reduced build by units with the same
config and SDC: every unit, each of the eight level stages (`jmd_level` with
STAGE 0 to 7, whose rows differ) and the glue of `jmd_top` with the units as
black boxes. `syn/gate/stitch.py` renames the stages (for example
`jmd_level_stage3`), checks that every black box gets exactly one netlist
whose ports match the glue bit for bit, that no module is defined twice and
that every cell and macro has a model, and writes one netlist of about
796,000 instances whose top has the RTL's ports. Two checks run on it.

* `make gate-reset-top` starts it from X in Icarus with the platform's cell
  models. The thirteen outputs that the interface holds low in reset must be
  low from the first edge and known throughout, and `o_scr_clear`, which is
  not reset and is defined only with `o_scr_valid`, must be known whenever
  `o_scr_valid` is high.
* `make gate-smoke` runs the smoke test of the C++ harness on the same
  netlist. Verilator cannot take the netlist with the cell models in 24 GB,
  so each part is first turned into logic from the Liberty functions and
  mapped exactly onto 6-input lookup tables by Yosys and ABC. That model is
  two-state, so X is checked only by the Icarus run.

Both passed on the netlist of the tree before the scheduler changes and
the splits into parts (`make gate-smoke` in 696 cycles, the same count as
the RTL run, and `make gate-reset-top` over 2,219 cycles from X). They have
not been run on this tree. `make gate-reset` checks the reduced netlists of
the four units that drive the top's control outputs (`jmd_csr`, `jmd_jobq`,
`jmd_ingress`, `jmd_egress`) alone in the same way, in seconds. It passed
for `jmd_egress` on this tree's RTL of that unit, and for the other three
on the earlier tree.

`make pnr` takes the reduced build (Nr 8, Nt 4, K 8, four contexts) through
placement and routing part by part, because the whole reduced top is far
past what routes in 24 GB. A layout passes when every net is routed, the
router reports no DRC violation and no setup or hold slack is negative at
either corner (`CORNERS = WC BC`). A part without a clock port
(`jmd_sqrd_wb`) is timed against a virtual clock with the same port budgets.
The SDC has no timing exceptions.

A part holds at most about 35,000 cells. `jmd_chst`, `jmd_egress`,
`jmd_rot`, `jmd_level`, `jmd_sqrd` and `jmd_sqrd_dp` only connect their
parts, so every cell of the reduced build sits in a part, and the other
units are laid out whole. The level stage is laid out at its largest
instance (stage 7, whose interference sum covers the seven levels above
it); stages 0 to 6 stand on it and are not laid out.
`jmd_chst_row_lower` and `jmd_chst_row_upper` are the two
`jmd_chst_row_store` instances, for level stages 0 to 3 and 4 to 7. The
counts below are from `make synth-reduced-<part>` on this tree's RTL of
each part.

| part | unit | instances | cells | worst setup slack | make target |
| --- | --- | --- | --- | --- | --- |
| `jmd_csr` | jmd_csr | 1 | 8,246 | +1492.9 ps | `synth-reduced-jmd_csr` |
| `jmd_ctx` | jmd_ctx | 1 | 4,865 | +1857.2 ps | `synth-reduced-jmd_ctx` |
| `jmd_sched` | jmd_sched | 1 | 12,573 | +1243.8 ps | `synth-reduced-jmd_sched` |
| `jmd_soft` | jmd_soft | 1 | 15,142 | +809.2 ps | `synth-reduced-jmd_soft` |
| `jmd_jobq` | jmd_jobq | 1 | 13,735 (2 macros) | +1515.1 ps | `synth-reduced-jmd_jobq` |
| `jmd_ingress` | jmd_ingress | 1 | 24,984 (2 macros) | +1352.0 ps | `synth-reduced-jmd_ingress` |
| `jmd_chst_control` | jmd_chst | 1 | 2,391 | +1719.7 ps | `synth-reduced-jmd_chst_control` |
| `jmd_chst_qh_store` | jmd_chst | 1 | 1,665 (2 macros) | +2052.1 ps | `synth-reduced-jmd_chst_qh_store` |
| `jmd_chst_row_lower` | jmd_chst | 1 | 14,257 | +1958.2 ps | `synth-reduced-jmd_chst_row_lower` |
| `jmd_chst_row_upper` | jmd_chst | 1 | 26,153 | +1949.8 ps | `synth-reduced-jmd_chst_row_upper` |
| `jmd_chst_soft_store` | jmd_chst | 1 | 2,282 | +1982.9 ps | `synth-reduced-jmd_chst_soft_store` |
| `jmd_egress_rsv` | jmd_egress | 1 | 3,297 | +1469.7 ps | `synth-reduced-jmd_egress_rsv` |
| `jmd_egress_chain` | jmd_egress | 1 | 7,784 | +1860.7 ps | `synth-reduced-jmd_egress_chain` |
| `jmd_egress_store` | jmd_egress | 1 | 19,994 (4 macros) | +1609.3 ps | `synth-reduced-jmd_egress_store` |
| `jmd_egress_pack` | jmd_egress | 1 | 10,037 | +1710.2 ps | `synth-reduced-jmd_egress_pack` |
| `jmd_egress_out` | jmd_egress | 1 | 4,530 | +1747.3 ps | `synth-reduced-jmd_egress_out` |
| `jmd_page_pool` | jmd_egress | 1 | 1,873 | +1757.7 ps | `synth-reduced-jmd_page_pool` |
| `jmd_rot_operand` | jmd_rot | 1 | 4,121 | +2029.3 ps | `synth-reduced-jmd_rot_operand` |
| `jmd_cmul` | jmd_rot | 8 | 7,981 | +974.9 ps | `synth-reduced-jmd_cmul` |
| `jmd_rot_sum` | jmd_rot | 1 | 7,447 | +1654.2 ps | `synth-reduced-jmd_rot_sum` |
| `jmd_lvl_cancel` | jmd_level, stage 7 | 1 | 8,951 | +1237.6 ps | `synth-reduced-jmd_lvl_cancel` |
| `jmd_lvl_enumerate` | jmd_level, stage 7 | 1 | 10,397 | +874.8 ps | `synth-reduced-jmd_lvl_enumerate` |
| `jmd_lvl_metric` | jmd_level, stage 7 | 1 | 30,388 | +1061.5 ps | `synth-reduced-jmd_lvl_metric` |
| `jmd_bmrg` | jmd_level, stage 7 | 1 | 26,323 | +951.0 ps | `synth-reduced-jmd_bmrg` |
| `jmd_sqrd_load` | jmd_sqrd | 1 | 2,321 | +1903.3 ps | `synth-reduced-jmd_sqrd_load` |
| `jmd_sqrd_job` | jmd_sqrd | 1 | 2,227 | +1878.7 ps | `synth-reduced-jmd_sqrd_job` |
| `jmd_sqrd_tag` | jmd_sqrd | 1 | 121 | +2213.4 ps | `synth-reduced-jmd_sqrd_tag` |
| `jmd_sqrd_matrix` | jmd_sqrd | 1 | 10,025 | +1953.8 ps | `synth-reduced-jmd_sqrd_matrix` |
| `jmd_sqrd_operand` | jmd_sqrd | 1 | 6,961 | +1675.2 ps | `synth-reduced-jmd_sqrd_operand` |
| `jmd_sqrd_accum` | jmd_sqrd | 1 | 3,340 | +1612.9 ps | `synth-reduced-jmd_sqrd_accum` |
| `jmd_sqrd_result` | jmd_sqrd | 1 | 8,757 | +2015.3 ps | `synth-reduced-jmd_sqrd_result` |
| `jmd_rsqrt` | jmd_sqrd | 1 | 3,674 | +1160.0 ps | `synth-reduced-jmd_rsqrt` |
| `jmd_sqrd_scalar` | jmd_sqrd | 1 | 4,668 | +1310.7 ps | `synth-reduced-jmd_sqrd_scalar` |
| `jmd_sqrd_ctrl` | jmd_sqrd | 1 | 1,342 | +1636.9 ps | `synth-reduced-jmd_sqrd_ctrl` |
| `jmd_sqrd_wb` | jmd_sqrd | 1 | 4,837 | +1624.6 ps | `synth-reduced-jmd_sqrd_wb` |
| `jmd_sqrd_lane` | jmd_sqrd | 4 | 11,507 | +1009.3 ps | `synth-reduced-jmd_sqrd_lane` |
| `jmd_sqrd_tree` | jmd_sqrd | 3 | 1,035 | +1756.3 ps | `synth-reduced-jmd_sqrd_tree` |

A part synthesized alone keeps logic that the whole unit would share or
remove across its ports, so the parts add up to slightly more than their
unit: the parts of `jmd_chst` come to 46,748 cells against 45,015 for
`synth-reduced-jmd_chst`, those of `jmd_egress` to 47,515 against 46,034,
those of `jmd_rot` to 75,416 against 72,469, those of stage 7 of
`jmd_level` to 76,059 against 67,304 (`jmd_lvl` and `jmd_bmrg` alone), and
those of `jmd_sqrd` to 97,406 against 90,158. All parts together, with the
level stage counted once, come to 422,689 cells, and the units they make up
to 400,525. Level stages 0 to 6 add to that, and `make synth-reduced`, which
gives the whole reduced build, has not been run on this tree. The glue of
`jmd_top` is one flip-flop and one gate.

The layouts with the 101 ps budget follow, each from the commit named. The
cell counts here are those of the placed design.

| part (reduced build) | cells | utilization | WC setup / hold | BC setup / hold | DRC | unrouted | laid out from | make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `jmd_ctx` | 5,242 | 42.7% | +1512.7 / +42.8 ps | +1968.4 / +37.1 ps | 0 | 0 | 9228480 | `pnr-jmd_ctx` |
| `jmd_csr` | 9,330 | 44.4% | +1024.4 / +55.2 ps | +1828.2 / +42.7 ps | 0 | 0 | babef1f | `pnr-jmd_csr` |
| `jmd_sched` | 12,593 | 41.0% | +1010.0 / +41.5 ps | +1707.7 / +33.5 ps | 0 | 0 | babef1f | `pnr-jmd_sched` |
| `jmd_soft` | 14,636 | 40.0% | +480.5 / +53.9 ps | +1393.6 / +10.1 ps | 0 | 0 | 56d84c6 | `pnr-jmd_soft` |
| `jmd_chst_row_lower` | 13,745 | 40.6% | +1289.6 / +57.6 ps | +1756.8 / +42.7 ps | 0 | 0 | 2c0b2bd | `pnr-jmd_chst_row_lower` |
| `jmd_page_pool` | 1,829 | 40.7% | +1444.5 / +79.7 ps | +1914.6 / +46.1 ps | 0 | 0 | 8a006a9 | `pnr-jmd_page_pool` |
| `jmd_rot_sum` | 7,966 | 42.6% | +1535.4 / +47.8 ps | +1933.8 / +32.9 ps | 0 | 0 | babef1f | `pnr-jmd_rot_sum` |
| `jmd_lvl_enumerate`, stage 7 | 10,474 | 40.9% | +598.9 / +17.9 ps | +1506.9 / +23.4 ps | 0 | 0 | 56d84c6 | `pnr-jmd_lvl_enumerate` |
| `jmd_lvl_metric`, stage 7 | 29,880 | 40.0% | +501.6 / +21.4 ps | +1426.6 / +24.2 ps | 0 | 0 | eed23c5 | `pnr-jmd_lvl_metric` |
| `jmd_bmrg`, stage 7 | 25,924 | 40.9% | +339.5 / +62.5 ps | +1420.6 / +37.1 ps | 0 | 0 | 9228480 | `pnr-jmd_bmrg` |
| `jmd_sqrd_accum` | 3,299 | 40.6% | +1328.6 / +49.8 ps | +1851.1 / +41.6 ps | 0 | 0 | 8a006a9 | `pnr-jmd_sqrd_accum` |
| `jmd_rsqrt` | 3,530 | 39.6% | +832.3 / +59.8 ps | +1714.5 / +41.2 ps | 0 | 0 | 8a006a9 | `pnr-jmd_rsqrt` |
| `jmd_sqrd_ctrl` | 1,434 | 42.8% | +1433.1 / +16.0 ps | +1910.9 / +16.0 ps | 0 | 0 | 8a006a9 | `pnr-jmd_sqrd_ctrl` |
| `jmd_sqrd_tree` | 1,272 | 46.5% | +1681.5 / +54.5 ps | +2007.9 / +42.2 ps | 0 | 0 | 8a006a9 | `pnr-jmd_sqrd_tree` |

Every run passes. The RTL of every part laid out is the same at the commit
named as on this tree, and for `jmd_ctx`, `jmd_csr`, `jmd_sched`,
`jmd_bmrg` and `jmd_lvl_metric` the netlist that `synth-reduced-<part>`
gives on this tree was compared and is the same file as the run's own. The other 22 parts have no
layout with the 101 ps budget.

The layouts of earlier sessions (14 parts, all passing, worst WC setup
+386.6 ps) used the 65 ps budget and the units before their split, so they
are not counted here.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a missing
feature, with its reason.

- `test-top-ctl_quiesce` and `test-top-reduced-ctl_quiesce` fail and are
  listed in `KNOWN_FAIL`. They show the same outcomes on both builds at seeds
  1 to 3:
  * A `CTRL` write that sets `QUIESCE` takes effect two cycles after it is
    accepted, but a channel fetch was still taken in that cycle. One cycle
    later none was taken. The read taken late holds `STATUS.QUIESCED` low
    until it completes, so the quiesce before a global reset still works.
  * With no read outstanding, `STATUS.QUIESCED` reads 1 one cycle after
    `QUIESCE` takes effect instead of in that cycle. After the last beat of
    the last read it first reads 1 three cycles later. The interface counts a
    read only until its last beat is accepted, and `units.rst` counts one
    cycle more.
  * A second `CTX_CMD` RESET while RESETTING leaves the epoch as it is, so the
    reset ends with the epoch raised by one. `interface.rst` says that RESET
    moves any state to RESETTING and increments the epoch.

- Fairness is read as 3 percentage points of the weight's share. With block
  lengths that are not multiples of 16 the worst window is 0.66 points off,
  which is 5.1% of the share, so the relative reading of 3% is missed.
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
  short this can delay an issue by a frame. That cost was not measured.
- Paths from an input to an output of a unit (feedthroughs) remain in three
  units, so `syn/ports.py` fails the connections they cross once the
  neighbours' timing logs are given, and `make synth` fails with it.
  * `jmd_sched`: `i_ctx_state` to `o_rd_valid`. Reads leave from a register
    a cycle after they are decided, and a reset command or a fault can stop
    the context in that cycle. `jmd_ctx` takes no issue from a stopped
    context, so the read is gated by the live state. The path goes only if
    `jmd_ctx` accepts an issue in the cycle after its state leaves RUNNING
    and DRAINING.
  * `jmd_jobq`: `i_quiesce` to `o_quiesced`. `STATUS.QUIESCED` must fall in
    the cycle `CTRL.QUIESCE` is cleared, so the path goes only if `jmd_csr`
    masks a registered flag with its own `QUIESCE` bit.
  * `jmd_csr`: `i_evt_drain_done` and `i_evt_reset_done` to
    `o_cfg_pending_valid` and `o_ring_prod`, the clears at the completion of
    a drain or reset.

  Inside `jmd_egress`, `jmd_lvl`, `jmd_rot` and `jmd_sqrd`, paths also run
  through one part into the next (see "Synthesis and layout"). Each part's
  layout assumes a register beyond its ports, and `syn/ports.py` does not
  yet pair the connections between parts, so those paths are timed only in
  parts.
- `make pnr` is incomplete, so the release check of the layout is not met,
  and there is no release tag. With the 101 ps port budget only the parts
  in the layout table under "Synthesis and layout" are laid out, and they
  pass. The other parts have no layout with that budget.
- `make synth` was not run to the end on this tree. Its table combines runs
  of this tree (`jmd_csr`, `jmd_sched`, `jmd_egress`) and of earlier trees,
  which were timed with the 65 ps budget and before the splits into parts.
- `make gate-smoke`, `make gate-reset-top` and `make gate-reset` (but for
  `jmd_egress`) passed on the tree before the scheduler changes and the
  splits, and have not been run on this tree.
- Parts synthesized alone add up to about 5% more cells than their units
  (422,689 against 400,525 with one level stage), because no logic is
  shared or removed across a part's ports.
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
  netlist comparison, not by eqy, which did not finish on these modules.
  M18 and M30 are waived because their saturation bounds are never reached.
- The gate-level smoke model is two-state, so it does not check X. The
  Icarus run from X (`make gate-reset-top`) does.
- The last level stage is about 176,000 cells, so the full build is up to
  about 3.8 million cells. Most of a stage is the survivors' symbol paths and
  the merge network.
